// Ingress parser and validator with the RX packet buffer.
module jsl_rx_parse
  import jsl_pkg::*;
  import jsl_rx_parse_pkg::*;
#(
    parameter int ROWS = RXBUF_ROWS
) (
    input logic                clk,
    input logic                rst_n,
    input cfg_t                cfg,
          jsl_axis_if.dst      mac_rx,
          jsl_stream_if.src    desc,           // rx_desc_t
          jsl_lookup_if.server rxbuf_rd,       // rxbuf_req_t, rxbuf_rsp_t
          jsl_event_if.dst     rxbuf_release,  // logic [ROW_W-1:0]
          jsl_event_if.src     cnt             // cnt_id_t
);

  localparam int RAW = $clog2(ROWS);  // row index bits; ROWS is a power of two
  localparam int DESC_DEPTH = ROWS;  // every frame takes a row, so rows run out first
  localparam int DESC_CW = $clog2(DESC_DEPTH + 5);
  localparam int HDR_DEPTH = 8;
  localparam int CRC_LAT = 4 + ($clog2(MAC_BEAT_BYTES) + 1) / 2;  // LATENCY of jsl_crc32c
  localparam int BEAT_CNT_W = FRAME_W - 8;

  typedef logic [RAW:0] ptr_t;  // row index with a wrap bit

  typedef struct packed {
    logic               disabled;
    logic               user_err;
    logic               no_room;
    logic [FRAME_W-1:0] frame_bytes;
    ptr_t               first_row;
    ptr_t               end_row;
  } frame_end_t;

  typedef struct packed {
    ptr_t end_row;
    logic accepted;
  } order_t;

  // INPUT STAGE
  logic              run;
  logic              in_frame;
  logic              in_fire;
  logic              a_valid;
  logic              a_sop;
  logic              a_last;
  logic              a_user;
  logic              a_enable;
  logic [MAC_DW-1:0] a_data;
  logic [MAC_KW-1:0] a_keep;

  assign mac_rx.tready = run;
  assign in_fire = mac_rx.tvalid && run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run      <= 1'b0;
      in_frame <= 1'b0;
      a_valid  <= 1'b0;
    end else begin
      run     <= 1'b1;
      a_valid <= in_fire;
      if (in_fire) begin
        in_frame <= !mac_rx.tlast;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire) begin
      a_sop <= !in_frame;
      a_last <= mac_rx.tlast;
      a_user <= mac_rx.tuser;
      a_enable <= cfg.enable;
      a_data <= mac_rx.tdata;
      a_keep <= mac_rx.tkeep;
    end
  end

  // BEAT LENGTH AND CRC START
  logic [8:0] beat_bytes;
  logic [7:0] th_start;

  // tkeep is contiguous from byte 0, so exactly one byte ends the run. Its
  // index is OR-reduced per bit, which synthesis builds as a tree instead of
  // the 256-deep chain of a last-match loop.
  always_comb begin
    beat_bytes = '0;
    for (int j = 0; j < MAC_KW; j++) begin
      if (a_keep[j] && (j == MAC_KW - 1 || !a_keep[(j+1)%MAC_KW])) begin
        beat_bytes = beat_bytes | 9'(j + 1);
      end
    end
  end

  always_comb begin
    logic        has_tag;
    logic [15:0] final_type;
    has_tag = ({a_data[12*8+:8], a_data[13*8+:8]} == 16'h8100);
    final_type = has_tag ? {a_data[16*8+:8], a_data[17*8+:8]} : {a_data[12*8+:8], a_data[13*8+:8]};
    th_start = 8'd42 + (has_tag ? 8'd4 : 8'd0) + ((final_type == 16'h86DD) ? 8'd20 : 8'd0);
  end

  // FRAME TRACKING AND BUFFER WRITE
  ptr_t                  wr_ptr;
  ptr_t                  tail;
  ptr_t                  frame_first;
  logic                  frame_no_room;
  logic                  frame_disabled;
  logic [BEAT_CNT_W-1:0] frame_beats;
  logic                  buf_full;
  logic                  beat_no_room;
  logic                  beat_disabled;
  logic [BEAT_CNT_W-1:0] beat_index;
  logic                  row_write;
  ptr_t                  row_first;

  assign buf_full = (wr_ptr[RAW] != tail[RAW]) && (wr_ptr[RAW-1:0] == tail[RAW-1:0]);
  assign beat_no_room = (!a_sop && frame_no_room) || buf_full;
  assign beat_disabled = a_sop ? !a_enable : frame_disabled;
  assign beat_index = a_sop ? '0 : frame_beats;
  assign row_write = a_valid && !beat_no_room && !beat_disabled;
  assign row_first = a_sop ? wr_ptr : frame_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
    end else if (row_write) begin
      wr_ptr <= wr_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      frame_first <= row_first;
      frame_no_room <= beat_no_room;
      frame_disabled <= beat_disabled;
      if (beat_index != '1) begin
        frame_beats <= beat_index + 1'b1;
      end else begin
        frame_beats <= beat_index;
      end
    end
  end

  // Placement reads only rows of emitted descriptors, so a read never meets
  // the row being written.
  logic              rd_q_valid;
  logic [   RAW-1:0] rd_q_row;
  logic [MAC_DW-1:0] rd_data;

  jsl_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(MAC_DW)
  ) u_buf (
      .clk  (clk),
      .re   (rd_q_valid),
      .raddr(rd_q_row),
      .rdata(rd_data),
      .we   (row_write),
      .waddr(wr_ptr[RAW-1:0]),
      .wdata(a_data)
  );

  // RX BUFFER READ PORT
  logic rsp_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_q_valid <= 1'b0;
      rsp_valid  <= 1'b0;
    end else begin
      rd_q_valid <= rxbuf_rd.req_valid;
      rsp_valid  <= rd_q_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rxbuf_rd.req_valid) begin
      rd_q_row <= rxbuf_rd.req[RAW-1:0];
    end
  end

  assign rxbuf_rd.rsp_valid = rsp_valid;
  assign rxbuf_rd.rsp = rd_data;

  // CRC-32C OVER TRANSPORT HEADER, PAYLOAD AND TRAILER
  logic        crc_valid;
  logic [31:0] crc_value;

  jsl_crc32c #(
      .BYTES(MAC_BEAT_BYTES)
  ) u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (a_valid),
      .in_sop   (a_sop),
      .in_eop   (a_last),
      .in_data  (a_data),
      .in_first (th_start),
      .in_last  (8'(beat_bytes - 9'd1)),
      .out_valid(crc_valid),
      .out_crc  (crc_value)
  );

  // HEADER CHECKS
  logic                               hdr_valid;
  hdr_res_t                           hdr_res;
  logic                               hdr_push_ready;
  logic                               hdr_pop_valid;
  logic                               hdr_pop;
  hdr_res_t                           hdr_head;
  logic     [$clog2(HDR_DEPTH+1)-1:0] hdr_count;

  jsl_rx_parse_hdr u_hdr (
      .clk      (clk),
      .rst_n    (rst_n),
      .local_mac(cfg.local_mac),
      .local_ip4(cfg.local_ip4),
      .local_ip6(cfg.local_ip6),
      .udp_dport(cfg.udp_dport),
      .in_valid (a_valid && a_sop),
      .in_bytes (a_data[HDR_BYTES*8-1:0]),
      .out_valid(hdr_valid),
      .out_res  (hdr_res)
  );

  jsl_fifo #(
      .T    (hdr_res_t),
      .DEPTH(HDR_DEPTH)
  ) u_hdr_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(hdr_valid),
      .push_ready(hdr_push_ready),
      .push_data (hdr_res),
      .pop_valid (hdr_pop_valid),
      .pop_ready (hdr_pop),
      .pop_data  (hdr_head),
      .count     (hdr_count)
  );

  // FRAME END, DELAYED TO MEET ITS CRC
  frame_end_t               end_now;
  logic       [CRC_LAT-1:0] end_valid;
  frame_end_t [CRC_LAT-1:0] end_line;

  always_comb begin
    end_now.disabled    = beat_disabled;
    end_now.user_err    = a_user;
    end_now.no_room     = beat_no_room;
    end_now.frame_bytes = {beat_index, 8'h00} + FRAME_W'(beat_bytes);
    end_now.first_row   = row_first;
    end_now.end_row     = row_write ? wr_ptr + 1'b1 : wr_ptr;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_valid <= '0;
    end else begin
      end_valid <= {end_valid[CRC_LAT-2:0], a_valid && a_last};
    end
  end

  always_ff @(posedge clk) begin
    end_line <= {end_line[CRC_LAT-2:0], end_now};
  end

  // DECISION
  frame_end_t               fin;
  logic                     decide;
  drop_e                    cause;
  logic                     desc_push_ready;
  logic                     accept;
  rx_desc_t                 desc_new;
  logic       [DESC_CW-1:0] desc_count;

  assign fin    = end_line[CRC_LAT-1];
  assign decide = end_valid[CRC_LAT-1];
  assign hdr_pop = decide;

  always_comb begin
    if (fin.disabled) cause = DROP_DISABLED;
    else if (fin.user_err) cause = DROP_MAC_ERR;
    else if (fin.frame_bytes < FRAME_W'(hdr_head.eth_bytes)) cause = DROP_RUNT;
    else if (hdr_head.etype_bad) cause = DROP_ETHERTYPE;
    else if (hdr_head.vlan_bad) cause = DROP_VLAN;
    else if (fin.frame_bytes < FRAME_W'(hdr_head.min_bytes)) cause = DROP_RUNT;
    else if (hdr_head.dst_bad) cause = DROP_DST_ADDR;
    else if (hdr_head.csum_bad) cause = DROP_IP4_CSUM;
    else if (hdr_head.ip_hdr_bad) cause = DROP_IP_HDR;
    else if (fin.frame_bytes != hdr_head.ip_bytes) cause = DROP_IP_LEN;
    else if (hdr_head.udp_len_bad) cause = DROP_UDP_LEN;
    else if (hdr_head.port_bad) cause = DROP_UDP_PORT;
    else if (hdr_head.th_bad) cause = DROP_TH_HDR;
    else if (crc_value != CRC_RESIDUE) cause = DROP_CRC;
    else if (fin.no_room || !desc_push_ready) cause = DROP_NO_BUF;
    else cause = DROP_NONE;
  end

  assign accept = decide && (cause == DROP_NONE);

  always_comb begin
    desc_new = hdr_head.desc;
    desc_new.row = ROW_W'(fin.first_row[RAW-1:0]);
    desc_new.end_row = ROW_W'(fin.end_row[RAW-1:0]);
  end

  // Descriptors wait here while the context pipeline holds, so a frame is
  // dropped for room only when the buffer itself is full.
  assign desc_push_ready = (desc_count < DESC_CW'(DESC_DEPTH));

  jsl_ram_fifo #(
      .T    (rx_desc_t),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(accept),
      .push_data (desc_new),
      .pop_valid (desc.valid),
      .pop_ready (desc.ready),
      .pop_data  (desc.data),
      .count     (desc_count)
  );

  // DROP COUNTS
  logic    cnt_valid;
  cnt_id_t cnt_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_valid <= 1'b0;
    end else begin
      cnt_valid <= decide && !accept;
    end
  end

  always_ff @(posedge clk) begin
    cnt_id <= cnt_id_t'(cause);
  end

  assign cnt.valid = cnt_valid;
  assign cnt.data  = cnt_id;

  // ROW RECLAIM IN ARRIVAL ORDER
  // Rows of a dropped frame are freed when it reaches the head, and rows of
  // an accepted frame when its release has come, so a late CRC drop behind
  // newer frames only waits its turn.
  logic           order_push;
  logic           order_push_ready;
  logic           order_valid;
  logic           order_pop;
  order_t         order_head;
  order_t         order_new;
  logic   [RAW:0] order_count;
  logic   [RAW:0] releases;
  logic           release_take;

  assign order_push = decide && (fin.end_row != fin.first_row);
  assign order_new.end_row = fin.end_row;
  assign order_new.accepted = accept;

  jsl_fifo #(
      .T    (order_t),
      .DEPTH(ROWS)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(order_push),
      .push_ready(order_push_ready),
      .push_data (order_new),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_head),
      .count     (order_count)
  );

  assign release_take = order_valid && order_head.accepted &&
      ((releases != '0) || rxbuf_release.valid);
  assign order_pop = order_valid && (!order_head.accepted || release_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail     <= '0;
      releases <= '0;
    end else begin
      if (order_pop) begin
        tail <= order_head.end_row;
      end
      releases <= releases + (RAW + 1)'(rxbuf_release.valid) - (RAW + 1)'(release_take);
    end
  end

  // UNUSED
  // Only the address and port fields of the configuration are read here, and
  // the remaining taps are read by the bound checker.
  logic unused;
  assign unused = ^{cfg, hdr_count, order_count, rxbuf_release.data,
      order_push_ready, hdr_push_ready, crc_valid, hdr_pop_valid};

endmodule
