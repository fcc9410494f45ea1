// Synchronous FIFO in flops with first-word fall-through.
module jsl_fifo #(
    parameter type T = logic,
    parameter int DEPTH = 4,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CW = $clog2(DEPTH + 1)
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          push_valid,
    output logic          push_ready,
    input  T              push_data,
    output logic          pop_valid,
    input  logic          pop_ready,
    output T              pop_data,
    output logic [CW-1:0] count
);

  T entry[DEPTH];
  logic [AW-1:0] wr_ptr;
  logic [AW-1:0] rd_ptr;
  logic push;
  logic pop;

  assign push_ready = (count != CW'(DEPTH));
  assign pop_valid = (count != '0);
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;

  function automatic logic [AW-1:0] next_ptr(logic [AW-1:0] ptr);
    return (ptr == AW'(DEPTH - 1)) ? '0 : ptr + AW'(1);
  endfunction

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (pop) begin
        rd_ptr <= next_ptr(rd_ptr);
      end
      count <= count + CW'(push) - CW'(pop);
    end
  end

  // STORAGE
  // One register per entry, so wide FIFOs stay flops and not a memory.
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    always_ff @(posedge clk) begin
      if (push && (wr_ptr == AW'(i))) begin
        entry[i] <= push_data;
      end
    end
  end

  // READ SELECT
  // The pointer is compared with each entry in turn, because at a depth that is not a power of two
  // an index into the array could reach past its end.
  always_comb begin
    pop_data = entry[0];
    for (int i = 1; i < DEPTH; i++) begin
      if (rd_ptr == AW'(i)) begin
        pop_data = entry[i];
      end
    end
  end

endmodule
