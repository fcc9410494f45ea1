// Header construction and frame layout for one packet per cycle.
module jsl_tx_build_hdr
  import jsl_pkg::*;
  import jsl_tx_build_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic    [ 47:0] local_mac,
    input  logic    [ 31:0] local_ip4,
    input  logic    [127:0] local_ip6,
    input  logic    [  7:0] ip_ttl,
    input  logic    [ 15:0] udp_dport,
    input  logic            in_valid,
    input  tx_pkt_t         in_pkt,
    input  logic            in_data,
    input  peer_t           in_peer,
    output logic            out_valid,
    output job_t            out_job
);

  localparam int ETH_BYTES = 14;
  localparam int VLAN_BYTES = 4;
  localparam int IP4_BYTES = 20;
  localparam int IP6_BYTES = 40;
  localparam int UDP_BYTES = 8;
  localparam int CRC_BYTES = 4;
  localparam logic [7:0] IP_UDP = 8'd17;
  localparam logic [7:0] ECN_ECT0 = 8'h02;

  // STAGE 1: LENGTHS
  logic                      s1_valid;
  tx_pkt_t                   s1_pkt;
  logic                      s1_data;
  peer_t                     s1_peer;
  logic    [   PAYLEN_W-1:0] pay;
  logic    [            7:0] th_len;
  logic    [            7:0] l2_len;
  logic    [            7:0] hdr_len;
  logic    [           15:0] udp_len;
  logic    [FRAME_LEN_W-1:0] frame_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_pkt  <= in_pkt;
      s1_data <= in_data;
      s1_peer <= in_peer;
    end
  end

  always_comb begin
    pay = s1_pkt.has_payload ? s1_pkt.pay_len : '0;
    th_len = 8'(th_bytes(s1_pkt.th.opcode, s1_pkt.th.sack_present));
    l2_len = s1_peer.vlan_en ? 8'(ETH_BYTES + VLAN_BYTES) : 8'(ETH_BYTES);
    hdr_len = l2_len + (s1_peer.ipv6 ? 8'(IP6_BYTES) : 8'(IP4_BYTES)) + 8'(UDP_BYTES) + th_len;
    udp_len = 16'(UDP_BYTES) + 16'(th_len) + 16'(pay) + 16'(CRC_BYTES);
    frame_len = FRAME_LEN_W'(hdr_len) + FRAME_LEN_W'(pay) + FRAME_LEN_W'(CRC_BYTES);
  end

  logic                      s2_valid;
  tx_pkt_t                   s2_pkt;
  logic                      s2_data;
  peer_t                     s2_peer;
  logic    [   PAYLEN_W-1:0] s2_pay;
  logic    [            7:0] s2_th_len;
  logic    [            7:0] s2_l2_len;
  logic    [            7:0] s2_hdr_len;
  logic    [           15:0] s2_udp_len;
  logic    [FRAME_LEN_W-1:0] s2_frame_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_pkt       <= s1_pkt;
      s2_data      <= s1_data;
      s2_peer      <= s1_peer;
      s2_pay       <= pay;
      s2_th_len    <= th_len;
      s2_l2_len    <= l2_len;
      s2_hdr_len   <= hdr_len;
      s2_udp_len   <= udp_len;
      s2_frame_len <= frame_len;
    end
  end

  // STAGE 2: HEADER BYTES AND CHECKSUM SUMS
  hdr_bytes_t        hdr;
  th_bytes_t         th_b;
  logic       [15:0] ip_total;
  logic       [17:0] sum_fixed;
  logic       [17:0] sum_addr;
  job_t              job;

  always_comb begin
    int at;
    ip_total = s2_udp_len + 16'(IP4_BYTES);
    th_b = th_serialize(s2_pkt.th);
    hdr = '0;
    for (int k = 0; k < 6; k++) begin
      hdr[k]   = s2_peer.mac[47-8*k-:8];
      hdr[6+k] = local_mac[47-8*k-:8];
    end
    at = 2 * 6;
    if (s2_peer.vlan_en) begin
      hdr[at]   = 8'h81;
      hdr[at+1] = 8'h00;
      hdr[at+2] = s2_peer.vlan_tci[15:8];
      hdr[at+3] = s2_peer.vlan_tci[7:0];
      at += VLAN_BYTES;
    end
    hdr[at]   = s2_peer.ipv6 ? 8'h86 : 8'h08;
    hdr[at+1] = s2_peer.ipv6 ? 8'hDD : 8'h00;
    at += 2;
    if (s2_peer.ipv6) begin
      hdr[at]   = {4'd6, ECN_ECT0[7:4]};
      hdr[at+1] = {ECN_ECT0[3:0], 4'd0};
      hdr[at+4] = s2_udp_len[15:8];
      hdr[at+5] = s2_udp_len[7:0];
      hdr[at+6] = IP_UDP;
      hdr[at+7] = ip_ttl;
      for (int k = 0; k < 16; k++) begin
        hdr[at+8+k]  = local_ip6[127-8*k-:8];
        hdr[at+24+k] = s2_peer.ip[127-8*k-:8];
      end
      at += IP6_BYTES;
    end else begin
      hdr[at]   = 8'h45;
      hdr[at+1] = ECN_ECT0;
      hdr[at+2] = ip_total[15:8];
      hdr[at+3] = ip_total[7:0];
      hdr[at+6] = 8'h40;  // DF
      hdr[at+8] = ip_ttl;
      hdr[at+9] = IP_UDP;
      for (int k = 0; k < 4; k++) begin
        hdr[at+12+k] = local_ip4[31-8*k-:8];
        hdr[at+16+k] = s2_peer.ip[31-8*k-:8];
      end
      at += IP4_BYTES;
    end
    hdr[at]   = s2_pkt.udp_sport[15:8];
    hdr[at+1] = s2_pkt.udp_sport[7:0];
    hdr[at+2] = udp_dport[15:8];
    hdr[at+3] = udp_dport[7:0];
    hdr[at+4] = s2_udp_len[15:8];
    hdr[at+5] = s2_udp_len[7:0];
    at += UDP_BYTES;
    for (int k = 0; k < TH_MAX_BYTES; k++) begin
      if (k < int'(s2_th_len)) hdr[at+k] = th_b[k];
    end
    sum_fixed = 18'h4502 + 18'h4000 + 18'({ip_ttl, IP_UDP}) + 18'(ip_total);
    sum_addr = 18'(local_ip4[31:16]) + 18'(local_ip4[15:0]) + 18'(s2_peer.ip[31:16]) +
        18'(s2_peer.ip[15:0]);
  end

  always_comb begin
    logic [FRAME_LEN_W-1:0] crc_end;
    crc_end = FRAME_LEN_W'(s2_hdr_len) + FRAME_LEN_W'(s2_pay) - 1'b1;
    job.drop = !s2_peer.valid;
    job.free_slot = s2_data;
    job.slot = s2_pkt.slot;
    job.pay_beats = BEAT_IDX_W'((s2_pay + PAYLEN_W'(MAC_BEAT_BYTES - 1)) >> 8);
    job.last_beat = BEAT_IDX_W'((s2_frame_len - 1'b1) >> 8);
    job.last_bytes = {1'b0, 8'(s2_frame_len - 1'b1)} + 9'd1;
    job.hdr_len = s2_hdr_len;
    job.th_start = s2_hdr_len - s2_th_len;
    job.crc_beat = BEAT_IDX_W'(crc_end >> 8);
    job.crc_pos = crc_end[7:0];
    job.crc_at = crc_end + 1'b1;
    job.hdr = hdr;
  end

  // STAGE 3: CHECKSUM
  logic        s3_valid;
  job_t        s3_job;
  logic [18:0] s3_sum;
  logic [ 7:0] s3_ip_at;
  logic        s3_ipv6;
  logic [16:0] fold;
  logic [15:0] csum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_job   <= job;
      s3_sum   <= 19'(sum_fixed) + 19'(sum_addr);
      s3_ip_at <= s2_l2_len;
      s3_ipv6  <= s2_peer.ipv6;
    end
  end

  always_comb begin
    fold = 17'(s3_sum[15:0]) + 17'(s3_sum[18:16]);
    csum = ~(fold[15:0] + 16'(fold[16]));
    out_job = s3_job;
    if (!s3_ipv6) begin
      out_job.hdr[s3_ip_at+10] = csum[15:8];
      out_job.hdr[s3_ip_at+11] = csum[7:0];
    end
  end

  assign out_valid = s3_valid;

  // UNUSED
  logic unused;
  assign unused = ^{s2_pkt.peer, s2_pkt.pay_len, s2_pkt.has_payload};

endmodule
