// TX payload buffer written byte-aligned from both host ports.
module jsl_tx_sched_txbuf
  import jsl_pkg::*;
  import jsl_tx_sched_pkg::*;
#(
    parameter int SLOTS = TXBUF_SLOTS,
    localparam int SW = $clog2(SLOTS),
    localparam int ROW_AW = $clog2(SLOTS * SLOT_ROWS)
) (
    input logic clk,
    input logic rst_n,
    // one write port per host port, one 128-byte beat each
    input logic [HOST_PORTS-1:0] wr_valid,
    input logic [HOST_PORTS-1:0][SW-1:0] wr_slot,
    input logic signed [HOST_PORTS-1:0][7:0] wr_word,  // payload word of the first byte
    input logic [HOST_PORTS-1:0][6:0] wr_rot,  // byte of the first byte in it
    input logic [HOST_PORTS-1:0][AXI_DW-1:0] wr_data,
    // where the payload changes from the first burst to the second
    input logic info_we,
    input logic [SW-1:0] info_slot,
    input logic [PAYLEN_W-1:0] info_split,
    input logic [HOST_PORTS-1:0] info_port,  // port of each burst
    jsl_lookup_if.server txbuf_rd  // txbuf_req_t, txbuf_rsp_t
);

  localparam int LANES = AXI_BEAT_BYTES;
  localparam int BANKS = MAC_BEAT_BYTES / AXI_BEAT_BYTES;

  // SLOT INFO
  logic [SLOTS-1:0][  PAYLEN_W-1:0] split;
  logic [SLOTS-1:0][HOST_PORTS-1:0] port_of;

  always_ff @(posedge clk) begin
    if (info_we) begin
      split[info_slot]   <= info_split;
      port_of[info_slot] <= info_port;
    end
  end

  // READ ADDRESS
  logic [ROW_AW-1:0] rd_row;
  logic              rd_q;
  logic [    SW-1:0] rd_slot_q;
  logic [       4:0] rd_beat_q;

  assign rd_row = {txbuf_rd.req.slot[SW-1:0], txbuf_rd.req.beat[$clog2(SLOT_ROWS)-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_q               <= 1'b0;
      txbuf_rd.rsp_valid <= 1'b0;
    end else begin
      rd_q               <= txbuf_rd.req_valid;
      txbuf_rd.rsp_valid <= rd_q;
    end
  end

  always_ff @(posedge clk) begin
    rd_slot_q <= txbuf_rd.req.slot[SW-1:0];
    rd_beat_q <= txbuf_rd.req.beat;
  end

  // COPIES PER HOST PORT
  logic [HOST_PORTS-1:0][BANKS-1:0][LANES-1:0][7:0] rd_bytes;

  for (genvar copy = 0; copy < HOST_PORTS; copy++) begin : g_copy
    logic        [AXI_DW-1:0] rotated;
    logic signed [       7:0] word;
    logic signed [       7:0] next_word;
    logic                     first_ok;
    logic                     second_ok;

    // rotate so that payload byte n lands in lane n mod 128
    assign rotated = (wr_data[copy] << (8 * int'(wr_rot[copy]))) |
        (wr_data[copy] >> (8 * (LANES - int'(wr_rot[copy]))));
    assign word = $signed(wr_word[copy]);
    assign next_word = word + 8'sd1;
    assign first_ok = word >= 8'sd0 && word < 8'(SLOT_WORDS);
    assign second_ok = wr_rot[copy] != '0 && next_word >= 8'sd0 && next_word < 8'(SLOT_WORDS);

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic              use_first;
      logic              use_second;
      logic [ROW_AW-1:0] wr_row;

      assign use_first = first_ok && word[0] == 1'(bank);
      assign use_second = second_ok && next_word[0] == 1'(bank);
      assign wr_row = {wr_slot[copy], use_first ? word[4:1] : next_word[4:1]};

      for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
        logic lane_we;

        // the first word takes the lanes at or above the rotation
        assign lane_we = wr_valid[copy] && (use_first && lane >= int'(wr_rot[copy]) ||
                                            use_second && lane < int'(wr_rot[copy]));

        jsl_ram_1r1w #(
            .DEPTH(SLOTS * SLOT_ROWS),
            .WIDTH(8)
        ) u_ram (
            .clk  (clk),
            .re   (txbuf_rd.req_valid),
            .raddr(rd_row),
            .rdata(rd_bytes[copy][bank][lane]),
            .we   (lane_we),
            .waddr(wr_row),
            .wdata(rotated[8*lane+:8])
        );
      end
    end
  end

  // MERGE
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [PAYLEN_W:0] offset;
        offset = {1'b0, rd_beat_q, 8'd0} + (PAYLEN_W + 1)'(bank * LANES + lane);
        txbuf_rd.rsp[8*(bank*LANES+lane)+:8] <=
            (offset < {1'b0, split[rd_slot_q]}) ? rd_bytes[port_of[rd_slot_q][0]][bank][lane] :
            rd_bytes[port_of[rd_slot_q][1]][bank][lane];
      end
    end
  end

endmodule
