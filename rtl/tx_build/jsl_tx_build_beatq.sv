// Wide first-word-fall-through queue in RAM with a two-entry output buffer.
module jsl_tx_build_beatq #(
    parameter  int WIDTH = 32,
    parameter  int DEPTH = 32,
    localparam int AW    = $clog2(DEPTH),
    localparam int CW    = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_valid,
    output logic             push_ready,
    input  logic [WIDTH-1:0] push_data,
    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data,
    output logic [   CW-1:0] count
);

  logic [   AW-1:0] wr_ptr;
  logic [   AW-1:0] rd_ptr;
  logic [   CW-1:0] ram_count;
  logic [      1:0] out_count;
  logic             read_pending;
  logic [WIDTH-1:0] out_data     [2];
  logic [WIDTH-1:0] ram_data;
  logic             push;
  logic             pop;
  logic             read;

  function automatic logic [AW-1:0] next_ptr(logic [AW-1:0] ptr);
    return (ptr == AW'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // The read is issued only when the output buffer will still have room for
  // the word a cycle later, counting the word in flight.
  assign push = push_valid && push_ready;
  assign pop = pop_ready && (out_count != '0);
  assign read = (ram_count != '0) && ((out_count - 2'(pop) + 2'(read_pending)) < 2'd2);
  assign count = ram_count + CW'(out_count) + CW'(read_pending);
  assign push_ready = (count < CW'(DEPTH));
  assign pop_valid = (out_count != '0);
  assign pop_data = out_data[0];

  jsl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .re   (read),
      .raddr(rd_ptr),
      .rdata(ram_data),
      .we   (push),
      .waddr(wr_ptr),
      .wdata(push_data)
  );

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr       <= '0;
      rd_ptr       <= '0;
      ram_count    <= '0;
      out_count    <= '0;
      read_pending <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (read) begin
        rd_ptr <= next_ptr(rd_ptr);
      end
      ram_count    <= ram_count + CW'(push) - CW'(read);
      out_count    <= out_count - 2'(pop) + 2'(read_pending);
      read_pending <= read;
    end
  end

  // OUTPUT BUFFER
  always_ff @(posedge clk) begin
    if (pop) begin
      out_data[0] <= out_data[1];
    end
    if (read_pending) begin
      if (out_count - 2'(pop) == 2'd0) begin
        out_data[0] <= ram_data;
      end else begin
        out_data[1] <= ram_data;
      end
    end
  end

endmodule
