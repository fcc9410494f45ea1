// Assertions on the path selector ports.
module jsl_path_sel_chk
  import jsl_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    path_req_valid,
    input logic    path_rsp_valid,
    input logic    probe_valid,
    input logic    probe_ready,
    input tx_pkt_t probe_data,
    input logic    rate_valid,
    input logic    rate_ready,
    input rate_t   rate_data,
    input logic    rate_push,
    input logic    rate_space,
    input logic    drop_valid,
    input logic    excluding,
    input logic    reinstating,
    input logic    all_excluded,
    input logic    cmd_valid,
    input logic    cmd_ready,
    input logic    cmd_done
);

  // LOOKUP LATENCY
  // A request in the cycle that leaves reset is sampled while the pipeline is
  // still held, so attempts start one cycle later.
  logic rst_q;
  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  a_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      path_req_valid |-> ##PATH_LAT path_rsp_valid);

  // STREAM HOLD
  a_probe_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_valid && !probe_ready |=> probe_valid && $stable(
      probe_data
  ));
  a_rate_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rate_valid && !rate_ready |=> rate_valid && $stable(
      rate_data
  ));

  // RATE QUEUE
  // An event is either queued or counted as dropped, never both.
  a_rate_drop :
  assert property (@(posedge clk) disable iff (!rst_n) rate_push |=> drop_valid == !$past(
      rate_space
  ));
  a_rate_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !rate_push |=> !drop_valid);

  // COVER POINTS
  c_exclude :
  cover property (@(posedge clk) disable iff (!rst_n) excluding);
  c_reinstate :
  cover property (@(posedge clk) disable iff (!rst_n) reinstating);
  c_all_excluded :
  cover property (@(posedge clk) disable iff (!rst_n) all_excluded);
  c_rate_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop_valid);
  c_rate_held :
  cover property (@(posedge clk) disable iff (!rst_n) rate_valid && !rate_ready [* 16]);

  // PROBE OPCODES
  a_probe_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      probe_valid |-> probe_data.th.opcode inside {OP_PROBE, OP_PROBE_REPLY} &&
      !probe_data.has_payload);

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

endmodule
