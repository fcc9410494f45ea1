// Send window pipeline for commands, sent packets, ACKs and timer expiries.
module jsl_retx_win
  import jsl_pkg::*;
  import jsl_retx_pkg::*;
#(
    parameter  int QPS   = QP_NUM,
    parameter  int SLOTS = TIMER_SLOTS,
    localparam int QW    = $clog2(QPS)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         sweep,
    input  logic        [          15:0] sweep_index,
    input  logic                         room,             // every output queue has room
    input  logic                         link_room,        // the timer link queue has room
    input  logic        [SLOT_NUM_W-1:0] now_slot,
    // sources
    input  logic                         cmd_valid,
    output logic                         cmd_ready,
    input  cmd_fields_t                  cmd_data,
    output logic                         cmd_done,
    input  logic                         ack_valid,
    output logic                         ack_ready,
    input  ack_item_t                    ack_data,
    input  logic                         sent_valid,
    output logic                         sent_ready,
    input  sent_run_t                    sent_data,
    input  logic                         exp_valid,
    output logic                         exp_ready,
    input  expiry_t                      exp_data,
    input  logic                         retire_valid,
    output logic                         retire_ready,
    input  read_done_t                   retire_data,
    // scoreboard pool
    output logic                         board_rd_en,
    output logic        [ BMP_IDX_W-1:0] board_rd_handle,
    input  board_t                       board_rd_data,
    output logic                         board_wr_en,
    output logic        [ BMP_IDX_W-1:0] board_wr_handle,
    output board_t                       board_wr_data,
    input  logic                         alloc_avail,
    input  logic        [ BMP_IDX_W-1:0] alloc_handle,
    output logic                         alloc_take,
    output logic                         free_en,
    output logic        [ BMP_IDX_W-1:0] free_handle,
    // results
    output logic                         resend_push,
    output resend_t                      resend_data,
    output logic                         batch_push,
    output ack_batch_t                   batch_data,
    output logic                         ctl_push,
    output tx_pkt_t                      ctl_data,
    output logic                         event_push,
    output loss_t                        event_data,
    output logic                         link_push,
    output relink_t                      link_data,
    output logic                         ackinfo_valid,
    output ackinfo_t                     ackinfo_data,
    output logic                         qp_err_valid,
    output qp_err_t                      qp_err_data,
    output logic                         drop_ack,
    output logic        [   STALE_W-1:0] drop_stale,       // stale ACKs queued into a live ACK
    output logic                         timeout_seen,
    output logic                         ack_req_sent,
    output logic                         balance_low       // the balance at its bottom
);

  // ADMISSION
  logic s1_valid;
  win_op_t s1_op;
  logic s2_valid;
  win_op_t s2_op;
  logic [1:0] since_exp;  // ACKs and sent runs taken since the last expiry, held at 2
  logic signed [BALANCE_W-1:0] balance;  // ACK operations less sent packets
  win_op_t cand_cmd;
  win_op_t cand_ack;
  win_op_t cand_sent;
  win_op_t cand_exp;
  win_op_t cand_retire;
  logic busy_cmd;
  logic busy_ack;
  logic busy_sent;
  logic busy_exp;
  logic busy_retire;
  logic take_cmd;
  logic take_ack;
  logic take_sent;
  logic take_exp;
  logic take_retire;
  logic take;
  win_op_t s0_op;

  always_comb begin
    cand_cmd         = '0;
    cand_cmd.kind    = OK_CMD;
    cand_cmd.qpn     = cmd_data.qpn;
    cand_cmd.cmd     = cmd_data;
    cand_ack         = '0;
    cand_ack.kind    = OK_ACK;
    cand_ack.qpn     = ack_data.qpn;
    cand_ack.ack     = ack_data;
    cand_sent        = '0;
    cand_sent.kind   = OK_SENT;
    cand_sent.qpn    = sent_data.qpn;
    cand_sent.sent   = sent_data;
    cand_exp         = '0;
    cand_exp.kind    = OK_EXPIRY;
    cand_exp.qpn     = exp_data.qpn;
    cand_exp.slot    = exp_data.slot;
    cand_retire      = '0;
    cand_retire.kind = OK_RETIRE;
    cand_retire.qpn  = retire_data.qpn;
    cand_retire.gen  = retire_data.gen;
    cand_retire.msn  = retire_data.msn;
  end

  function automatic logic in_flight(logic [QPN_W-1:0] qpn, logic valid1, logic [QPN_W-1:0] qpn1,
                                     logic valid2, logic [QPN_W-1:0] qpn2);
    return (valid1 && qpn1 == qpn) || (valid2 && qpn2 == qpn);
  endfunction

  assign busy_cmd = in_flight(cand_cmd.qpn, s1_valid, s1_op.qpn, s2_valid, s2_op.qpn);
  assign busy_ack = in_flight(cand_ack.qpn, s1_valid, s1_op.qpn, s2_valid, s2_op.qpn);
  assign busy_sent = in_flight(cand_sent.qpn, s1_valid, s1_op.qpn, s2_valid, s2_op.qpn);
  assign busy_exp = in_flight(cand_exp.qpn, s1_valid, s1_op.qpn, s2_valid, s2_op.qpn);
  assign busy_retire = in_flight(cand_retire.qpn, s1_valid, s1_op.qpn, s2_valid, s2_op.qpn);

  // An expiry goes after one ACK or sent run, or two while both can go, and
  // ahead of an ACK of its own QP, which the specification states as the
  // order of a NACK racing the timeout. Between ACKs and sent runs the
  // balance decides, so the sent queue cannot run ahead of the ACKs that
  // come back for it.
  logic ok_exp;
  logic ok_ack;
  logic ok_sent;
  logic ack_yields;
  logic exp_first;
  logic sent_first;
  logic signed [BALANCE_W-1:0] balance_less;  // the run is at most 8 packets, so no overflow

  localparam logic signed [BALANCE_W-1:0] BALANCE_HIGH = BALANCE_W'(BALANCE_MAX);
  localparam logic signed [BALANCE_W-1:0] BALANCE_LOW = -BALANCE_W'(BALANCE_MAX);
  localparam logic signed [BALANCE_W-1:0] BALANCE_ZERO = '0;
  localparam logic signed [BALANCE_W-1:0] BALANCE_ONE = BALANCE_W'(1);

  // A sent packet or a Read retirement pushes only a timer link, so it
  // needs only that room. Holding a sent packet for the resend queue would
  // close a loop through the scheduler, whose resends wait for packets
  // that wait for this intake.
  assign ok_exp = rst_n && !sweep && room && exp_valid && !busy_exp;
  assign ack_yields = ok_exp && (cand_exp.qpn == cand_ack.qpn);
  assign ok_ack = rst_n && !sweep && room && ack_valid && !busy_ack && !ack_yields;
  assign ok_sent = rst_n && !sweep && link_room && sent_valid && !busy_sent;
  assign exp_first = (since_exp == 2'd2) || ((since_exp == 2'd1) && !(ok_ack && ok_sent));
  assign sent_first = !ok_ack || (balance > BALANCE_ZERO);
  assign balance_less = balance - $signed(BALANCE_W'(cand_sent.sent.count));
  assign balance_low = (balance == BALANCE_LOW);

  always_comb begin
    take_cmd    = 1'b0;
    take_retire = 1'b0;
    take_exp    = 1'b0;
    take_ack    = 1'b0;
    take_sent   = 1'b0;
    if (rst_n && !sweep) begin
      if (room && cmd_valid && !busy_cmd) begin
        take_cmd = 1'b1;
      end else if (link_room && retire_valid && !busy_retire) begin
        take_retire = 1'b1;
      end else if (ok_exp && (exp_first || !(ok_ack || ok_sent))) begin
        take_exp = 1'b1;
      end else begin
        take_sent = ok_sent && sent_first;
        take_ack  = ok_ack && !(ok_sent && sent_first);
      end
    end
  end

  assign take = take_cmd || take_retire || take_exp || take_ack || take_sent;
  assign cmd_ready = take_cmd;
  assign retire_ready = take_retire;
  assign exp_ready = take_exp;
  assign ack_ready = take_ack;
  assign sent_ready = take_sent;

  always_comb begin
    if (take_cmd) begin
      s0_op = cand_cmd;
    end else if (take_retire) begin
      s0_op = cand_retire;
    end else if (take_exp) begin
      s0_op = cand_exp;
    end else if (take_ack) begin
      s0_op = cand_ack;
    end else begin
      s0_op = cand_sent;
    end
  end

  // PIPELINE REGISTERS
  window_t           s2_win;
  msg_row_t          s2_msgs;
  win_pre_t          s2_pre;
  win_pre_t          pre;
  window_t           win_rdata;
  msg_row_t          msg_rdata;
  logic              win_we;
  logic              win_we_any;
  logic     [QW-1:0] win_waddr;
  window_t           win_wdata;
  logic              msg_we;
  msg_row_t          msg_wdata;
  window_t           final_win;

  always_ff @(posedge clk) begin
    if (!rst_n || sweep) begin
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
      since_exp <= 2'd0;
      balance   <= '0;
    end else begin
      s1_valid <= take;
      s2_valid <= s1_valid;
      if (take_exp) begin
        since_exp <= 2'd0;
      end else if ((take_ack || take_sent) && since_exp != 2'd2) begin
        since_exp <= since_exp + 2'd1;
      end
      if (take_ack && balance < BALANCE_HIGH) begin
        balance <= balance + BALANCE_ONE;
      end else if (take_sent) begin
        balance <= (balance_less < BALANCE_LOW) ? BALANCE_LOW : balance_less;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s1_op <= s0_op;
    end
    s2_op   <= s1_op;
    s2_win  <= win_rdata;
    s2_msgs <= msg_rdata;
    s2_pre  <= pre;
  end

  // WINDOW AND MESSAGE RAMS
  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH($bits(window_t))
  ) u_window (
      .clk  (clk),
      .re   (take),
      .raddr(s0_op.qpn[QW-1:0]),
      .rdata(win_rdata),
      .we   (win_we_any),
      .waddr(win_waddr),
      .wdata(win_wdata)
  );

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH($bits(msg_row_t))
  ) u_msgs (
      .clk  (clk),
      .re   (take),
      .raddr(s0_op.qpn[QW-1:0]),
      .rdata(msg_rdata),
      .we   (msg_we && !sweep),
      .waddr(s2_op.qpn[QW-1:0]),
      .wdata(msg_wdata)
  );

  // board read in stage 1, data in stage 2
  assign board_rd_en = s1_valid && win_rdata.board_valid;
  assign board_rd_handle = win_rdata.board;


  // STAGE 1
  jsl_retx_win_stage1 u_stage1 (
      .s1_op    (s1_op),
      .win_rdata(win_rdata),
      .msg_rdata(msg_rdata),
      .pre      (pre)
  );

  // STAGE 2
  jsl_retx_win_stage2 #(
      .SLOTS(SLOTS)
  ) u_stage2 (
      .s2_valid       (s2_valid),
      .s2_op          (s2_op),
      .s2_win         (s2_win),
      .s2_msgs        (s2_msgs),
      .s2_pre         (s2_pre),
      .now_slot       (now_slot),
      .board_rd_data  (board_rd_data),
      .alloc_avail    (alloc_avail),
      .alloc_handle   (alloc_handle),
      .alloc_take     (alloc_take),
      .board_wr_en    (board_wr_en),
      .board_wr_handle(board_wr_handle),
      .board_wr_data  (board_wr_data),
      .release_board  (free_en),
      .win_we         (win_we),
      .final_win      (final_win),
      .msg_we         (msg_we),
      .nm             (msg_wdata),
      .cmd_done       (cmd_done),
      .resend_push    (resend_push),
      .resend_data    (resend_data),
      .batch_push     (batch_push),
      .batch_data     (batch_data),
      .ctl_push       (ctl_push),
      .ctl_data       (ctl_data),
      .event_push     (event_push),
      .event_data     (event_data),
      .link_push      (link_push),
      .link_data      (link_data),
      .ackinfo_valid  (ackinfo_valid),
      .ackinfo_data   (ackinfo_data),
      .qp_err_valid   (qp_err_valid),
      .qp_err_data    (qp_err_data),
      .drop_ack       (drop_ack),
      .drop_stale     (drop_stale),
      .timeout_seen   (timeout_seen),
      .ack_req_sent   (ack_req_sent)
  );

  // WRITE BACK
  assign win_waddr   = sweep ? QW'(sweep_index) : s2_op.qpn[QW-1:0];
  assign win_wdata   = sweep ? '0 : final_win;
  assign free_handle = s2_win.board;
  assign win_we_any  = sweep ? (sweep_index < 16'(QPS)) : win_we;

endmodule
