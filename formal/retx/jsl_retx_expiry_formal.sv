// Formal harness of the retransmission tracker window at an expiry, with two QPs.
module jsl_retx_expiry_formal
  import jsl_pkg::*;
  import jsl_retx_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             watch_qpn_in,
    input logic [PSN_W-1:0] watch_psn_in,
    input logic             room_in,           // every result queue has room
    input logic             link_room,
    input logic [      3:0] now_in,            // slot number, a lap bit over the wheel index
    // commands
    input logic             cmd_start,
    input logic [      1:0] cmd_kind,
    input logic             cmd_qpn,
    input logic             cmd_gen,
    input logic             cmd_rts,
    input logic [      1:0] cmd_timeout,
    input logic [PSN_W-1:0] cmd_psn,
    // ACK queue head
    input logic             ack_in,
    input logic             ack_qpn,
    input logic             ack_gen,
    input logic [PSN_W-1:0] ack_psn,
    input logic [      2:0] ack_credit,
    input logic [      2:0] ack_nack,
    input logic [PSN_W-1:0] ack_nack_psn,
    input logic             ack_ecn,
    input logic             ack_sack_present,
    input logic [      7:0] ack_sack,
    // sent runs
    input logic             sent_in,
    input logic             sent_qpn,
    input logic             sent_gen,
    input logic [      2:0] sent_offset,       // PSN from the last una reported
    input logic [      2:0] sent_msn,
    input logic [      1:0] sent_opcode,
    input logic             sent_last,
    input logic [      2:0] sent_more,         // packets in the run after the first
    // expiry queue head
    input logic             exp_in,
    input logic             exp_qpn,
    input logic [      3:0] exp_slot_in
);

  localparam int QPS = 2;
  localparam int BOARDS = 2;
  localparam int SLOTS = 8;

  // NO INIT SWEEP
  // The window and scoreboard RAMs start from any contents, so an expiry meets any record that
  // keeps the window's bounds, not only those reachable in a few cycles.
  logic        sweep;
  logic [15:0] sweep_index;
  logic        sweep_last;

  assign sweep = 1'b0;
  assign sweep_index = '0;
  assign sweep_last = 1'b0;

  // WATCHED QP AND PSN
  logic started = 1'b0;
  logic [QPN_W-1:0] watch_qpn;
  logic [PSN_W-1:0] watch_psn;
  logic watch_qpn_q;
  logic [PSN_W-1:0] watch_psn_q;

  assign watch_qpn = QPN_W'(watch_qpn_in);
  assign watch_psn = watch_psn_in;

  always_ff @(posedge clk) begin
    started     <= 1'b1;
    watch_qpn_q <= watch_qpn_in;
    watch_psn_q <= watch_psn_in;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (watch_qpn_in == watch_qpn_q);
      assume (watch_psn_in == watch_psn_q);
    end
  end

  // UNITS
  logic cmd_valid;
  logic cmd_ready;
  cmd_fields_t cmd_data;
  logic cmd_done;
  logic ack_valid;
  logic ack_ready;
  ack_item_t ack_data;
  logic sent_valid;
  logic sent_ready;
  sent_run_t sent_data;
  logic exp_valid;
  logic exp_ready;
  expiry_t exp_data;
  logic room;
  logic board_rd_en;
  logic [BMP_IDX_W-1:0] board_rd_handle;
  board_t board_rd_data;
  logic board_wr_en;
  logic [BMP_IDX_W-1:0] board_wr_handle;
  board_t board_wr_data;
  logic alloc_avail;
  logic [BMP_IDX_W-1:0] alloc_handle;
  logic alloc_take;
  logic free_en;
  logic [BMP_IDX_W-1:0] free_handle;
  logic resend_push;
  resend_t resend_data;
  logic ackinfo_valid;
  ackinfo_t ackinfo_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic batch_push;
  ack_batch_t batch_data;
  logic ctl_push;
  tx_pkt_t ctl_data;
  logic event_push;
  loss_t event_data;
  logic link_push;
  relink_t link_data;
  logic qp_err_valid;
  qp_err_t qp_err_data;
  logic drop_ack;
  logic [STALE_W-1:0] drop_stale;
  logic timeout_seen;
  logic ack_req_sent;
  /* verilator lint_on UNUSEDSIGNAL */

  assign room = room_in && link_room;

  jsl_retx_win #(
      .QPS  (QPS),
      .SLOTS(SLOTS)
  ) u_win (
      .clk            (clk),
      .rst_n          (rst_n),
      .sweep          (sweep),
      .sweep_index    (sweep_index),
      .room           (room),
      .link_room      (link_room),
      .now_slot       (SLOT_NUM_W'(now_in)),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd_data       (cmd_data),
      .cmd_done       (cmd_done),
      .ack_valid      (ack_valid),
      .ack_ready      (ack_ready),
      .ack_data       (ack_data),
      .sent_valid     (sent_valid),
      .sent_ready     (sent_ready),
      .sent_data      (sent_data),
      .exp_valid      (exp_valid),
      .exp_ready      (exp_ready),
      .exp_data       (exp_data),
      .retire_valid   (1'b0),
      .retire_ready   (),
      .retire_data    ('0),
      .board_rd_en    (board_rd_en),
      .board_rd_handle(board_rd_handle),
      .board_rd_data  (board_rd_data),
      .board_wr_en    (board_wr_en),
      .board_wr_handle(board_wr_handle),
      .board_wr_data  (board_wr_data),
      .alloc_avail    (alloc_avail),
      .alloc_handle   (alloc_handle),
      .alloc_take     (alloc_take),
      .free_en        (free_en),
      .free_handle    (free_handle),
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
      .ack_req_sent   (ack_req_sent),
      .balance_low    ()
  );

  jsl_retx_pool #(
      .BOARDS(BOARDS)
  ) u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .sweep       (sweep),
      .sweep_index (sweep_index),
      .sweep_last  (sweep_last),
      .rd_en       (board_rd_en),
      .rd_handle   (board_rd_handle),
      .rd_board    (board_rd_data),
      .wr_en       (board_wr_en),
      .wr_handle   (board_wr_handle),
      .wr_board    (board_wr_data),
      .alloc_avail (alloc_avail),
      .alloc_handle(alloc_handle),
      .alloc_take  (alloc_take),
      .free_en     (free_en),
      .free_handle (free_handle)
  );

  // COMMANDS
  // One command at a time, held until taken, and the next one only after done.
  logic cmd_open;
  cmd_fields_t cmd_word;

  always_comb begin
    cmd_word = '0;
    case (cmd_kind)
      2'd0: cmd_word.op = CMD_QP_MODIFY;
      2'd1: cmd_word.op = CMD_QP_ATTR;
      2'd2: cmd_word.op = CMD_QP_ERROR;
      default: cmd_word.op = CMD_QP_DESTROY;
    endcase
    cmd_word.qpn = QPN_W'(cmd_qpn);
    cmd_word.gen = GEN_W'(cmd_gen);
    cmd_word.state = cmd_rts ? QPS_RTS : QPS_ERROR;
    cmd_word.timeout = TIMEOUT_W'(cmd_timeout);
    cmd_word.path_mask = PATH_NUM'(1);
    cmd_word.send_psn = cmd_psn;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_open  <= 1'b0;
      cmd_valid <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      cmd_valid <= 1'b0;
    end else if (cmd_open && cmd_done) begin
      cmd_open <= 1'b0;
    end else if (!cmd_open && cmd_start) begin
      cmd_open  <= 1'b1;
      cmd_valid <= 1'b1;
      cmd_data  <= cmd_word;
    end
  end

  // SEND WINDOWS SEEN BY THE SCHEDULER
  // A sent PSN lies within 8 PSNs of the last una reported, which is never ahead of the real one.
  logic [PSN_W-1:0] una_seen[QPS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < QPS; q++) begin
        una_seen[q] <= '0;
      end
    end else begin
      if (cmd_valid && cmd_ready && cmd_data.op == CMD_QP_MODIFY) begin
        una_seen[cmd_data.qpn[0]] <= cmd_data.send_psn;
      end else if (ackinfo_valid) begin
        una_seen[ackinfo_data.qpn[0]] <= ackinfo_data.una;
      end
    end
  end

  // QUEUE HEADS
  // Each holds its item until taken.
  sent_run_t sent_word;
  ack_item_t ack_word;
  expiry_t exp_word;
  logic sent_held;
  logic ack_held;
  logic exp_held;
  sent_run_t sent_q;
  ack_item_t ack_q;
  expiry_t exp_q;

  always_comb begin
    sent_word = '0;
    sent_word.qpn = QPN_W'(sent_qpn);
    sent_word.gen = GEN_W'(sent_gen);
    sent_word.psn = una_seen[sent_qpn] + PSN_W'(sent_offset);
    sent_word.msn = MSN_W'(sent_msn);
    sent_word.opcode = (sent_opcode == 2'd0) ? OP_WRITE : (sent_opcode == 2'd1) ? OP_SEND :
        (sent_opcode == 2'd2) ? OP_READ_REQ : OP_WRITE_IMM;
    sent_word.last = sent_last;
    sent_word.count = RUN_W'(sent_more) + 1'b1;

    ack_word = '0;
    ack_word.qpn = QPN_W'(ack_qpn);
    ack_word.gen = GEN_W'(ack_gen);
    ack_word.ack_psn = ack_psn;
    ack_word.credit = MSN_W'(ack_credit);
    ack_word.nack = nack_e'({1'b0, ack_nack});
    ack_word.nack_psn = ack_nack_psn;
    ack_word.ecn_echo = ack_ecn;
    ack_word.sack_present = ack_sack_present;
    ack_word.sack = WIN'(ack_sack);

    exp_word = '{qpn: QPN_W'(exp_qpn), slot: SLOT_NUM_W'(exp_slot_in)};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_held <= 1'b0;
      ack_held  <= 1'b0;
      exp_held  <= 1'b0;
    end else begin
      sent_held <= sent_valid && !sent_ready;
      ack_held  <= ack_valid && !ack_ready;
      exp_held  <= exp_valid && !exp_ready;
    end
    sent_q <= sent_data;
    ack_q  <= ack_data;
    exp_q  <= exp_data;
  end

  assign sent_valid = sent_held || sent_in;
  assign sent_data  = sent_held ? sent_q : sent_word;
  assign ack_valid  = ack_held || ack_in;
  assign ack_data   = ack_held ? ack_q : ack_word;
  assign exp_valid  = exp_held || exp_in;
  assign exp_data   = exp_held ? exp_q : exp_word;

  // RESEND DECISION AT AN EXPIRY
  // The expiry taken two cycles earlier is applied to the window record as read. The PSNs it must
  // resend follow the order of the expiry cases: refused PSNs alone, nothing at the retry limit,
  // otherwise every PSN sent before the timer started and not SACKed.
  logic exp_take;
  logic [1:0] exp_stage;
  logic [SLOT_NUM_W-1:0] exp_slot[2];
  window_t rec;
  board_t board;
  logic [PSN_W-1:0] span;
  logic [PSN_W-1:0] offset;
  logic [OFFSET_W:0] mark_low;
  logic in_flight;
  logic pend_in;
  logic refused_any;
  logic watch_refused;
  logic exp_live;
  logic exp_due;

  assign exp_take = exp_valid && exp_ready && exp_data.qpn == watch_qpn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exp_stage <= '0;
    end else begin
      exp_stage <= {exp_stage[0], exp_take};
    end
    exp_slot[0] <= exp_data.slot;
    exp_slot[1] <= exp_slot[0];
  end

  assign rec = u_win.s2_win;
  assign board = rec.board_valid ? board_rd_data : '0;
  assign span = rec.next - rec.una;
  assign offset = watch_psn - rec.una;
  assign mark_low = (rec.mark == '0) ? (OFFSET_W + 1)'(1) : rec.mark;
  assign in_flight = offset < span;
  assign pend_in = rec.pend && (rec.pend_psn - rec.una) < span;
  assign refused_any = (board.refused != '0) || pend_in;
  assign watch_refused = in_flight && (board.refused[OFFSET_W'(offset)] ||
      (pend_in && rec.pend_psn == watch_psn));
  // A deadline has been reached when it is not ahead of the clock, counted over twice the wheel.
  assign exp_live = exp_stage[1] && rec.state == QPS_RTS && rec.armed && rec.linked &&
      rec.link_slot == exp_slot[1] && 4'(SLOT_NUM_W'(now_in) - rec.slot) < 4'(SLOTS);
  assign exp_due = exp_live && (refused_any ? watch_refused :
      (rec.retries != 3'(RETRY_LIMIT)) && in_flight && offset < PSN_W'(mark_low) &&
      !board.sacked[OFFSET_W'(offset)]);

  // RECORD BOUNDS
  // The window spans at most 256 PSNs, and the timer's mark at most the whole window.
  always_comb begin
    if (rst_n && exp_stage[1]) begin
      assume (span <= PSN_W'(WIN));
      assume (rec.mark <= (OFFSET_W + 1)'(WIN));
    end
  end

  // RESEND REQUEST
  resend_t request;
  logic [PSN_W-1:0] request_offset;
  logic request_names;

  assign request = resend_data;
  assign request_offset = watch_psn - request.base;
  assign request_names = resend_push && request.qpn == watch_qpn &&
      request_offset < PSN_W'(WIN) && OFFSET_W'(request_offset) >= request.low &&
      OFFSET_W'(request_offset) <= request.high && !request.sacked[OFFSET_W'(request_offset)];

  // PROPERTIES
  // an expiry that finds the watched PSN due queues it in its own cycle
  always_comb begin
    if (rst_n) begin
      assert (!exp_due || request_names);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (exp_due && refused_any);
      cover (exp_due && !refused_any && offset != '0 && board.sacked != '0);
    end
  end

endmodule
