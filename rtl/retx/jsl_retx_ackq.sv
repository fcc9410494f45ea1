// ACK queue in flops that folds a plain ACK in reach into the queued plain ACK of its QP.
module jsl_retx_ackq
  import jsl_pkg::*;
  import jsl_retx_pkg::*;
#(
    parameter int DEPTH = 32,
    parameter int SENT_DEPTH = SENTQ_DEPTH,
    parameter int REACH_DEPTH = 16,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CW = $clog2(DEPTH + 1)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  push_valid,
    output logic                                  push_ready,
    input  ack_item_t                             push_data,
    output logic                                  pop_valid,
    input  logic                                  pop_ready,
    output ack_item_t                             pop_data,
    output logic      [        CW-1:0]            count,         // entries and the staged ACK
    // sent queue entries
    input  logic      [SENT_DEPTH-1:0]            sent_valid,
    input  logic      [SENT_DEPTH-1:0][QPN_W-1:0] sent_qpn,
    input  logic      [SENT_DEPTH-1:0]            sent_leaving,
    // first sends taken by the sent queue
    input  logic                                  first_valid,
    input  logic      [     QPN_W-1:0]            first_qpn,
    input  logic      [     GEN_W-1:0]            first_gen,
    input  logic      [     PSN_W-1:0]            first_psn,
    // commands taken by the send window
    input  logic                                  cmd_valid,
    input  logic      [     QPN_W-1:0]            cmd_qpn
);

  localparam logic [PSN_W-1:0] HALF = PSN_W'(1) << (PSN_W - 1);

  function automatic logic [AW-1:0] next_ptr(logic [AW-1:0] ptr);
    return (ptr == AW'(DEPTH - 1)) ? '0 : ptr + AW'(1);
  endfunction

  // An open entry is plain and still takes merges.
  ack_item_t                  entry    [DEPTH];
  logic      [SENT_DEPTH-1:0] wait_mask[DEPTH];  // sent entries queued ahead of the ACK
  logic      [     DEPTH-1:0] open;
  logic      [     DEPTH-1:0] waits;
  logic      [        AW-1:0] wr_ptr;
  logic      [        AW-1:0] rd_ptr;
  logic      [        CW-1:0] stored;
  logic                       pop;

  // INPUT STAGE
  // The ACK is registered before the search, so the search starts from a flop
  // and not from the end of the verdict decode.
  logic                       in_valid;
  ack_item_t                  in_item;
  logic                       in_plain;
  logic      [SENT_DEPTH-1:0] in_mask;
  logic                       in_reach;

  assign push_ready = (count != CW'(DEPTH));
  assign count = stored + CW'(in_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= push_valid && push_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid && push_ready) begin
      in_item  <= push_data;
      in_plain <= (push_data.nack == NACK_NONE) && !push_data.sack_present && !push_data.ecn_echo;
    end
  end

  // SENT ENTRIES AHEAD OF THE ACK
  // The compare runs in the staging cycle, so it also sees the entry that a
  // sent packet of the QP merged or allocated into in the push cycle.
  always_comb begin
    for (int e = 0; e < SENT_DEPTH; e++) begin
      in_mask[e] = sent_valid[e] && !sent_leaving[e] && (sent_qpn[e] == in_item.qpn);
    end
  end

  // REACH
  jsl_retx_reach #(
      .DEPTH(REACH_DEPTH)
  ) u_reach (
      .clk       (clk),
      .rst_n     (rst_n),
      .sent_valid(first_valid),
      .sent_qpn  (first_qpn),
      .sent_gen  (first_gen),
      .sent_psn  (first_psn),
      .cmd_valid (cmd_valid),
      .cmd_qpn   (cmd_qpn),
      .ack_qpn   (in_item.qpn),
      .ack_gen   (in_item.gen),
      .ack_psn   (in_item.ack_psn),
      .ack_reach (in_reach)
  );

  // SEARCH
  logic [DEPTH-1:0] same;  // open entry of the staged ACK's QP and generation
  logic [DEPTH-1:0] leaving;
  logic [DEPTH-1:0] stale_full;
  logic [DEPTH-1:0] folding;
  logic [DEPTH-1:0] discarding;
  logic [PSN_W-1:0] queued_psn;
  logic [MSN_W-1:0] queued_credit;
  logic             target_full;
  logic             hit;
  logic             fold;
  logic             discard;
  logic             overflow;  // stale ACK behind an entry with a full count
  logic             alloc;
  logic             psn_ahead;  // staged PSN at or after the queued one
  logic             credit_ahead;  // staged credit at or after the queued one

  // At most one entry is open per QP and generation, so the matches are ORed.
  always_comb begin
    queued_psn    = '0;
    queued_credit = '0;
    target_full   = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      same[i] = open[i] && (entry[i].qpn == in_item.qpn) && (entry[i].gen == in_item.gen);
      leaving[i] = pop && (rd_ptr == AW'(i));
      stale_full[i] = (entry[i].stale == '1);
      if (same[i]) begin
        queued_psn    = queued_psn | entry[i].ack_psn;
        queued_credit = queued_credit | entry[i].credit;
        target_full   = target_full | stale_full[i];
      end
    end
  end

  assign psn_ahead = (in_item.ack_psn - queued_psn) < HALF;
  assign credit_ahead = (in_item.credit - queued_credit) < HALF;

  // The head that leaves in this cycle is never merged into, and the ACK
  // takes a new entry behind it instead. A stale ACK whose entry cannot count
  // one more also takes a new entry, because the count must not saturate.
  // That entry is left closed, so a newer ACK does not fold into it and the
  // stale ACK is still dropped and counted at the window. An ACK ahead with
  // an older credit also takes a new entry, because its credit must not
  // reach the window with a PSN that the window could drop.
  assign hit = in_valid && in_plain && in_reach && ((same & ~leaving) != '0);
  assign fold = hit && psn_ahead && credit_ahead;
  assign discard = hit && !psn_ahead && !target_full;
  assign overflow = hit && !psn_ahead && target_full;
  assign alloc = in_valid && !fold && !discard;
  assign folding = fold ? (same & ~leaving) : '0;
  assign discarding = discard ? (same & ~leaving) : '0;

  // POINTERS
  assign pop_valid = (stored != '0) && !waits[rd_ptr];
  assign pop = pop_valid && pop_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      stored <= '0;
    end else begin
      if (alloc) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (pop) begin
        rd_ptr <= next_ptr(rd_ptr);
      end
      stored <= stored + CW'(alloc) - CW'(pop);
    end
  end

  // STORAGE
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic take;

    assign take = alloc && (wr_ptr == AW'(i));
    assign waits[i] = (wait_mask[i] != '0);

    always_ff @(posedge clk) begin
      if (take) begin
        entry[i] <= in_item;
      end else if (folding[i]) begin
        entry[i].ack_psn <= in_item.ack_psn;
        entry[i].credit  <= in_item.credit;
      end else if (discarding[i]) begin
        entry[i].stale <= entry[i].stale + 1'b1;
      end
    end

    // A merged ACK waits for the sent entries of both ACKs.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_mask[i] <= '0;
      end else if (take) begin
        wait_mask[i] <= in_mask;
      end else if (folding[i]) begin
        wait_mask[i] <= (wait_mask[i] | in_mask) & ~sent_leaving;
      end else begin
        wait_mask[i] <= wait_mask[i] & ~sent_leaving;
      end
    end

    // Any other ACK of the QP closes its open entry, so a later plain ACK
    // never moves ahead of a NACK, SACK, ECN echo or ACK out of reach of the
    // same QP.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open[i] <= 1'b0;
      end else if (take) begin
        open[i] <= in_plain && in_reach && !overflow;
      end else if (leaving[i] || (alloc && same[i])) begin
        open[i] <= 1'b0;
      end
    end
  end

  // READ SELECT
  always_comb begin
    pop_data = entry[0];
    for (int i = 1; i < DEPTH; i++) begin
      if (rd_ptr == AW'(i)) begin
        pop_data = entry[i];
      end
    end
  end

endmodule
