// Send scheduler's engine with its interfaces brought out as plain ports, for layout on its own.
module jsl_tx_sched_engine_flat
  import jsl_pkg::*;
  import jsl_tx_sched_pkg::*;
#(
    parameter  int QPS    = QP_NUM,
    parameter  int CHUNKS = CHUNK_NUM,
    localparam int QW     = $clog2(QPS)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // commands
    input  logic                               cmd_valid,
    input  cmd_t                               cmd_cmd,
    output logic                               cmd_ready,
    output logic                               cmd_done,
    // doorbells, retirements, resends and acknowledgements
    input  logic                               sq_db_valid,
    input  sq_db_t                             sq_db_data,
    output logic                               sq_db_ready,
    input  logic                               tx_retire_valid,
    input  retire_t                            tx_retire_data,
    output logic                               tx_retire_ready,
    input  logic                               rtq_valid,
    input  rtq_t                               rtq_data,
    output logic                               rtq_ready,
    input  logic                               ackinfo_valid,
    input  ackinfo_t                           ackinfo_data,
    // counter chunks
    input  logic                               tx_chunk_valid,
    input  chunk_t                             tx_chunk_data,
    output logic                               tx_chunk_ready,
    output logic                               tx_chunk_free_valid,
    output chunk_t                             tx_chunk_free_data,
    input  logic                               units_ready,
    // ready queue
    input  logic                               pop_valid,
    input  logic       [       QW-1:0]         pop_qpn,
    output logic                               pop_ready,
    output logic                               requeue,
    output logic       [       QW-1:0]         requeue_qpn,
    output logic                               ack_wake,
    output logic       [       QW-1:0]         ack_wake_qpn,
    output logic                               retire_wake,
    input  logic                               retire_wake_ready,
    output logic       [       QW-1:0]         retire_wake_qpn,
    output logic                               db_wake,
    input  logic                               db_wake_ready,
    output logic       [       QW-1:0]         db_wake_qpn,
    output logic                               db_wake_fetching,
    output logic                               park,
    output logic       [       QW-1:0]         park_qpn,
    output logic       [          2:1]         stage_valid,
    output logic       [          2:1][QW-1:0] stage_qpn,
    // chunk pool
    input  logic                               pool_short,
    input  logic                               tx_owner_valid,
    input  logic       [    QPN_W-1:0]         tx_owner_qpn,
    output logic                               tx_want_valid,
    output logic       [    QPN_W-1:0]         tx_want_qpn,
    output logic                               chunk_wait,
    input  logic                               chunk_wait_space,
    // read jobs
    input  logic                               run_valid,
    input  job_run_t                           run,
    output logic                               run_ready,
    output logic                               free_valid,
    output job_free_t                          free,
    input  logic       [          3:0]         free_level,
    // packets and fetches
    output logic                               pkt_valid,
    output pkt_job_t                           pkt,
    input  logic       [          3:0]         pkt_level,
    output logic                               fetch_valid,
    output fetch_req_t                         fetch,
    input  logic       [          2:0]         fetch_level,
    input  logic                               fetch_done,
    input  logic       [       QW-1:0]         fetch_done_qpn,
    input  logic                               fetch_done_err,
    output logic                               halt_clr,
    output logic                               halt_set,
    output logic       [       QW-1:0]         halt_qpn,
    output logic                               restarted,
    input  logic                               reclaim_busy,
    input  logic                               lane_wr_valid,
    input  logic       [CNT_IDX_W-1:0]         lane_wr_idx,
    input  smt_lane_t                          lane_wr
);

  jsl_cmd_if cmd ();
  jsl_stream_if #(.T(sq_db_t)) sq_db ();
  jsl_stream_if #(.T(retire_t)) tx_retire ();
  jsl_stream_if #(.T(rtq_t)) rtq ();
  jsl_event_if #(.T(ackinfo_t)) ackinfo ();
  jsl_stream_if #(.T(chunk_t)) tx_chunk ();
  jsl_event_if #(.T(chunk_t)) tx_chunk_free ();

  assign cmd.valid           = cmd_valid;
  assign cmd.cmd             = cmd_cmd;
  assign cmd_ready           = cmd.ready;
  assign cmd_done            = cmd.done;
  assign sq_db.valid         = sq_db_valid;
  assign sq_db.data          = sq_db_data;
  assign sq_db_ready         = sq_db.ready;
  assign tx_retire.valid     = tx_retire_valid;
  assign tx_retire.data      = tx_retire_data;
  assign tx_retire_ready     = tx_retire.ready;
  assign rtq.valid           = rtq_valid;
  assign rtq.data            = rtq_data;
  assign rtq_ready           = rtq.ready;
  assign ackinfo.valid       = ackinfo_valid;
  assign ackinfo.data        = ackinfo_data;
  assign tx_chunk.valid      = tx_chunk_valid;
  assign tx_chunk.data       = tx_chunk_data;
  assign tx_chunk_ready      = tx_chunk.ready;
  assign tx_chunk_free_valid = tx_chunk_free.valid;
  assign tx_chunk_free_data  = tx_chunk_free.data;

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
      .units_ready      (units_ready),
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
      .tx_owner_valid   (tx_owner_valid),
      .tx_owner_qpn     (tx_owner_qpn),
      .tx_want_valid    (tx_want_valid),
      .tx_want_qpn      (tx_want_qpn),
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
      .fetch_done       (fetch_done),
      .fetch_done_qpn   (fetch_done_qpn),
      .fetch_done_err   (fetch_done_err),
      .halt_clr         (halt_clr),
      .halt_set         (halt_set),
      .halt_qpn         (halt_qpn),
      .restarted        (restarted),
      .reclaim_busy     (reclaim_busy),
      .lane_wr_valid    (lane_wr_valid),
      .lane_wr_idx      (lane_wr_idx),
      .lane_wr          (lane_wr)
  );

endmodule
