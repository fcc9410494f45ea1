// Window pipeline of the completion tracker: in-order retirement per QP and direction.
module jsl_cmpl_win
  import jsl_pkg::*;
  import jsl_cmpl_pkg::*;
#(
    parameter int QPS = QP_NUM,
    parameter int CQS = CQ_NUM
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  init_done,
    input  logic                  go,
    // command events
    input  logic                  cmd_valid,
    output logic                  cmd_ready,
    input  win_ev_t               cmd_data,
    // events from the counter pipeline
    input  logic                  cnt_valid,
    output logic                  cnt_ready,
    input  win_ev_t               cnt_data,
    // flushing command waiting for placement
    input  logic                  freeze,
    input  logic      [QPN_W-1:0] freeze_qpn,
    // send message acknowledgments
    input  logic                  ack_valid,
    output logic                  ack_ready,
    input  msgack_t               ack_data,
    // CQ table
    input  logic                  cq_write,
    input  logic      [ CQ_W-1:0] cq_write_idx,
    input  logic                  cq_write_valid,
    input  logic      [      4:0] cq_write_log2,
    input  logic                  db_valid,
    input  logic      [ CQ_W-1:0] db_cq,
    input  logic      [     15:0] db_ci,
    // retirements
    output logic                  ret_valid,
    input  logic                  ret_ready,
    output ret_item_t             ret_data,
    output logic      [     15:0] ret_pushed,
    input  logic                  recv_taken,      // receive retire event taken by the pipeline
    output logic                  refuse_done,     // refused READ_RESP applied to its Read
    // flush progress
    output logic                  flush_empty,
    output logic      [QPN_W-1:0] flush_qpn,
    output logic                  cq_full          // a retirement first held by its full CQ
);

  localparam int WAW = $clog2(2 * QPS);
  localparam int QAW = $clog2(QPS);
  localparam int CQW = (CQS > 1) ? $clog2(CQS) : 1;
  localparam int RQ_DEPTH = 8;
  localparam int RQ_CW = $clog2(RQ_DEPTH + 1);
  localparam int CK_DEPTH = 16;
  localparam int CK_CW = $clog2(CK_DEPTH + 1);
  localparam int CK_SW = $clog2(2 * CK_DEPTH + 2);
  localparam int WT_DEPTH = 2 * QPS;
  localparam int WT_CW = $clog2(WT_DEPTH + 5);
  localparam int RC_W = $clog2(RECV_EVENTS + 1);

  // INIT SWEEP
  logic [WAW:0] sweep_addr;
  logic sweeping;

  assign sweeping  = (sweep_addr != (WAW + 1)'(2 * QPS));
  assign init_done = !sweeping;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_addr <= '0;
    end else if (sweeping) begin
      sweep_addr <= sweep_addr + 1'b1;
    end
  end

  // CQ STATE
  logic [CQS-1:0] cq_valid;
  logic [CQS-1:0][4:0] cq_log2;
  logic [CQS-1:0][15:0] cq_pi;  // producer index including reserved entries
  logic [CQS-1:0][15:0] cq_ci;
  logic [CQS-1:0] cq_held;  // a retirement waits for room in the CQ
  logic [CQS-1:0] cq_room_all;
  logic db_q;
  logic [CQW-1:0] db_cq_q;

  // RECHECK AND WAIT QUEUES
  // A retirement whose successor is ready pushes a recheck of its QP. After a
  // retirement without a CQE the successor's latency still counts from the
  // same start, so its recheck is urgent. After a CQE the successor's count
  // starts only at that CQE's write, so its recheck can wait behind new events.
  logic urgent_push;
  logic urgent_valid;
  logic urgent_pop;
  wait_t urgent_head;
  logic [CK_CW-1:0] urgent_count;
  logic posted_push;
  logic posted_valid;
  logic posted_pop;
  wait_t posted_head;
  logic [CK_CW-1:0] posted_count;
  wait_t ck_in;
  // Only the checker reads these, because the issue credit keeps the queues from filling.
  /* verilator lint_off UNUSEDSIGNAL */
  logic urgent_push_ready;
  logic posted_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  jsl_fifo #(
      .T    (wait_t),
      .DEPTH(CK_DEPTH)
  ) u_urgent (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(urgent_push),
      .push_ready(urgent_push_ready),
      .push_data (ck_in),
      .pop_valid (urgent_valid),
      .pop_ready (urgent_pop),
      .pop_data  (urgent_head),
      .count     (urgent_count)
  );

  jsl_fifo #(
      .T    (wait_t),
      .DEPTH(CK_DEPTH)
  ) u_posted (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(posted_push),
      .push_ready(posted_push_ready),
      .push_data (ck_in),
      .pop_valid (posted_valid),
      .pop_ready (posted_pop),
      .pop_data  (posted_head),
      .count     (posted_count)
  );

  // rechecks after late send opens
  logic kick_valid;
  logic kick_pop;
  wait_t kick_head;

  logic wt_hold;
  logic wt_push;
  wait_t wt_in;
  logic wt_valid;
  logic wt_pop;
  wait_t wt_head;
  logic [WT_CW-1:0] wt_count;
  logic [WT_CW-1:0] replay_budget;
  logic replay_turn;
  logic replay_kick;

  jsl_ram_fifo #(
      .T    (wait_t),
      .DEPTH(WT_DEPTH)
  ) u_wait (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wt_push),
      .push_data (wt_in),
      .pop_valid (wt_valid),
      .pop_ready (wt_pop),
      .pop_data  (wt_head),
      .count     (wt_count)
  );

  // RETIREMENT QUEUE
  logic s1_valid;
  win_ev_t s1_ev;
  logic rq_push;
  ret_item_t rq_in;
  // Only the checker reads this, because the issue credit keeps the queue from filling.
  /* verilator lint_off UNUSEDSIGNAL */
  logic rq_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RQ_CW-1:0] rq_count;

  jsl_fifo #(
      .T    (ret_item_t),
      .DEPTH(RQ_DEPTH)
  ) u_retq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rq_push),
      .push_ready(rq_push_ready),
      .push_data (rq_in),
      .pop_valid (ret_valid),
      .pop_ready (ret_ready),
      .pop_data  (ret_data),
      .count     (rq_count)
  );

  // ARBITRATION
  logic room;
  logic ck_room;
  logic fresh_valid;
  logic [1:0] posted_skips;
  logic posted_turn;
  logic other_ok;
  logic replay_pick;
  logic issue;
  logic ck_pop;
  win_ev_t issue_ev;
  win_ev_t ack_ev;
  win_ev_t wait_ev;
  win_ev_t ck_ev;
  logic cnt_main;  // the counter event goes to the main lane
  logic open_take;
  logic open_room;

  // Urgent rechecks go first, then rechecks after late send opens. New events
  // (replays, counter events and acknowledgments) go ahead of posted
  // rechecks, which take every third slot they compete for. Every issue may
  // push one recheck from the modify stage, so any other event, a command
  // included, is issued only with room for that push and the one ahead of it
  // in both queues. Without that room the rechecks go first.
  assign room = go && (RQ_CW'(rq_count) + RQ_CW'(s1_valid) < RQ_CW'(RQ_DEPTH));
  assign ck_room = (CK_SW'(urgent_count) + CK_SW'(posted_count) + CK_SW'(s1_valid) <
      CK_SW'(CK_DEPTH));
  assign cnt_main = cnt_valid && !((cnt_data.kind == WEV_OPEN) && (cnt_data.dir == DIR_SEND));
  assign fresh_valid = cnt_main || ack_valid || (wt_valid && (replay_budget != '0));
  assign posted_turn = (posted_skips == 2'd2) || !fresh_valid;
  assign urgent_pop = room && urgent_valid && (!ck_room || !cmd_valid);
  assign kick_pop = room && kick_valid && !urgent_valid && (!ck_room || !cmd_valid);
  assign posted_pop = room && posted_valid && !urgent_valid && !kick_valid &&
      (!ck_room || (!cmd_valid && posted_turn));
  assign ck_pop = urgent_pop || kick_pop || posted_pop;
  assign other_ok = room && !cmd_valid && !ck_pop && ck_room;
  assign replay_pick = other_ok && wt_valid && (replay_budget != '0) &&
      (replay_turn || !(cnt_main || ack_valid));
  assign cmd_ready = room && ck_room;
  assign wt_pop = replay_pick;

  // A send open takes its own lane, except beside a command, which reads and
  // writes the state copy that the open checks.
  assign open_take = go && !sweeping && cnt_valid && !cnt_main && open_room &&
      !(cmd_valid && cmd_ready);
  assign cnt_ready = open_take || (cnt_main && other_ok && !replay_pick);

  // An acknowledgment never passes a waiting send open, and never meets an
  // open of its own QP in the same cycle, because the main lane reads the
  // open table one cycle before the open lane writes it.
  assign ack_ready = other_ok && !replay_pick && (!cnt_valid || open_take) &&
      !(open_take && (cnt_data.qpn == ack_data.qpn));
  assign issue = (cmd_valid && cmd_ready) || ck_pop || wt_pop ||
      (cnt_main && cnt_ready) || (ack_valid && ack_ready);

  always_comb begin
    ack_ev            = '0;
    ack_ev.kind       = WEV_ACK;
    ack_ev.dir        = DIR_SEND;
    ack_ev.qpn        = ack_data.qpn;
    ack_ev.gen        = ack_data.gen;
    ack_ev.slot       = ack_data.msn[2:0];
    ack_ev.status     = ack_data.status;
    wait_ev           = '0;
    wait_ev.kind      = WEV_CHECK;
    wait_ev.dir       = wt_head.dir;
    wait_ev.qpn       = wt_head.qpn;
    wait_ev.from_wait = 1'b1;
    ck_ev             = '0;
    ck_ev.kind        = WEV_CHECK;
    ck_ev.dir         = urgent_pop ? urgent_head.dir : kick_pop ? kick_head.dir : posted_head.dir;
    ck_ev.qpn         = urgent_pop ? urgent_head.qpn : kick_pop ? kick_head.qpn : posted_head.qpn;
    if (ck_pop) begin
      issue_ev = ck_ev;
    end else if (cmd_valid) begin
      issue_ev = cmd_data;
    end else if (replay_pick) begin
      issue_ev = wait_ev;
    end else if (cnt_main) begin
      issue_ev = cnt_data;
    end else begin
      issue_ev = ack_ev;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      posted_skips <= '0;
    end else if (posted_pop) begin
      posted_skips <= '0;
    end else if (posted_valid && !urgent_valid && !kick_valid && other_ok && fresh_valid) begin
      posted_skips <= posted_skips + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_budget <= '0;
      replay_turn   <= 1'b0;
    end else begin
      replay_turn <= !replay_turn;
      // Entries in the two pipeline stages and the push register are not in
      // the count yet and may have seen the old consumer index, so they are
      // replayed as well.
      if ((db_q && cq_held[db_cq_q]) || cq_write || replay_kick) begin
        replay_budget <= wt_count + WT_CW'(3);
      end else if (wt_pop) begin
        replay_budget <= replay_budget - 1'b1;
      end
    end
  end

  // WINDOW RAM
  logic win_we;
  logic [WAW-1:0] win_waddr;
  win_t win_wdata;
  win_t win_rdata;
  logic last_hit;  // the word read was written in the same cycle
  win_t last_wdata;
  logic [WAW-1:0] issue_addr;

  assign issue_addr = {issue_ev.dir, QAW'(issue_ev.qpn)};

  jsl_ram_1r1w #(
      .DEPTH(2 * QPS),
      .WIDTH($bits(win_t))
  ) u_win (
      .clk  (clk),
      .re   (issue),
      .raddr(issue_addr),
      .rdata(win_rdata),
      .we   (win_we),
      .waddr(win_waddr),
      .wdata(win_wdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      last_hit <= 1'b0;
    end else begin
      s1_valid <= issue;
      last_hit <= win_we && (win_waddr == issue_addr);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_ev <= issue_ev;
    end
    last_wdata <= win_wdata;
  end

  // MODIFY STAGE
  logic [WAW-1:0] s1_addr;
  win_t raw;
  open_row_t open_row;
  logic send_row;
  win_t cur;
  win_t upd;
  win_t stored;
  win_t ev_applied;
  logic live;
  logic gen_ok;
  logic late_open;
  logic [GEN_W-1:0] late_gap;
  logic [2:0] head_slot;
  logic head_done;
  logic can_retire;
  logic need_cqe;
  logic [CQW-1:0] cq_sel;
  logic cmd_cq;  // the event's command sets the window's CQ
  logic cq_live;
  logic cq_room;
  logic event_room;
  logic retire;
  logic blocked;
  status_e head_status;
  logic head_failed;
  logic frozen;
  logic cq_full_start;

  assign s1_addr = {s1_ev.dir, QAW'(s1_ev.qpn)};
  assign raw = last_hit ? last_wdata : win_rdata;
  assign send_row = s1_ev.dir == DIR_SEND;

  // A send slot is open while its two toggles differ. The open table's error
  // counts as an acknowledgment, and an error of the main lane's own events
  // goes ahead of the open's.
  always_comb begin
    cur = raw;
    if (send_row) begin
      cur.open  = raw.open ^ open_row.opened;
      cur.ack   = raw.ack | open_row.err;
      cur.data  = raw.data | open_row.data;
      cur.cqe   = open_row.cqe;
      cur.chunk = open_row.chunk;
      for (int slot = 0; slot < 8; slot++) begin
        if ((raw.status[slot] == 3'(ST_OK)) && open_row.err[slot]) begin
          cur.status[slot] = open_row.status[slot];
        end
      end
    end
  end
  assign live = (cur.state == WS_LIVE) || (cur.state == WS_FLUSH);
  assign gen_ok = cur.gen == s1_ev.gen;
  // WQEs fetched before QP_MODIFY to ERROR or QP_DESTROY open with an earlier generation, once
  // the flush may already be over. They are taken, so they retire with FLUSH (without a CQE
  // after a destroy) and the send head moves past them. The scheduler restarts a QP only after
  // its fetches end, so an open from an earlier incarnation never meets a flushing window.
  assign late_gap = cur.gen - s1_ev.gen;
  assign late_open = (cur.state == WS_FLUSH) && (late_gap != '0) && !late_gap[GEN_W-1];

  // event
  always_comb begin
    ev_applied = cur;
    case (s1_ev.kind)
      WEV_CMD: begin
        case (s1_ev.cmd)
          WCMD_CREATE, WCMD_RESET: begin
            ev_applied         = '0;
            ev_applied.state   = WS_LIVE;
            ev_applied.gen     = s1_ev.gen;
            ev_applied.cq      = s1_ev.cq;
            ev_applied.waiting = cur.waiting;
          end
          WCMD_MODIFY: begin
            ev_applied.gen = s1_ev.gen;
            ev_applied.cq  = s1_ev.cq;
          end
          WCMD_ERROR: begin
            ev_applied.gen = s1_ev.gen;
            if (cur.state != WS_IDLE) begin
              ev_applied.state = (s1_ev.dir == DIR_SEND) ? WS_FLUSH : WS_DEAD;
            end
            if (s1_ev.dir == DIR_RECV) begin
              ev_applied.open = '0;
            end
          end
          // A destroyed QP discards its completions as RESET does. The send window still
          // retires its open messages, without CQEs, so the scheduler frees their records
          // and chunk.
          WCMD_DESTROY: begin
            ev_applied.gen = s1_ev.gen;
            if (s1_ev.dir == DIR_SEND && cur.state != WS_IDLE) begin
              ev_applied.state = WS_FLUSH;
              ev_applied.quiet = 1'b1;
            end else begin
              ev_applied.state = WS_IDLE;
              ev_applied.open  = '0;
            end
          end
          default: begin
            ev_applied.state = WS_IDLE;
            ev_applied.gen   = s1_ev.gen;
            ev_applied.open  = '0;
          end
        endcase
      end
      WEV_OPEN: begin
        if (live && (gen_ok || late_open)) begin
          ev_applied.open[s1_ev.slot]   = 1'b1;
          ev_applied.ack[s1_ev.slot]    = (s1_ev.dir == DIR_RECV) || s1_ev.err;
          ev_applied.data[s1_ev.slot]   = s1_ev.data;
          ev_applied.cqe[s1_ev.slot]    = s1_ev.cqe;
          ev_applied.status[s1_ev.slot] = s1_ev.err ? 3'(s1_ev.status) : 3'(ST_OK);
          ev_applied.chunk              = s1_ev.chunk;
        end
      end
      WEV_DONE: begin
        if (gen_ok && cur.open[s1_ev.slot]) begin
          ev_applied.data[s1_ev.slot] = 1'b1;
          if (s1_ev.err) begin
            ev_applied.ack[s1_ev.slot]    = 1'b1;
            ev_applied.status[s1_ev.slot] = 3'(s1_ev.status);
          end
        end
      end
      WEV_ACK: begin
        if (gen_ok && cur.open[s1_ev.slot]) begin
          ev_applied.ack[s1_ev.slot] = 1'b1;
          if ((s1_ev.status != ST_OK) && (cur.status[s1_ev.slot] == 3'(ST_OK))) begin
            ev_applied.status[s1_ev.slot] = 3'(s1_ev.status);
          end
        end
      end
      default: ;
    endcase
  end

  assign refuse_done = s1_valid && (s1_ev.kind == WEV_DONE) && s1_ev.err &&
      (s1_ev.status == ST_LOCAL_PROT);

  // retirement of the head
  // A create or reset clears the head but also leaves nothing open, so the head read from the
  // window serves every event and keeps the command decode off the slot select.
  assign head_slot = cur.head[2:0];
  assign head_done = ev_applied.open[head_slot] && ev_applied.ack[head_slot] &&
      ev_applied.data[head_slot];
  // A send message that failed here (host error, refused response, or opened by a QP that
  // is already in ERROR) waits for the flush with every later message, so its CQE follows
  // the placement writes that the flush waits for.
  assign head_failed = (s1_ev.dir == DIR_SEND) &&
      ((ev_applied.status[head_slot] == 3'(ST_LOCAL_HOST)) ||
       (ev_applied.status[head_slot] == 3'(ST_LOCAL_PROT)) ||
       (ev_applied.status[head_slot] == 3'(ST_FLUSH)));
  // A send message still open when a flushing command is taken belongs to that flush, so the
  // window stops retiring while the command waits for placement to settle. Otherwise a Read
  // whose last write response comes in that wait would complete OK.
  assign frozen = freeze && (s1_ev.dir == DIR_SEND) && (s1_ev.qpn == freeze_qpn);
  assign can_retire = ev_applied.open[head_slot] && (((ev_applied.state == WS_LIVE) &&
      head_done && !head_failed && !frozen) || (ev_applied.state == WS_FLUSH));

  // The CQ is looked up in both of its sources at once, and the command picks one late.
  assign cmd_cq = (s1_ev.kind == WEV_CMD) &&
      ((s1_ev.cmd == WCMD_CREATE) || (s1_ev.cmd == WCMD_RESET) || (s1_ev.cmd == WCMD_MODIFY));
  assign cq_sel = cmd_cq ? CQW'(s1_ev.cq) : CQW'(cur.cq);
  assign cq_live = cmd_cq ? cq_valid[CQW'(s1_ev.cq)] : cq_valid[CQW'(cur.cq)];
  assign cq_room = cmd_cq ? cq_room_all[CQW'(s1_ev.cq)] : cq_room_all[CQW'(cur.cq)];
  assign need_cqe = ev_applied.cqe[head_slot] && cq_live && !ev_applied.quiet;
  assign retire = s1_valid && can_retire && (!need_cqe || cq_room) && event_room;
  assign blocked = s1_valid && can_retire && !retire;
  // A flushed message keeps its own error, and every other one reports FLUSH.
  assign head_status = ((ev_applied.state == WS_LIVE) ||
      (ev_applied.status[head_slot] != 3'(ST_OK))) ? status_e'(ev_applied.status[head_slot]) :
      ST_FLUSH;

  always_comb begin
    upd = ev_applied;
    if (retire) begin
      upd.head              = ev_applied.head + 1'b1;
      upd.open[head_slot]   = 1'b0;
      upd.ack[head_slot]    = 1'b0;
      upd.data[head_slot]   = 1'b0;
      upd.status[head_slot] = 3'(ST_OK);
    end
    if (blocked) begin
      upd.waiting = 1'b1;
    end else if (s1_ev.from_wait) begin
      upd.waiting = 1'b0;
    end
  end

  always_comb begin
    rq_in         = '0;
    rq_in.dir     = s1_ev.dir;
    rq_in.qpn     = s1_ev.qpn;
    rq_in.gen     = ev_applied.gen;
    rq_in.msn     = ev_applied.head;
    rq_in.cnt_idx = CNT_IDX_W'({ev_applied.chunk, head_slot});
    rq_in.status  = head_status;
    rq_in.cqe     = need_cqe;
    rq_in.cq      = ev_applied.cq;
    rq_in.cq_slot = cq_pi[cq_sel] & ((16'd1 << cq_log2[cq_sel]) - 16'd1);
    rq_in.phase   = !cq_pi[cq_sel][cq_log2[cq_sel][3:0]];
  end

  // Only a retirement whose successor can go at once needs another pass. A
  // flush always takes one more, which reports the empty window.
  logic [2:0] next_slot;
  logic next_ready;

  assign next_slot = head_slot + 3'd1;
  assign next_ready = (upd.open[next_slot] && upd.ack[next_slot] && upd.data[next_slot]) ||
      (upd.state == WS_FLUSH);
  assign rq_push = retire;
  assign urgent_push = retire && next_ready && !need_cqe;
  assign posted_push = retire && next_ready && need_cqe;
  assign ck_in.qpn = s1_ev.qpn;
  assign ck_in.dir = s1_ev.dir;
  // A send slot that closes clears its own bits, because its next open sets
  // only the open table's.
  always_comb begin
    stored = upd;
    if (send_row) begin
      stored.open = upd.open ^ open_row.opened;
      stored.ack  = upd.ack & upd.open;
      stored.data = upd.data & upd.open;
      for (int slot = 0; slot < 8; slot++) begin
        if (!upd.open[slot]) begin
          stored.status[slot] = 3'(ST_OK);
        end
      end
    end
  end

  assign wt_hold = blocked && (!cur.waiting || s1_ev.from_wait);
  // A held retirement stays waiting until a replay takes it, so only the pass
  // that starts the wait counts. The count is registered to keep the modify
  // stage off the counter's input.
  assign cq_full_start = blocked && need_cqe && !cq_room && !cur.waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cq_full <= 1'b0;
    end else begin
      cq_full <= cq_full_start;
    end
  end

  // The wait queue's push is registered, because the retirement decision comes
  // too late for the queue's bank select. The replay budget counts the register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wt_push <= 1'b0;
    end else begin
      wt_push <= wt_hold;
    end
  end

  always_ff @(posedge clk) begin
    wt_in.qpn <= s1_ev.qpn;
    wt_in.dir <= s1_ev.dir;
  end

  // A command on a QP that has nothing to flush reports at once.
  assign flush_empty = s1_valid && !retire && (s1_ev.dir == DIR_SEND) &&
      (((ev_applied.state == WS_FLUSH) && (ev_applied.open == '0)) ||
       ((s1_ev.kind == WEV_CMD) && (ev_applied.state != WS_FLUSH)));
  assign flush_qpn = s1_ev.qpn;

  always_comb begin
    if (sweeping) begin
      win_we    = 1'b1;
      win_waddr = WAW'(sweep_addr);
      win_wdata = '0;
    end else begin
      win_we    = s1_valid;
      win_waddr = s1_addr;
      win_wdata = stored;
    end
  end

  // OPEN LANE
  jsl_cmpl_open #(
      .QPS(QPS)
  ) u_open (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweeping  (sweeping),
      .sweep_qpn (QAW'(sweep_addr)),
      .open_take (open_take),
      .open_room (open_room),
      .cnt_data  (cnt_data),
      .issue     (issue),
      .issue_qpn (QAW'(issue_ev.qpn)),
      .open_row  (open_row),
      .gate_write(s1_valid && send_row),
      .gate_qpn  (QAW'(s1_ev.qpn)),
      .gate_state(ev_applied.state),
      .gate_gen  (ev_applied.gen),
      .kick_valid(kick_valid),
      .kick_pop  (kick_pop),
      .kick_head (kick_head)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_pushed <= '0;
    end else if (rq_push) begin
      ret_pushed <= ret_pushed + 1'b1;
    end
  end

  // RECEIVE EVENT CREDITS
  // A receive retirement without a credit waits in the wait queue like one
  // held by a full CQ, and the queue is replayed once a credit is back. The
  // pipeline may hold its input until a send acknowledgment has passed here,
  // so a receive event must never block the retirement queue.
  logic [RC_W-1:0] recv_credit;
  logic recv_starved;
  logic recv_retire;

  assign event_room  = (s1_ev.dir == DIR_SEND) || (recv_credit != '0);
  assign recv_retire = retire && (s1_ev.dir == DIR_RECV);
  assign replay_kick = recv_starved && (recv_credit != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recv_credit  <= RC_W'(RECV_EVENTS);
      recv_starved <= 1'b0;
    end else begin
      recv_credit <= recv_credit - RC_W'(recv_retire) + RC_W'(recv_taken);
      if (blocked && !event_room) begin
        recv_starved <= 1'b1;
      end else if (replay_kick) begin
        recv_starved <= 1'b0;
      end
    end
  end

  // CQS WITH HELD RETIREMENTS
  // Only a doorbell of a CQ that holds a retirement replays the wait queue.
  // Replays on every doorbell took every other slot from the acknowledgment
  // and count events while any CQ was full, which stretched CQE latency on
  // the other CQs. The flag is read one cycle after the doorbell, so a
  // retirement held in the doorbell's cycle on the old consumer index is
  // replayed too.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cq_held <= '0;
      db_q    <= 1'b0;
    end else begin
      db_q <= db_valid;
      if (db_q) begin
        cq_held[db_cq_q] <= 1'b0;
      end
      if (cq_write) begin
        cq_held[CQW'(cq_write_idx)] <= 1'b0;
      end
      if (blocked && need_cqe && !cq_room) begin
        cq_held[cq_sel] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    db_cq_q <= CQW'(db_cq);
  end

  // ROOM OF EVERY CQ
  // Every CQ compares its own indexes ahead of the modify stage, so a retirement selects one
  // bit by its CQ instead of two indexes and a subtract behind the window read.
  always_comb begin
    for (int cq = 0; cq < CQS; cq++) begin
      cq_room_all[cq] = 17'(16'(cq_pi[cq] - cq_ci[cq])) < (17'd1 << cq_log2[cq]);
    end
  end

  // CQ STATE UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cq_valid <= '0;
      cq_log2  <= '0;
      cq_pi    <= '0;
      cq_ci    <= '0;
    end else begin
      if (retire && need_cqe) begin
        cq_pi[cq_sel] <= cq_pi[cq_sel] + 1'b1;
      end
      if (db_valid) begin
        cq_ci[CQW'(db_cq)] <= db_ci;
      end
      if (cq_write) begin
        cq_valid[CQW'(cq_write_idx)] <= cq_write_valid;
        cq_log2[CQW'(cq_write_idx)]  <= (cq_write_log2 > 5'd15) ? 5'd15 : cq_write_log2;
        cq_pi[CQW'(cq_write_idx)]    <= '0;
        cq_ci[CQW'(cq_write_idx)]    <= '0;
      end
    end
  end

endmodule
