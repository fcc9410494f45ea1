// Path selector with its interfaces brought out as plain ports, for layout on its own.
module jsl_path_sel_flat
  import jsl_pkg::*;
#(
    parameter int QPS = QP_NUM
) (
    input  logic      clk,
    input  logic      rst_n,
    input  cfg_t      cfg,
    // commands
    input  logic      cmd_valid,
    input  cmd_t      cmd_cmd,
    output logic      cmd_ready,
    output logic      cmd_done,
    // path lookup
    input  logic      path_req_valid,
    input  path_req_t path_req,
    output logic      path_rsp_valid,
    output path_rsp_t path_rsp,
    // loss reports
    input  logic      loss_valid,
    input  loss_t     loss_data,
    output logic      loss_ready,
    // verdicts
    input  logic      verdict_valid,
    input  verdict_t  verdict_data,
    output logic      verdict_hold,
    // probes
    output logic      probe_pkt_valid,
    output tx_pkt_t   probe_pkt_data,
    input  logic      probe_pkt_ready,
    // rate hook
    output logic      rate_valid,
    output rate_t     rate_data,
    input  logic      rate_ready,
    // counters
    output logic      cnt_valid,
    output cnt_id_t   cnt_data
);

  jsl_cmd_if cmd ();
  jsl_lookup_if #(
      .REQ_T(path_req_t),
      .RSP_T(path_rsp_t)
  ) path ();
  jsl_stream_if #(.T(loss_t)) loss ();
  jsl_bcast_if #(.T(verdict_t)) verdict ();
  jsl_stream_if #(.T(tx_pkt_t)) probe_pkt ();
  jsl_stream_if #(.T(rate_t)) rate ();
  jsl_event_if #(.T(cnt_id_t)) cnt ();

  assign cmd.valid       = cmd_valid;
  assign cmd.cmd         = cmd_cmd;
  assign cmd_ready       = cmd.ready;
  assign cmd_done        = cmd.done;
  assign path.req_valid  = path_req_valid;
  assign path.req        = path_req;
  assign path_rsp_valid  = path.rsp_valid;
  assign path_rsp        = path.rsp;
  assign loss.valid      = loss_valid;
  assign loss.data       = loss_data;
  assign loss_ready      = loss.ready;
  assign verdict.valid   = verdict_valid;
  assign verdict.data    = verdict_data;
  assign verdict_hold    = verdict.hold;
  assign probe_pkt_valid = probe_pkt.valid;
  assign probe_pkt_data  = probe_pkt.data;
  assign probe_pkt.ready = probe_pkt_ready;
  assign rate_valid      = rate.valid;
  assign rate_data       = rate.data;
  assign rate.ready      = rate_ready;
  assign cnt_valid       = cnt.valid;
  assign cnt_data        = cnt.data;

  jsl_path_sel #(
      .QPS(QPS)
  ) u_path_sel (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .cmd      (cmd),
      .path     (path),
      .loss     (loss),
      .verdict  (verdict),
      .probe_pkt(probe_pkt),
      .rate     (rate),
      .cnt      (cnt)
  );

endmodule
