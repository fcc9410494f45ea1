// Assertions on the parser's pipeline alignment, queues and ports.
module jsl_rx_parse_chk
  import jsl_pkg::*;
#(
    parameter  int ROWS = RXBUF_ROWS,
    localparam int RAW  = $clog2(ROWS)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             decide,
    input logic             crc_valid,
    input logic             hdr_valid,
    input logic             hdr_push_ready,
    input logic             hdr_pop_valid,
    input logic             order_push,
    input logic             order_push_ready,
    input logic     [RAW:0] wr_ptr,
    input logic     [RAW:0] tail,
    input logic             tready,
    input logic             desc_valid,
    input logic             desc_ready,
    input rx_desc_t         desc_data,
    input logic             cnt_valid,
    input cnt_id_t          cnt_data,
    input logic             rd_req_valid,
    input logic             rd_rsp_valid
);

  initial begin
    assert ((1 << RAW) == ROWS)
    else $error("ROWS must be a power of two");
  end

  // PIPELINE ALIGNMENT
  a_crc_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) decide == crc_valid);
  a_hdr_ready :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> hdr_pop_valid);
  a_hdr_room :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_valid |-> hdr_push_ready);
  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_push_ready);

  // BUFFER OCCUPANCY
  a_rows_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_ptr - tail) <= (RAW + 1)'(ROWS));

  // PORTS
  a_tready_reset :
  assert property (@(posedge clk) !rst_n |=> !tready);
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && !desc_ready |=> desc_valid && $stable(
      desc_data
  ));
  a_desc_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid |-> int'(desc_data.row) < ROWS && int'(desc_data.end_row) < ROWS &&
      desc_data.pay_len <= PAYLEN_W'(MTU_MAX));
  a_cnt_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnt_valid |-> cnt_data != '0 &&
      (cnt_data <= cnt_id_t'(DROP_NO_BUF) || cnt_data == cnt_id_t'(DROP_DISABLED)));

  a_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid == $past(
      rd_req_valid, RXBUF_LAT
  ));

  // COVER POINTS
  // One point per drop cause that the parser decides.
  c_drop_mac_err :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_valid && cnt_data == cnt_id_t'(DROP_MAC_ERR));
  c_drop_runt :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_valid && cnt_data == cnt_id_t'(DROP_RUNT));
  c_drop_ethertype :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_valid && cnt_data == cnt_id_t'(DROP_ETHERTYPE));
  c_drop_vlan :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_valid && cnt_data == cnt_id_t'(DROP_VLAN));
  c_drop_dst_addr :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_valid && cnt_data == cnt_id_t'(DROP_DST_ADDR));
  c_drop_ip4_csum :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_valid && cnt_data == cnt_id_t'(DROP_IP4_CSUM));
  c_drop_ip_hdr :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_valid && cnt_data == cnt_id_t'(DROP_IP_HDR));
  c_drop_ip_len :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_valid && cnt_data == cnt_id_t'(DROP_IP_LEN));
  c_drop_udp_len :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_valid && cnt_data == cnt_id_t'(DROP_UDP_LEN));
  c_drop_udp_port :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_valid && cnt_data == cnt_id_t'(DROP_UDP_PORT));
  c_drop_th_hdr :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_valid && cnt_data == cnt_id_t'(DROP_TH_HDR));
  c_drop_crc :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_valid && cnt_data == cnt_id_t'(DROP_CRC));
  c_drop_no_buf :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_valid && cnt_data == cnt_id_t'(DROP_NO_BUF));
  c_drop_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_valid && cnt_data == cnt_id_t'(DROP_DISABLED));

endmodule
