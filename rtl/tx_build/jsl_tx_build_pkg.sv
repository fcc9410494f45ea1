// Types shared by the egress builder and its stages.
package jsl_tx_build_pkg;
  import jsl_pkg::*;

  localparam int HDR_BYTES = 136;  // largest header stack, rounded up
  localparam int TH_MAX_BYTES = TH_BASE_BYTES + 12 + TH_SACK_BYTES;
  localparam int BEAT_IDX_W = 5;  // beats of one frame, at most 17
  localparam int FRAME_LEN_W = 13;

  typedef logic [HDR_BYTES-1:0][7:0] hdr_bytes_t;
  typedef logic [TH_MAX_BYTES-1:0][7:0] th_bytes_t;

  // one frame to assemble, or a packet to drop
  typedef struct packed {
    logic                   drop;
    logic                   free_slot;
    logic [SLOT_W-1:0]      slot;
    logic [BEAT_IDX_W-1:0]  pay_beats;   // TX buffer beats to read
    logic [BEAT_IDX_W-1:0]  last_beat;   // index of the last frame beat
    logic [8:0]             last_bytes;  // bytes in the last frame beat
    logic [7:0]             hdr_len;
    logic [7:0]             th_start;
    logic [BEAT_IDX_W-1:0]  crc_beat;    // beat of the last covered byte
    logic [7:0]             crc_pos;     // its position in that beat
    logic [FRAME_LEN_W-1:0] crc_at;      // frame byte that starts the CRC
    hdr_bytes_t             hdr;
  } job_t;

  // beat on its way to the MAC
  typedef struct packed {
    logic [MAC_DW-1:0] data;
    logic              last;
    logic [8:0]        last_bytes;
    logic              has_crc;
    logic [9:0]        crc_off;     // signed position of the first CRC byte
  } beat_t;

  // transport header bytes, fields an opcode does not use are left out
  function automatic th_bytes_t th_serialize(th_t th);
    th_bytes_t b;
    b = '0;
    b[TH_OFF_VER] = TH_VERSION;
    b[TH_OFF_OPCODE] = 8'(th.opcode);
    b[TH_OFF_FLAGS] = 8'(th.flags);
    b[TH_OFF_PATH] = 8'(th.path);
    {b[TH_OFF_DQPN], b[TH_OFF_DQPN+1], b[TH_OFF_DQPN+2]} = th.dqpn;
    b[TH_OFF_DGEN] = th.dgen;
    {b[TH_OFF_PSN], b[TH_OFF_PSN+1], b[TH_OFF_PSN+2]} = th.psn;
    {b[TH_OFF_MSN], b[TH_OFF_MSN+1], b[TH_OFF_MSN+2]} = th.msn;
    {b[TH_OFF_MOFF], b[TH_OFF_MOFF+1], b[TH_OFF_MOFF+2], b[TH_OFF_MOFF+3]} = th.moff;
    {b[TH_OFF_MLEN], b[TH_OFF_MLEN+1], b[TH_OFF_MLEN+2], b[TH_OFF_MLEN+3]} = th.mlen;
    case (th.opcode)
      OP_WRITE, OP_WRITE_IMM, OP_READ_REQ: begin
        for (int k = 0; k < 8; k++) begin
          b[TH_OFF_VA+k] = th.va[63-8*k-:8];
        end
        {b[TH_OFF_RKEY], b[TH_OFF_RKEY+1], b[TH_OFF_RKEY+2], b[TH_OFF_RKEY+3]} = th.rkey;
        if (th.opcode == OP_WRITE_IMM) begin
          {b[TH_OFF_IMM], b[TH_OFF_IMM+1], b[TH_OFF_IMM+2], b[TH_OFF_IMM+3]} = th.imm;
        end
        if (th.opcode == OP_READ_REQ) begin
          {b[TH_OFF_RREQ_TAG+1], b[TH_OFF_RREQ_TAG+2], b[TH_OFF_RREQ_TAG+3]} = th.rd_tag;
        end
      end
      OP_SEND: begin
        {b[TH_OFF_RECV_IDX+1], b[TH_OFF_RECV_IDX+2], b[TH_OFF_RECV_IDX+3]} = th.recv_idx;
      end
      OP_READ_RESP: begin
        {b[TH_OFF_RRESP_TAG+1], b[TH_OFF_RRESP_TAG+2], b[TH_OFF_RRESP_TAG+3]} = th.rd_tag;
      end
      OP_ACK: begin
        {b[TH_OFF_ACK_PSN+1], b[TH_OFF_ACK_PSN+2], b[TH_OFF_ACK_PSN+3]} = th.ack_psn;
        {b[TH_OFF_ACK_CREDIT+1], b[TH_OFF_ACK_CREDIT+2], b[TH_OFF_ACK_CREDIT+3]} = th.ack_credit;
        b[TH_OFF_ACK_NACK] = 8'(th.nack);
        b[TH_OFF_ACK_ECN_PATH] = 8'(th.ecn_path);
        b[TH_OFF_ACK_FLAGS] = 8'(th.sack_present);
        if (th.sack_present) begin
          for (int k = 0; k < TH_SACK_BYTES; k++) begin
            b[TH_OFF_ACK_SACK+k] = th.sack[8*k+:8];
          end
        end
      end
      default: ;
    endcase
    return b;
  endfunction

endpackage
