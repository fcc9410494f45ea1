// Header checks and descriptor fields from the first beat of a frame.
module jsl_rx_parse_hdr
  import jsl_pkg::*;
  import jsl_rx_parse_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic       [ 47:0] local_mac,
    input  logic       [ 31:0] local_ip4,
    input  logic       [127:0] local_ip6,
    input  logic       [ 15:0] udp_dport,
    input  logic               in_valid,
    input  hdr_bytes_t         in_bytes,
    output logic               out_valid,
    output hdr_res_t           out_res
);

  localparam logic [15:0] ETH_IP4 = 16'h0800;
  localparam logic [15:0] ETH_IP6 = 16'h86DD;
  localparam logic [15:0] ETH_VLAN = 16'h8100;
  localparam logic [15:0] ETH_QINQ = 16'h88A8;
  localparam logic [7:0] IP_UDP = 8'd17;
  localparam int ETH_BYTES = 14;
  localparam int VLAN_BYTES = 4;
  localparam int IP4_BYTES = 20;
  localparam int IP6_BYTES = 40;
  localparam int UDP_BYTES = 8;
  localparam int UDP_KEPT = 6;  // the checksum is not checked
  localparam int CRC_BYTES = 4;

  // STAGE 1: RAW BYTES
  logic       s1_valid;
  hdr_bytes_t s1_bytes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_bytes <= in_bytes;
    end
  end

  // STAGE 2: LAYOUT AND FIELD SELECTION
  logic      [         15:0]      outer_type;
  logic      [         15:0]      inner_type;
  logic      [         15:0]      final_type;
  logic                           has_tag;
  logic                           ipv6;
  logic      [IP6_BYTES-1:0][7:0] ip_sel;
  logic      [ UDP_KEPT-1:0][7:0] udp_sel;
  th_bytes_t                      th_sel;

  always_comb begin
    int ip_at;
    int udp_at;
    outer_type = {s1_bytes[12], s1_bytes[13]};
    inner_type = {s1_bytes[16], s1_bytes[17]};
    has_tag    = (outer_type == ETH_VLAN);
    final_type = has_tag ? inner_type : outer_type;
    ipv6       = (final_type == ETH_IP6);
    ip_at      = has_tag ? ETH_BYTES + VLAN_BYTES : ETH_BYTES;
    udp_at     = ip_at + (ipv6 ? IP6_BYTES : IP4_BYTES);
    for (int k = 0; k < IP6_BYTES; k++) begin
      ip_sel[k] = s1_bytes[ip_at+k];
    end
    for (int k = 0; k < UDP_KEPT; k++) begin
      udp_sel[k] = s1_bytes[udp_at+k];
    end
    for (int k = 0; k < TH_MAX_BYTES; k++) begin
      th_sel[k] = s1_bytes[udp_at+UDP_BYTES+k];
    end
  end

  logic                           s2_valid;
  logic      [         47:0]      s2_dst_mac;
  logic                           s2_tagged;
  logic      [          7:0]      s2_eth_bytes;
  logic                           s2_ipv6;
  logic                           s2_etype_bad;
  logic                           s2_vlan_bad;
  logic      [IP6_BYTES-1:0][7:0] s2_ip;
  logic      [ UDP_KEPT-1:0][7:0] s2_udp;
  th_bytes_t                      s2_th;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  // Two tags of either kind are stacking and not an unknown EtherType, so the
  // two causes never overlap. A lone S-tag is an unknown EtherType.
  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_dst_mac <= {s1_bytes[0], s1_bytes[1], s1_bytes[2], s1_bytes[3], s1_bytes[4], s1_bytes[5]};
      s2_tagged <= has_tag;
      s2_eth_bytes <= (outer_type == ETH_VLAN || outer_type == ETH_QINQ) ?
          8'(ETH_BYTES + VLAN_BYTES) : 8'(ETH_BYTES);
      s2_ipv6 <= ipv6;
      s2_vlan_bad <= (outer_type == ETH_VLAN || outer_type == ETH_QINQ) &&
          (inner_type == ETH_VLAN || inner_type == ETH_QINQ);
      s2_etype_bad <= !((outer_type == ETH_VLAN || outer_type == ETH_QINQ) &&
          (inner_type == ETH_VLAN || inner_type == ETH_QINQ)) &&
          !(final_type == ETH_IP4 || final_type == ETH_IP6);
      s2_ip <= ip_sel;
      s2_udp <= udp_sel;
      s2_th <= th_sel;
    end
  end

  // STAGE 3: FIELDS
  logic [  3:0]       ip_version;
  logic [ 15:0]       ip4_total;
  logic [ 15:0]       ip6_payload;
  logic [ 31:0]       ip4_dst;
  logic [127:0]       ip6_dst;
  logic [127:0]       src_ip;
  logic [ 16:0]       ip_payload;
  logic [ 15:0]       udp_len;
  logic [  7:0]       l2_bytes;
  logic [  7:0]       ip_hdr_bytes;
  logic [  7:0]       th_len;
  logic [  4:0][16:0] csum_pair;
  logic               known_opcode;

  always_comb begin
    ip_version  = s2_ip[0][7:4];
    ip4_total   = {s2_ip[2], s2_ip[3]};
    ip6_payload = {s2_ip[4], s2_ip[5]};
    ip4_dst     = {s2_ip[16], s2_ip[17], s2_ip[18], s2_ip[19]};
    for (int k = 0; k < 16; k++) begin
      ip6_dst[127-8*k-:8] = s2_ip[24+k];
    end
    src_ip = '0;
    if (s2_ipv6) begin
      for (int k = 0; k < 16; k++) begin
        src_ip[127-8*k-:8] = s2_ip[8+k];
      end
    end else begin
      src_ip[31:0] = {s2_ip[12], s2_ip[13], s2_ip[14], s2_ip[15]};
    end
    ip_payload = s2_ipv6 ? {1'b0, ip6_payload} : {1'b0, ip4_total} - 17'(IP4_BYTES);
    udp_len = {s2_udp[4], s2_udp[5]};
    l2_bytes = s2_tagged ? 8'(ETH_BYTES + VLAN_BYTES) : 8'(ETH_BYTES);
    ip_hdr_bytes = s2_ipv6 ? 8'(IP6_BYTES) : 8'(IP4_BYTES);
    known_opcode = (s2_th[TH_OFF_OPCODE] <= 8'(OP_ACK_REQ));
    th_len = 8'(th_bytes(opcode_e'(s2_th[TH_OFF_OPCODE][3:0]), s2_th[TH_OFF_ACK_FLAGS][0]));
    if (!known_opcode) begin
      th_len = 8'(TH_BASE_BYTES);
    end
    for (int p = 0; p < 5; p++) begin
      csum_pair[p] = 17'({s2_ip[4*p], s2_ip[4*p+1]}) + 17'({s2_ip[4*p+2], s2_ip[4*p+3]});
    end
  end

  logic                     s3_valid;
  logic [        4:0][16:0] s3_csum_pair;
  logic                     s3_ihl_ok;
  logic                     s3_etype_bad;
  logic                     s3_vlan_bad;
  logic                     s3_dst_bad;
  logic                     s3_ip_hdr_bad;
  logic                     s3_udp_len_bad;
  logic                     s3_port_bad;
  logic                     s3_th_version_bad;
  logic                     s3_known_opcode;
  logic                     s3_no_payload;
  logic [       15:0]       s3_udp_len;
  logic [        7:0]       s3_th_len;
  logic [        7:0]       s3_min_bytes;
  logic [        7:0]       s3_eth_bytes;
  logic [        7:0]       s3_pay_off;
  logic [FRAME_W-1:0]       s3_ip_bytes;
  logic                     s3_ipv6;
  logic [      127:0]       s3_src_ip;
  logic                     s3_ecn_ce;
  logic [       15:0]       s3_udp_sport;
  th_t                      s3_th;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_csum_pair <= csum_pair;
      s3_ihl_ok <= !s2_ipv6 && (s2_ip[0][3:0] == 4'd5);
      s3_etype_bad <= s2_etype_bad;
      s3_vlan_bad <= s2_vlan_bad;
      s3_dst_bad <= (s2_dst_mac != local_mac) ||
          (s2_ipv6 ? (ip6_dst != local_ip6) : (ip4_dst != local_ip4));
      if (s2_ipv6) begin
        s3_ip_hdr_bad <= (ip_version != 4'd6) || (s2_ip[6] != IP_UDP);
      end else begin
        s3_ip_hdr_bad <= (ip_version != 4'd4) || (s2_ip[0][3:0] != 4'd5) || s2_ip[6][5] ||
            ({s2_ip[6][4:0], s2_ip[7]} != 13'd0) || (s2_ip[9] != IP_UDP);
      end
      s3_udp_len_bad <= ({1'b0, udp_len} != ip_payload);
      s3_port_bad <= ({s2_udp[2], s2_udp[3]} != udp_dport);
      s3_th_version_bad <= (s2_th[TH_OFF_VER] != TH_VERSION);
      s3_known_opcode <= known_opcode;
      s3_no_payload <= !(s2_th[TH_OFF_OPCODE] == 8'(OP_WRITE) ||
          s2_th[TH_OFF_OPCODE] == 8'(OP_WRITE_IMM) || s2_th[TH_OFF_OPCODE] == 8'(OP_SEND) ||
          s2_th[TH_OFF_OPCODE] == 8'(OP_READ_RESP));
      s3_udp_len <= udp_len;
      s3_th_len <= th_len;
      s3_min_bytes <= l2_bytes + ip_hdr_bytes + 8'(UDP_BYTES) + th_len + 8'(CRC_BYTES);
      s3_eth_bytes <= s2_eth_bytes;
      s3_pay_off <= l2_bytes + ip_hdr_bytes + 8'(UDP_BYTES) + th_len;
      s3_ip_bytes <= FRAME_W'(l2_bytes) +
          (s2_ipv6 ? FRAME_W'(IP6_BYTES) + FRAME_W'(ip6_payload) : FRAME_W'(ip4_total));
      s3_ipv6 <= s2_ipv6;
      s3_src_ip <= src_ip;
      s3_ecn_ce <= s2_ipv6 ? (s2_ip[1][5:4] == 2'b11) : (s2_ip[1][1:0] == 2'b11);
      s3_udp_sport <= {s2_udp[0], s2_udp[1]};
      s3_th <= th_parse(s2_th);
    end
  end

  // STAGE 4: CHECKSUM AND PAYLOAD LENGTH
  logic [19:0] csum_sum;
  logic [17:0] pay_len;  // signed, negative when the UDP length is too short
  logic        th_bad;

  always_comb begin
    csum_sum = 20'(s3_csum_pair[0]) + 20'(s3_csum_pair[1]) + 20'(s3_csum_pair[2]) +
        20'(s3_csum_pair[3]) + 20'(s3_csum_pair[4]);
    pay_len = 18'(s3_udp_len) - 18'(UDP_BYTES) - 18'(s3_th_len) - 18'(CRC_BYTES);
    th_bad = s3_th_version_bad || !s3_known_opcode || pay_len[17] ||
        (pay_len > 18'(MTU_MAX)) || (s3_no_payload && pay_len != '0);
  end

  logic            s4_valid;
  logic     [19:0] s4_csum_sum;
  logic            s4_ihl_ok;
  hdr_res_t        s4_res;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_csum_sum <= csum_sum;
      s4_ihl_ok <= s3_ihl_ok;
      s4_res.etype_bad <= s3_etype_bad;
      s4_res.vlan_bad <= s3_vlan_bad;
      s4_res.dst_bad <= s3_dst_bad;
      s4_res.csum_bad <= 1'b0;
      s4_res.ip_hdr_bad <= s3_ip_hdr_bad;
      s4_res.udp_len_bad <= s3_udp_len_bad;
      s4_res.port_bad <= s3_port_bad;
      s4_res.th_bad <= th_bad;
      s4_res.min_bytes <= s3_min_bytes;
      s4_res.eth_bytes <= s3_eth_bytes;
      s4_res.ip_bytes <= s3_ip_bytes;
      s4_res.desc.row <= '0;
      s4_res.desc.end_row <= '0;
      s4_res.desc.pay_off <= s3_pay_off;
      s4_res.desc.pay_len <= PAYLEN_W'(pay_len);
      s4_res.desc.ipv6 <= s3_ipv6;
      s4_res.desc.src_ip <= s3_src_ip;
      s4_res.desc.ecn_ce <= s3_ecn_ce;
      s4_res.desc.udp_sport <= s3_udp_sport;
      s4_res.desc.th <= s3_th;
    end
  end

  // OUTPUT WITH THE FOLDED CHECKSUM
  // Only a 20-byte IPv4 header has its checksum checked, because options are
  // refused as an IP header fault.
  logic [16:0] csum_fold;
  logic [15:0] csum_final;

  always_comb begin
    csum_fold  = 17'(s4_csum_sum[15:0]) + 17'(s4_csum_sum[19:16]);
    csum_final = csum_fold[15:0] + 16'(csum_fold[16]);
    out_res    = s4_res;
    out_res.csum_bad = s4_ihl_ok && (csum_final != 16'hFFFF);
  end

  assign out_valid = s4_valid;

endmodule
