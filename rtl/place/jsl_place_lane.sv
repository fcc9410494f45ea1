// Placement lane of one host port: row reads, byte rotation and write bursts.
module jsl_place_lane
  import jsl_pkg::*;
  import jsl_place_pkg::*;
#(
    parameter int SEG_DEPTH = 4,
    parameter int ROW_DEPTH = 4,
    parameter int CREDITS   = 64  // bursts whose bytes are not yet returned
) (
    input logic clk,
    input logic rst_n,
    // segments from the dispatcher
    input logic seg_valid,
    output logic seg_ready,
    input seg_t seg,
    // RX buffer reads, granted by the engine
    output logic rd_req,
    output logic [ROW_W-1:0] rd_row,
    output logic rd_last,  // last row of its segment
    input logic rd_grant,
    input logic row_valid,
    input logic [MAC_DW-1:0] row_data,
    // write bursts
    jsl_axi_wr_if.client wr,
    input logic credit_return,
    output logic aw_split,  // a burst that is not the last of its segment
    output logic aw_epoch
);

  localparam int CREDIT_W = $clog2(CREDITS + 1);
  localparam int ROW_CW = $clog2(ROW_DEPTH + 1);
  localparam int HALF_W = MAC_DW / 2;

  // SEGMENT QUEUES
  // Burst requests, row reads and W beats each walk their own copy of a segment.
  logic aw_seg_valid;
  logic aw_seg_pop;
  seg_t aw_seg;
  logic rd_seg_valid;
  logic rd_seg_pop;
  seg_t rd_seg;
  logic w_seg_valid;
  logic w_seg_pop;
  seg_t w_seg;
  logic [2:0] seg_room;
  logic [$clog2(SEG_DEPTH+1)-1:0] aw_seg_count;
  logic [$clog2(SEG_DEPTH+1)-1:0] rd_seg_count;
  logic [$clog2(SEG_DEPTH+1)-1:0] w_seg_count;

  assign seg_ready = &seg_room;

  jsl_fifo #(
      .T    (seg_t),
      .DEPTH(SEG_DEPTH)
  ) u_aw_seg (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(seg_valid && seg_ready),
      .push_ready(seg_room[0]),
      .push_data (seg),
      .pop_valid (aw_seg_valid),
      .pop_ready (aw_seg_pop),
      .pop_data  (aw_seg),
      .count     (aw_seg_count)
  );

  jsl_fifo #(
      .T    (seg_t),
      .DEPTH(SEG_DEPTH)
  ) u_rd_seg (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(seg_valid && seg_ready),
      .push_ready(seg_room[1]),
      .push_data (seg),
      .pop_valid (rd_seg_valid),
      .pop_ready (rd_seg_pop),
      .pop_data  (rd_seg),
      .count     (rd_seg_count)
  );

  jsl_fifo #(
      .T    (seg_t),
      .DEPTH(SEG_DEPTH)
  ) u_w_seg (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(seg_valid && seg_ready),
      .push_ready(seg_room[2]),
      .push_data (seg),
      .pop_valid (w_seg_valid),
      .pop_ready (w_seg_pop),
      .pop_data  (w_seg),
      .count     (w_seg_count)
  );

  // BURST REQUESTS
  // Bursts end at 2 KB boundaries, which keeps them within 16 beats and inside the page.
  logic aw_active;
  logic [11:0] aw_cursor;  // byte offset in the page
  logic [PAYLEN_W-1:0] aw_left;
  logic [11:0] aw_cur;
  logic [PAYLEN_W-1:0] aw_rem;
  logic [12:0] aw_room;
  logic [PAYLEN_W-1:0] aw_bytes;
  logic [12:0] aw_span;
  logic aw_seg_last;
  logic aw_load;
  logic [CREDIT_W-1:0] credit_used;
  place_user_t aw_user;

  assign aw_cur = aw_active ? aw_cursor : aw_seg.haddr[11:0];
  assign aw_rem = aw_active ? aw_left : aw_seg.len;
  assign aw_room = 13'd2048 - 13'(aw_cur[10:0]);
  assign aw_bytes = (aw_rem < aw_room) ? aw_rem : aw_room;
  assign aw_span = 13'(aw_cur[6:0]) + aw_bytes - 13'd1;
  assign aw_seg_last = (aw_bytes == aw_rem);
  assign aw_load = rst_n && aw_seg_valid && (!wr.aw_valid || wr.aw_ready) &&
      (credit_used < CREDIT_W'(CREDITS));
  assign aw_seg_pop = aw_load && aw_seg_last;
  assign aw_split = aw_load && !aw_seg_last;
  assign aw_epoch = aw_seg.epoch;

  assign aw_user.epoch = aw_seg.epoch;
  assign aw_user.send_side = aw_seg.send_side;
  assign aw_user.bytes = aw_bytes;
  assign aw_user.gen = aw_seg.gen;
  assign aw_user.qpn = aw_seg.qpn;
  assign aw_user.cnt_idx = aw_seg.cnt_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr.aw_valid <= 1'b0;
      aw_active   <= 1'b0;
      credit_used <= '0;
    end else begin
      if (aw_load) begin
        wr.aw_valid <= 1'b1;
        aw_active   <= !aw_seg_last;
      end else if (wr.aw_ready) begin
        wr.aw_valid <= 1'b0;
      end
      credit_used <= credit_used + CREDIT_W'(aw_load) - CREDIT_W'(credit_return);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      wr.aw.addr <= {aw_seg.haddr[63:12], aw_cur[11:7], 7'd0};
      wr.aw.len <= 8'(aw_span[12:7]);
      wr.aw.user <= AXI_USER_W'(aw_user);
      aw_cursor <= aw_cur + 12'(aw_bytes);
      aw_left <= aw_rem - aw_bytes;
    end
  end

  // ROW READS
  logic row_pop;
  logic rd_active;
  logic [ROW_W-1:0] rd_next;
  logic [5:0] rd_left;
  logic [ROW_CW-1:0] rows_held;  // rows read or in flight, not yet used

  assign rd_req = rst_n && rd_seg_valid && (rows_held < ROW_CW'(ROW_DEPTH));
  assign rd_row = rd_active ? rd_next : rd_seg.row_first;
  assign rd_last = rd_active ? (rd_left == 6'd1) : (rd_seg.row_count == 6'd1);
  assign rd_seg_pop = rd_grant && rd_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_active <= 1'b0;
      rows_held <= '0;
    end else begin
      if (rd_grant) begin
        rd_active <= !rd_last;
      end
      rows_held <= rows_held + ROW_CW'(rd_grant) - ROW_CW'(row_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (rd_grant) begin
      rd_next <= rd_row + ROW_W'(1);
      rd_left <= (rd_active ? rd_left : rd_seg.row_count) - 6'd1;
    end
  end

  // ROW BUFFER
  logic [1:0] row_head_valid;
  logic [1:0] row_room;
  logic [MAC_DW-1:0] row_head;
  logic [ROW_CW-1:0] row_count[2];

  // Rows are queued as two halves, so no flop array passes the macro threshold.
  for (genvar half = 0; half < 2; half++) begin : g_rows
    jsl_fifo #(
        .T    (logic [HALF_W-1:0]),
        .DEPTH(ROW_DEPTH)
    ) u_rows (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(row_valid),
        .push_ready(row_room[half]),
        .push_data (row_data[half*HALF_W+:HALF_W]),
        .pop_valid (row_head_valid[half]),
        .pop_ready (row_pop),
        .pop_data  (row_head[half*HALF_W+:HALF_W]),
        .count     (row_count[half])
    );
  end

  // W BEATS
  logic [5:0] beat;
  logic primed;  // upper half of the first row is held for an odd start
  logic [HALF_W-1:0] held_half;
  logic prime;
  logic beat_odd;
  logic beat_first;
  logic beat_last;
  logic [3:0] beat_slot;  // beat within its 2 KB block
  logic w_free;
  logic w_load;
  logic [MAC_DW-1:0] window;
  logic [6:0] lane_first;
  logic [6:0] lane_last;
  logic [6:0] seg_end_lane;
  axi_w_t w_next;

  assign prime = w_seg_valid && w_seg.odd_start && !primed;
  assign beat_odd = w_seg.odd_start ^ beat[0];
  assign beat_first = (beat == 6'd0);
  assign beat_last = (beat == w_seg.beats - 6'd1);
  assign beat_slot = w_seg.haddr[10:7] + beat[3:0];
  assign w_free = !wr.w_valid || wr.w_ready;
  assign w_load = rst_n && w_seg_valid && !prime && row_head_valid[0] && w_free;
  assign w_seg_pop = w_load && beat_last;
  assign row_pop = (rst_n && prime && row_head_valid[0]) || (w_load && (!beat_odd || beat_last));

  assign window = beat_odd ? {row_head[HALF_W-1:0], held_half} : row_head;
  assign seg_end_lane = w_seg.haddr[6:0] + 7'(w_seg.len) - 7'd1;
  assign lane_first = beat_first ? w_seg.haddr[6:0] : 7'd0;
  assign lane_last = beat_last ? seg_end_lane : 7'd127;

  always_comb begin
    w_next.data = AXI_DW'(window >> {w_seg.rot, 3'd0});
    w_next.strb = ({AXI_SW{1'b1}} << lane_first) & ({AXI_SW{1'b1}} >> (7'd127 - lane_last));
    w_next.last = beat_last || (beat_slot == 4'd15);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr.w_valid <= 1'b0;
      beat <= '0;
      primed <= 1'b0;
    end else begin
      if (w_load) begin
        wr.w_valid <= 1'b1;
      end else if (wr.w_ready) begin
        wr.w_valid <= 1'b0;
      end
      if (prime && row_head_valid[0]) begin
        primed <= 1'b1;
      end
      if (w_seg_pop) begin
        beat   <= '0;
        primed <= 1'b0;
      end else if (w_load) begin
        beat <= beat + 6'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      wr.w <= w_next;
    end
    if ((prime && row_head_valid[0]) || (w_load && !beat_odd)) begin
      held_half <= row_head[MAC_DW-1:HALF_W];
    end
  end

  // Each queue copy uses only some segment fields, and row room is kept by the read credit.
  logic unused_counts;
  assign unused_counts = ^{
    aw_seg_count, rd_seg_count, w_seg_count, row_count[0], row_count[1], row_room, row_head_valid[1], aw_seg, rd_seg, w_seg, aw_span
  };

endmodule
