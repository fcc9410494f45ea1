// Checker that the hardware error events of one source arrive in generation order.
module jsl_tb_err_order
  import jsl_pkg::*;
  import jsl_tb_pkg::tb_fail;
#(
    parameter  int QPS = QP_NUM,
    localparam int TW  = (QPS > 1) ? $clog2(QPS) : 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                in_valid,
    input qp_err_t             in_data,
    input logic                gen_we,
    input logic    [   TW-1:0] gen_qpn,
    input logic    [GEN_W-1:0] gen_value
);

  bit [GEN_W-1:0] table_gen[QPS];  // copy of the engine's generations
  bit live_seen[QPS];  // an event of the table's generation has arrived since it changed
  longint unsigned events;
  longint unsigned old_events;

  // An event is compared with the generation the engine writes in the same
  // cycle, as the error queue does. Once an event of the current generation
  // has arrived from this source, an event of any other generation for that
  // QP is an old incarnation's event that came late, and fails the test.
  always @(posedge clk) begin
    logic [TW-1:0] qpn;
    logic [GEN_W-1:0] now_gen;
    bit arrived;
    bit live;

    if (!rst_n) begin
      foreach (live_seen[i]) live_seen[i] = 0;
    end else begin
      arrived = in_valid && (32'(in_data.qpn) < QPS);
      qpn = in_data.qpn[TW-1:0];
      now_gen = (gen_we && gen_qpn == qpn) ? gen_value : table_gen[qpn];
      live = live_seen[qpn] && !(gen_we && gen_qpn == qpn && gen_value != table_gen[qpn]);

      if (arrived) begin
        events++;
        if (in_data.gen != now_gen) begin
          old_events++;
          if (live)
            tb_fail("err_order", $sformatf(
                    "%m: QP %0d event of generation %0d (status %0d) after an event of its current generation %0d",
                    qpn,
                    in_data.gen,
                    in_data.status,
                    now_gen
                    ));
        end
      end

      if (gen_we) begin
        if (gen_value != table_gen[gen_qpn]) live_seen[gen_qpn] = 0;
        table_gen[gen_qpn] = gen_value;
      end
      if (arrived && in_data.gen == now_gen) live_seen[qpn] = 1;
    end
  end

  final begin
    if (events != 0)
      $display("%m: %0d hardware error events, %0d of an old generation", events, old_events);
  end

endmodule

`ifndef JSL_TB_NETLIST
bind jsl_csr_err jsl_tb_err_order #(
    .QPS(QPS)
) u_order_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_data  (in_data),
    .gen_we   (gen_we),
    .gen_qpn  (gen_qpn),
    .gen_value(gen_value)
);
`endif
