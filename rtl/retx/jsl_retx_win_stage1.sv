// Stage 1 of the send window: sequence arithmetic on the RAM outputs.
module jsl_retx_win_stage1
  import jsl_pkg::*;
  import jsl_retx_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input  win_op_t  s1_op,
    input  window_t  win_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  msg_row_t msg_rdata,
    output win_pre_t pre
);

  localparam logic [PSN_W-1:0] HALF = PSN_W'(1) << (PSN_W - 1);

  // earlier before later in sequence space
  function automatic logic precedes(logic [PSN_W-1:0] earlier, logic [PSN_W-1:0] later);
    logic [PSN_W-1:0] distance;
    distance = later - earlier;
    return (distance != '0) && (distance < HALF);
  endfunction

  function automatic logic over_credit(logic [MSN_W-1:0] lead);
    return (lead >= MSN_W'(MSG_WIN)) && (lead < HALF);
  endfunction

  // SEQUENCE ARITHMETIC
  // Every PSN and MSN subtraction is done here from the RAM outputs, so
  // stage 2 is left with the shift, the merge and short compares.
  // Stage 1 reads only the sequence fields of the window, ACK and packet.
  /* verilator lint_off UNUSEDSIGNAL */
  window_t   w1;
  ack_item_t a1;
  sent_run_t t1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign w1 = win_rdata;
  assign a1 = s1_op.ack;
  assign t1 = s1_op.sent;

  // SACK CHECK
  // A SACK bitmap is taken only if no bit lies at or beyond next - ack_psn.
  // The bitmap is tested in blocks of 16 against that span rather than
  // through the offset of its highest bit, whose encoder becomes a chain of
  // one cell per few bits.
  localparam int BLOCK_W = 4;
  localparam int BLOCK = 1 << BLOCK_W;
  localparam int BLOCKS = WIN / BLOCK;

  logic sack_beyond;  // a SACKed offset at or beyond the span

  always_comb begin
    logic [OFFSET_W:0] low_diff;
    logic [PSN_W-OFFSET_W-1:0] high_next;
    logic [PSN_W-OFFSET_W-1:0] high_ack;
    logic span_far;
    logic [OFFSET_W-BLOCK_W-1:0] span_block;
    logic [BLOCK_W-1:0] span_bit;
    logic [BLOCK-1:0] tail_mask;
    logic [BLOCKS-1:0] block_any;
    logic [BLOCKS-1:0] block_tail;
    logic [BLOCKS-1:0] block_above;
    logic [BLOCKS-1:0] block_at;

    // The span's upper bits are zero when those of next equal those of
    // ack_psn plus the borrow of the low bits, so no full subtraction waits
    // on the window RAM.
    low_diff   = {1'b0, w1.next[OFFSET_W-1:0]} - {1'b0, a1.ack_psn[OFFSET_W-1:0]};
    high_next  = w1.next[PSN_W-1:OFFSET_W];
    high_ack   = a1.ack_psn[PSN_W-1:OFFSET_W];
    span_far   = low_diff[OFFSET_W] ? (high_next != high_ack + 1'b1) : (high_next != high_ack);
    span_block = low_diff[OFFSET_W-1:BLOCK_W];
    span_bit   = low_diff[BLOCK_W-1:0];

    for (int k = 0; k < BLOCK; k++) begin
      tail_mask[k] = (BLOCK_W'(k) >= span_bit);
    end
    for (int j = 0; j < BLOCKS; j++) begin
      block_any[j] = |a1.sack[j*BLOCK+:BLOCK];
      block_tail[j] = |(a1.sack[j*BLOCK+:BLOCK] & tail_mask);
      block_above[j] = ((OFFSET_W - BLOCK_W)'(j) > span_block);
      block_at[j] = ((OFFSET_W - BLOCK_W)'(j) == span_block);
    end
    sack_beyond = !span_far && ((block_any & block_above) != '0 || (block_tail & block_at) != '0);
  end

  always_comb begin
    logic [PSN_W-1:0] span_old;
    logic [PSN_W-1:0] span_new;
    logic [PSN_W-1:0] ack_adv;
    logic [PSN_W-1:0] nack_dist;
    logic [PSN_W-1:0] late_dist;
    logic [PSN_W-1:0] pend_dist;
    logic [PSN_W-1:0] sent_dist;
    logic [MSN_W-1:0] msn_dist;
    logic [MSN_W-1:0] credit_lead;
    logic [MSG_WIN-1:0] msg_done;
    logic [MSG_WIN-1:0] msg_hold;
    logic [MSG_WIN-1:0] msg_read;
    logic [MSG_WIN-1:0] slot_done;
    logic [MSG_WIN-1:0] slot_hold;
    logic [MSG_WIN-1:0] done_run;  // every message up to this one acknowledged
    logic dist_near;
    logic msn_near;
    logic run_capped;
    logic signed [11:0] dist_short;
    logic signed [11:0] span_short;
    logic signed [11:0] end_short;
    logic signed [7:0] msn_short;
    logic signed [7:0] open_short;
    logic signed [7:0] first_open;
    logic signed [7:0] end_open;
    logic signed [7:0] top_short;
    logic signed [7:0] lead_short;
    logic signed [7:0] count_short;
    logic signed [7:0] opens_short;
    logic [3:0] opens;
    logic [3:0] top_low;

    span_old = w1.next - w1.una;
    span_new = w1.next - a1.ack_psn;
    ack_adv = a1.ack_psn - w1.una;
    nack_dist = a1.nack_psn - a1.ack_psn;
    late_dist = a1.nack_psn - w1.una;
    pend_dist = w1.pend_psn - ((s1_op.kind == OK_ACK) ? a1.ack_psn : w1.una);
    sent_dist = t1.psn - w1.una;
    msn_dist = t1.msn - w1.head;
    credit_lead = w1.top - w1.credit;

    pre = '0;
    pre.span_zero = (span_old == '0);
    pre.span_last = OFFSET_W'(span_old - PSN_W'(1));
    pre.span_full = (OFFSET_W + 1)'(span_old);
    pre.span_ack = (OFFSET_W + 1)'(span_new);
    pre.mark_low = (w1.mark == '0) ? (OFFSET_W + 1)'(1) : w1.mark;
    pre.mark_ahead = PSN_W'(pre.mark_low) > (w1.cursor - w1.una);
    pre.mark_psn = w1.una + PSN_W'(pre.mark_low);
    pre.open_old = w1.top - w1.head;
    pre.ack_adv = (OFFSET_W + 1)'(ack_adv);
    pre.ack_in_window = (ack_adv <= span_old);
    pre.ack_all = (span_new == '0);
    pre.sack_ok = a1.sack_present && (a1.sack != '0) && !sack_beyond;
    pre.credit_newer = precedes(w1.credit, a1.credit);
    pre.blocked_old = over_credit(w1.top - w1.credit);
    pre.blocked_ack = over_credit(w1.top - a1.credit);
    pre.cursor_behind = precedes(w1.cursor, a1.ack_psn);
    pre.cursor_off = pre.cursor_behind ? '0 : (OFFSET_W + 1)'(w1.cursor - a1.ack_psn);
    pre.pend_acked = precedes(w1.pend_psn, a1.ack_psn);
    pre.pend_in = w1.pend && (pend_dist < ((s1_op.kind == OK_ACK) ? span_new : span_old));
    pre.pend_off = OFFSET_W'(pend_dist);
    pre.nack_refused = (a1.nack == NACK_RESOURCE || a1.nack == NACK_RNR) && (nack_dist < span_new);
    pre.nack_off = OFFSET_W'(nack_dist);
    pre.late_refused = (a1.nack == NACK_RESOURCE || a1.nack == NACK_RNR) && (late_dist < span_old);
    pre.late_off = OFFSET_W'(late_dist);
    pre.gap_in = (a1.nack == NACK_GAP) && (nack_dist < span_new);
    pre.gap_next = a1.nack_psn + PSN_W'(1);

    // messages acknowledged by the new una, counted from the head
    // Each slot is compared where it sits in the row and only the results
    // are turned to start at the head, so the head's select does not sit in
    // front of the 24-bit compares.
    for (int s = 0; s < MSG_WIN; s++) begin
      slot_done[s] = msg_rdata[s].known && precedes(msg_rdata[s].last, a1.ack_psn);
      slot_hold[s] = !msg_rdata[s].known || !precedes(msg_rdata[s].last, a1.nack_psn);
    end
    msg_done = '0;
    msg_hold = '0;
    msg_read = '0;
    for (int i = 0; i < MSG_WIN; i++) begin
      logic [2:0] idx;
      idx = 3'(w1.head) + 3'(i);
      if (MSN_W'(i) < pre.open_old) begin
        msg_done[i] = slot_done[idx];
        msg_hold[i] = slot_hold[idx];
        msg_read[i] = msg_rdata[idx].read;
      end
    end
    for (int i = MSG_WIN - 1; i >= 0; i--) begin
      if (msg_hold[i] && !msg_done[i]) begin
        pre.hold_found = 1'b1;
        pre.hold_index = 3'(i);
      end
    end
    for (int i = 0; i < MSG_WIN; i++) begin
      done_run[i] = (~msg_done & MSG_WIN'((2 << i) - 1)) == '0;
    end
    for (int i = 0; i < MSG_WIN; i++) begin
      pre.done_count = pre.done_count + 4'(done_run[i]);
      pre.done_reads = pre.done_reads + READS_W'(done_run[i] && msg_read[i]);
    end

    // acknowledged Reads not yet retired, from the oldest slot that still holds its message
    for (int k = MSG_WIN; k >= 1; k--) begin
      logic [2:0] idx;
      idx = 3'(w1.head) - 3'(k);
      if ((w1.reads != '0) && (pre.read_back == '0) && msg_rdata[idx].read &&
          (MSN_W'(k) <= MSN_W'(MSG_WIN) - pre.open_old)) begin
        pre.read_back = 4'(k);
      end
    end
    pre.retire_near = (w1.top - s1_op.msn - MSN_W'(1)) < MSN_W'(MSG_WIN);

    // sent run
    // Every distance of a run is cut to a short signed value once its 24-bit
    // subtraction is done. A distance outside that range cannot reach the
    // window or the message slots within 8 packets, because next - una is at
    // most 256 and top - head at most 8.
    dist_near = (sent_dist[PSN_W-1:9] == '0) || (sent_dist[PSN_W-1:9] == '1);
    dist_short = {{2{sent_dist[9]}}, sent_dist[9:0]};
    span_short = 12'(span_old[OFFSET_W:0]);
    end_short = dist_short + 12'(t1.count);
    pre.run_extends = dist_near && (end_short > span_short) && (dist_short < 12'sd256) &&
        (span_short < 12'sd256);
    run_capped = (end_short > 12'sd256);
    pre.span_run = !pre.run_extends ? pre.span_full :
        run_capped ? (OFFSET_W + 1)'(WIN) : (OFFSET_W + 1)'(end_short);
    pre.run_next = run_capped ? {w1.una[PSN_W-1:OFFSET_W] + 1'b1, w1.una[OFFSET_W-1:0]} :
        t1.psn + PSN_W'(t1.count);

    // messages of the run, offsets from head
    msn_near = (msn_dist[MSN_W-1:5] == '0) || (msn_dist[MSN_W-1:5] == '1);
    msn_short = {{2{msn_dist[5]}}, msn_dist[5:0]};
    count_short = {4'b0, t1.count};
    open_short = (pre.open_old < MSN_W'(MSG_WIN)) ? 8'(pre.open_old) : 8'(MSG_WIN);
    first_open = open_short - msn_short;
    pre.run_opens = msn_near && (open_short < 8'sd8) && (first_open >= 8'sd0) &&
        (first_open < count_short);
    end_open = msn_short + count_short;
    top_short = (end_open > 8'sd8) ? 8'sd8 : end_open;
    opens_short = top_short - open_short;
    opens = 4'(opens_short);
    top_low = {1'b0, w1.top[2:0]} + opens;
    pre.run_top = {top_low[3] ? w1.top[MSN_W-1:3] + 1'b1 : w1.top[MSN_W-1:3], top_low[2:0]};

    // Only a lead within 16 of zero can reach the credit limit in one run.
    lead_short = {{3{credit_lead[4]}}, credit_lead[4:0]};
    pre.blocked_run = ((credit_lead[MSN_W-1:4] == '0) || (credit_lead[MSN_W-1:4] == '1)) ?
        (lead_short + opens_short >= 8'sd8) : pre.blocked_old;

    // each slot is written by at most one packet of the run
    pre.psn_up = t1.psn[PSN_W-1:3] + 1'b1;
    for (int s = 0; s < MSG_WIN; s++) begin
      logic [2:0] idx;
      logic signed [7:0] offset;
      logic [3:0] psn_low;
      logic in_run;
      logic may_mark;
      idx = 3'(s) - t1.msn[2:0];
      offset = msn_short + $signed({5'b0, idx});
      in_run = (4'(idx) < t1.count);
      may_mark = (idx != '0) || t1.last || (t1.opcode == OP_READ_REQ);
      pre.slot_open[s] = pre.run_opens && in_run && (offset >= open_short) && (offset < 8'sd8);
      pre.slot_read[s] = (idx == '0) && (t1.opcode == OP_READ_REQ);
      pre.slot_mark[s] = in_run && may_mark &&
          (pre.slot_open[s] || (msn_near && (offset >= 8'sd0) && (offset < open_short)));
      psn_low = {1'b0, t1.psn[2:0]} + 4'(idx);
      pre.slot_low[s] = psn_low[2:0];
      pre.slot_carry[s] = psn_low[3];
    end
  end

endmodule
