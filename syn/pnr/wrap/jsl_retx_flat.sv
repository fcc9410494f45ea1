// Retransmission tracker with its interfaces brought out as plain ports, for layout on its own.
module jsl_retx_flat
  import jsl_pkg::*;
#(
    parameter int QPS    = QP_NUM,
    parameter int BOARDS = BMP_NUM,
    parameter int SLOTS  = TIMER_SLOTS
) (
    input  logic     clk,
    input  logic     rst_n,
    input  cfg_t     cfg,
    // commands
    input  logic     cmd_valid,
    input  cmd_t     cmd_cmd,
    output logic     cmd_ready,
    output logic     cmd_done,
    // verdicts
    input  logic     verdict_valid,
    input  verdict_t verdict_data,
    output logic     verdict_hold,
    // sent packets and retirements
    input  logic     sent_valid,
    input  sent_t    sent_data,
    output logic     sent_ready,
    input  logic     tx_retire_valid,
    input  retire_t  tx_retire_data,
    output logic     tx_retire_ready,
    output logic     sched_retire_valid,
    output retire_t  sched_retire_data,
    input  logic     sched_retire_ready,
    // ACK information and resends
    output logic     ackinfo_valid,
    output ackinfo_t ackinfo_data,
    output logic     rtq_valid,
    output rtq_t     rtq_data,
    input  logic     rtq_ready,
    output logic     msgack_valid,
    output msgack_t  msgack_data,
    input  logic     msgack_ready,
    output logic     loss_valid,
    output loss_t    loss_data,
    input  logic     loss_ready,
    output logic     ctl_pkt_valid,
    output tx_pkt_t  ctl_pkt_data,
    input  logic     ctl_pkt_ready,
    // counters and errors
    output logic     cnt_valid,
    output cnt_id_t  cnt_data,
    output logic     qp_err_valid,
    output qp_err_t  qp_err_data
);

  jsl_cmd_if cmd ();
  jsl_bcast_if #(.T(verdict_t)) verdict ();
  jsl_stream_if #(.T(sent_t)) sent ();
  jsl_stream_if #(.T(retire_t)) tx_retire ();
  jsl_stream_if #(.T(retire_t)) sched_retire ();
  jsl_event_if #(.T(ackinfo_t)) ackinfo ();
  jsl_stream_if #(.T(rtq_t)) rtq ();
  jsl_stream_if #(.T(msgack_t)) msgack ();
  jsl_stream_if #(.T(loss_t)) loss ();
  jsl_stream_if #(.T(tx_pkt_t)) ctl_pkt ();
  jsl_event_if #(.T(cnt_id_t)) cnt ();
  jsl_event_if #(.T(qp_err_t)) qp_err ();

  assign cmd.valid          = cmd_valid;
  assign cmd.cmd            = cmd_cmd;
  assign cmd_ready          = cmd.ready;
  assign cmd_done           = cmd.done;
  assign verdict.valid      = verdict_valid;
  assign verdict.data       = verdict_data;
  assign verdict_hold       = verdict.hold;
  assign sent.valid         = sent_valid;
  assign sent.data          = sent_data;
  assign sent_ready         = sent.ready;
  assign tx_retire.valid    = tx_retire_valid;
  assign tx_retire.data     = tx_retire_data;
  assign tx_retire_ready    = tx_retire.ready;
  assign sched_retire_valid = sched_retire.valid;
  assign sched_retire_data  = sched_retire.data;
  assign sched_retire.ready = sched_retire_ready;
  assign ackinfo_valid      = ackinfo.valid;
  assign ackinfo_data       = ackinfo.data;
  assign rtq_valid          = rtq.valid;
  assign rtq_data           = rtq.data;
  assign rtq.ready          = rtq_ready;
  assign msgack_valid       = msgack.valid;
  assign msgack_data        = msgack.data;
  assign msgack.ready       = msgack_ready;
  assign loss_valid         = loss.valid;
  assign loss_data          = loss.data;
  assign loss.ready         = loss_ready;
  assign ctl_pkt_valid      = ctl_pkt.valid;
  assign ctl_pkt_data       = ctl_pkt.data;
  assign ctl_pkt.ready      = ctl_pkt_ready;
  assign cnt_valid          = cnt.valid;
  assign cnt_data           = cnt.data;
  assign qp_err_valid       = qp_err.valid;
  assign qp_err_data        = qp_err.data;

  jsl_retx #(
      .QPS   (QPS),
      .BOARDS(BOARDS),
      .SLOTS (SLOTS)
  ) u_retx (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .cmd         (cmd),
      .verdict     (verdict),
      .sent        (sent),
      .tx_retire   (tx_retire),
      .sched_retire(sched_retire),
      .ackinfo     (ackinfo),
      .rtq         (rtq),
      .msgack      (msgack),
      .loss        (loss),
      .ctl_pkt     (ctl_pkt),
      .cnt         (cnt),
      .qp_err      (qp_err)
  );

endmodule
