// Send scheduler and segmenter with the TX payload buffer.
module jsl_tx_sched
  import jsl_pkg::*;
#(
    parameter int QPS    = QP_NUM,
    parameter int SLOTS  = TXBUF_SLOTS,
    parameter int RDJOBS = RDJOB_NUM
) (
    input logic                clk,
    input logic                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the steering bit is read
    input cfg_t                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
          jsl_cmd_if.unit      cmd,
          jsl_stream_if.dst    sq_db,                      // sq_db_t
          jsl_axi_rd_if.client wqe_rd       [HOST_PORTS],
          jsl_axi_rd_if.client pay_rd       [HOST_PORTS],
          jsl_lookup_if.client path,                       // path_req_t, path_rsp_t
          jsl_stream_if.src    tx_pkt,                     // tx_pkt_t
          jsl_lookup_if.server txbuf_rd,                   // txbuf_req_t, txbuf_rsp_t
          jsl_event_if.dst     txbuf_free,                 // logic [SLOT_W-1:0]
          jsl_stream_if.src    sent,                       // sent_t
          jsl_event_if.dst     ackinfo,                    // ackinfo_t
          jsl_stream_if.dst    rtq,                        // rtq_t
          jsl_stream_if.dst    tx_chunk,                   // chunk_t
          jsl_event_if.src     tx_chunk_free,              // chunk_t
          jsl_stream_if.src    msgopen,                    // msgopen_t
          jsl_stream_if.dst    tx_retire,                  // retire_t
          jsl_event_if.src     rdtab_wr,                   // rdtab_t
          jsl_stream_if.src    rdjob,                      // rdjob_t
          jsl_bcast_if.dst     verdict,                    // verdict_t
          jsl_stream_if.src    op_job,                     // ctx_op_t
          jsl_event_if.src     qp_err,                     // qp_err_t
    input logic                pool_short,
          jsl_event_if.dst     tx_owner,                   // logic [QPN_W-1:0], level
          jsl_event_if.src     tx_want                     // logic [QPN_W-1:0]
);

  import jsl_tx_sched_pkg::*;

  localparam int QW = $clog2(QPS);
  localparam int CHUNKS = CHUNK_NUM;

  // ENGINE
  logic                        halt_clr;
  logic                        halt_set;
  logic       [QW-1:0]         halt_qpn;
  logic                        restarted;
  logic                        reclaim_busy;
  logic                        fetch_err_valid;
  qp_err_t                     fetch_err;
  logic                        jobs_ready;
  logic                        pkt_ready;
  logic                        pop_valid;
  logic       [QW-1:0]         pop_qpn;
  logic                        pop_ready;
  logic                        requeue;
  logic       [QW-1:0]         requeue_qpn;
  logic                        ack_wake;
  logic       [QW-1:0]         ack_wake_qpn;
  logic                        retire_wake;
  logic                        retire_wake_ready;
  logic       [QW-1:0]         retire_wake_qpn;
  logic                        db_wake;
  logic                        db_wake_ready;
  logic       [QW-1:0]         db_wake_qpn;
  logic                        db_wake_fetching;
  logic                        park;
  logic                        chunk_wait;
  logic                        chunk_wait_space;
  logic                        chunk_wake;
  logic                        chunk_wake_ready;
  logic       [QW-1:0]         chunk_wake_qpn;
  logic       [QW-1:0]         park_qpn;
  logic       [   2:1]         stage_valid;
  logic       [   2:1][QW-1:0] stage_qpn;
  logic                        run_valid;
  job_run_t                    run;
  logic                        run_ready;
  logic                        free_valid;
  job_free_t                   free;
  logic       [   3:0]         free_level;
  logic                        pkt_valid;
  pkt_job_t                    pkt;
  logic       [   3:0]         pkt_level;
  logic                        fetch_valid;
  fetch_req_t                  fetch;
  logic       [   2:0]         fetch_level;
  logic                        done_valid;
  logic                        done_ready;
  logic       [QW-1:0]         done_qpn;
  logic                        wqe_wr_valid;
  wqe_wr_t                     wqe_wr;

  jsl_tx_sched_engine #(
      .QPS   (QPS),
      .CHUNKS(CHUNKS)
  ) u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd              (cmd),
      .sq_db            (sq_db),
      .tx_retire        (tx_retire),
      .rtq              (rtq),
      .ackinfo          (ackinfo),
      .tx_chunk         (tx_chunk),
      .tx_chunk_free    (tx_chunk_free),
      .units_ready      (jobs_ready && pkt_ready),
      .pop_valid        (pop_valid),
      .pop_qpn          (pop_qpn),
      .pop_ready        (pop_ready),
      .requeue          (requeue),
      .requeue_qpn      (requeue_qpn),
      .ack_wake         (ack_wake),
      .ack_wake_qpn     (ack_wake_qpn),
      .retire_wake      (retire_wake),
      .retire_wake_ready(retire_wake_ready),
      .retire_wake_qpn  (retire_wake_qpn),
      .db_wake          (db_wake),
      .db_wake_ready    (db_wake_ready),
      .db_wake_qpn      (db_wake_qpn),
      .db_wake_fetching (db_wake_fetching),
      .park             (park),
      .park_qpn         (park_qpn),
      .stage_valid      (stage_valid),
      .stage_qpn        (stage_qpn),
      .pool_short       (pool_short),
      .tx_owner_valid   (tx_owner.valid),
      .tx_owner_qpn     (tx_owner.data),
      .tx_want_valid    (tx_want.valid),
      .tx_want_qpn      (tx_want.data),
      .chunk_wait       (chunk_wait),
      .chunk_wait_space (chunk_wait_space),
      .run_valid        (run_valid),
      .run              (run),
      .run_ready        (run_ready),
      .free_valid       (free_valid),
      .free             (free),
      .free_level       (free_level),
      .pkt_valid        (pkt_valid),
      .pkt              (pkt),
      .pkt_level        (pkt_level),
      .fetch_valid      (fetch_valid),
      .fetch            (fetch),
      .fetch_level      (fetch_level),
      .fetch_done       (done_valid && done_ready),
      .fetch_done_qpn   (done_qpn),
      .fetch_done_err   (fetch_err_valid),
      .halt_clr         (halt_clr),
      .halt_set         (halt_set),
      .halt_qpn         (halt_qpn),
      .restarted        (restarted),
      .reclaim_busy     (reclaim_busy),
      .lane_wr_valid    (wqe_wr_valid),
      .lane_wr_idx      (wqe_wr.cnt_idx),
      .lane_wr          (wqe_wr.lane)
  );

  // READY QUEUE
  jsl_tx_sched_rdyq #(
      .QPS(QPS)
  ) u_rdyq (
      .clk              (clk),
      .rst_n            (rst_n),
      .requeue          (requeue),
      .requeue_qpn      (requeue_qpn),
      .ack_wake         (ack_wake),
      .ack_wake_qpn     (ack_wake_qpn),
      .retire_wake      (retire_wake),
      .retire_wake_ready(retire_wake_ready),
      .retire_wake_qpn  (retire_wake_qpn),
      .fetch_wake       (done_valid),
      .fetch_wake_ready (done_ready),
      .fetch_wake_qpn   (done_qpn),
      .db_wake          (db_wake),
      .db_wake_ready    (db_wake_ready),
      .db_wake_qpn      (db_wake_qpn),
      .db_wake_fetching (db_wake_fetching),
      .chunk_wake       (chunk_wake),
      .chunk_wake_ready (chunk_wake_ready),
      .chunk_wake_qpn   (chunk_wake_qpn),
      .park             (park),
      .park_qpn         (park_qpn),
      .stage_valid      (stage_valid),
      .stage_qpn        (stage_qpn),
      .pop_valid        (pop_valid),
      .pop_ready        (pop_ready),
      .pop_qpn          (pop_qpn)
  );

  // SEND CHUNK WAITERS
  jsl_tx_sched_chunkq #(
      .QPS(QPS)
  ) u_chunkq (
      .clk        (clk),
      .rst_n      (rst_n),
      .wait_valid (chunk_wait),
      .wait_qpn   (park_qpn),
      .wait_space (chunk_wait_space),
      .chunk_free (tx_chunk.valid),
      .chunk_taken(tx_chunk.valid && tx_chunk.ready),
      .owner_valid(tx_owner.valid),
      .owner_qpn  (tx_owner.data[QW-1:0]),
      .decided    (stage_valid[2]),
      .decided_qpn(stage_qpn[2]),
      .wake_valid (chunk_wake),
      .wake_ready (chunk_wake_ready),
      .wake_qpn   (chunk_wake_qpn)
  );

  // WQE FETCH
  jsl_stream_if #(.T(msgopen_t)) fetch_open ();

  jsl_tx_sched_fetch #(
      .QPS(QPS)
  ) u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .steer_bit   (cfg.steer_bit),
      .req_valid   (fetch_valid),
      .req         (fetch),
      .req_level   (fetch_level),
      .wqe_rd      (wqe_rd),
      .wqe_wr_valid(wqe_wr_valid),
      .wqe_wr      (wqe_wr),
      .msgopen     (fetch_open),
      .rdtab_wr    (rdtab_wr),
      .done_valid  (done_valid),
      .done_qpn    (done_qpn),
      .done_ready  (done_ready),
      .err_valid   (fetch_err_valid),
      .err         (fetch_err),
      .restart     (restarted),
      .restart_qpn (halt_qpn)
  );

  // READ JOBS
  logic                          rec_re;
  logic     [$clog2(RDJOBS)-1:0] rec_raddr;
  job_rec_t                      rec_rdata;

  jsl_tx_sched_jobs #(
      .QPS   (QPS),
      .RDJOBS(RDJOBS)
  ) u_jobs (
      .clk         (clk),
      .rst_n       (rst_n),
      .rdjob       (rdjob),
      .verdict     (verdict),
      .op_job      (op_job),
      .init_done   (jobs_ready),
      .run_valid   (run_valid),
      .run         (run),
      .run_ready   (run_ready),
      .free_valid  (free_valid),
      .free        (free),
      .free_level  (free_level),
      .rec_re      (rec_re),
      .rec_raddr   (rec_raddr),
      .rec_rdata   (rec_rdata),
      .reclaim     (restarted),
      .reclaim_qpn (halt_qpn),
      .reclaim_busy(reclaim_busy)
  );

  // PACKETS
  logic     pkt_err_valid;
  qp_err_t  pkt_err;
  logic     mark_valid;
  msgopen_t mark;
  logic     mark_ready;

  jsl_tx_sched_pkt #(
      .QPS   (QPS),
      .SLOTS (SLOTS),
      .CHUNKS(CHUNKS),
      .RDJOBS(RDJOBS)
  ) u_pkt (
      .clk         (clk),
      .rst_n       (rst_n),
      .steer_bit   (cfg.steer_bit),
      .init_done   (pkt_ready),
      .job_valid   (pkt_valid),
      .job         (pkt),
      .job_level   (pkt_level),
      .path        (path),
      .wqe_wr_valid(wqe_wr_valid),
      .wqe_wr_idx  (wqe_wr.cnt_idx),
      .wqe_wr      (wqe_wr.wqe),
      .rec_re      (rec_re),
      .rec_raddr   (rec_raddr),
      .rec_rdata   (rec_rdata),
      .pay_rd      (pay_rd),
      .txbuf_rd    (txbuf_rd),
      .txbuf_free  (txbuf_free),
      .tx_pkt      (tx_pkt),
      .sent        (sent),
      .err_valid   (pkt_err_valid),
      .err         (pkt_err),
      .err_ready   (!fetch_err_valid),
      .halt_clr    (halt_clr),
      .halt_set    (halt_set),
      .restart     (restarted),
      .halt_qpn    (halt_qpn),
      .mark_valid  (mark_valid),
      .mark        (mark),
      .mark_ready  (mark_ready)
  );

  // MESSAGE OPENS AND MARKS
  // A mark waits behind an open already offered, so the stream holds.
  logic offer_held;
  logic held_mark;
  logic pick_mark;

  assign pick_mark = offer_held ? held_mark : mark_valid;
  assign msgopen.valid = pick_mark ? mark_valid : fetch_open.valid;
  assign msgopen.data = pick_mark ? mark : fetch_open.data;
  assign mark_ready = pick_mark && msgopen.ready;
  assign fetch_open.ready = !pick_mark && msgopen.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_held <= 1'b0;
      held_mark  <= 1'b0;
    end else begin
      offer_held <= msgopen.valid && !msgopen.ready;
      held_mark  <= pick_mark;
    end
  end

  // ERROR EVENTS
  assign qp_err.valid = fetch_err_valid || pkt_err_valid;
  assign qp_err.data  = fetch_err_valid ? fetch_err : pkt_err;

endmodule
