// QP number queue in RAM with a flop front, so a short queue pops the cycle after a push.
module jsl_tx_sched_qpq
  import jsl_pkg::*;
#(
    parameter  int QPS = QP_NUM,
    localparam int QW  = $clog2(QPS)
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          push_valid,  // never more than QPS entries, by the in-queue bits
    input  logic [QW-1:0] push_qpn,
    output logic          pop_valid,
    input  logic          pop_ready,
    output logic [QW-1:0] pop_qpn
);

  localparam int FRONT = 4;
  localparam int QCW = $clog2(QPS + 5);

  // A push goes to the front only while the RAM part is empty, so every
  // entry in RAM is younger than every entry in the front and order holds.
  logic           front_push;
  logic           front_space;
  logic           front_valid;
  logic [ QW-1:0] front_qpn;
  logic           back_valid;
  logic [ QW-1:0] back_qpn;
  logic [QCW-1:0] back_count;

  assign front_push = push_valid && front_space && back_count == '0;

  jsl_fifo #(
      .T    (logic [QW-1:0]),
      .DEPTH(FRONT)
  ) u_front (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(front_push),
      .push_ready(front_space),
      .push_data (push_qpn),
      .pop_valid (front_valid),
      .pop_ready (pop_ready && front_valid),
      .pop_data  (front_qpn),
      /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  jsl_ram_fifo #(
      .T    (logic [QW-1:0]),
      .DEPTH(QPS)
  ) u_back (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid && !front_push),
      .push_data (push_qpn),
      .pop_valid (back_valid),
      .pop_ready (pop_ready && !front_valid),
      .pop_data  (back_qpn),
      .count     (back_count)
  );

  assign pop_valid = front_valid || back_valid;
  assign pop_qpn   = front_valid ? front_qpn : back_qpn;

endmodule
