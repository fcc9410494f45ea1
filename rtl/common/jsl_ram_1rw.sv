// Single-port RAM wrapper with one-cycle read latency.
module jsl_ram_1rw #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // Arrays above this size are built from RAM macros when JSL_RAM_MACROS is defined.
`ifdef JSL_RAM_MACROS
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit MACROS = (DEPTH * WIDTH > FLOP_MAX_BITS);
`else
  localparam bit MACROS = 1'b0;
`endif

  // The platform's single-port shapes, of which the one with the fewest tiles is taken, and
  // of those the one of least area.
  localparam int SHAPES = 5;
  localparam int SHAPE_DEPTH[SHAPES] = '{2048, 256, 256, 256, 512};
  localparam int SHAPE_WIDTH[SHAPES] = '{39, 256, 128, 64, 8};
  localparam int SHAPE_AREA[SHAPES] = '{3354, 2752, 1376, 688, 172};  // um2

  function automatic int best_shape();
    int best = 0;
    int best_tiles = 0;
    for (int shape = 0; shape < SHAPES; shape++) begin
      int count = ((DEPTH + SHAPE_DEPTH[shape] - 1) / SHAPE_DEPTH[shape]) *
          ((WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape]);
      if (shape == 0 || count < best_tiles ||
          count == best_tiles && count * SHAPE_AREA[shape] < best_tiles * SHAPE_AREA[best]) begin
        best = shape;
        best_tiles = count;
      end
    end
    return best;
  endfunction

  // A write leaves the read data of the last read in place, in both forms.
  if (MACROS) begin : g_macro

    // TILE GEOMETRY
    localparam int SHAPE = best_shape();
    localparam int TILE_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int TILE_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int TAW = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int RW = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PW = COLS * TILE_WIDTH;

    logic [TAW-1:0] tile_addr;
    logic [ RW-1:0] row_sel;
    logic [ RW-1:0] read_row_q;
    logic [ PW-1:0] wdata_pad;
    logic [ PW-1:0] row_rdata  [ROWS];
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ PW-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // ADDRESS SPLIT
    if (AW > TAW) begin : g_rows
      assign tile_addr = addr[TAW-1:0];
      assign row_sel   = RW'(addr[AW-1:TAW]);
    end else begin : g_one_row
      assign tile_addr = TAW'(addr);
      assign row_sel   = '0;
    end

    assign wdata_pad = PW'(wdata);

    // TILES
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_en = en && (row_sel == RW'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (SHAPE == 0) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == 1) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == 2) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == 3) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_512x8
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // READ ROW SELECT
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row_q <= row_sel;
      end
    end

    always_comb begin
      rdata_pad = row_rdata[0];
      for (int row = 1; row < ROWS; row++) begin
        if (read_row_q == RW'(row)) begin
          rdata_pad = row_rdata[row];
        end
      end
    end

    assign rdata = rdata_pad[WIDTH-1:0];

  end else begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end

endmodule
