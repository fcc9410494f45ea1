// Handshake and queue checks for the retransmission tracker.
module jsl_retx_chk
  import jsl_pkg::*;
  import jsl_retx_pkg::*;
#(
    parameter  int  BOARDS      = BMP_NUM,
    parameter  int  DEPTH       = SENTQ_DEPTH,
    parameter  int  ACK_DEPTH   = 32,
    parameter  int  REACH_DEPTH = 16,
    localparam int  AW          = $clog2(DEPTH),
    localparam type item_t      = jsl_retx_pkg::ack_item_t,
    localparam type mask_t      = logic                    [ACK_DEPTH-1:0]
) (
    input logic clk,
    input logic rst_n,
    input logic sweep,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic cmd_done,
    input logic sent_ready,
    input logic retire_in_valid,
    input logic retire_in_ready,
    input retire_t retire_in_data,
    input logic retire_out_valid,
    input logic retire_out_ready,
    input retire_t retire_out_data,
    input logic rtq_valid,
    input logic rtq_ready,
    input rtq_t rtq_data,
    input logic msgack_valid,
    input logic msgack_ready,
    input msgack_t msgack_data,
    input logic loss_valid,
    input logic loss_ready,
    input loss_t loss_data,
    input logic ctl_valid,
    input logic ctl_ready,
    input tx_pkt_t ctl_data,
    input logic ack_push,
    input logic ack_push_ready,
    input item_t ack_push_data,
    input logic verdict_hold,
    input logic room,  // every result queue of the window has room
    input logic ack_valid,
    input logic ack_ready,
    input item_t ack_data,
    input int ack_count,
    input int ackq_stored,
    input int ackq_rd_ptr,
    input mask_t ackq_open,
    input item_t ackq_entry[ACK_DEPTH],
    input logic ackq_merge,
    input logic ackq_met_leaving,
    input logic ackq_close,
    input logic ackq_alloc,
    input int ackq_wr_ptr,
    input mask_t ackq_folding,
    input mask_t ackq_discarding,
    input mask_t ackq_leaving,
    input logic ackq_target_full,
    input logic ackq_stale_alloc,  // stale ACK given an entry of its own
    input logic ackq_out_close,  // plain ACK out of reach closing an open entry
    input logic ackq_in_reach,
    input logic [REACH_DEPTH-1:0] reach_valid,
    input logic [QPN_W-1:0] reach_qpn[REACH_DEPTH],
    input logic reach_replace,  // a new QPN written over a valid entry
    input logic window_ack_live,  // live ACK in the window's second stage
    input logic [PSN_W-1:0] window_ack_psn,
    input logic [PSN_W-1:0] window_next,
    input logic drop_ack,
    input logic [STALE_W-1:0] drop_stale,
    input logic resend_push,
    input logic resend_push_ready,
    input logic batch_push,
    input logic batch_push_ready,
    input logic ctl_push,
    input logic ctl_push_ready,
    input logic event_push,
    input logic event_push_ready,
    input logic link_push,
    input logic link_push_ready,
    input logic retire_push,
    input logic retire_push_ready,
    input logic gap_nack_taken,
    input logic gap_behind_cursor,
    input logic expiry_meets_ack,  // expiry and ACK of one QP offered together
    input nack_e ack_nack,
    input logic retry_limit,
    input logic window_cmd,
    input cmd_op_e window_cmd_op,
    input logic cmd_to_reset,
    input logic window_busy,  // PSNs sent and not acknowledged
    input logic ack_window_drop,
    input logic take_first,  // a command or a Read retirement
    input logic ok_exp,
    input logic ok_ack,
    input logic ok_sent,
    input logic take_exp,
    input logic take_ack,
    input logic take_sent,
    input int balance,  // ACK operations less sent packets
    input int pool_free,  // scoreboards free, queued or prefetched

    // window record
    input logic win_write,
    input logic [PSN_W-1:0] record_una,
    input logic [PSN_W-1:0] record_next,
    input logic [MSN_W-1:0] record_head,
    input logic [MSN_W-1:0] record_top,
    input logic ack_applied,  // an ACK written to a live window
    input logic [MSN_W-1:0] credit_before,
    input logic [MSN_W-1:0] credit_after,
    input logic read_run,  // a read response run in stage 2
    input logic read_run_msg_we,
    input logic [MSN_W-1:0] top_before,
    input logic [MSN_W-1:0] top_after,
    input logic [SLOT_NUM_W-1:0] now_slot,
    input logic record_armed,
    input logic [SLOT_NUM_W-1:0] record_slot,
    input logic record_linked,
    input logic [SLOT_NUM_W-1:0] record_link_slot,
    input logic expiry_relink,  // an expiry of the linked slot before the deadline
    input logic link_front,  // a link placed at the front of the walk

    // sent queue
    input logic sentq_live,  // a first send offered
    input logic sentq_take,
    input logic sentq_in_read_resp,
    input logic sentq_in_last,
    input opcode_e sentq_in_opcode,
    input logic [AW-1:0] sentq_tail,
    input logic sentq_merge,
    input logic sentq_alloc,
    input logic [DEPTH-1:0] sentq_hit,
    input logic [DEPTH-1:0] sentq_valid,
    input logic [DEPTH-1:0] sentq_open,
    input sent_run_t sentq_run[DEPTH],
    input logic [PSN_W-1:0] sentq_next[DEPTH],
    input logic [AW-1:0] sentq_head,
    input logic [AW:0] sentq_count,
    input logic sentq_out_valid,
    input logic sentq_out_ready,
    input sent_run_t sentq_out_data
);

  // OUTPUT STREAMS HOLD UNTIL TAKEN
  a_rtq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rtq_valid && !rtq_ready |=> rtq_valid && $stable(
      rtq_data
  ));
  a_msgack_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      msgack_valid && !msgack_ready |=> msgack_valid && $stable(
      msgack_data
  ));
  a_loss_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      loss_valid && !loss_ready |=> loss_valid && $stable(
      loss_data
  ));
  a_ctl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_valid && !ctl_ready |=> ctl_valid && $stable(
      ctl_data
  ));

  // RETIREMENTS PASS THROUGH IN ORDER, A READ ONLY WITH ROOM
  a_retire_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_in_valid && retire_in_ready |-> retire_out_valid && retire_out_ready);
  a_retire_data :
  assert property (@(posedge clk) disable iff (!rst_n) retire_out_valid |-> retire_in_valid && (
      retire_out_data == retire_in_data));
  a_retire_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_out_valid && !retire_out_ready |=> retire_out_valid && $stable(
      retire_out_data
  ));
  a_retire_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_in_valid && (retire_in_data.opcode != OP_READ_REQ) |-> retire_out_valid);

  // EXPIRIES, ACKS AND SENT PACKETS
  // An expiry waits behind at most two operations of the other kinds. An ACK
  // waits behind at most 16 runs while the balance falls from its top, and a
  // run behind at most 17 ACKs while it rises from its bottom, with an expiry
  // after every two of them and one ahead.
  localparam int ACK_PASSED = 25;
  localparam int SENT_PASSED = 26;

  a_exp_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      not (ok_exp && !take_exp && !take_first) [* 3]);
  a_ack_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      not (ok_ack && !take_ack && !take_first) [* ACK_PASSED + 1]);
  a_sent_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      not (ok_sent && !take_sent && !take_first) [* SENT_PASSED + 1]);
  a_balance_sent :
  assert property (@(posedge clk) disable iff (!rst_n) ok_ack && take_sent |-> balance > 0);
  a_balance_ack :
  assert property (@(posedge clk) disable iff (!rst_n) ok_sent && take_ack |-> balance <= 0);
  a_balance_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      balance >= -BALANCE_MAX && balance <= BALANCE_MAX);
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({take_exp, take_ack, take_sent}));

  // SENT QUEUE
  // Runs of a QP stay in PSN order and only the youngest entry of a QP is
  // merged into. No packet is lost: those taken less those passed on are the
  // packets held.
  logic sentq_order_ok;
  logic sentq_open_ok;
  int   sentq_held;
  int   sentq_in_total;
  int   sentq_out_total;

  always_comb begin
    sentq_order_ok = 1'b1;
    sentq_open_ok  = 1'b1;
    sentq_held     = 0;
    for (int e = 0; e < DEPTH; e++) begin
      logic younger;
      younger = 1'b0;
      if (sentq_valid[e]) begin
        sentq_held += int'(sentq_run[e].count);
      end
      for (int f = 0; f < DEPTH; f++) begin
        logic [AW-1:0] age_e;
        logic [AW-1:0] age_f;
        logic [PSN_W-1:0] gap;
        age_e = AW'(e) - sentq_head;
        age_f = AW'(f) - sentq_head;
        gap   = sentq_run[f].psn - sentq_next[e];
        if (sentq_valid[e] && sentq_valid[f] && age_e < age_f &&
            sentq_run[e].qpn == sentq_run[f].qpn) begin
          younger = 1'b1;
          if (sentq_run[e].gen == sentq_run[f].gen && gap >= (PSN_W'(1) << (PSN_W - 1))) begin
            sentq_order_ok = 1'b0;
          end
        end
      end
      if (sentq_open[e] != (sentq_valid[e] && !younger)) begin
        sentq_open_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sentq_in_total  <= 0;
      sentq_out_total <= 0;
    end else begin
      sentq_in_total <= sentq_in_total + int'(sentq_live && sentq_take);
      if (sentq_out_valid && sentq_out_ready) begin
        sentq_out_total <= sentq_out_total + int'(sentq_out_data.count);
      end
    end
  end

  a_sentq_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(sentq_count) <= DEPTH) && (int'(sentq_count) == $countones(
      sentq_valid
  )));
  a_sentq_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sentq_hit));
  a_sentq_merge_or_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      sentq_live && sentq_take |-> (sentq_merge != sentq_alloc));
  a_sentq_refuse_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      sentq_live && !sentq_take && !sweep |-> (int'(sentq_count) == DEPTH) && !sentq_merge);
  a_sentq_run_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      sentq_out_valid |-> (sentq_out_data.count != '0) && (sentq_out_data.count <= RUN_W'(RUN_MAX)));

  // the head is never merged into, so a waiting head does not change
  a_sentq_head_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sentq_out_valid && !sentq_out_ready |=> sentq_out_valid && $stable(
      sentq_out_data
  ));
  a_sentq_head_merge :
  assert property (@(posedge clk) disable iff (!rst_n) !sentq_hit[sentq_head]);

  // A read response entry takes only read responses, and a message run only
  // one-packet messages that are not Reads.
  logic sentq_kind_ok;

  always_comb begin
    sentq_kind_ok = 1'b1;
    for (int e = 0; e < DEPTH; e++) begin
      if (sentq_hit[e] && sentq_merge) begin
        if (sentq_run[e].read_resp != sentq_in_read_resp) begin
          sentq_kind_ok = 1'b0;
        end
        if (!sentq_in_read_resp && (!sentq_in_last || !sentq_run[e].last ||
                                         sentq_in_opcode == OP_READ_REQ)) begin
          sentq_kind_ok = 1'b0;
        end
      end
    end
  end

  a_sentq_kind :
  assert property (@(posedge clk) disable iff (!rst_n) sentq_kind_ok);

  a_sentq_order :
  assert property (@(posedge clk) disable iff (!rst_n) sentq_order_ok);
  a_sentq_open :
  assert property (@(posedge clk) disable iff (!rst_n) sentq_open_ok);
  a_sentq_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
      sentq_held == sentq_in_total - sentq_out_total);

  // RUN LENGTHS
  a_rtq_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rtq_valid |-> (rtq_data.count != '0) && (rtq_data.count <= 9'(WIN)));

  // NOTHING ACCEPTED DURING THE SWEEP
  a_sweep_sent :
  assert property (@(posedge clk) disable iff (!rst_n) sweep |-> !sent_ready);
  a_sweep_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) sweep |-> !cmd_ready);

  // ONE DONE PER COMMAND, TWO CYCLES AFTER ACCEPTANCE
  a_cmd_done :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready |-> ##2 cmd_done);
  a_done_cause :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |-> $past(
      cmd_valid && cmd_ready, 2
  ));

  // QUEUES NEVER REFUSE A PUSH
  a_ack_room :
  assert property (@(posedge clk) disable iff (!rst_n) ack_push |-> ack_push_ready);
  a_resend_room :
  assert property (@(posedge clk) disable iff (!rst_n) resend_push |-> resend_push_ready);
  a_batch_room :
  assert property (@(posedge clk) disable iff (!rst_n) batch_push |-> batch_push_ready);
  a_ctl_room :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_push |-> ctl_push_ready);
  a_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) event_push |-> event_push_ready);
  a_link_room :
  assert property (@(posedge clk) disable iff (!rst_n) link_push |-> link_push_ready);
  a_retire_room :
  assert property (@(posedge clk) disable iff (!rst_n) retire_push |-> retire_push_ready);

  // ACK QUEUE
  function automatic logic plain(nack_e nack, logic sack_present, logic ecn_echo);
    return (nack == NACK_NONE) && !sack_present && !ecn_echo;
  endfunction

  logic [ACK_DEPTH-1:0] ack_twin;  // open entry with a later open entry of its QP and generation
  logic [ACK_DEPTH-1:0] ack_open_bad;  // open entry that is free or not plain

  always_comb begin
    for (int i = 0; i < ACK_DEPTH; i++) begin
      int age;
      age = (i - ackq_rd_ptr + ACK_DEPTH) % ACK_DEPTH;
      ack_twin[i] = 1'b0;
      ack_open_bad[i] = ackq_open[i] &&
          ((age >= ackq_stored) ||
           !plain(ackq_entry[i].nack, ackq_entry[i].sack_present, ackq_entry[i].ecn_echo));
      for (int j = i + 1; j < ACK_DEPTH; j++) begin
        if (ackq_open[i] && ackq_open[j] && (ackq_entry[i].qpn == ackq_entry[j].qpn) &&
            (ackq_entry[i].gen == ackq_entry[j].gen)) begin
          ack_twin[i] = 1'b1;
        end
      end
    end
  end

  a_ack_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) ack_twin == '0);
  a_ack_open_entry :
  assert property (@(posedge clk) disable iff (!rst_n) ack_open_bad == '0);
  a_ack_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ack_count <= ACK_DEPTH) && (ackq_stored <= ack_count) && (ackq_stored + 1 >= ack_count));
  a_ack_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) !verdict_hold |-> ack_push_ready);

  // The count grows by one a cycle at most, so the ACK queue reaches its
  // verdict hold only with the sent stream held, unless the result queues
  // lacked room.
  localparam int ACK_VERDICT_LEVEL = ACK_DEPTH - VERDICT_SLACK - 2;

  a_ack_full_sent_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !sweep && !$past(
      sweep
  ) && (ack_count >= ACK_VERDICT_LEVEL) && $past(
      room
  ) |-> !sent_ready);

  // Every ACK that is not plain leaves unchanged and in the order it came.
  localparam int ORDER_W = $clog2(ACK_DEPTH) + 1;

  item_t               ack_order      [2**ORDER_W];
  logic  [ORDER_W-1:0] ack_order_in;
  logic  [ORDER_W-1:0] ack_order_out;
  logic                ack_push_plain;
  logic                ack_head_plain;

  assign ack_push_plain = plain(
      ack_push_data.nack, ack_push_data.sack_present, ack_push_data.ecn_echo
  );
  assign ack_head_plain = plain(ack_data.nack, ack_data.sack_present, ack_data.ecn_echo);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_order_in  <= '0;
      ack_order_out <= '0;
    end else begin
      if (ack_push && ack_push_ready && !ack_push_plain) begin
        ack_order[ack_order_in] <= ack_push_data;
        ack_order_in <= ack_order_in + ORDER_W'(1);
      end
      if (ack_valid && ack_ready && !ack_head_plain) begin
        ack_order_out <= ack_order_out + ORDER_W'(1);
      end
    end
  end

  a_ack_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_valid && !ack_head_plain |-> (ack_order_in != ack_order_out) &&
      (ack_data == ack_order[ack_order_out]));

  // NO MERGE INTO A LEAVING ACK, NO SATURATED STALE COUNT
  a_ack_fold_leaving :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((ackq_folding | ackq_discarding) & ackq_leaving) == '0);
  a_ack_one_target :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ackq_folding | ackq_discarding));
  a_ack_stale_room :
  assert property (@(posedge clk) disable iff (!rst_n) ackq_discarding != '0 |-> !ackq_target_full);

  // MERGES ONLY IN REACH
  // An entry that took a merge or a stale count must reach the window at or
  // before next, whatever its PSN. The window takes an ACK in its second
  // stage two cycles after the pop.
  localparam logic [PSN_W-1:0] ACK_HALF = PSN_W'(1) << (PSN_W - 1);

  logic [REACH_DEPTH-1:0] reach_twin;
  mask_t ack_merged;
  logic [1:0] merged_pop;
  logic [PSN_W-1:0] beyond;

  always_comb begin
    reach_twin = '0;
    for (int i = 0; i < REACH_DEPTH; i++) begin
      for (int j = i + 1; j < REACH_DEPTH; j++) begin
        if (reach_valid[i] && reach_valid[j] && (reach_qpn[i] == reach_qpn[j])) begin
          reach_twin[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_merged <= '0;
      merged_pop <= '0;
    end else begin
      for (int i = 0; i < ACK_DEPTH; i++) begin
        if (ackq_alloc && ackq_wr_ptr == i) begin
          ack_merged[i] <= 1'b0;
        end else if (ackq_folding[i] || ackq_discarding[i]) begin
          ack_merged[i] <= 1'b1;
        end
      end
      merged_pop <= {merged_pop[0], ack_valid && ack_ready && ack_merged[ackq_rd_ptr]};
    end
  end

  assign beyond = window_ack_psn - window_next;

  a_reach_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) reach_twin == '0);
  a_ack_merge_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ackq_folding | ackq_discarding) != '0 |-> ackq_in_reach);
  a_ack_merged_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      merged_pop[1] && window_ack_live |-> (beyond == '0) || (beyond >= ACK_HALF));

  // QUEUED CREDIT NEVER MOVES BACK
  logic [MSN_W-1:0] ack_credit_past[ACK_DEPTH];
  mask_t ack_entry_kept;  // held last cycle and not written by a new ACK
  mask_t ack_credit_back;

  always_ff @(posedge clk) begin
    for (int i = 0; i < ACK_DEPTH; i++) begin
      int age;
      age = (i - ackq_rd_ptr + ACK_DEPTH) % ACK_DEPTH;
      ack_credit_past[i] <= ackq_entry[i].credit;
      ack_entry_kept[i] <= rst_n && (age < ackq_stored) && !ackq_leaving[i] &&
          !(ackq_alloc && ackq_wr_ptr == i);
    end
  end

  always_comb begin
    for (int i = 0; i < ACK_DEPTH; i++) begin
      logic [MSN_W-1:0] moved;
      moved = ackq_entry[i].credit - ack_credit_past[i];
      ack_credit_back[i] = ack_entry_kept[i] && (moved >= (MSN_W'(1) << (MSN_W - 1)));
    end
  end

  a_ack_credit_forward :
  assert property (@(posedge clk) disable iff (!rst_n) ack_credit_back == '0);

  // AN ACK WAITS FOR THE SENT ENTRIES OF ITS QP QUEUED BEFORE IT
  // Each entry is stamped with the cycle of its allocation, and each ACK
  // entry with the push cycle of the newest ACK folded into it. A sent entry
  // allocated in the push cycle counts as queued before the ACK.
  longint stamp_now;
  longint sent_stamp[DEPTH];
  longint ack_stamp[ACK_DEPTH];
  logic sent_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp_now <= 0;
    end else begin
      stamp_now <= stamp_now + 1;
      if (sentq_take && sentq_alloc) begin
        sent_stamp[sentq_tail] <= stamp_now;
      end
      for (int i = 0; i < ACK_DEPTH; i++) begin
        if ((ackq_alloc && ackq_wr_ptr == i) || ackq_folding[i]) begin
          ack_stamp[i] <= stamp_now - 1;
        end
      end
    end
  end

  always_comb begin
    sent_ahead = 1'b0;
    for (int e = 0; e < DEPTH; e++) begin
      if (sentq_valid[e] && (sentq_run[e].qpn == ack_data.qpn) &&
          (sent_stamp[e] <= ack_stamp[ackq_rd_ptr])) begin
        sent_ahead = 1'b1;
      end
    end
  end

  a_ack_after_sent :
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid && ack_ready |-> !sent_ahead);

  // WINDOW RECORD
  // The closed form of a sent run relies on both bounds.
  logic [PSN_W-1:0] record_span;
  logic [MSN_W-1:0] record_open;

  assign record_span = record_next - record_una;
  assign record_open = record_top - record_head;

  a_win_span :
  assert property (@(posedge clk) disable iff (!rst_n) win_write |-> record_span <= PSN_W'(WIN));
  a_win_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_write |-> record_open <= MSN_W'(MSG_WIN));
  a_win_credit_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_applied |-> (credit_after - credit_before) < (MSN_W'(1) << (MSN_W - 1)));
  // An armed QP is on the wheel at a slot no later than its deadline, both
  // counted from the slot after the current one.
  a_armed_linked :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_write && record_armed |-> record_linked &&
      SLOT_NUM_W'(record_slot - now_slot - 1'b1) >= SLOT_NUM_W'(record_link_slot - now_slot - 1'b1));
  a_read_run_no_message :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_run |-> !read_run_msg_we && (top_after == top_before));

  c_ack_merge :
  cover property (@(posedge clk) disable iff (!rst_n) ackq_merge);
  c_ack_stale :
  cover property (@(posedge clk) disable iff (!rst_n) ackq_discarding != '0);
  c_ack_stale_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) ackq_stale_alloc);
  c_ack_wait :
  cover property (@(posedge clk) disable iff (!rst_n) ackq_stored != 0 && !ack_valid);
  c_ack_met_leaving :
  cover property (@(posedge clk) disable iff (!rst_n) ackq_met_leaving);
  c_ack_close :
  cover property (@(posedge clk) disable iff (!rst_n) ackq_close);
  c_ack_out_close :
  cover property (@(posedge clk) disable iff (!rst_n) ackq_out_close);
  c_ack_merged_window :
  cover property (@(posedge clk) disable iff (!rst_n) merged_pop[1] && window_ack_live);
  c_reach_replace :
  cover property (@(posedge clk) disable iff (!rst_n) reach_replace);
  c_ack_two_drops :
  cover property (@(posedge clk) disable iff (!rst_n) drop_stale != '0 && drop_ack);

  // SCOREBOARD POOL LOW-WATER MARK
  // The mark spans resets, so it is set once at time zero rather than by a reset.
  int pool_low;

  initial pool_low = BOARDS;

  a_pool_bound :
  assert property (@(posedge clk) disable iff (!rst_n || sweep) pool_free <= BOARDS);

  always @(posedge clk) begin
    if (rst_n && !sweep && pool_free < pool_low) begin
      pool_low <= pool_free;
    end
  end

  final $display("POOL %m.scoreboards low-water %0d of %0d", pool_low, BOARDS);

  // COVER POINTS
  // A gap NACK that arrives after an expiry has resent its PSN finds the PSN
  // behind the cursor. An expiry offered with a gap NACK of the same QP is taken first.
  c_nack_after_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) gap_nack_taken && gap_behind_cursor);
  c_expiry_meets_nack :
  cover property (@(posedge clk) disable iff (!rst_n) expiry_meets_ack && ack_nack == NACK_GAP);
  c_drop_ack_window :
  cover property (@(posedge clk) disable iff (!rst_n) ack_window_drop);
  c_retry_limit :
  cover property (@(posedge clk) disable iff (!rst_n) retry_limit);
  c_scoreboard_pool_empty :
  cover property (@(posedge clk) disable iff (!rst_n) !sweep && pool_free == 0);
  c_reset_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      window_cmd && window_cmd_op == CMD_QP_MODIFY && cmd_to_reset && window_busy);
  c_sentq_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(sentq_count) == DEPTH);
  c_sentq_long_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      sentq_out_valid && sentq_out_ready && sentq_out_data.count == RUN_W'(RUN_MAX));
  c_sentq_read_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      sentq_out_valid && sentq_out_ready && sentq_out_data.read_resp && sentq_out_data.count > 1);
  c_expiry_relink :
  cover property (@(posedge clk) disable iff (!rst_n) expiry_relink);
  c_link_front :
  cover property (@(posedge clk) disable iff (!rst_n) link_front);
  c_destroy_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      window_cmd && window_cmd_op == CMD_QP_DESTROY && window_busy);

endmodule
