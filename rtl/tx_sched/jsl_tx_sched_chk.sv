// Assertions on the send scheduler ports.
module jsl_tx_sched_chk
  import jsl_pkg::*;
  import jsl_tx_sched_pkg::*;
#(
    parameter  int QPS    = QP_NUM,
    parameter  int SLOTS  = TXBUF_SLOTS,
    parameter  int RDJOBS = RDJOB_NUM,
    parameter  int TAGS   = 16,
    localparam int QW     = $clog2(QPS),
    localparam int SW     = $clog2(SLOTS),
    localparam int TAG_W  = $clog2(TAGS)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic     [                 5:0]                 steer_bit,
    input logic                                            cmd_valid,
    input logic                                            cmd_ready,
    input logic                                            cmd_done,
    /* verilator lint_off UNUSEDSIGNAL */  // op, QP, generation and target state only
    input cmd_t                                            cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                            pkt_valid,
    input logic                                            pkt_ready,
    input tx_pkt_t                                         pkt,
    input logic                                            sent_valid,
    input logic                                            sent_ready,
    input sent_t                                           sent,
    input logic                                            open_valid,
    input logic                                            open_ready,
    input msgopen_t                                        open,
    input logic                                            job_valid,
    input logic                                            job_ready,
    input ctx_op_t                                         job,
    input logic                                            txbuf_req,
    input logic                                            txbuf_rsp,
    input logic     [      HOST_PORTS-1:0]                 wqe_ar_valid,
    input logic     [      HOST_PORTS-1:0]                 wqe_ar_ready,
    input axi_req_t [      HOST_PORTS-1:0]                 wqe_ar,
    input logic     [      HOST_PORTS-1:0]                 pay_ar_valid,
    input logic     [      HOST_PORTS-1:0]                 pay_ar_ready,
    input axi_req_t [      HOST_PORTS-1:0]                 pay_ar,
    input logic     [      HOST_PORTS-1:0]                 wqe_r_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the tag bits only
    input logic     [      HOST_PORTS-1:0][AXI_USER_W-1:0] wqe_r_user,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [      HOST_PORTS-1:0]                 wqe_r_err,
    input logic     [      HOST_PORTS-1:0]                 pay_r_err,
    // read job records
    input logic                                            jobs_ready,
    input logic                                            job_alloc,
    input logic     [         RDJOB_W-1:0]                 job_alloc_id,
    input logic                                            job_accept,
    input logic                                            job_retire,
    input logic     [         RDJOB_W-1:0]                 job_verdict_id,
    input logic     [           QPN_W-1:0]                 job_verdict_qpn,
    input logic                                            job_return,
    input logic     [         RDJOB_W-1:0]                 job_return_id,
    input logic                                            job_list_space,
    input logic     [$clog2(RDJOBS+1)-1:0]                 job_list_count,
    input logic                                            run_push,
    input logic                                            run_pop,
    input logic     [$clog2(RDJOBS+5)-1:0]                 run_count,
    input logic                                            slots_cleared,
    input logic     [           JSLOT_W:0]                 slot_jobs,
    // wake queue
    input logic                                            rdy_push_own,
    input logic     [              QW-1:0]                 rdy_own_qpn,
    input logic                                            rdy_push_wake,
    input logic     [              QW-1:0]                 rdy_wake_qpn,
    input logic                                            rdy_pop,
    input logic     [              QW-1:0]                 rdy_pop_qpn,
    // chunk waiters
    input logic                                            chunk_wait,
    input logic                                            chunk_wait_space,
    input logic                                            chunk_wake,
    input logic                                            chunk_wake_ready,
    input logic                                            chunk_offer,
    input logic                                            chunk_taken,
    input logic                                            chunk_owned,
    input logic                                            decided,
    input logic     [              QW-1:0]                 decided_qpn,
    input logic     [              QW-1:0]                 chunk_wake_qpn,
    input logic     [              QW-1:0]                 owner_qpn,
    // tag pool
    input logic                                            tag_take,
    input logic                                            tag_release,
    input logic     [             TAG_W:0]                 tags_used,
    input logic     [            TAGS-1:0]                 tag_live,
    input logic     [           TAG_W-1:0]                 alloc_tag,
    input logic     [           TAG_W-1:0]                 release_tag,
    input logic     [           QPN_W-1:0]                 take_qpn,
    input logic                                            tag_pick,
    input logic     [           TAG_W-1:0]                 pick_tag,
    input logic                                            pick_last,
    // QP-order release
    input logic                                            pkt_build,
    input logic     [              SW-1:0]                 build_slot,
    input logic     [              QW-1:0]                 build_qpn,
    input logic                                            pkt_release,
    input logic     [              SW-1:0]                 release_slot,
    input logic     [           SLOTS-1:0]                 release_grant,
    input logic     [           SLOTS-1:0]                 release_ahead,
    input logic     [           SLOTS-1:0]                 slot_pend,
    input logic     [           SLOTS-1:0]                 slot_pred_valid,
    input logic     [           SLOTS-1:0][        SW-1:0] slot_pred,
    input logic     [           SLOTS-1:0][        QW-1:0] slot_qpn,
    input logic     [           SLOTS-1:0]                 build_tail_hits,
    input logic                                            desc_valid,
    input logic                                            out_space
);

  // STREAM HOLD
  a_pkt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid && !pkt_ready |=> pkt_valid && $stable(
      pkt
  ));
  a_sent_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid && !sent_ready |=> sent_valid && $stable(
      sent
  ));
  a_open_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid && !open_ready |=> open_valid && $stable(
      open
  ));
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job
  ));

  // PACKET FIELDS
  a_pkt_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid |-> pkt.has_payload == (pkt.pay_len != '0) && pkt.pay_len <= PAYLEN_W'(MTU_MAX));
  a_pkt_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid |-> pkt.th.flags[FLAG_ACKREQ] == pkt.th.flags[FLAG_LAST]);
  a_read_req_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid && pkt.th.opcode == OP_READ_REQ |-> !pkt.has_payload);
  a_sent_resend :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid |-> sent.read_resp == (sent.opcode == OP_READ_RESP));
  a_job_kind :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job.kind inside {CTX_JOB_FREE, CTX_JOB_SENT});

  // TX BUFFER LATENCY
  logic rst_q;
  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  a_txbuf_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      txbuf_req |-> ##TXBUF_LAT txbuf_rsp);

  // HOST READS
  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_port
    a_wqe_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        wqe_ar_valid[port] && !wqe_ar_ready[port] |=> wqe_ar_valid[port] && $stable(
        wqe_ar[port]
    ));
    a_pay_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        pay_ar_valid[port] && !pay_ar_ready[port] |=> pay_ar_valid[port] && $stable(
        pay_ar[port]
    ));
    a_wqe_burst :
    assert property (@(posedge clk) disable iff (!rst_n)
        wqe_ar_valid[port] |-> wqe_ar[port].len < 8'(AXI_RD_MAX_BEATS) &&
        13'(wqe_ar[port].addr[11:0]) + 13'((int'(wqe_ar[port].len) + 1) * AXI_BEAT_BYTES) <= 13'd4096 &&
        wqe_ar[port].addr[steer_bit] == 1'(port));
    a_pay_burst :
    assert property (@(posedge clk) disable iff (!rst_n)
        pay_ar_valid[port] |-> pay_ar[port].len < 8'(AXI_RD_MAX_BEATS) &&
        13'(pay_ar[port].addr[11:0]) + 13'((int'(pay_ar[port].len) + 1) * AXI_BEAT_BYTES) <= 13'd4096 &&
        pay_ar[port].addr[steer_bit] == 1'(port));
  end

  // ONE DONE PER COMMAND
  logic cmd_open;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_open <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      cmd_open <= 1'b1;
    end else if (cmd_done) begin
      cmd_open <= 1'b0;
    end
  end

  a_done_after_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |-> cmd_open);
  a_no_ready_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_open |-> !cmd_ready);


  // NO OPEN AFTER A RESTART
  // Once a restart of a QP is taken, no WQE fetched for an earlier incarnation
  // opens. The last restart taken is kept.
  logic             restart_taken;
  logic             restart_now;
  logic [QPN_W-1:0] restart_qpn;
  logic [GEN_W-1:0] restart_gen;
  logic [GEN_W-1:0] open_age;

  assign restart_now = cmd_valid && cmd_ready && restarts_qp(cmd.op, cmd.cfg.state);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_taken <= 1'b0;
    end else if (restart_now) begin
      restart_taken <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (restart_now) begin
      restart_qpn <= cmd.qpn;
      restart_gen <= cmd.gen;
    end
  end

  assign open_age = open.gen - restart_gen;

  a_no_open_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid && !open.mark && restart_taken && open.qpn == restart_qpn |-> !open_age[GEN_W-1]);

  // READ JOB RECORDS
  // A record is held from its allocation to the engine's return, and the
  // free list and the held records always make up the pool.
  logic [          RDJOBS-1:0] job_held;
  logic [$clog2(RDJOBS+1)-1:0] held_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_held   <= '0;
      held_count <= '0;
    end else begin
      if (job_alloc) begin
        job_held[job_alloc_id] <= 1'b1;
      end
      if (job_return) begin
        job_held[job_return_id] <= 1'b0;
      end
      held_count <= held_count + ($clog2(
          RDJOBS + 1
      ))'(job_alloc) - ($clog2(
          RDJOBS + 1
      ))'(job_return);
    end
  end

  a_job_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) job_alloc |-> !job_held[job_alloc_id]);
  a_job_return_held :
  assert property (@(posedge clk) disable iff (!rst_n) job_return |-> job_held[job_return_id]);
  a_job_return_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_return |-> job_list_space);
  a_job_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobs_ready |-> int'(job_list_count) + int'(held_count) == RDJOBS);

  // A record accepted and neither retired nor returned is still owed by its QP.
  // The pool count above includes it, so a record that a restart leaves behind
  // is seen here: once a restart is done, the QP owes no record.
  logic [RDJOBS-1:0]            job_owed;
  logic [RDJOBS-1:0][QPN_W-1:0] job_owner;
  logic                         restart_open;
  logic                         owed_by_restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_owed <= '0;
    end else begin
      if (job_retire) begin
        job_owed[job_verdict_id] <= 1'b0;
      end
      if (job_return) begin
        job_owed[job_return_id] <= 1'b0;
      end
      if (job_accept) begin
        job_owed[job_verdict_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      job_owner[job_verdict_id] <= job_verdict_qpn;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_open <= 1'b0;
    end else if (restart_now) begin
      restart_open <= 1'b1;
    end else if (cmd_done) begin
      restart_open <= 1'b0;
    end
  end

  always_comb begin
    owed_by_restart = 1'b0;
    for (int record = 0; record < RDJOBS; record++) begin
      if (job_owed[record] && job_owner[record] == restart_qpn) begin
        owed_by_restart = 1'b1;
      end
    end
  end

  a_job_restart_owes :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done && restart_open |-> !owed_by_restart);

  // The runnable queue is as deep as the pool and is pushed without a room check.
  a_run_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_push && !run_pop |-> int'(run_count) < RDJOBS);

  // Only RTS holds read jobs, and a move to ERROR or a destroy returns them, so a
  // command that clears the job slots finds none.
  a_slots_empty_at_clear :
  assert property (@(posedge clk) disable iff (!rst_n) slots_cleared |-> slot_jobs == '0);

  // WAKE QUEUE
  // A QP is in the ready queues at most once.
  logic [QPS-1:0] in_queue;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_queue <= '0;
    end else begin
      if (rdy_pop) begin
        in_queue[rdy_pop_qpn] <= 1'b0;
      end
      if (rdy_push_own) begin
        in_queue[rdy_own_qpn] <= 1'b1;
      end
      if (rdy_push_wake) begin
        in_queue[rdy_wake_qpn] <= 1'b1;
      end
    end
  end

  a_rdy_pop_queued :
  assert property (@(posedge clk) disable iff (!rst_n) rdy_pop |-> in_queue[rdy_pop_qpn]);
  a_rdy_own_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdy_push_own |-> !in_queue[rdy_own_qpn] || rdy_pop && rdy_pop_qpn == rdy_own_qpn);
  a_rdy_wake_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdy_push_wake |-> !in_queue[rdy_wake_qpn] || rdy_pop && rdy_pop_qpn == rdy_wake_qpn);
  a_rdy_one_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdy_push_own && rdy_push_wake |-> rdy_own_qpn != rdy_wake_qpn);

  // CHUNK WAITERS
  // A QP joins only with room, and while the pool grants to no owner, one waiter
  // at a time is woken for the chunk on offer. The owner of a grant is woken
  // ahead of the waiters.
  logic          offer_out;
  logic [QW-1:0] offer_qpn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_out <= 1'b0;
    end else if (chunk_wake && chunk_wake_ready && !chunk_owned) begin
      offer_out <= 1'b1;
    end else if (chunk_taken || decided && decided_qpn == offer_qpn) begin
      offer_out <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_wake && chunk_wake_ready && !chunk_owned) begin
      offer_qpn <= chunk_wake_qpn;
    end
  end

  a_chunk_wait_room :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_wait |-> chunk_wait_space);
  a_chunk_wake_cause :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_wake |-> chunk_owned || chunk_offer);
  a_chunk_one_offer :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_wake && !chunk_owned |-> !offer_out);

  // the first wake under a new grant names its owner
  logic          owner_seen;
  logic [QW-1:0] owner_seen_qpn;

  always_ff @(posedge clk) begin
    if (!rst_n || !chunk_owned) begin
      owner_seen <= 1'b0;
    end else if (chunk_wake && chunk_wake_ready && chunk_wake_qpn == owner_qpn) begin
      owner_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (chunk_wake && chunk_wake_ready && chunk_wake_qpn == owner_qpn) begin
      owner_seen_qpn <= owner_qpn;
    end
  end

  a_chunk_owner_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      chunk_wake && chunk_owned && !(owner_seen && owner_seen_qpn == owner_qpn) |->
      chunk_wake_qpn == owner_qpn);

  // TAG POOL
  // A tag is taken only while free, given back only while held, and beats
  // come back only for held tags. The count is that of the held tags.
  a_tags_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(tags_used) == $countones(tag_live));
  a_tag_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) tag_take |-> !tag_live[alloc_tag]);
  a_tag_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) tag_release |-> tag_live[release_tag]);

  // A QP has at most two batches out, and a batch is read only after every
  // batch of its QP taken before it has been read whole.
  logic [TAGS-1:0][QPN_W-1:0] tag_owner;
  logic [TAGS-1:0]            unread;
  logic [TAGS-1:0][ TAGS-1:0] older;
  logic [TAGS-1:0]            take_same;
  logic [TAGS-1:0]            take_older;
  logic                       last_pick;

  assign last_pick = tag_pick && pick_last;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      take_same[t] = tag_live[t] && tag_owner[t] == take_qpn;
      take_older[t] = unread[t] && tag_owner[t] == take_qpn &&
          !(last_pick && pick_tag == TAG_W'(t));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unread <= '0;
      older  <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (last_pick) begin
          older[t][pick_tag] <= 1'b0;
        end
      end
      if (last_pick) begin
        unread[pick_tag] <= 1'b0;
      end
      if (tag_take) begin
        unread[alloc_tag] <= 1'b1;
        older[alloc_tag]  <= take_older;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_take) begin
      tag_owner[alloc_tag] <= take_qpn;
    end
  end

  a_tag_two_per_qp :
  assert property (@(posedge clk) disable iff (!rst_n) tag_take |-> $countones(take_same) < 2);
  a_tag_pick_held :
  assert property (@(posedge clk) disable iff (!rst_n) tag_pick |-> tag_live[pick_tag] && unread[pick_tag]);
  a_tag_pick_order :
  assert property (@(posedge clk) disable iff (!rst_n) tag_pick |-> older[pick_tag] == '0);

  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_tag
    a_tag_beat_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        wqe_r_valid[port] |-> tag_live[wqe_r_user[port][TAG_W-1:0]]);
  end

  // QP-ORDER RELEASE
  // A slot is released only while built and unreleased, and never ahead of an
  // older built slot of its QP.
  logic [SLOTS-1:0]         held;
  logic [SLOTS-1:0][QW-1:0] held_qpn;
  logic [SLOTS-1:0][  31:0] held_order;
  logic [     31:0]         build_count;
  logic                     older_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held        <= '0;
      build_count <= '0;
    end else begin
      if (pkt_release) begin
        held[release_slot] <= 1'b0;
      end
      if (pkt_build) begin
        held[build_slot] <= 1'b1;
        build_count      <= build_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pkt_build) begin
      held_qpn[build_slot]   <= build_qpn;
      held_order[build_slot] <= build_count;
    end
  end

  always_comb begin
    older_held = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (held[slot] && held_qpn[slot] == held_qpn[release_slot] &&
          held_order[slot] < held_order[release_slot]) begin
        older_held = 1'b1;
      end
    end
  end

  a_build_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_build |-> !held[build_slot]);
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_release |-> held[release_slot]);
  a_release_qp_order :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_release |-> !older_held);

  // The release's own state: a one-hot grant that matches its index, a round
  // robin mask of the slots above the last pick, one tail per QP, and links
  // only to a pending slot of the same QP.
  logic [SLOTS-1:0] above_release;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      above_release[slot] = slot > int'(release_slot);
    end
  end

  a_release_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_release |-> $onehot(
      release_grant
  ) && release_grant[release_slot]);
  a_release_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_release |=> release_ahead == $past(
      above_release
  ));
  a_build_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_build |-> $onehot0(build_tail_hits));
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> out_space);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_link
    a_pred_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_pend[slot] && slot_pred_valid[slot] |->
        slot_pend[slot_pred[slot]] && slot_qpn[slot_pred[slot]] == slot_qpn[slot]);
  end


  // COVER POINTS
  c_wqe_read_error_port0 :
  cover property (@(posedge clk) disable iff (!rst_n) wqe_r_err[0]);
  c_wqe_read_error_port1 :
  cover property (@(posedge clk) disable iff (!rst_n) wqe_r_err[1]);
  c_payload_read_error_port0 :
  cover property (@(posedge clk) disable iff (!rst_n) pay_r_err[0]);
  c_payload_read_error_port1 :
  cover property (@(posedge clk) disable iff (!rst_n) pay_r_err[1]);

endmodule
