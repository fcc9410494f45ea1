// Rate hook queue of the path selector with its drop count.
module jsl_path_sel_rate
  import jsl_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             event_valid,  // loss or congestion event of the write stage
    input rate_t            event_data,
          jsl_stream_if.src rate,         // rate_t
          jsl_event_if.src  cnt           // cnt_id_t
);

  localparam int RATE_DEPTH = 16;

  // RATE QUEUE
  // An event that finds the queue full is counted and dropped, so a slow rate
  // hook never stalls the loss stream.
  logic                            rate_space;
  logic                            drop_valid;
  // The queue reports room through its push_ready.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RATE_DEPTH+1)-1:0] rate_count;
  /* verilator lint_on UNUSEDSIGNAL */

  jsl_fifo #(
      .T    (rate_t),
      .DEPTH(RATE_DEPTH)
  ) u_rate_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(event_valid && rate_space),
      .push_ready(rate_space),
      .push_data (event_data),
      .pop_valid (rate.valid),
      .pop_ready (rate.ready),
      .pop_data  (rate.data),
      .count     (rate_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_valid <= 1'b0;
    end else begin
      drop_valid <= event_valid && !rate_space;
    end
  end

  assign cnt.valid = drop_valid;
  assign cnt.data  = cnt_id_t'(CNT_RATE_DROP);

endmodule
