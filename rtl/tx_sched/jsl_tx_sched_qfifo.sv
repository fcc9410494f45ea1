// FIFO of QP numbers in RAM with a short output buffer.
module jsl_tx_sched_qfifo #(
    parameter int DEPTH = 4096,
    parameter int WIDTH = 12,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data
);

  logic [   AW-1:0] wr_ptr;
  logic [   AW-1:0] rd_ptr;
  logic [     AW:0] stored;
  logic             read;
  logic             read_q;
  logic [WIDTH-1:0] rdata;
  logic [      2:0] out_count;

  // three entries cover the read in flight, so one pop per cycle is kept up
  assign read = stored != '0 && (int'(out_count) + int'(read_q) < 3);

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      stored <= '0;
      read_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (read) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      stored <= stored + (AW + 1)'(push) - (AW + 1)'(read);
      read_q <= read;
    end
  end

  jsl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .re   (read),
      .raddr(rd_ptr),
      .rdata(rdata),
      .we   (push),
      .waddr(wr_ptr),
      .wdata(push_data)
  );

  // OUTPUT BUFFER
  logic out_ready;

  jsl_fifo #(
      .T    (logic [WIDTH-1:0]),
      .DEPTH(4)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_q && out_ready),
      .push_ready(out_ready),
      .push_data (rdata),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (out_count)
  );

endmodule
