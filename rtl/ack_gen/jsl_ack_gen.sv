// ACK and NACK generator with per-QP coalescing.
module jsl_ack_gen
  import jsl_pkg::*;
#(
    parameter int QPS = QP_NUM
) (
    input logic             clk,
    input logic             rst_n,
    // Only the enable, the ACK count, the delay and the microsecond length are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t             cfg,
    /* verilator lint_on UNUSEDSIGNAL */
          jsl_cmd_if.unit   cmd,
          jsl_bcast_if.dst  verdict,  // verdict_t
          jsl_stream_if.src probe,    // ctx_op_t
          jsl_stream_if.src ack_pkt,  // tx_pkt_t
          jsl_event_if.src  cnt       // cnt_id_t
);

  localparam int QAW = $clog2(QPS);
  localparam int VQ_DEPTH = 32;
  localparam int VQ_CW = $clog2(VQ_DEPTH + 5);
  localparam int OUT_DEPTH = 4;
  localparam int OCW = $clog2(OUT_DEPTH + 1);
  localparam int TIME_W = 17;

  typedef struct packed {
    logic [7:0]        count;       // accepted packets not yet acknowledged
    logic [7:0]        spare;       // ACKs left to the count, the flag and the timer
    logic              armed;       // entry in the timer queue
    logic              fresh;       // every unacknowledged packet came after the timer started
    logic              hole_armed;  // entry in the hole timer queue
    logic              ecn;
    logic [PATH_W-1:0] ecn_path;
    logic [PATH_W-1:0] last_path;
  } ack_state_t;

  typedef struct packed {
    logic                  is_cmd;
    ctx_kind_e             kind;
    decision_e             decision;
    opcode_e               opcode;
    logic                  ackreq;
    logic                  msg_open;
    logic                  ecn_ce;
    logic [PATH_W-1:0]     path;
    logic [QPN_W-1:0]      qpn;
    logic [GEN_W-1:0]      gen;
    logic [PEER_W-1:0]     peer;
    logic [WIRE_QPN_W-1:0] rqpn;
    logic [GEN_W-1:0]      rgen;
    logic [PSN_W-1:0]      cum_psn;
    logic [MSN_W-1:0]      credit;
    logic                  sack_present;
    logic [WIN-1:0]        sack;
    nack_e                 nack;
    logic [PSN_W-1:0]      nack_psn;
    logic                  gap_wait;
    logic                  gap_start;
    logic [LEFT_W-1:0]     gap_left;
    logic                  hole_probe;
  } ack_vd_t;

  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic [GEN_W-1:0]  gen;
    logic [TIME_W-1:0] deadline;
  } timer_t;

  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic [GEN_W-1:0]  gen;
    logic [TIME_W-1:0] deadline;
    logic [TICK_W-1:0] due;       // tick at which the hole is old
  } hole_timer_t;

  function automatic logic is_data(opcode_e opcode);
    return (opcode == OP_WRITE) || (opcode == OP_WRITE_IMM) || (opcode == OP_SEND) ||
        (opcode == OP_READ_REQ) || (opcode == OP_READ_RESP);
  endfunction

  // INIT SWEEP
  logic [QAW:0] sweep_addr;
  logic sweeping;

  assign sweeping = (sweep_addr != (QAW + 1)'(QPS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_addr <= '0;
    end else if (sweeping) begin
      sweep_addr <= sweep_addr + 1'b1;
    end
  end

  // VERDICT QUEUE
  // Only the fields that make an ACK are used.
  /* verilator lint_off UNUSEDSIGNAL */
  verdict_t vd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic relevant;
  ack_vd_t vq_in;
  logic vq_valid;
  logic vq_pop;
  ack_vd_t vq_head;
  logic [VQ_CW-1:0] vq_count;
  // Only the checker reads this, because hold keeps the queue from filling.
  /* verilator lint_off UNUSEDSIGNAL */
  logic vq_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign vd = verdict.data;

  always_comb begin
    relevant = 1'b0;
    case (vd.kind)
      CTX_PKT: begin
        case (vd.decision)
          VD_ACCEPT:
          relevant = is_data(vd.desc.th.opcode) || (vd.desc.th.opcode == OP_ACK_REQ) ||
              (vd.nack != NACK_NONE);
          VD_DUP: relevant = 1'b1;
          default: relevant = (vd.nack != NACK_NONE);
        endcase
      end
      CTX_PROBE: relevant = 1'b1;
      CTX_RETIRE: relevant = vd.credit_moved;
      default: relevant = 1'b0;
    endcase
  end

  always_comb begin
    vq_in = '0;
    vq_in.kind = vd.kind;
    vq_in.decision = vd.decision;
    vq_in.opcode = vd.desc.th.opcode;
    vq_in.ackreq = vd.desc.th.flags[FLAG_ACKREQ];
    vq_in.msg_open = vd.msg_open;
    vq_in.ecn_ce = vd.desc.ecn_ce && (vd.kind == CTX_PKT) && (vd.decision == VD_ACCEPT) &&
        is_data(vd.desc.th.opcode);
    vq_in.path = vd.desc.th.path;
    vq_in.qpn = vd.qpn;
    vq_in.gen = vd.gen;
    vq_in.peer = vd.peer;
    vq_in.rqpn = vd.rqpn;
    vq_in.rgen = vd.rgen;
    vq_in.cum_psn = vd.cum_psn;
    vq_in.credit = vd.credit;
    vq_in.sack_present = vd.sack_present;
    vq_in.sack = vd.sack;
    vq_in.nack = vd.nack;
    vq_in.nack_psn = vd.nack_psn;
    vq_in.gap_wait = vd.gap_wait;
    vq_in.gap_start = vd.gap_start;
    vq_in.gap_left = vd.gap_left;
    vq_in.hole_probe = vd.hole_probe;
  end

  assign verdict.hold = (vq_count >= VQ_CW'(VQ_DEPTH - VERDICT_SLACK - 2)) || sweeping;

  jsl_ram_fifo #(
      .T    (ack_vd_t),
      .DEPTH(VQ_DEPTH)
  ) u_vq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(verdict.valid && relevant),
      .push_data (vq_in),
      .pop_valid (vq_valid),
      .pop_ready (vq_pop),
      .pop_data  (vq_head),
      .count     (vq_count)
  );

  assign vq_push_ready = (vq_count < VQ_CW'(VQ_DEPTH));

  // COMMANDS
  logic cmd_busy;
  logic [1:0] cmd_wait;
  logic cmd_inject;
  logic cmd_qp;
  ack_vd_t cmd_ev;

  assign cmd_qp = (cmd.cmd.op == CMD_QP_CREATE) || (cmd.cmd.op == CMD_QP_MODIFY) ||
      (cmd.cmd.op == CMD_QP_DESTROY) || (cmd.cmd.op == CMD_QP_ERROR);
  assign cmd.ready = !sweeping && !cmd_busy;
  assign cmd_inject = cmd.valid && cmd.ready && cmd_qp;

  always_comb begin
    cmd_ev        = '0;
    cmd_ev.is_cmd = 1'b1;
    cmd_ev.qpn    = cmd.cmd.qpn;
    cmd_ev.gen    = cmd.cmd.gen;
  end

  // Commands are injected ahead of verdicts and finish when they leave the
  // modify stage.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_busy <= 1'b0;
      cmd_wait <= '0;
      cmd.done <= 1'b0;
    end else begin
      cmd.done <= 1'b0;
      if (cmd.valid && cmd.ready) begin
        cmd_busy <= 1'b1;
        cmd_wait <= cmd_qp ? 2'd2 : 2'd0;
      end else if (cmd_busy) begin
        if (cmd_wait == '0) begin
          cmd_busy <= 1'b0;
          cmd.done <= 1'b1;
        end else begin
          cmd_wait <= cmd_wait - 1'b1;
        end
      end
    end
  end

  // ARBITRATION
  logic s1_valid;
  ack_vd_t s1_ev;
  logic [OCW-1:0] out_count;
  logic nack_room;
  logic issue;
  ack_vd_t issue_ev;

  // A NACK or a CE echo is never coalesced away, so it waits at the queue head
  // until the output queue has room for it. While the block is disabled the
  // builder takes nothing, so it goes ahead and is dropped at the modify stage
  // if the queue is still full, to keep the verdict broadcast moving.
  assign nack_room = (OCW'(out_count) + OCW'(s1_valid) < OCW'(OUT_DEPTH));
  assign vq_pop = !sweeping && !cmd_inject && vq_valid &&
      ((vq_head.nack == NACK_NONE && !vq_head.ecn_ce) || nack_room || !cfg.enable);
  assign issue = cmd_inject || vq_pop;
  assign issue_ev = cmd_inject ? cmd_ev : vq_head;

  // STATE RAM
  logic st_we;
  logic [QAW-1:0] st_waddr;
  ack_state_t st_wdata;
  ack_state_t st_rdata;
  logic last_we;
  logic [QAW-1:0] last_waddr;
  ack_state_t last_wdata;

  // The row is kept in two halves of at most 16 bits, so each half folds four
  // QPs into a macro word. One folded array of the whole row drove every word's
  // write mask to 481 macro pins, a net the layout could not buffer.
  localparam int STATE_W = $bits(ack_state_t);
  localparam int STATE_LOW_W = STATE_W / 2;
  localparam int STATE_HIGH_W = STATE_W - STATE_LOW_W;

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH(STATE_LOW_W)
  ) u_state_low (
      .clk  (clk),
      .re   (issue),
      .raddr(QAW'(issue_ev.qpn)),
      .rdata(st_rdata[STATE_LOW_W-1:0]),
      .we   (st_we),
      .waddr(st_waddr),
      .wdata(st_wdata[STATE_LOW_W-1:0])
  );

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH(STATE_HIGH_W)
  ) u_state_high (
      .clk  (clk),
      .re   (issue),
      .raddr(QAW'(issue_ev.qpn)),
      .rdata(st_rdata[STATE_W-1:STATE_LOW_W]),
      .we   (st_we),
      .waddr(st_waddr),
      .wdata(st_wdata[STATE_W-1:STATE_LOW_W])
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      last_we  <= 1'b0;
    end else begin
      s1_valid <= issue;
      last_we  <= st_we;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_ev <= issue_ev;
    end
    last_waddr <= st_waddr;
    last_wdata <= st_wdata;
  end

  // MODIFY STAGE
  ack_state_t cur;
  ack_state_t upd;
  ack_state_t counted;
  logic trigger;
  logic have_spare;
  logic urgent;
  logic send;
  logic discard;
  logic out_push_ready;
  logic [PATH_W-1:0] ack_path;
  logic arm;
  logic hole_arm;
  tx_pkt_t pkt;
  logic [TIME_W-1:0] now;

  assign cur = (last_we && (last_waddr == QAW'(s1_ev.qpn))) ? last_wdata : st_rdata;

  // SPARE ACKS
  // The first packet of a message leaves its ACK to the retirement that moves the
  // credit. Every other accepted packet adds one spare ACK, and only a spare ACK
  // answers the count or the flag, so a one-packet message that retires within the
  // ACK delay is answered once, with its credit. Without a spare ACK the ACK timer
  // starts again when every unacknowledged packet came after it started, and
  // answers otherwise, so a packet waits at most two ACK delays.
  logic s1_data;
  logic adds_spare;

  assign s1_data = is_data(s1_ev.opcode);
  assign adds_spare = s1_data && (s1_ev.kind == CTX_PKT) && (s1_ev.decision == VD_ACCEPT) &&
      !s1_ev.is_cmd && !s1_ev.msg_open;
  assign have_spare = (cur.spare != '0) || adds_spare;

  always_comb begin
    counted  = cur;
    trigger  = 1'b0;
    ack_path = cur.last_path;
    if (s1_ev.is_cmd) begin
      counted            = '0;
      counted.armed      = cur.armed;
      counted.hole_armed = cur.hole_armed;
    end else begin
      case (s1_ev.kind)
        CTX_PKT: begin
          counted.last_path = s1_ev.path;
          ack_path          = s1_ev.path;
          if ((s1_ev.decision == VD_ACCEPT) && is_data(s1_ev.opcode)) begin
            counted.count = (cur.count == 8'hFF) ? cur.count : cur.count + 1'b1;
            counted.fresh = (cur.count == '0) ? cur.armed : cur.fresh;
            if (adds_spare && (cur.spare != 8'hFF)) begin
              counted.spare = cur.spare + 1'b1;
            end
            if (s1_ev.ecn_ce) begin
              counted.ecn      = 1'b1;
              counted.ecn_path = s1_ev.path;
            end
            trigger = (((counted.count >= cfg.ack_count) || s1_ev.ackreq) && have_spare) ||
                (s1_ev.nack != NACK_NONE) || s1_ev.ecn_ce;
          end else begin
            trigger = (s1_ev.decision == VD_DUP) || (s1_ev.nack != NACK_NONE) ||
                ((s1_ev.decision == VD_ACCEPT) && (s1_ev.opcode == OP_ACK_REQ));
          end
        end
        CTX_PROBE: begin
          if (s1_ev.hole_probe) begin
            counted.hole_armed = 1'b0;
          end else begin
            counted.armed = 1'b0;
            counted.fresh = 1'b0;
          end
          trigger = ((s1_ev.decision == VD_ACCEPT) && (cur.count != '0) &&
                     (have_spare || (!s1_ev.hole_probe && !cur.fresh))) ||
              (s1_ev.nack != NACK_NONE);
        end
        default: trigger = 1'b1;
      endcase
    end
  end

  // An ACK that finds the output queue full is left pending with a spare ACK,
  // and the timer sends it later with the state of that moment. A NACK or CE
  // echo only finds it full when it was let through while disabled, and it is
  // dropped with its echo so that a later ACK does not repeat it.
  assign urgent = (s1_ev.nack != NACK_NONE) || s1_ev.ecn_ce;
  assign send = s1_valid && trigger && out_push_ready;
  assign discard = s1_valid && trigger && urgent && !out_push_ready;

  always_comb begin
    upd = counted;
    if (send) begin
      upd.count = '0;
      upd.fresh = 1'b0;
      upd.ecn   = 1'b0;
      if ((s1_ev.kind != CTX_RETIRE) && (counted.spare != '0)) begin
        upd.spare = counted.spare - 1'b1;
      end
    end else if (trigger) begin
      if (counted.count == '0) begin
        upd.count = 8'd1;
      end
      if (counted.spare == '0) begin
        upd.spare = 8'd1;
      end
    end
    if (discard) begin
      upd.ecn = 1'b0;
    end
    // A waiting hole leaves the packets of a QP without spare ACKs to its GAP
    // NACK, so the hole costs no ACK timer probe. The hole timer can stay armed
    // after a fill, so only the verdict's own gap_wait holds the arm back.
    arm = s1_valid && !s1_ev.is_cmd && (upd.count != '0) && !upd.armed &&
        ((upd.spare != '0) || !s1_ev.gap_wait);
    if (arm) begin
      upd.armed = 1'b1;
    end
    hole_arm = s1_valid && !s1_ev.is_cmd && s1_ev.gap_wait && !upd.hole_armed;
    if (hole_arm) begin
      upd.hole_armed = 1'b1;
    end
  end

  always_comb begin
    pkt                         = '0;
    pkt.th.opcode               = OP_ACK;
    pkt.th.flags[FLAG_ECN_ECHO] = counted.ecn;
    pkt.th.path                 = ack_path;
    pkt.th.dqpn                 = s1_ev.rqpn;
    pkt.th.dgen                 = s1_ev.rgen;
    pkt.th.psn                  = s1_ev.nack_psn;
    pkt.th.ack_psn              = s1_ev.cum_psn;
    pkt.th.ack_credit           = s1_ev.credit;
    pkt.th.nack                 = s1_ev.nack;
    pkt.th.ecn_path             = counted.ecn ? counted.ecn_path : '0;
    pkt.th.sack_present         = s1_ev.sack_present;
    pkt.th.sack                 = s1_ev.sack;
    pkt.peer                    = s1_ev.peer;
    pkt.udp_sport               = sport_of(ack_path, s1_ev.qpn);
  end

  always_comb begin
    if (sweeping) begin
      st_we    = 1'b1;
      st_waddr = QAW'(sweep_addr);
      st_wdata = '0;
    end else begin
      st_we    = s1_valid;
      st_waddr = QAW'(s1_ev.qpn);
      st_wdata = upd;
    end
  end

  // DISABLED DROP COUNT
  logic discard_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
    end else begin
      discard_q <= discard;
    end
  end

  assign cnt.valid = discard_q;
  assign cnt.data  = cnt_id_t'(DROP_ACK_FULL);

  jsl_fifo #(
      .T    (tx_pkt_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(send),
      .push_ready(out_push_ready),
      .push_data (pkt),
      .pop_valid (ack_pkt.valid),
      .pop_ready (ack_pkt.ready),
      .pop_data  (ack_pkt.data),
      .count     (out_count)
  );

  // ACK TIMER
  timer_t tm_in;
  logic tm_valid;
  logic tm_pop;
  timer_t tm_head;
  // Only the checker reads this, because the armed flag keeps one entry per QP.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QPS + 5)-1:0] tm_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic expired;
  logic probe_valid;
  ctx_op_t probe_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  assign tm_in.qpn      = s1_ev.qpn;
  assign tm_in.gen      = s1_ev.gen;
  assign tm_in.deadline = now + TIME_W'(cfg.ack_delay);

  // The arm decision comes late in the modify stage, so the entry is registered before it
  // enters the timer queue. The deadline is taken in the cycle of the arm.
  logic   tm_push;
  timer_t tm_push_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tm_push <= 1'b0;
    end else begin
      tm_push <= arm;
    end
  end

  always_ff @(posedge clk) begin
    if (arm) begin
      tm_push_data <= tm_in;
    end
  end

  jsl_ram_fifo #(
      .T    (timer_t),
      .DEPTH(QPS)
  ) u_timer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tm_push),
      .push_data (tm_push_data),
      .pop_valid (tm_valid),
      .pop_ready (tm_pop),
      .pop_data  (tm_head),
      .count     (tm_count)
  );

  // MICROSECOND TICKS
  // The count repeats the context pipeline's own. Both leave the same reset and read the
  // same register, so a hole's ticks left never run out here before they do there.
  logic [9:0] us_count;
  logic us_tick;
  logic [TICK_W-1:0] tick_now;

  assign us_tick = (us_count + 10'd1 >= cfg.us_cycles);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      us_count <= '0;
      tick_now <= '0;
    end else begin
      us_count <= us_tick ? '0 : us_count + 10'd1;
      if (us_tick) begin
        tick_now <= tick_now + TICK_W'(1);
      end
    end
  end

  // HOLE TIMER
  // An entry comes round every ACK delay and goes back to the tail until its hole is
  // old, so waiting costs the timer queue's cycles and not the context pipeline's. The
  // arm of the previous cycle has the push port first.
  hole_timer_t ht_in;
  logic ht_push;
  hole_timer_t ht_push_data;
  logic ht_valid;
  logic ht_pop;
  hole_timer_t ht_head;
  hole_timer_t ht_again_data;
  // Only the checker reads this, because the armed flag keeps one entry per QP.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QPS + 5)-1:0] ht_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TIME_W-1:0] ht_since;
  logic [TICK_W-1:0] ht_late;
  logic ht_expired;
  logic ht_due;
  logic ht_again;

  assign ht_in.qpn      = s1_ev.qpn;
  assign ht_in.gen      = s1_ev.gen;
  assign ht_in.deadline = now + TIME_W'(cfg.ack_delay);
  assign ht_in.due      = tick_now + TICK_W'(s1_ev.gap_left);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ht_push <= 1'b0;
    end else begin
      ht_push <= hole_arm;
    end
  end

  always_ff @(posedge clk) begin
    if (hole_arm) begin
      ht_push_data <= ht_in;
    end
  end

  assign ht_since   = now - ht_head.deadline;
  assign ht_late    = tick_now - ht_head.due;
  assign ht_expired = !ht_since[TIME_W-1];
  assign ht_due     = !ht_late[TICK_W-1];
  assign ht_again   = ht_valid && ht_expired && !ht_due && !ht_push;

  always_comb begin
    ht_again_data          = ht_head;
    ht_again_data.deadline = now + TIME_W'(cfg.ack_delay);
  end

  jsl_ram_fifo #(
      .T    (hole_timer_t),
      .DEPTH(QPS)
  ) u_hole_timer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ht_push || ht_again),
      .push_data (ht_push ? ht_push_data : ht_again_data),
      .pop_valid (ht_valid),
      .pop_ready (ht_pop),
      .pop_data  (ht_head),
      .count     (ht_count)
  );

  // PROBE OUTPUT
  // The two timers take turns when both have an entry ready.
  logic [TIME_W-1:0] since;
  logic probe_free;
  logic ack_ready;
  logic hole_ready;
  logic take_ack;
  logic take_hole;
  logic hole_turn;

  assign since      = now - tm_head.deadline;
  assign expired    = !since[TIME_W-1];
  assign probe_free = !probe_valid || probe.ready;
  assign ack_ready  = tm_valid && expired;
  assign hole_ready = ht_valid && ht_expired && ht_due;
  assign take_hole  = probe_free && hole_ready && (!ack_ready || hole_turn);
  assign take_ack   = probe_free && ack_ready && !take_hole;
  assign tm_pop     = take_ack;
  assign ht_pop     = take_hole || ht_again;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_valid <= 1'b0;
      hole_turn   <= 1'b0;
    end else begin
      if (probe_free) begin
        probe_valid <= take_ack || take_hole;
      end
      if (take_ack) begin
        hole_turn <= 1'b1;
      end else if (take_hole) begin
        hole_turn <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_ack || take_hole) begin
      probe_data      <= '0;
      probe_data.kind <= CTX_PROBE;
      probe_data.qpn  <= take_hole ? ht_head.qpn : tm_head.qpn;
      probe_data.gen  <= take_hole ? ht_head.gen : tm_head.gen;
      probe_data.hole <= take_hole;
    end
  end

  assign probe.valid = probe_valid;
  assign probe.data  = probe_data;

endmodule
