// Free list of AXI IDs held as a bit mask.
module jsl_axi_idpool #(
    parameter int FIRST = 0,
    parameter int COUNT = 8,
    localparam int IDW = jsl_pkg::AXI_IDW,
    localparam int SW = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  logic           clk,
    input  logic           rst_n,
    output logic           avail,
    output logic [IDW-1:0] id,        // lowest free ID
    input  logic           take,
    input  logic           give,
    input  logic [IDW-1:0] give_id,
    input  logic [IDW-1:0] test_id,
    output logic           test_busy  // test_id is taken from this pool
);

  logic [COUNT-1:0] free;
  logic [IDW-1:0] give_slot;
  logic [IDW:0] test_slot;  // wraps to a large value below FIRST

  assign avail = |free;
  assign give_slot = give_id - IDW'(FIRST);
  assign test_slot = {1'b0, test_id} - (IDW + 1)'(FIRST);
  assign test_busy = (test_slot < (IDW + 1)'(COUNT)) && !free[SW'(test_slot)];

  // LOWEST FREE ID
  always_comb begin
    id = IDW'(FIRST);
    for (int slot = COUNT - 1; slot >= 0; slot--) begin
      if (free[slot]) begin
        id = IDW'(FIRST + slot);
      end
    end
  end

  // MASK
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free <= '1;
    end else begin
      if (take) begin
        free[SW'(id-IDW'(FIRST))] <= 1'b0;
      end
      if (give) begin
        free[SW'(give_slot)] <= 1'b1;
      end
    end
  end

  // Only the slot bits of a returned ID select its flag.
  logic unused_slot;
  assign unused_slot = ^give_slot;

endmodule
