// Two-port RAM wrapper, one read and one write port, one-cycle read latency.
module jsl_ram_1r1w #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata
);

  // Arrays above this size are built from register-file macros when JSL_RAM_MACROS is defined.
`ifdef JSL_RAM_MACROS
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit MACROS = (DEPTH * WIDTH > FLOP_MAX_BITS);
`else
  localparam bit MACROS = 1'b0;
`endif

  // A read of the address written in the same cycle returns the old word, in both forms.
  if (MACROS) begin : g_macro

    // TILE GEOMETRY
    // A narrow array is folded so that one tile row holds FOLD words, and a write sets only its
    // own word through the bit mask. This keeps a deep byte-wide array in one tile column.
    localparam int FOLD = (WIDTH <= 8) ? 8 : (WIDTH <= 16) ? 4 : (WIDTH <= 32) ? 2 : 1;
    localparam int FW = (FOLD > 1) ? $clog2(FOLD) : 1;
    localparam int FOLD_DEPTH = (DEPTH + FOLD - 1) / FOLD;
    localparam int FOLD_WIDTH = FOLD * WIDTH;
    localparam int TILE_DEPTH = (FOLD_DEPTH > 64) ? 128 : (FOLD_DEPTH > 32) ? 64 : 32;
    localparam int TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
    localparam int TAW = $clog2(TILE_DEPTH);
    localparam int ROWS = (FOLD_DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (FOLD_WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int RW = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PW = COLS * TILE_WIDTH;
    localparam int FAW = AW - ((FOLD > 1) ? FW : 0);

    logic [FAW-1:0] fold_raddr;
    logic [FAW-1:0] fold_waddr;
    logic [FW-1:0] read_word;
    logic [FW-1:0] write_word;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [FW-1:0] read_word_q;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [TAW-1:0] tile_raddr;
    logic [TAW-1:0] tile_waddr;
    logic [RW-1:0] read_row;
    logic [RW-1:0] write_row;
    logic [RW-1:0] read_row_q;
    logic [PW-1:0] wdata_pad;
    logic [PW-1:0] wmask_pad;
    logic [PW-1:0] row_rdata[ROWS];
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PW-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // WORD WITHIN A FOLDED ROW
    if (FOLD > 1) begin : g_fold
      assign fold_raddr = raddr[AW-1:FW];
      assign fold_waddr = waddr[AW-1:FW];
      assign read_word  = raddr[FW-1:0];
      assign write_word = waddr[FW-1:0];
    end else begin : g_no_fold
      assign fold_raddr = raddr;
      assign fold_waddr = waddr;
      assign read_word  = '0;
      assign write_word = '0;
    end

    always_comb begin
      wdata_pad = '0;
      wmask_pad = '0;
      for (int word = 0; word < FOLD; word++) begin
        wdata_pad[word*WIDTH+:WIDTH] = wdata;
        wmask_pad[word*WIDTH+:WIDTH] = {WIDTH{write_word == FW'(word)}};
      end
    end

    // ADDRESS SPLIT
    if (FAW > TAW) begin : g_rows
      assign tile_raddr = fold_raddr[TAW-1:0];
      assign tile_waddr = fold_waddr[TAW-1:0];
      assign read_row   = RW'(fold_raddr[FAW-1:TAW]);
      assign write_row  = RW'(fold_waddr[FAW-1:TAW]);
    end else begin : g_one_row
      assign tile_raddr = TAW'(fold_raddr);
      assign tile_waddr = TAW'(fold_waddr);
      assign read_row   = '0;
      assign write_row  = '0;
    end

    // TILES
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_re;
      logic row_we;

      assign row_re = re && (read_row == RW'(row));
      assign row_we = we && (write_row == RW'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (TILE_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wmask_pad[col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (TILE_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wmask_pad[col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wmask_pad[col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // READ ROW AND WORD SELECT
    // Only the addressed row is read, and the others hold their word, so the row and word of
    // the last read pick the output and keep it until the next read.
    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q  <= read_row;
        read_word_q <= read_word;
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

    if (FOLD > 1) begin : g_word
      assign rdata = rdata_pad[WIDTH*read_word_q+:WIDTH];
    end else begin : g_whole
      assign rdata = rdata_pad[WIDTH-1:0];
    end

  end else begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

  end

endmodule
