// Retransmission tracker with send windows, scoreboards and timer wheel.
module jsl_retx
  import jsl_pkg::*;
  import jsl_retx_pkg::*;
#(
    parameter int QPS    = QP_NUM,
    parameter int BOARDS = BMP_NUM,
    parameter int SLOTS  = TIMER_SLOTS
) (
    input logic             clk,
    input logic             rst_n,
    // only the microsecond prescaler is read from the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t             cfg,
    /* verilator lint_on UNUSEDSIGNAL */
          jsl_cmd_if.unit   cmd,
          jsl_bcast_if.dst  verdict,       // verdict_t
          jsl_stream_if.dst sent,          // sent_t
          jsl_stream_if.dst tx_retire,     // retire_t, from the completion tracker
          jsl_stream_if.src sched_retire,  // retire_t, on to the scheduler
          jsl_event_if.src  ackinfo,       // ackinfo_t
          jsl_stream_if.src rtq,           // rtq_t
          jsl_stream_if.src msgack,        // msgack_t
          jsl_stream_if.src loss,          // loss_t
          jsl_stream_if.src ctl_pkt,       // tx_pkt_t
          jsl_event_if.src  cnt,           // cnt_id_t
          jsl_event_if.src  qp_err         // qp_err_t
);

  localparam int SWEEP_N = (QPS > SLOTS) ? ((QPS > BOARDS) ? QPS : BOARDS) :
      ((SLOTS > BOARDS) ? SLOTS : BOARDS);
  // Every queue depth is a power of two, because the synthesis read cannot
  // prove that a FIFO's read pointer stays below any other depth.
  localparam int ACK_DEPTH = 32;
  localparam int RESEND_DEPTH = 8;
  localparam int BATCH_DEPTH = 8;
  localparam int CTL_DEPTH = 4;
  localparam int EVENT_DEPTH = 4;
  localparam int LINK_DEPTH = 8;
  localparam int ACK_HOLD = 4;  // queued ACKs that hold the sent stream at the balance's bottom
  localparam int ACK_PACE = 10;  // queued ACKs from which the sent stream is paced
  localparam int ACK_STOP = 12;  // queued ACKs that hold the sent stream
  localparam int PACE_OPS = 2;  // ACK operations taken for each paced first send
  localparam int RETIRE_DEPTH = 8;
  localparam int IN_FLIGHT = 3;  // operations admitted ahead of their pushes
  localparam int PEND_W = 20;

  // INIT SWEEP
  logic        sweep;
  logic [15:0] sweep_index;
  logic        sweep_last;

  assign sweep_last = sweep && (sweep_index == 16'(SWEEP_N - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep       <= 1'b1;
      sweep_index <= '0;
    end else if (sweep) begin
      sweep_index <= sweep_index + 16'd1;
      if (sweep_last) begin
        sweep <= 1'b0;
      end
    end
  end

  // PUSH SIDES
  // The verdict queue is guarded by hold, and every other queue by the room
  // check at admission, so no push is ever refused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                ack_push_ready;
  logic                                link_push_ready;
  logic                                resend_push_ready;
  logic                                batch_push_ready;
  logic                                ctl_push_ready;
  logic                                event_push_ready;
  logic                                retire_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // ACK VERDICTS
  logic                                ack_push;
  ack_item_t                           ack_push_data;
  logic                                ack_valid;
  logic                                ack_ready;
  ack_item_t                           ack_data;
  logic      [$clog2(ACK_DEPTH+1)-1:0] ack_count;

  assign ack_push = rst_n && verdict.valid && (verdict.data.kind == CTX_PKT) &&
      (verdict.data.decision == VD_ACCEPT) && (verdict.data.desc.th.opcode == OP_ACK);
  assign ack_push_data = '{
          qpn: verdict.data.qpn,
          gen: verdict.data.gen,
          ack_psn: verdict.data.desc.th.ack_psn,
          credit: verdict.data.desc.th.ack_credit,
          nack: verdict.data.desc.th.nack,
          nack_psn: verdict.data.desc.th.psn,
          ecn_echo: verdict.data.desc.th.flags[FLAG_ECN_ECHO],
          ecn_path: verdict.data.desc.th.ecn_path,
          sack_present: verdict.data.desc.th.sack_present,
          sack: verdict.data.desc.th.sack,
          stale: '0
      };
  assign verdict.hold = !rst_n || sweep || (32'(ack_count) >= ACK_DEPTH - VERDICT_SLACK - 2);

  logic [SENTQ_DEPTH-1:0]            sent_entry_valid;
  logic [SENTQ_DEPTH-1:0][QPN_W-1:0] sent_entry_qpn;
  logic [SENTQ_DEPTH-1:0]            sent_entry_leaving;

  jsl_retx_ackq #(
      .DEPTH     (ACK_DEPTH),
      .SENT_DEPTH(SENTQ_DEPTH)
  ) u_ack_q (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (ack_push),
      .push_ready  (ack_push_ready),
      .push_data   (ack_push_data),
      .pop_valid   (ack_valid),
      .pop_ready   (ack_ready),
      .pop_data    (ack_data),
      .count       (ack_count),
      .sent_valid  (sent_entry_valid),
      .sent_qpn    (sent_entry_qpn),
      .sent_leaving(sent_entry_leaving),
      .first_valid (sent.valid && sent.ready && !sent.data.resend),
      .first_qpn   (sent.data.qpn),
      .first_gen   (sent.data.gen),
      .first_psn   (sent.data.psn),
      .cmd_valid   (cmd.valid && cmd.ready),
      .cmd_qpn     (cmd.cmd.qpn)
  );

  // READ RETIREMENTS
  // Retirements pass through to the scheduler unchanged. A Read waits at the
  // completion tracker while this queue is full, and every other retirement
  // waits behind it, so a Read is never lost and order is kept.
  logic                                    retire_push;
  read_done_t                              retire_push_data;
  logic                                    retire_valid;
  logic                                    retire_ready;
  read_done_t                              retire_data;
  logic       [$clog2(RETIRE_DEPTH+1)-1:0] retire_count;
  logic                                    retire_is_read;
  logic                                    retire_room;

  assign retire_is_read = (tx_retire.data.opcode == OP_READ_REQ);
  assign retire_room = rst_n && !sweep && (32'(retire_count) < RETIRE_DEPTH);
  assign sched_retire.valid = tx_retire.valid && (retire_room || !retire_is_read);
  assign sched_retire.data = tx_retire.data;
  assign tx_retire.ready = sched_retire.ready && (retire_room || !retire_is_read);

  assign retire_push = tx_retire.valid && tx_retire.ready && retire_is_read;
  assign retire_push_data = '{
          qpn: tx_retire.data.qpn,
          gen: tx_retire.data.gen,
          msn: tx_retire.data.msn
      };

  jsl_fifo #(
      .T    (read_done_t),
      .DEPTH(RETIRE_DEPTH)
  ) u_retire_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(retire_push),
      .push_ready(retire_push_ready),
      .push_data (retire_push_data),
      .pop_valid (retire_valid),
      .pop_ready (retire_ready),
      .pop_data  (retire_data),
      .count     (retire_count)
  );

  // SENT RUNS
  logic      sent_valid;
  logic      sent_ready;
  sent_run_t sent_data;
  logic      sentq_in_ready;
  logic      sent_hold;  // ACKs wait while sent packets have run ahead of them

  assign sent.ready = sentq_in_ready && !sent_hold;

  jsl_retx_sentq u_sent_q (
      .clk          (clk),
      .rst_n        (rst_n),
      .sweep        (sweep),
      .in_valid     (sent.valid && !sent_hold),
      .in_ready     (sentq_in_ready),
      .in_data      (sent.data),
      .out_valid    (sent_valid),
      .out_ready    (sent_ready),
      .out_data     (sent_data),
      /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
      .count        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .entry_valid  (sent_entry_valid),
      .entry_qpn    (sent_entry_qpn),
      .entry_leaving(sent_entry_leaving)
  );

  // SEND WINDOW
  cmd_fields_t cmd_fields;

  assign cmd_fields = '{
          op: cmd.cmd.op,
          qpn: cmd.cmd.qpn,
          gen: cmd.cmd.gen,
          state: cmd.cmd.cfg.state,
          rqpn: cmd.cmd.cfg.rqpn,
          rgen: cmd.cmd.cfg.rgen,
          peer: cmd.cmd.cfg.peer,
          timeout: cmd.cmd.cfg.timeout_us,
          path_mask: cmd.cmd.cfg.path_mask,
          send_psn: cmd.cmd.cfg.send_psn
      };

  logic                        room;
  logic                        link_room;
  logic       [SLOT_NUM_W-1:0] now_slot;
  logic                        exp_valid;
  logic                        exp_ready;
  expiry_t                     exp_data;
  logic                        board_rd_en;
  logic       [ BMP_IDX_W-1:0] board_rd_handle;
  board_t                      board_rd_data;
  logic                        board_wr_en;
  logic       [ BMP_IDX_W-1:0] board_wr_handle;
  board_t                      board_wr_data;
  logic                        alloc_avail;
  logic       [ BMP_IDX_W-1:0] alloc_handle;
  logic                        alloc_take;
  logic                        free_en;
  logic       [ BMP_IDX_W-1:0] free_handle;
  logic                        resend_push;
  resend_t                     resend_data;
  logic                        batch_push;
  ack_batch_t                  batch_data;
  logic                        ctl_push;
  tx_pkt_t                     ctl_data;
  logic                        event_push;
  loss_t                       event_data;
  logic                        link_push;
  relink_t                     link_data;
  logic                        ackinfo_valid;
  ackinfo_t                    ackinfo_data;
  logic                        qp_err_valid;
  qp_err_t                     qp_err_data;
  logic                        drop_ack;
  logic       [   STALE_W-1:0] drop_stale;
  logic                        timeout_seen;
  logic                        ack_req_sent;
  logic                        balance_low;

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
      .now_slot       (now_slot),
      .cmd_valid      (cmd.valid),
      .cmd_ready      (cmd.ready),
      .cmd_data       (cmd_fields),
      .cmd_done       (cmd.done),
      .ack_valid      (ack_valid),
      .ack_ready      (ack_ready),
      .ack_data       (ack_data),
      .sent_valid     (sent_valid),
      .sent_ready     (sent_ready),
      .sent_data      (sent_data),
      .exp_valid      (exp_valid),
      .exp_ready      (exp_ready),
      .exp_data       (exp_data),
      .retire_valid   (retire_valid),
      .retire_ready   (retire_ready),
      .retire_data    (retire_data),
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
      .balance_low    (balance_low)
  );

  // SENT STREAM HOLD
  // The balance sits at its bottom while ACKs wait for their own runs. When
  // ACKs of any kind queue up beyond that, a first send passes only for every
  // two ACK operations taken, since a packet can draw an ECN echo beside its
  // ACK, and none passes near the verdict hold. Every hold is lifted in the
  // cycle after the result queues lacked room, because they drain through
  // the scheduler, whose resends wait in the sent stream.
  logic       ack_taken;
  logic       first_taken;
  logic [1:0] pace_credit;  // ACK operations taken toward the next first send
  logic [2:0] pace_sum;
  logic [1:0] pace_next;

  assign ack_taken   = ack_valid && ack_ready;
  assign first_taken = sent.valid && sent.ready && !sent.data.resend;

  always_comb begin
    pace_sum = 3'(pace_credit) + 3'(ack_taken);
    if (first_taken) begin
      pace_sum = (pace_sum >= 3'(PACE_OPS)) ? pace_sum - 3'(PACE_OPS) : '0;
    end
    pace_next = (pace_sum >= 3'(PACE_OPS)) ? 2'(PACE_OPS) : pace_sum[1:0];
    if (32'(ack_count) < ACK_PACE) begin
      pace_next = 2'(PACE_OPS);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || sweep) begin
      sent_hold   <= 1'b0;
      pace_credit <= 2'(PACE_OPS);
    end else begin
      pace_credit <= pace_next;
      sent_hold <= room && ((balance_low && (32'(ack_count) >= ACK_HOLD)) ||
          (32'(ack_count) >= ACK_STOP) ||
          ((32'(ack_count) >= ACK_PACE) && (32'(pace_next) < PACE_OPS)));
    end
  end

  // SCOREBOARD POOL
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

  // TIMER WHEEL
  logic    link_valid;
  logic    link_ready;
  relink_t link_head;
  logic [$clog2(LINK_DEPTH+1)-1:0] link_count;

  jsl_fifo #(
      .T    (relink_t),
      .DEPTH(LINK_DEPTH)
  ) u_link_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(link_push),
      .push_ready(link_push_ready),
      .push_data (link_data),
      .pop_valid (link_valid),
      .pop_ready (link_ready),
      .pop_data  (link_head),
      .count     (link_count)
  );

  jsl_retx_timer #(
      .QPS  (QPS),
      .SLOTS(SLOTS)
  ) u_timer (
      .clk        (clk),
      .rst_n      (rst_n),
      .us_cycles  (cfg.us_cycles),
      .sweep      (sweep),
      .sweep_index(sweep_index),
      .link_valid (link_valid),
      .link_ready (link_ready),
      .link_data  (link_head),
      .exp_valid  (exp_valid),
      .exp_ready  (exp_ready),
      .exp_data   (exp_data),
      .now_slot   (now_slot)
  );

  // RETRANSMIT QUEUE
  logic    resend_valid;
  logic    resend_ready;
  resend_t resend_head;
  logic [$clog2(RESEND_DEPTH+1)-1:0] resend_count;
  logic    run_loss_valid;
  logic    run_loss_ready;
  loss_t   run_loss_data;
  logic    add_valid;
  logic    add_timeout;
  logic [COUNT_W-1:0] add_count;

  jsl_fifo #(
      .T    (resend_t),
      .DEPTH(RESEND_DEPTH)
  ) u_resend_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(resend_push),
      .push_ready(resend_push_ready),
      .push_data (resend_data),
      .pop_valid (resend_valid),
      .pop_ready (resend_ready),
      .pop_data  (resend_head),
      .count     (resend_count)
  );

  jsl_retx_rtq u_rtq (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (resend_valid),
      .req_ready  (resend_ready),
      .req_data   (resend_head),
      .rtq_valid  (rtq.valid),
      .rtq_ready  (rtq.ready),
      .rtq_data   (rtq.data),
      .loss_valid (run_loss_valid),
      .loss_ready (run_loss_ready),
      .loss_data  (run_loss_data),
      .add_valid  (add_valid),
      .add_timeout(add_timeout),
      .add_count  (add_count)
  );

  // MESSAGE ACKNOWLEDGMENTS
  // A QP's error event rides in the queue behind the acknowledgments of the same operation
  // and is raised only when the last of them is taken. Otherwise the command engine's flush
  // could reach the completion tracker ahead of them, and the WQE named by a fatal NACK or
  // the RETRY run would complete with FLUSH.
  typedef struct packed {
    ack_batch_t batch;
    logic       acks;        // count or extra nonzero
    logic       err;
    status_e    err_status;
  } batch_entry_t;

  logic                                     batch_q_push;
  batch_entry_t                             batch_q_data;
  logic                                     batch_valid;
  logic                                     batch_pop;
  batch_entry_t                             batch_entry;
  ack_batch_t                               batch_head;
  logic         [$clog2(BATCH_DEPTH+1)-1:0] batch_count;
  logic         [                      3:0] batch_sent;
  logic                                     batch_in_run;
  logic                                     batch_last;

  assign batch_q_push = batch_push || qp_err_valid;

  always_comb begin
    batch_q_data            = '0;
    batch_q_data.batch      = batch_data;
    batch_q_data.acks       = batch_push;
    batch_q_data.err        = qp_err_valid;
    batch_q_data.err_status = qp_err_data.status;
    if (!batch_push) begin
      batch_q_data.batch     = '0;
      batch_q_data.batch.qpn = qp_err_data.qpn;
      batch_q_data.batch.gen = qp_err_data.gen;
    end
  end

  jsl_fifo #(
      .T    (batch_entry_t),
      .DEPTH(BATCH_DEPTH)
  ) u_batch_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(batch_q_push),
      .push_ready(batch_push_ready),
      .push_data (batch_q_data),
      .pop_valid (batch_valid),
      .pop_ready (batch_pop),
      .pop_data  (batch_entry),
      .count     (batch_count)
  );

  assign batch_head = batch_entry.batch;
  assign batch_in_run = batch_sent < batch_head.count;
  assign batch_last = batch_in_run ? ((batch_sent + 4'd1 == batch_head.count) && !batch_head.extra) :
      1'b1;
  assign msgack.valid = batch_valid && batch_entry.acks;
  assign msgack.data = batch_in_run ?
      '{
          qpn: batch_head.qpn,
          gen: batch_head.gen,
          msn: batch_head.msn + MSN_W'(batch_sent),
          status: batch_head.status
      } :
      '{
          qpn: batch_head.qpn,
          gen: batch_head.gen,
          msn: batch_head.extra_msn,
          status: batch_head.extra_status
      };
  assign batch_pop = batch_valid && (!batch_entry.acks || (msgack.ready && batch_last));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      batch_sent <= '0;
    end else if (msgack.valid && msgack.ready) begin
      batch_sent <= batch_last ? '0 : batch_sent + 4'd1;
    end
  end

  // ACK REQUESTS
  logic [$clog2(CTL_DEPTH+1)-1:0] ctl_count;

  jsl_fifo #(
      .T    (tx_pkt_t),
      .DEPTH(CTL_DEPTH)
  ) u_ctl_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ctl_push),
      .push_ready(ctl_push_ready),
      .push_data (ctl_data),
      .pop_valid (ctl_pkt.valid),
      .pop_ready (ctl_pkt.ready),
      .pop_data  (ctl_pkt.data),
      .count     (ctl_count)
  );

  // LOSS EVENTS
  logic event_valid;
  logic event_ready;
  loss_t event_head;
  logic [$clog2(EVENT_DEPTH+1)-1:0] event_count;
  logic loss_turn;  // window events and lost PSNs take turns
  logic loss_held;  // presented and not taken
  logic held_event;
  logic pick_event;

  jsl_fifo #(
      .T    (loss_t),
      .DEPTH(EVENT_DEPTH)
  ) u_event_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(event_push),
      .push_ready(event_push_ready),
      .push_data (event_data),
      .pop_valid (event_valid),
      .pop_ready (event_ready),
      .pop_data  (event_head),
      .count     (event_count)
  );

  // Keep the source presented last cycle while it waits, so an item arriving
  // on the other side cannot replace the one on the port.
  assign pick_event = loss_held ? held_event : event_valid && (loss_turn || !run_loss_valid);
  assign loss.valid = event_valid || run_loss_valid;
  assign loss.data = pick_event ? event_head : run_loss_data;
  assign event_ready = pick_event && loss.ready;
  assign run_loss_ready = !pick_event && loss.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loss_turn <= 1'b0;
    end else if (loss.valid && loss.ready) begin
      loss_turn <= !pick_event;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loss_held <= 1'b0;
    end else begin
      loss_held <= loss.valid && !loss.ready;
    end
  end

  always_ff @(posedge clk) begin
    held_event <= pick_event;
  end

  // ROOM FOR EVERY RESULT OF THE OPERATIONS IN FLIGHT
  assign room = (32'(resend_count) <= RESEND_DEPTH - IN_FLIGHT) &&
      (32'(batch_count) <= BATCH_DEPTH - IN_FLIGHT) &&
      (32'(ctl_count) <= CTL_DEPTH - IN_FLIGHT) &&
      (32'(event_count) <= EVENT_DEPTH - IN_FLIGHT) && link_room;
  assign link_room = 32'(link_count) <= LINK_DEPTH - IN_FLIGHT;

  // EVENTS TO THE SCHEDULER AND THE COMMAND ENGINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ackinfo.valid <= 1'b0;
      qp_err.valid  <= 1'b0;
    end else begin
      ackinfo.valid <= ackinfo_valid;
      qp_err.valid  <= batch_pop && batch_entry.err;
    end
  end

  always_ff @(posedge clk) begin
    ackinfo.data <= ackinfo_data;
    qp_err.data  <= '{qpn: batch_head.qpn, gen: batch_head.gen, status: batch_entry.err_status};
  end

  // COUNTER EVENTS
  // Counts wait in small accumulators, because a run of resent PSNs can
  // add up to 256 in one cycle while the counter port takes one event.
  localparam int CNT_KINDS = 5;

  logic [PEND_W-1:0] pend_cnt[CNT_KINDS];
  logic [PEND_W-1:0] pend_add[CNT_KINDS];
  logic [CNT_KINDS-1:0] pend_nz;
  logic [CNT_KINDS-1:0] pend_take;
  cnt_id_t cnt_ids[CNT_KINDS];

  assign cnt_ids[0]  = cnt_id_t'(DROP_ACK_WINDOW);
  assign cnt_ids[1]  = cnt_id_t'(CNT_TIMEOUTS);
  assign cnt_ids[2]  = cnt_id_t'(CNT_ACK_REQ);
  assign cnt_ids[3]  = cnt_id_t'(CNT_RETX_NACK);
  assign cnt_ids[4]  = cnt_id_t'(CNT_RETX_TIMEOUT);

  // A taken ACK can be dropped and also carry the stale ACKs queued into it.
  assign pend_add[0] = PEND_W'(drop_ack) + PEND_W'(drop_stale);
  assign pend_add[1] = PEND_W'(timeout_seen);
  assign pend_add[2] = PEND_W'(ack_req_sent);
  assign pend_add[3] = (add_valid && !add_timeout) ? PEND_W'(add_count) : '0;
  assign pend_add[4] = (add_valid && add_timeout) ? PEND_W'(add_count) : '0;

  logic [CNT_KINDS-1:0] cnt_after;  // kinds at or after the turn
  logic [CNT_KINDS-1:0] cnt_next;
  cnt_id_t cnt_id;

  // Round robin from the turn on. Every index is a loop constant, so no
  // read can fall past the end of the five kinds.
  always_comb begin
    logic found;
    pend_take = '0;
    found = 1'b0;
    for (int i = 0; i < CNT_KINDS; i++) begin
      pend_nz[i] = (pend_cnt[i] != '0);
    end
    for (int i = 0; i < CNT_KINDS; i++) begin
      if (!found && pend_nz[i] && cnt_after[i]) begin
        pend_take[i] = 1'b1;
        found = 1'b1;
      end
    end
    for (int i = 0; i < CNT_KINDS; i++) begin
      if (!found && pend_nz[i]) begin
        pend_take[i] = 1'b1;
        found = 1'b1;
      end
    end
    cnt_id   = '0;
    cnt_next = cnt_after;
    for (int i = 0; i < CNT_KINDS; i++) begin
      if (pend_take[i]) begin
        cnt_id   = cnt_ids[i];
        cnt_next = (i == CNT_KINDS - 1) ? '1 : ~((CNT_KINDS'(1) << (i + 1)) - CNT_KINDS'(1));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < CNT_KINDS; i++) begin
        pend_cnt[i] <= '0;
      end
      cnt_after <= '1;
      cnt.valid <= 1'b0;
      cnt.data  <= '0;
    end else begin
      for (int i = 0; i < CNT_KINDS; i++) begin
        pend_cnt[i] <= pend_cnt[i] + pend_add[i] - PEND_W'(pend_take[i]);
      end
      cnt_after <= cnt_next;
      cnt.valid <= (pend_take != '0);
      cnt.data  <= cnt_id;
    end
  end

endmodule
