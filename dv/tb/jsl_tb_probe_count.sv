// Counter of the ACK probes that the ACK generator hands to the context pipeline.
module jsl_tb_probe_count
  import jsl_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    valid,
    input logic    ready,
    input ctx_op_t data
);

  int side;
  string path;

  // the instance name tells the two tops apart
  initial begin
    path = $sformatf("%m");
    side = 0;
    for (int i = 0; i + 5 <= path.len(); i++) if (path.substr(i, i + 4) == "dut_b") side = 1;
  end

  always @(posedge clk) begin
    int qpn;
    if (rst_n && valid && ready) begin
      qpn = int'(data.qpn);
      if (jsl_tb_pkg::probe_ops[side].exists(qpn)) jsl_tb_pkg::probe_ops[side][qpn]++;
      else jsl_tb_pkg::probe_ops[side][qpn] = 1;
      jsl_tb_pkg::probe_total[side]++;
    end
  end

endmodule

`ifndef JSL_TB_NETLIST
bind jsl_ack_gen jsl_tb_probe_count u_probe_count (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(probe.valid),
    .ready(probe.ready),
    .data (probe.data)
);
`endif
