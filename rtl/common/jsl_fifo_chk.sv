// Checker for the FIFO and register slice handshakes.
module jsl_fifo_chk #(
    parameter int DEPTH = 4,
    localparam int CW = $clog2(DEPTH + 1)
) (
    input logic          clk,
    input logic          rst_n,
    input logic          push_valid,
    input logic          push_ready,
    input logic          pop_valid,
    input logic          pop_ready,
    input logic [CW-1:0] count
);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CW'(DEPTH));
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0));
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push_valid && push_ready && !(pop_valid && pop_ready)) |=> count == $past(
      count
  ) + CW'(1));

endmodule
