// Decision of one engine operation from the state read for its QP.
module jsl_tx_sched_decide
  import jsl_pkg::*;
  import jsl_tx_sched_pkg::*;
#(
    parameter  int QPS    = QP_NUM,
    parameter  int CHUNKS = CHUNK_NUM,
    localparam int QW     = $clog2(QPS),
    localparam int CW     = $clog2(CHUNKS)
) (
    // operation and state
    input op_e kind,
    input logic [QW-1:0] qpn,
    input logic [GEN_W-1:0] op_gen,
    input logic [PSN_W-1:0] op_psn,
    input logic [RDJOB_W-1:0] op_job,
    input logic [31:0] op_mlen,
    input qp_t qp_s2,
    input ack_t ack_s2,
    input logic [MSN_W-1:0] msn_retire,
    input logic [15:0] pi_s2,
    /* verilator lint_off UNUSEDSIGNAL */  // the QP number comes with the operation
    input cmd_latch_t cmd_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input smt_lane_t [MSN_LANES-1:0] lane_wqe,
    input lane_psn_t [MSN_LANES-1:0] lane_psn,
    input logic loaded_now,  // record of the message being segmented
    input logic loaded_next,  // record of the message after it
    input logic fetching_now,
    input logic fetching2_now,
    input logic halted_now,
    input logic wanting_now,  // a want of the QP is on its way or queued
    input logic stop_now,  // a restart of the QP waits
    // room and chunk pool
    input logic pkt_space,
    input logic free_space,
    input logic fetch_space,
    input logic pool_short,
    input logic chunk_offer_valid,
    input chunk_t chunk_offer,
    input logic tx_owner_valid,
    input logic [QPN_W-1:0] tx_owner_qpn,
    input logic chunk_wait_space,
    // results
    output qp_t qp_new,
    output logic emit,
    output pkt_job_t pkt_new,
    output logic fetch_valid,
    output fetch_req_t fetch,
    output logic fetch_set,
    output logic free_valid,
    output job_free_t free,
    output logic lane_psn_we,
    output logic [LANE_W-1:0] lane_psn_sel,
    output lane_psn_t lane_psn_wdata,
    output logic tx_want_valid,
    output logic [QPN_W-1:0] tx_want_qpn,
    output logic chunk_wait,
    output logic chunk_take,
    output logic chunk_release,
    output logic want_requeue,
    output logic need_ack_init,
    output logic cmd_finish,
    output logic cmd_again,
    output logic ret_clear,
    output logic pi_clear,
    output logic fetch_after
);

  logic [PSN_W-1:0] una;
  logic [MSN_W-1:0] credit;
  logic             window_room;
  logic             credit_ok;
  logic [     12:0] mtu;
  logic             progress;

  assign una = (ack_s2.valid && ack_s2.gen == qp_s2.gen) ? ack_s2.una : qp_s2.psn0;
  assign mtu = 13'd1 << qp_s2.mtu_log2;

  // Payload at a byte offset that is a multiple of the MTU. Only the packet
  // at len rounded down to the MTU carries less than a whole MTU, namely the
  // low bits of len, which are zero for a message that ends on an MTU
  // boundary or is empty. This equals min(len - offset, MTU) with no subtract.
  function automatic logic [PAYLEN_W-1:0] pay_at(logic at_tail, logic [12:0] len_low,
                                                 logic [12:0] mtu_bytes, logic [12:0] low_mask);
    return at_tail ? PAYLEN_W'(len_low & low_mask) : PAYLEN_W'(mtu_bytes);
  endfunction

  // a + b == sum on the bits of mask, from the carries that the sum implies
  function automatic logic sum_equals(logic [PSN_W-1:0] sum, logic [PSN_W-1:0] a,
                                      logic [PSN_W-1:0] b, logic [PSN_W-1:0] mask);
    logic [PSN_W-1:0] carry;
    carry[0] = 1'b0;
    for (int i = 1; i < PSN_W; i++) begin
      carry[i] = a[i-1] & b[i-1] | (a[i-1] | b[i-1]) & ~sum[i-1];
    end
    return ((sum ^ a ^ b ^ carry) & mask) == '0;
  endfunction

  // PSN_W'(psn - first) < count, as the sign of one sum of three terms
  function automatic logic psn_covered(logic [PSN_W:0] psn_plus, logic [PSN_W-1:0] psn,
                                       logic [PSN_W-1:0] first, logic [PSN_W-1:0] count);
    logic [  PSN_W:0] x;
    logic [  PSN_W:0] y;
    logic [  PSN_W:0] z;
    logic [PSN_W+1:0] total;
    // psn - first - count + 2^25, through one carry-save stage
    x     = psn_plus;
    y     = {1'b0, ~first};
    z     = {1'b0, ~count};
    total = {1'b0, x ^ y ^ z} + {x & y | x & z | y & z, 1'b1};
    // below 2^25, or below 2^24 where the PSN wrapped past first
    return !total[PSN_W+1] && !(psn < first && total[PSN_W]);
  endfunction

  // PSN at or past the end of a range of count PSNs from first
  function automatic logic psn_passed(logic [PSN_W-1:0] una_psn, logic [PSN_W-1:0] first,
                                      logic [PSN_W-1:0] count);
    logic [PSN_W-1:0] gap;
    gap = una_psn - first;
    return gap >= count && !gap[PSN_W-1];
  endfunction

  // RESEND CANDIDATES
  // Every lane and job is tested at once and the first hit is taken by a
  // one-hot select, so the PSN RAM read does not pass a chain of all of them.
  localparam int CANDS = MSN_LANES + JOB_SLOTS;

  logic retx_ok;
  logic [PSN_W:0] psn_next;
  logic [12:0] tail_mask;  // MTU - 1, or 0 where the MTU field is out of range
  logic [PSN_W-1:0] offset_mask;  // PSN offset bits that stay within a 32-bit byte offset
  logic [CANDS-1:0] cand_live;
  logic [PSN_W-1:0] cand_first[CANDS];
  logic [PSN_W-1:0] cand_npkts[CANDS];
  logic [31:0] cand_len[CANDS];
  logic [CANDS-1:0] cand_read;
  logic [CANDS-1:0] cand_hit;
  logic [CANDS-1:0] cand_sel;
  logic [31:0] cand_moff[CANDS];
  logic [PAYLEN_W-1:0] cand_pay[CANDS];
  logic [CANDS-1:0] cand_last;
  logic [31:0] retx_moff;
  logic [PAYLEN_W-1:0] retx_pay;
  logic retx_last;
  logic retx_lane_hit;
  logic [LANE_W-1:0] retx_lane;
  logic [2:0] retx_depth;
  logic [23:0] retx_recv_idx;
  logic retx_job_hit;
  logic [RDJOB_W-1:0] retx_job;

  always_comb begin
    logic [MSN_W-1:0] sent_span;
    logic [      2:0] depth;
    logic [JSLOT_W:0] job_depth;
    logic [     31:0] len_shifted;
    logic             at_tail;

    retx_ok = qp_s2.state == QPS_RTS && !stop_now && qp_s2.gen == op_gen &&
        PSN_W'(op_psn - una) < PSN_W'(qp_s2.next_psn - una);
    psn_next = {1'b0, op_psn} + 1'b1;
    tail_mask = (mtu == '0) ? '0 : mtu - 1'b1;
    offset_mask = PSN_W'(32'hffff_ffff >> qp_s2.mtu_log2);

    // send records that have started
    sent_span = qp_s2.msn_send - msn_retire;
    for (int l = 0; l < MSN_LANES; l++) begin
      depth = 3'(LANE_W'(l) - msn_retire[LANE_W-1:0]);
      cand_live[l] = qp_s2.chunk_valid && (MSN_W'(depth) < sent_span ||
          MSN_W'(depth) == sent_span && qp_s2.pkt_idx != '0);
      cand_first[l] = lane_psn[l].first_psn;
      cand_npkts[l] = lane_wqe[l].npkts;
      cand_len[l] = lane_wqe[l].len;
      cand_read[l] = lane_wqe[l].opcode == OP_READ_REQ;
    end

    // read jobs that have started
    for (int s = 0; s < JOB_SLOTS; s++) begin
      job_depth = {1'b0, JSLOT_W'(JSLOT_W'(s) - qp_s2.jhead)};
      cand_live[MSN_LANES+s] = job_depth < qp_s2.jcount && (job_depth < qp_s2.jdone ||
          job_depth == qp_s2.jdone && qp_s2.jpkt != '0);
      cand_first[MSN_LANES+s] = qp_s2.jobs[s].first_psn;
      cand_npkts[MSN_LANES+s] = qp_s2.jobs[s].npkts;
      cand_len[MSN_LANES+s] = qp_s2.jobs[s].mlen;
      cand_read[MSN_LANES+s] = 1'b0;
    end

    // packet of each candidate
    for (int c = 0; c < CANDS; c++) begin
      cand_hit[c] = retx_ok && cand_live[c] &&
          psn_covered(psn_next, op_psn, cand_first[c], cand_npkts[c]);
      cand_moff[c] = 32'(PSN_W'(op_psn - cand_first[c])) << qp_s2.mtu_log2;
      // offset equal to len rounded down to the MTU
      len_shifted = cand_len[c] >> qp_s2.mtu_log2;
      at_tail = len_shifted[31:PSN_W] == '0 &&
          sum_equals(op_psn, cand_first[c], len_shifted[PSN_W-1:0], offset_mask);
      cand_pay[c] = cand_read[c] ? '0 : pay_at(at_tail, cand_len[c][12:0], mtu, tail_mask);
      cand_last[c] = sum_equals(psn_next[PSN_W-1:0], cand_first[c], cand_npkts[c], '1);
    end

    // first hit in lane order, then in job order
    for (int c = 0; c < CANDS; c++) begin
      cand_sel[c] = cand_hit[c] && (cand_hit & CANDS'((1 << c) - 1)) == '0;
    end

    retx_moff = '0;
    retx_pay  = '0;
    retx_last = 1'b0;
    for (int c = 0; c < CANDS; c++) begin
      retx_moff = retx_moff | ({32{cand_sel[c]}} & cand_moff[c]);
      retx_pay  = retx_pay | ({PAYLEN_W{cand_sel[c]}} & cand_pay[c]);
      retx_last = retx_last | cand_sel[c] & cand_last[c];
    end

    retx_lane_hit = |cand_sel[MSN_LANES-1:0];
    retx_lane = '0;
    retx_recv_idx = '0;
    for (int l = 0; l < MSN_LANES; l++) begin
      retx_lane     = retx_lane | ({LANE_W{cand_sel[l]}} & LANE_W'(l));
      retx_recv_idx = retx_recv_idx | ({24{cand_sel[l]}} & lane_psn[l].recv_idx);
    end
    retx_depth = 3'(retx_lane - msn_retire[LANE_W-1:0]);

    retx_job_hit = |cand_sel[CANDS-1:MSN_LANES];
    retx_job = '0;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      retx_job = retx_job | ({RDJOB_W{cand_sel[MSN_LANES+s]}} & qp_s2.jobs[s].job);
    end
  end

  always_comb begin
    logic [ LANE_W-1:0] lane;
    logic [        3:0] used;
    logic [        3:0] free_records;
    logic [       15:0] pending;
    logic [       15:0] ring_mask;
    logic [       15:0] ring_idx;
    logic [       16:0] ring_left;
    logic [       63:0] sq_addr;
    logic [        6:0] page_left;
    logic [       16:0] batch;
    logic               can_fetch;
    logic               job_pending;
    logic [JSLOT_W-1:0] job_slot;
    logic               msg_pending;
    logic [  MSN_W-1:0] credit_gap;
    logic [        2:0] depth;
    logic [JSLOT_W-1:0] head_slot;
    logic               head_free;
    logic               read_room;
    logic [        3:0] rd_open;
    logic [  MSN_W-1:0] open_span;
    logic               may_take;
    logic               next_loaded;
    logic               more_loaded;

    qp_new         = qp_s2;
    credit         = (ack_s2.valid && ack_s2.gen == qp_s2.gen) ? ack_s2.credit : '0;
    window_room    = PSN_W'(qp_s2.next_psn - una) < PSN_W'(WIN);
    credit_gap     = qp_s2.msn_send - credit;
    credit_ok      = credit_gap[MSN_W-1] || credit_gap < MSN_W'(MSG_WIN);
    emit           = 1'b0;
    pkt_new        = '0;
    progress       = 1'b0;
    want_requeue   = 1'b0;
    need_ack_init  = 1'b0;
    cmd_finish     = 1'b0;
    cmd_again      = 1'b0;
    chunk_take     = 1'b0;
    chunk_release  = 1'b0;
    fetch_valid    = 1'b0;
    fetch          = '0;
    fetch_set      = 1'b0;
    free_valid     = 1'b0;
    free           = '0;
    lane_psn_we    = 1'b0;
    lane_psn_sel   = '0;
    lane_psn_wdata = '0;
    tx_want_valid  = 1'b0;
    chunk_wait     = 1'b0;
    tx_want_qpn    = QPN_W'(qpn);
    ret_clear      = 1'b0;
    pi_clear       = 1'b0;
    fetch_after    = 1'b0;
    more_loaded    = 1'b0;
    lane           = qp_s2.msn_send[LANE_W-1:0];
    head_slot      = qp_s2.jhead;
    head_free      = 1'b0;
    depth          = '0;
    job_slot       = '0;

    // common packet fields
    pkt_new.qpn    = QPN_W'(qpn);
    pkt_new.gen    = qp_s2.gen;
    pkt_new.psn    = qp_s2.next_psn;
    pkt_new.peer   = qp_s2.peer;
    pkt_new.rqpn   = qp_s2.rqpn;
    pkt_new.rgen   = qp_s2.rgen;

    // fetch window
    used           = 4'(qp_s2.msn_fetch - msn_retire);
    free_records   = 4'(MSN_LANES) - used;
    pending        = pi_s2 - qp_s2.ci;
    ring_mask      = 16'((17'd1 << qp_s2.sq_log2) - 17'd1);
    ring_idx       = qp_s2.ci & ring_mask;
    ring_left      = (17'd1 << qp_s2.sq_log2) - {1'b0, ring_idx};
    sq_addr        = qp_s2.sq_base + {42'd0, ring_idx, 6'd0};
    page_left      = 7'd64 - {1'b0, sq_addr[11:6]};
    batch          = {13'd0, free_records};
    if ({1'b0, pending} < batch) batch = {1'b0, pending};
    if (ring_left < batch) batch = ring_left;
    if ({10'd0, page_left} < batch) batch = {10'd0, page_left};
    // a batch from the upper half of a beat stays within four beats
    if (sq_addr[6] && batch > 17'd7) batch = 17'd7;
    // While the pool is short, a QP that holds a send chunk opens no new
    // message, so its window drains and the chunk goes back.
    can_fetch = (qp_s2.state == QPS_RTS && !halted_now || qp_s2.state == QPS_ERROR) &&
        !stop_now && !fetching2_now && pending != '0 && free_records != '0 &&
        !(pool_short && qp_s2.chunk_valid);
    // A QP whose want may still join the pool's waiters takes only a grant of
    // its own, because a grant made after it took a free chunk would wait for
    // it until the grant timer ran out.
    may_take = chunk_offer_valid && (tx_owner_valid ? tx_owner_qpn == QPN_W'(qpn) : !wanting_now);

    job_pending = qp_s2.jcount > qp_s2.jdone;
    job_slot = qp_s2.jhead + qp_s2.jdone[JSLOT_W-1:0];
    msg_pending = qp_s2.msn_send != qp_s2.msn_fetch && qp_s2.chunk_valid && loaded_now;
    // message after the one being segmented
    next_loaded = qp_s2.msn_send + 1'b1 != qp_s2.msn_fetch && qp_s2.chunk_valid && loaded_next;

    // The peer keeps at most max_rd read jobs of the QP, so a further
    // READ_REQ waits for a Read to retire rather than draw a resource NACK.
    // Reads sent and not yet retired, counted from the lanes of the window
    open_span = qp_s2.msn_send - msn_retire;
    rd_open = '0;
    for (int l = 0; l < MSN_LANES; l++) begin
      depth = 3'(LANE_W'(l) - msn_retire[LANE_W-1:0]);
      if (qp_s2.chunk_valid && MSN_W'(depth) < open_span && lane_wqe[l].opcode == OP_READ_REQ) begin
        rd_open = rd_open + 1'b1;
      end
    end
    read_room = lane_wqe[lane].opcode != OP_READ_REQ || rd_open < {1'b0, qp_s2.max_rd};

    // read job at the head whose PSNs are all acknowledged
    if (qp_s2.jcount != '0 && qp_s2.jdone != '0 && psn_passed(
            una, qp_s2.jobs[head_slot].first_psn, qp_s2.jobs[head_slot].npkts
        )) begin
      head_free = 1'b1;
    end

    case (kind)
      OP_SWEEP: begin
        qp_new = '0;
      end

      OP_CMD: begin
        case (cmd_q.op)
          CMD_QP_CREATE, CMD_QP_MODIFY: begin
            qp_new.state = (cmd_q.op == CMD_QP_CREATE) ? QPS_RESET : cmd_q.state;
            qp_new.gen = cmd_q.gen;
            qp_new.peer = cmd_q.peer;
            qp_new.rqpn = cmd_q.rqpn;
            qp_new.rgen = cmd_q.rgen;
            qp_new.mtu_log2 = (cmd_q.mtu_log2 < 4'd8) ? 4'd8 :
                (cmd_q.mtu_log2 > 4'd12) ? 4'd12 : cmd_q.mtu_log2;
            qp_new.sq_base = cmd_q.sq_base;
            qp_new.sq_log2 = cmd_q.sq_log2;
            qp_new.max_rd = (cmd_q.max_rd > 3'(MAX_RD)) ? 3'(MAX_RD) : cmd_q.max_rd;
            if (cmd_q.op == CMD_QP_CREATE || cmd_q.state == QPS_RESET ||
                cmd_q.state == QPS_RTR) begin
              pi_clear           = 1'b1;
              chunk_release      = qp_s2.chunk_valid;
              qp_new.ci          = '0;
              qp_new.msn_fetch   = '0;
              qp_new.msn_send    = '0;
              ret_clear          = 1'b1;
              qp_new.pkt_idx     = '0;
              qp_new.chunk_valid = 1'b0;
              qp_new.send_count  = '0;
              qp_new.jhead       = '0;
              qp_new.jcount      = '0;
              qp_new.jdone       = '0;
              qp_new.jpkt        = '0;
            end
            if (cmd_q.state != QPS_ERROR) begin
              qp_new.next_psn = cmd_q.send_psn;
              qp_new.psn0     = cmd_q.send_psn;
              need_ack_init   = 1'b1;
            end
          end
          CMD_QP_ERROR: begin
            qp_new.state = QPS_ERROR;
          end
          CMD_QP_DESTROY: begin
            qp_new.state = QPS_NONE;
            qp_new.gen   = cmd_q.gen;
          end
          default: ;
        endcase

        // read jobs return to the pool one per pass
        if ((qp_new.state == QPS_ERROR || qp_new.state == QPS_NONE) && qp_s2.jcount != '0) begin
          free_valid    = 1'b1;
          free.qpn      = QPN_W'(qpn);
          free.gen      = qp_s2.gen;
          free.job      = qp_s2.jobs[head_slot].job;
          qp_new.jhead  = qp_s2.jhead + 1'b1;
          qp_new.jcount = qp_s2.jcount - 1'b1;
          qp_new.jdone  = (qp_s2.jdone != '0) ? qp_s2.jdone - 1'b1 : '0;
          qp_new.jpkt   = (qp_s2.jdone != '0) ? qp_s2.jpkt : '0;
          cmd_again     = qp_s2.jcount != 1;
        end
        cmd_finish = !cmd_again;
        // a destroyed QP keeps its chunk until the flushed messages have retired
        want_requeue = qp_new.state == QPS_RTS || qp_new.state == QPS_ERROR ||
            qp_new.state == QPS_NONE && qp_new.chunk_valid;
      end

      OP_RUN: begin
        // A zero-length Read is done at the requester once its READ_REQ is
        // acknowledged, so it gets no READ_RESP, which would arrive after
        // the Read retired and fail the read tag check there.
        if (qp_s2.state == QPS_RTS && qp_s2.gen == op_gen && qp_s2.jcount < (JSLOT_W + 1)'(JOB_SLOTS) &&
            op_mlen != '0) begin
          job_slot                        = qp_s2.jhead + qp_s2.jcount[JSLOT_W-1:0];
          qp_new.jobs[job_slot].job       = op_job;
          qp_new.jobs[job_slot].mlen      = op_mlen;
          qp_new.jobs[job_slot].npkts     = packets_of(op_mlen, qp_s2.mtu_log2);
          qp_new.jobs[job_slot].first_psn = '0;
          qp_new.jcount                   = qp_s2.jcount + 1'b1;
          want_requeue                    = 1'b1;
        end else begin
          free_valid = 1'b1;
          free.qpn   = QPN_W'(qpn);
          free.gen   = op_gen;
          free.job   = op_job;
        end
      end

      OP_RETX: begin
        // the send record or read job that holds the PSN
        if (retx_lane_hit) begin
          pkt_new.cnt_idx = {qp_s2.chunk[CW-1:0], retx_lane};
          pkt_new.msn = msn_retire + MSN_W'(retx_depth);
        end
        pkt_new.recv_idx = retx_recv_idx;
        pkt_new.resp = retx_job_hit;
        pkt_new.job = retx_job;
        pkt_new.moff = retx_moff;
        pkt_new.pay_len = retx_pay;
        pkt_new.last = retx_last;
        if (cand_hit != '0) begin
          emit         = 1'b1;
          pkt_new.psn  = op_psn;
          pkt_new.retx = 1'b1;
        end
      end

      OP_POP: begin
        if (qp_s2.state != QPS_RTS) begin
          // jobs of a QP that left RTS
          if (qp_s2.jcount != '0) begin
            head_free = 1'b1;
          end
        end else if (stop_now) begin
          // nothing new leaves while a restart of the QP waits
        end else if (job_pending && window_room && qp_s2.pkt_idx == '0 && !(pkt_space && free_space)) begin
          want_requeue = 1'b1;
        end else if (job_pending && window_room && qp_s2.pkt_idx == '0) begin
          // A job waits for the message in progress, so every record keeps
          // consecutive PSNs for the retransmit lookup.
          emit = 1'b1;
          pkt_new.resp = 1'b1;
          pkt_new.job = qp_s2.jobs[job_slot].job;
          pkt_new.moff = 32'(qp_s2.jpkt) << qp_s2.mtu_log2;
          pkt_new.pay_len = pay_at(
            pkt_new.moff == (qp_s2.jobs[job_slot].mlen & ~32'(tail_mask)),
            qp_s2.jobs[job_slot].mlen[12:0],
            mtu,
            tail_mask
          );
          pkt_new.last = PSN_W'(qp_s2.jpkt + 1'b1) == qp_s2.jobs[job_slot].npkts;
          qp_new.next_psn = qp_s2.next_psn + 1'b1;
          if (qp_s2.jpkt == '0) begin
            qp_new.jobs[job_slot].first_psn = qp_s2.next_psn;
          end
          if (pkt_new.last) begin
            qp_new.jpkt  = '0;
            qp_new.jdone = qp_s2.jdone + 1'b1;
            // the job no longer counts against max_rd at the context pipeline
            free_valid   = 1'b1;
            free.qpn     = QPN_W'(qpn);
            free.gen     = qp_s2.gen;
            free.job     = qp_s2.jobs[job_slot].job;
            free.sent    = 1'b1;
          end else begin
            qp_new.jpkt = qp_s2.jpkt + 1'b1;
          end
        end else if (msg_pending && window_room && credit_ok && read_room && !pkt_space) begin
          want_requeue = 1'b1;
        end else if (msg_pending && window_room && credit_ok && read_room) begin
          emit = 1'b1;
          pkt_new.cnt_idx = {qp_s2.chunk[CW-1:0], lane};
          pkt_new.msn = qp_s2.msn_send;
          pkt_new.moff = 32'(qp_s2.pkt_idx) << qp_s2.mtu_log2;
          pkt_new.pay_len = (lane_wqe[lane].opcode == OP_READ_REQ) ? '0 : pay_at(
            pkt_new.moff == (lane_wqe[lane].len & ~32'(tail_mask)),
            lane_wqe[lane].len[12:0],
            mtu,
            tail_mask
          );
          pkt_new.last = PSN_W'(qp_s2.pkt_idx + 1'b1) == lane_wqe[lane].npkts;
          pkt_new.recv_idx = (qp_s2.pkt_idx == '0) ? qp_s2.send_count : lane_psn[lane].recv_idx;
          qp_new.next_psn = qp_s2.next_psn + 1'b1;
          if (qp_s2.pkt_idx == '0) begin
            lane_psn_we              = 1'b1;
            lane_psn_sel             = lane;
            lane_psn_wdata.first_psn = qp_s2.next_psn;
            lane_psn_wdata.recv_idx  = qp_s2.send_count;
            if (lane_wqe[lane].opcode == OP_SEND) begin
              qp_new.send_count = qp_s2.send_count + 1'b1;
            end
          end
          if (pkt_new.last) begin
            qp_new.pkt_idx  = '0;
            qp_new.msn_send = qp_s2.msn_send + 1'b1;
          end else begin
            qp_new.pkt_idx = qp_s2.pkt_idx + 1'b1;
          end
        end

        if (can_fetch && (qp_s2.chunk_valid || may_take) && fetch_space) begin
          fetch_valid        = 1'b1;
          fetch_set          = 1'b1;
          fetch.qpn          = QPN_W'(qpn);
          fetch.gen          = qp_s2.gen;
          fetch.chunk        = qp_s2.chunk_valid ? qp_s2.chunk : chunk_offer;
          fetch.msn          = qp_s2.msn_fetch;
          fetch.wqe_idx      = ring_idx;
          fetch.addr         = sq_addr;
          fetch.count        = 4'(batch);
          fetch.mtu_log2     = qp_s2.mtu_log2;
          fetch.flush        = qp_s2.state == QPS_ERROR;
          chunk_take         = !qp_s2.chunk_valid;
          qp_new.chunk       = fetch.chunk;
          qp_new.chunk_valid = 1'b1;
          qp_new.ci          = qp_s2.ci + 16'(batch);
          qp_new.msn_fetch   = qp_s2.msn_fetch + MSN_W'(batch);
        end else if (can_fetch && !qp_s2.chunk_valid && !may_take && !tx_owner_valid &&
                     chunk_wait_space) begin
          // no chunk is free, so the QP waits off the queue for one
          chunk_wait    = 1'b1;
          tx_want_valid = 1'b1;
        end else if (can_fetch) begin
          // waiting for a chunk grant or for room, so poll again
          want_requeue  = 1'b1;
          tx_want_valid = !qp_s2.chunk_valid && !may_take;
        end

        // the window is empty, so the chunk goes back
        if (qp_s2.chunk_valid && !fetch_valid && !fetching_now &&
            msn_retire == qp_s2.msn_fetch) begin
          chunk_release      = 1'b1;
          qp_new.chunk_valid = 1'b0;
          // A chunk given back while the pool is short leaves WQEs unfetched, and no
          // ACK or retirement is left to wake the QP, so it polls for a chunk again.
          if (pending != '0 && (qp_s2.state == QPS_RTS || qp_s2.state == QPS_ERROR)) begin
            want_requeue = 1'b1;
          end
        end

        if (head_free && (free_valid || !free_space)) begin
          want_requeue = 1'b1;
        end else if (head_free) begin
          free_valid    = 1'b1;
          free.qpn      = QPN_W'(qpn);
          free.gen      = qp_s2.gen;
          free.job      = qp_s2.jobs[head_slot].job;
          qp_new.jhead  = qp_s2.jhead + 1'b1;
          qp_new.jcount = qp_s2.jcount - 1'b1;
          qp_new.jdone  = (qp_s2.jdone != '0) ? qp_new.jdone - 1'b1 : '0;
          if (qp_s2.jdone == '0) begin
            qp_new.jpkt = '0;
          end
        end
        // A QP whose loaded messages are all sent while a fetch is out
        // leaves the queue, and the end of the fetch brings it back.
        progress = emit || fetch_valid || free_valid;
        fetch_after = fetching_now || fetch_valid;
        more_loaded = emit ? (!pkt_new.last || next_loaded) : msg_pending;
        if (progress && (more_loaded || qp_new.jcount != '0 || !fetch_after)) begin
          want_requeue = 1'b1;
        end
      end

      default: ;
    endcase
  end


endmodule
