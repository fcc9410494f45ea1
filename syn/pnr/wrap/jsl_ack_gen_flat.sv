// ACK generator with its interfaces brought out as plain ports, for layout on its own.
module jsl_ack_gen_flat
  import jsl_pkg::*;
#(
    parameter int QPS = QP_NUM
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
    // context probes
    output logic     probe_valid,
    output ctx_op_t  probe_data,
    input  logic     probe_ready,
    // ACK and NACK packets
    output logic     ack_pkt_valid,
    output tx_pkt_t  ack_pkt_data,
    input  logic     ack_pkt_ready,
    // counters
    output logic     cnt_valid,
    output cnt_id_t  cnt_data
);

  jsl_cmd_if cmd ();
  jsl_bcast_if #(.T(verdict_t)) verdict ();
  jsl_stream_if #(.T(ctx_op_t)) probe ();
  jsl_stream_if #(.T(tx_pkt_t)) ack_pkt ();
  jsl_event_if #(.T(cnt_id_t)) cnt ();

  assign cmd.valid     = cmd_valid;
  assign cmd.cmd       = cmd_cmd;
  assign cmd_ready     = cmd.ready;
  assign cmd_done      = cmd.done;
  assign verdict.valid = verdict_valid;
  assign verdict.data  = verdict_data;
  assign verdict_hold  = verdict.hold;
  assign probe_valid   = probe.valid;
  assign probe_data    = probe.data;
  assign probe.ready   = probe_ready;
  assign ack_pkt_valid = ack_pkt.valid;
  assign ack_pkt_data  = ack_pkt.data;
  assign ack_pkt.ready = ack_pkt_ready;
  assign cnt_valid     = cnt.valid;
  assign cnt_data      = cnt.data;

  jsl_ack_gen #(
      .QPS(QPS)
  ) u_ack_gen (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .cmd    (cmd),
      .verdict(verdict),
      .probe  (probe),
      .ack_pkt(ack_pkt),
      .cnt    (cnt)
  );

endmodule
