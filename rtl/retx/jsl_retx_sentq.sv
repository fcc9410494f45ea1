// Sent queue that merges the sent packets of one QP into runs.
module jsl_retx_sentq
  import jsl_pkg::*;
  import jsl_retx_pkg::*;
#(
    parameter  int DEPTH = SENTQ_DEPTH,
    localparam int AW    = $clog2(DEPTH),
    localparam int CW    = $clog2(DEPTH + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             sweep,
    input  logic                             in_valid,
    output logic                             in_ready,
    // the send counter index is not kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  sent_t                            in_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             out_valid,
    input  logic                             out_ready,
    output sent_run_t                        out_data,
    output logic      [   CW-1:0]            count,
    // entries as the ACK queue sees them
    output logic      [DEPTH-1:0]            entry_valid,
    output logic      [DEPTH-1:0][QPN_W-1:0] entry_qpn,
    output logic      [DEPTH-1:0]            entry_leaving
);

  // ENTRIES
  sent_run_t run[DEPTH];
  logic [PSN_W-1:0] next_psn[DEPTH];  // PSN a merged packet must have
  logic [MSN_W-1:0] next_msn[DEPTH];
  logic [DEPTH-1:0] valid;
  logic [DEPTH-1:0] open;  // youngest entry of its QP
  logic [AW-1:0] head;
  logic [AW-1:0] tail;

  logic take;
  logic pop;
  logic live;
  logic full;
  logic [DEPTH-1:0] same_qp;
  logic [DEPTH-1:0] hit;
  logic merge;
  logic alloc;
  logic [PSN_W-1:0] psn_after;
  logic [MSN_W-1:0] msn_after;
  sent_run_t fresh;
  logic [DEPTH-1:0] leaving;
  logic [DEPTH-1:0] entering;
  logic [DEPTH-1:0] closing;  // older entries of the QP given a new one

  assign out_valid = valid[head];
  assign out_data = run[head];
  assign pop = out_valid && out_ready;
  assign full = (count == CW'(DEPTH));
  assign live = in_valid && !in_data.resend;
  assign psn_after = in_data.psn + 1'b1;
  assign msn_after = in_data.msn + 1'b1;

  // MERGE RULE
  // The head is never merged into, even while it waits, so the ready does
  // not depend on the window taking the head in the same cycle.
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      logic whole_message;
      logic same_kind;
      same_qp[e] = valid[e] && (run[e].qpn == in_data.qpn);
      whole_message = run[e].last && !run[e].read_resp && in_data.last && !in_data.read_resp &&
          (in_data.opcode != OP_READ_REQ) && (next_msn[e] == in_data.msn);
      same_kind = (run[e].read_resp && in_data.read_resp) || whole_message;
      hit[e] = same_qp[e] && open[e] && (run[e].gen == in_data.gen) &&
          (run[e].count < RUN_W'(RUN_MAX)) && (next_psn[e] == in_data.psn) && same_kind &&
          (AW'(e) != head);
    end
  end

  assign merge = live && (hit != '0);
  assign alloc = live && !merge && !full;
  assign in_ready = rst_n && !sweep && (!live || merge || !full);
  assign take = in_valid && in_ready;
  assign leaving = pop ? (DEPTH'(1) << head) : '0;
  assign entering = (take && alloc) ? (DEPTH'(1) << tail) : '0;
  assign closing = (take && alloc) ? same_qp : '0;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      entry_qpn[e] = run[e].qpn;
    end
  end

  assign entry_valid   = valid;
  assign entry_leaving = leaving;

  always_comb begin
    fresh           = '0;
    fresh.qpn       = in_data.qpn;
    fresh.gen       = in_data.gen;
    fresh.psn       = in_data.psn;
    fresh.msn       = in_data.msn;
    fresh.opcode    = in_data.opcode;
    fresh.last      = in_data.last;
    fresh.read_resp = in_data.read_resp;
    fresh.count     = RUN_W'(1);
  end

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      open  <= '0;
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      valid <= (valid & ~leaving) | entering;
      open  <= (open & ~leaving & ~closing) | entering;
      if (take && alloc) begin
        tail <= tail + 1'b1;
      end
      if (pop) begin
        head <= head + 1'b1;
      end
      count <= count + CW'(take && alloc) - CW'(pop);
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (take && alloc && (AW'(e) == tail)) begin
        run[e]      <= fresh;
        next_psn[e] <= psn_after;
        next_msn[e] <= msn_after;
      end else if (take && merge && hit[e]) begin
        run[e].count <= run[e].count + 1'b1;
        next_psn[e]  <= psn_after;
        next_msn[e]  <= msn_after;
      end
    end
  end

endmodule
