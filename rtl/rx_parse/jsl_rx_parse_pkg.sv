// Types shared by the parser and its header stage.
package jsl_rx_parse_pkg;
  import jsl_pkg::*;

  localparam int HDR_BYTES = 136;  // largest header stack, rounded up
  localparam int TH_MAX_BYTES = TH_BASE_BYTES + 12 + TH_SACK_BYTES;
  localparam int FRAME_W = 17;  // frame bytes, saturating beat count
  localparam logic [31:0] CRC_RESIDUE = 32'h48674BC7;  // CRC-32C over data and its own CRC

  typedef logic [HDR_BYTES-1:0][7:0] hdr_bytes_t;
  typedef logic [TH_MAX_BYTES-1:0][7:0] th_bytes_t;

  // header checks of one frame, taken from its first beat
  typedef struct packed {
    logic               etype_bad;
    logic               vlan_bad;
    logic               dst_bad;
    logic               csum_bad;
    logic               ip_hdr_bad;
    logic               udp_len_bad;
    logic               port_bad;
    logic               th_bad;
    logic [7:0]         eth_bytes;    // Ethernet header with its tags
    logic [7:0]         min_bytes;    // headers and CRC
    logic [FRAME_W-1:0] ip_bytes;     // frame bytes the IP length implies
    rx_desc_t           desc;
  } hdr_res_t;

  // transport header fields, unused fields zero
  function automatic th_t th_parse(th_bytes_t b);
    th_t th;
    opcode_e opcode;
    th        = '0;
    opcode    = opcode_e'(b[TH_OFF_OPCODE][3:0]);
    th.opcode = opcode;
    th.flags  = b[TH_OFF_FLAGS][3:0];
    th.path   = b[TH_OFF_PATH][PATH_W-1:0];
    th.dqpn   = {b[TH_OFF_DQPN], b[TH_OFF_DQPN+1], b[TH_OFF_DQPN+2]};
    th.dgen   = b[TH_OFF_DGEN];
    th.psn    = {b[TH_OFF_PSN], b[TH_OFF_PSN+1], b[TH_OFF_PSN+2]};
    th.msn    = {b[TH_OFF_MSN], b[TH_OFF_MSN+1], b[TH_OFF_MSN+2]};
    th.moff   = {b[TH_OFF_MOFF], b[TH_OFF_MOFF+1], b[TH_OFF_MOFF+2], b[TH_OFF_MOFF+3]};
    th.mlen   = {b[TH_OFF_MLEN], b[TH_OFF_MLEN+1], b[TH_OFF_MLEN+2], b[TH_OFF_MLEN+3]};
    case (opcode)
      OP_WRITE, OP_WRITE_IMM, OP_READ_REQ: begin
        for (int k = 0; k < 8; k++) begin
          th.va[63-8*k-:8] = b[TH_OFF_VA+k];
        end
        th.rkey = {b[TH_OFF_RKEY], b[TH_OFF_RKEY+1], b[TH_OFF_RKEY+2], b[TH_OFF_RKEY+3]};
        if (opcode == OP_WRITE_IMM) begin
          th.imm = {b[TH_OFF_IMM], b[TH_OFF_IMM+1], b[TH_OFF_IMM+2], b[TH_OFF_IMM+3]};
        end
        if (opcode == OP_READ_REQ) begin
          th.rd_tag = {b[TH_OFF_RREQ_TAG+1], b[TH_OFF_RREQ_TAG+2], b[TH_OFF_RREQ_TAG+3]};
        end
      end
      OP_SEND: begin
        th.recv_idx = {b[TH_OFF_RECV_IDX+1], b[TH_OFF_RECV_IDX+2], b[TH_OFF_RECV_IDX+3]};
      end
      OP_READ_RESP: begin
        th.rd_tag = {b[TH_OFF_RRESP_TAG+1], b[TH_OFF_RRESP_TAG+2], b[TH_OFF_RRESP_TAG+3]};
      end
      OP_ACK: begin
        th.ack_psn = {b[TH_OFF_ACK_PSN+1], b[TH_OFF_ACK_PSN+2], b[TH_OFF_ACK_PSN+3]};
        th.ack_credit = {b[TH_OFF_ACK_CREDIT+1], b[TH_OFF_ACK_CREDIT+2], b[TH_OFF_ACK_CREDIT+3]};
        th.nack = nack_e'(b[TH_OFF_ACK_NACK][3:0]);
        th.ecn_path = b[TH_OFF_ACK_ECN_PATH][PATH_W-1:0];
        th.sack_present = b[TH_OFF_ACK_FLAGS][0];
        if (th.sack_present) begin
          for (int k = 0; k < TH_SACK_BYTES; k++) begin
            th.sack[8*k+:8] = b[TH_OFF_ACK_SACK+k];
          end
        end
      end
      default: ;
    endcase
    return th;
  endfunction

endpackage
