// Sender scoreboard pool with its free list.
module jsl_retx_pool
  import jsl_pkg::*;
  import jsl_retx_pkg::*;
#(
    parameter int BOARDS = BMP_NUM,
    localparam int BW = $clog2(BOARDS)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   sweep,
    input  logic   [         15:0] sweep_index,
    input  logic                   sweep_last,
    input  logic                   rd_en,
    input  logic   [BMP_IDX_W-1:0] rd_handle,
    output board_t                 rd_board,
    input  logic                   wr_en,
    input  logic   [BMP_IDX_W-1:0] wr_handle,
    input  board_t                 wr_board,
    output logic                   alloc_avail,
    output logic   [BMP_IDX_W-1:0] alloc_handle,
    input  logic                   alloc_take,
    input  logic                   free_en,
    input  logic   [BMP_IDX_W-1:0] free_handle
);

  localparam int PF_DEPTH = 4;
  localparam int PFW = $clog2(PF_DEPTH + 1);

  // BOARDS
  jsl_ram_1r1w #(
      .DEPTH(BOARDS),
      .WIDTH($bits(board_t))
  ) u_boards (
      .clk  (clk),
      .re   (rd_en),
      .raddr(rd_handle[BW-1:0]),
      .rdata(rd_board),
      .we   (wr_en),
      .waddr(wr_handle[BW-1:0]),
      .wdata(wr_board)
  );

  // FREE LIST
  logic [ BW-1:0] list_rd_ptr;
  logic [ BW-1:0] list_wr_ptr;
  logic [   BW:0] list_count;  // handles in the list RAM
  logic           list_re;
  logic [ BW-1:0] list_rdata;
  logic           list_we;
  logic [ BW-1:0] list_waddr;
  logic [ BW-1:0] list_wdata;
  logic           fetch_q;
  logic [PFW-1:0] pf_count;
  logic [ BW-1:0] pf_data;

  assign list_re = !sweep && (list_count != '0) && ((32'(pf_count) + 32'(fetch_q)) < PF_DEPTH);
  assign list_we = sweep ? (sweep_index < 16'(BOARDS)) : free_en;
  assign list_waddr = sweep ? BW'(sweep_index) : list_wr_ptr;
  assign list_wdata = sweep ? BW'(sweep_index) : free_handle[BW-1:0];

  jsl_ram_1r1w #(
      .DEPTH(BOARDS),
      .WIDTH(BW)
  ) u_list (
      .clk  (clk),
      .re   (list_re),
      .raddr(list_rd_ptr),
      .rdata(list_rdata),
      .we   (list_we),
      .waddr(list_waddr),
      .wdata(list_wdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_rd_ptr <= '0;
      list_wr_ptr <= '0;
      list_count  <= '0;
      fetch_q     <= 1'b0;
    end else if (sweep) begin
      list_rd_ptr <= '0;
      list_wr_ptr <= '0;
      list_count  <= sweep_last ? (BW + 1)'(BOARDS) : '0;
      fetch_q     <= 1'b0;
    end else begin
      fetch_q <= list_re;
      if (list_re) begin
        list_rd_ptr <= list_rd_ptr + BW'(1);
      end
      if (free_en) begin
        list_wr_ptr <= list_wr_ptr + BW'(1);
      end
      list_count <= list_count + (BW + 1)'(free_en) - (BW + 1)'(list_re);
    end
  end

  // Fetches are issued only with room in the prefetch queue.
  /* verilator lint_off UNUSEDSIGNAL */
  logic pf_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  jsl_fifo #(
      .T    (logic [BW-1:0]),
      .DEPTH(PF_DEPTH)
  ) u_prefetch (
      .clk       (clk),
      .rst_n     (rst_n && !sweep),
      .push_valid(fetch_q),
      .push_ready(pf_push_ready),
      .push_data (list_rdata),
      .pop_valid (alloc_avail),
      .pop_ready (alloc_take),
      .pop_data  (pf_data),
      .count     (pf_count)
  );

  assign alloc_handle = BMP_IDX_W'(pf_data);

endmodule
