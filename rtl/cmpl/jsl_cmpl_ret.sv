// Retirement output of the completion tracker: CQE writes and retire events.
module jsl_cmpl_ret
  import jsl_pkg::*;
  import jsl_cmpl_pkg::*;
#(
    parameter int CNTS = CNT_NUM,
    parameter int CQS  = CQ_NUM
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic      [           5:0]       steer_bit,
    // retirements
    input  logic                             ret_valid,
    output logic                             ret_ready,
    input  ret_item_t                        ret_data,
    // counter information
    input  logic                             info_we,
    input  logic      [ CNT_IDX_W-1:0]       info_waddr,
    input  cnt_info_t                        info_wdata,
    // CQ table
    input  logic                             cq_write,
    input  logic      [      CQ_W-1:0]       cq_write_idx,
    input  logic      [          63:0]       cq_write_base,
    input  logic                             cq_write_irq_en,
    input  logic                             db_valid,
    input  logic      [      CQ_W-1:0]       db_cq,
    input  logic                             db_arm,
    // retire events
    output logic                             op_retire_valid,
    input  logic                             op_retire_ready,
    output ctx_op_t                          op_retire_data,
    output logic                             recv_taken,
    output logic                             tx_retire_valid,
    input  logic                             tx_retire_ready,
    output retire_t                          tx_retire_data,
    output logic                             rdtab_clr_valid,
    output logic      [ CNT_IDX_W-1:0]       rdtab_clr_data,
    output logic                             irq_valid,
    output logic      [      CQ_W-1:0]       irq_data,
    // CQE writes
    output logic      [HOST_PORTS-1:0]       aw_valid,
    input  logic      [HOST_PORTS-1:0]       aw_ready,
    output axi_req_t                         aw_data,
    output logic      [HOST_PORTS-1:0]       w_valid,
    input  logic      [HOST_PORTS-1:0]       w_ready,
    output axi_w_t    [HOST_PORTS-1:0]       w_data,
    // progress for the flush command
    output logic      [          15:0]       ret_popped,
    output logic      [          15:0]       ev_pushed,
    output logic      [          15:0]       ev_popped,
    output logic      [          15:0]       cqe_pushed,
    output logic      [          15:0]       cqe_popped,
    output logic      [HOST_PORTS-1:0][15:0] w_pushed,
    output logic      [HOST_PORTS-1:0][15:0] w_popped
);

  localparam int CAW = $clog2(CNTS);
  localparam int CQW = (CQS > 1) ? $clog2(CQS) : 1;
  localparam int OUT_DEPTH = 4;
  localparam int OCW = $clog2(OUT_DEPTH + 1);
  localparam int WF_DEPTH = 4;
  localparam int WCW = $clog2(WF_DEPTH + 1);
  localparam int SPLIT_DEPTH = 4;
  localparam int QCW = $clog2(SPLIT_DEPTH + 1);

  // TABLES
  cnt_info_t info_rdata;
  logic [63:0] base_rdata;
  logic [CQS-1:0] cq_arm;
  logic [CQS-1:0] cq_irq_en;
  logic read_issue;
  logic read_pending;
  ret_item_t pending_item;
  logic [OCW-1:0] out_count;

  assign read_issue = ret_valid && (OCW'(out_count) + OCW'(read_pending) < OCW'(OUT_DEPTH));
  assign ret_ready  = read_issue;

  jsl_ram_1r1w #(
      .DEPTH(CNTS),
      .WIDTH($bits(cnt_info_t))
  ) u_info (
      .clk  (clk),
      .re   (read_issue),
      .raddr(CAW'(ret_data.cnt_idx)),
      .rdata(info_rdata),
      .we   (info_we),
      .waddr(CAW'(info_waddr)),
      .wdata(info_wdata)
  );

  jsl_ram_1r1w #(
      .DEPTH(CQS),
      .WIDTH(64)
  ) u_base (
      .clk  (clk),
      .re   (read_issue),
      .raddr(CQW'(ret_data.cq)),
      .rdata(base_rdata),
      .we   (cq_write),
      .waddr(CQW'(cq_write_idx)),
      .wdata(cq_write_base)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
    end else begin
      read_pending <= read_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      pending_item <= ret_data;
    end
  end

  // OUTPUT QUEUE
  ret_full_t full_in;
  ret_full_t head;
  logic head_valid;
  logic head_pop;
  // Only the checker reads this, because the issue credit keeps the queue from filling.
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    full_in      = '0;
    full_in.ret  = pending_item;
    full_in.info = info_rdata;
    full_in.addr = base_rdata + {43'd0, pending_item.cq_slot, 5'd0};
  end

  jsl_fifo #(
      .T    (ret_full_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_pending),
      .push_ready(out_push_ready),
      .push_data (full_in),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head),
      .count     (out_count)
  );

  // CQE CONTENT
  cqe_beat_t beat;

  always_comb begin
    beat                           = '0;
    beat.lane                      = head.addr[6:5];
    beat.cqe.gen                   = head.ret.gen;
    beat.cqe.status                = 8'(head.ret.status);
    beat.cqe.opcode                = 8'(head.info.opcode);
    beat.cqe.msn                   = 32'(head.ret.msn);
    beat.cqe.qpn                   = 32'(head.ret.qpn);
    beat.cqe.byte_len              = head.info.mlen;
    beat.cqe.flags[CQE_FLAG_PHASE] = head.ret.phase;
    if (head.ret.dir == DIR_SEND) begin
      beat.cqe.wr_id = head.info.wr_id;
    end else begin
      beat.cqe.flags[CQE_FLAG_RECV] = 1'b1;
      if (head.info.opcode == OP_WRITE_IMM) begin
        beat.cqe.imm                 = head.info.imm;
        beat.cqe.flags[CQE_FLAG_IMM] = 1'b1;
      end
      if (head.info.opcode == OP_SEND) begin
        beat.cqe.recv_idx = 32'(head.info.recv_idx);
      end
    end
  end

  // SPLIT INTO RETIRE EVENTS AND CQES
  // Receive events, send events and CQEs drain on their own, so a pipeline
  // that holds its input never delays a send retirement or a CQE. The window
  // gives a receive retirement only against a free receive event slot.
  typedef struct packed {
    logic    read;
    retire_t tx;
  } send_ev_t;

  typedef struct packed {
    logic [63:0]     addr;
    logic [CQ_W-1:0] cq;
    logic [15:0]     slot;
    cqe_beat_t       beat;
  } cqe_item_t;

  localparam int RCW = $clog2(RECV_EVENTS + 1);

  ctx_op_t recv_in;
  logic recv_push;
  logic recv_pop;
  logic [RCW-1:0] recv_count;
  send_ev_t send_in;
  send_ev_t send_head;
  logic send_push;
  logic send_valid;
  logic send_pop;
  logic [QCW-1:0] send_count;
  logic ev_room;
  cqe_item_t cq_in;
  cqe_item_t cq_head;
  logic cq_valid;
  logic cq_pop;
  logic [QCW-1:0] cq_count;
  logic cq_push;
  // Only the checker reads these, because the pop condition keeps the queues from filling.
  /* verilator lint_off UNUSEDSIGNAL */
  logic recv_push_ready;
  logic send_push_ready;
  logic cq_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ev_room = (head.ret.dir == DIR_SEND) ? (send_count < QCW'(SPLIT_DEPTH)) :
      (recv_count < RCW'(RECV_EVENTS));
  assign head_pop = head_valid && ev_room && (!head.ret.cqe || (cq_count < QCW'(SPLIT_DEPTH)));
  assign recv_push = head_pop && (head.ret.dir == DIR_RECV);
  assign send_push = head_pop && (head.ret.dir == DIR_SEND);
  assign cq_push = head_pop && head.ret.cqe;

  always_comb begin
    recv_in            = '0;
    recv_in.kind       = CTX_RETIRE;
    recv_in.qpn        = head.ret.qpn;
    recv_in.gen        = head.ret.gen;
    recv_in.msn        = head.ret.msn;
    recv_in.opcode     = head.info.opcode;
    recv_in.rdjob      = head.info.rdjob;
    send_in.read       = (head.info.opcode == OP_READ_REQ);
    send_in.tx.qpn     = head.ret.qpn;
    send_in.tx.gen     = head.ret.gen;
    send_in.tx.msn     = head.ret.msn;
    send_in.tx.cnt_idx = head.ret.cnt_idx;
    send_in.tx.opcode  = head.info.opcode;
    send_in.tx.status  = head.ret.status;
    cq_in.addr         = head.addr;
    cq_in.cq           = head.ret.cq;
    cq_in.slot         = head.ret.cq_slot;
    cq_in.beat         = beat;
  end

  jsl_fifo #(
      .T    (ctx_op_t),
      .DEPTH(RECV_EVENTS)
  ) u_recv_ev (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(recv_push),
      .push_ready(recv_push_ready),
      .push_data (recv_in),
      .pop_valid (op_retire_valid),
      .pop_ready (op_retire_ready),
      .pop_data  (op_retire_data),
      .count     (recv_count)
  );

  jsl_fifo #(
      .T    (send_ev_t),
      .DEPTH(SPLIT_DEPTH)
  ) u_send_ev (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(send_push),
      .push_ready(send_push_ready),
      .push_data (send_in),
      .pop_valid (send_valid),
      .pop_ready (send_pop),
      .pop_data  (send_head),
      .count     (send_count)
  );

  jsl_fifo #(
      .T    (cqe_item_t),
      .DEPTH(SPLIT_DEPTH)
  ) u_cqe (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cq_push),
      .push_ready(cq_push_ready),
      .push_data (cq_in),
      .pop_valid (cq_valid),
      .pop_ready (cq_pop),
      .pop_data  (cq_head),
      .count     (cq_count)
  );

  // RETIRE EVENTS
  assign recv_pop = op_retire_valid && op_retire_ready;
  assign recv_taken = recv_pop;
  assign tx_retire_valid = send_valid;
  assign tx_retire_data = send_head.tx;
  assign send_pop = tx_retire_valid && tx_retire_ready;
  assign rdtab_clr_valid = send_pop && send_head.read;
  assign rdtab_clr_data = send_head.tx.cnt_idx;

  // CQE ADDRESS PHASE
  logic [HOST_PORTS-1:0][WCW-1:0] wf_count;
  logic [HOST_PORTS-1:0] wf_push;
  logic port;

  assign port = cq_head.addr[steer_bit];

  always_comb begin
    aw_valid = '0;
    if (cq_valid && (wf_count[port] < WCW'(WF_DEPTH))) begin
      aw_valid[port] = 1'b1;
    end
  end
  assign cq_pop = |(aw_valid & aw_ready);

  always_comb begin
    aw_data      = '0;
    aw_data.addr = cq_head.addr;
    aw_data.len  = 8'd0;
    aw_data.user = AXI_USER_W'({cq_head.cq, cq_head.slot});
  end

  // PROGRESS COUNTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_popped <= '0;
      ev_pushed  <= '0;
      ev_popped  <= '0;
      cqe_pushed <= '0;
      cqe_popped <= '0;
    end else begin
      if (head_pop) begin
        ret_popped <= ret_popped + 1'b1;
        ev_pushed  <= ev_pushed + 1'b1;
      end
      ev_popped <= ev_popped + 16'(recv_pop) + 16'(send_pop);
      if (cq_push) begin
        cqe_pushed <= cqe_pushed + 1'b1;
      end
      if (cq_pop) begin
        cqe_popped <= cqe_popped + 1'b1;
      end
    end
  end

  // INTERRUPTS
  logic [CQW-1:0] head_cq;

  assign head_cq   = CQW'(cq_head.cq);
  assign irq_valid = cq_pop && cq_arm[head_cq] && cq_irq_en[head_cq];
  assign irq_data  = cq_head.cq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cq_arm    <= '0;
      cq_irq_en <= '0;
    end else begin
      if (irq_valid) begin
        cq_arm[head_cq] <= 1'b0;
      end
      if (db_valid && db_arm) begin
        cq_arm[CQW'(db_cq)] <= 1'b1;
      end
      if (cq_write) begin
        cq_irq_en[CQW'(cq_write_idx)] <= cq_write_irq_en;
        cq_arm[CQW'(cq_write_idx)]    <= 1'b0;
      end
    end
  end

  // W BEATS PER PORT
  for (genvar p = 0; p < HOST_PORTS; p++) begin : g_w
    cqe_beat_t wf_head;
    // Only the checker reads this, because the issue credit keeps the queue from filling.
    /* verilator lint_off UNUSEDSIGNAL */
    logic wf_push_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    assign wf_push[p] = aw_valid[p] && aw_ready[p];

    jsl_fifo #(
        .T    (cqe_beat_t),
        .DEPTH(WF_DEPTH)
    ) u_wf (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(wf_push[p]),
        .push_ready(wf_push_ready),
        .push_data (cq_head.beat),
        .pop_valid (w_valid[p]),
        .pop_ready (w_ready[p]),
        .pop_data  (wf_head),
        .count     (wf_count[p])
    );

    always_comb begin
      w_data[p]      = '0;
      w_data[p].last = 1'b1;
      w_data[p].data = AXI_DW'(wf_head.cqe) << (wf_head.lane * 256);
      w_data[p].strb = AXI_SW'(32'hFFFF_FFFF) << (wf_head.lane * 32);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        w_pushed[p] <= '0;
        w_popped[p] <= '0;
      end else begin
        if (wf_push[p]) begin
          w_pushed[p] <= w_pushed[p] + 1'b1;
        end
        if (w_valid[p] && w_ready[p]) begin
          w_popped[p] <= w_popped[p] + 1'b1;
        end
      end
    end
  end

endmodule
