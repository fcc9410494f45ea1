// Frame assembly: payload shift behind the header, CRC-32C and the MAC stream.
module jsl_tx_build_asm
  import jsl_pkg::*;
  import jsl_tx_build_pkg::*;
#(
    parameter int BEATQ_DEPTH = 32  // a whole frame plus the CRC latency
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start_en,    // a new frame may start
    input  logic                job_valid,
    input  job_t                job,
    output logic                job_pop,
           jsl_lookup_if.client txbuf_rd,    // txbuf_req_t, txbuf_rsp_t
           jsl_event_if.src     txbuf_free,  // logic [SLOT_W-1:0]
           jsl_event_if.src     cnt,         // cnt_id_t
           jsl_axis_if.src      mac_tx
);

  localparam int CRCQ_DEPTH = BEATQ_DEPTH;  // one CRC per frame with a beat queued
  localparam int BQ_CW = $clog2(BEATQ_DEPTH + 1);
  localparam int BYTES = MAC_BEAT_BYTES;

  typedef struct packed {
    logic                  drop;
    logic                  read;
    logic                  free;
    logic                  first;
    logic                  last;
    logic [BEAT_IDX_W-1:0] beat;
    job_t                  job;
  } token_t;

  // ISSUE
  logic   [BEAT_IDX_W-1:0] beat_index;
  logic   [     BQ_CW-1:0] beatq_count;
  logic   [           3:0] beats_in_flight;
  logic                    credit;
  logic                    issue;
  logic                    issue_beat;
  token_t                  token;

  assign credit = (beatq_count + BQ_CW'(beats_in_flight)) < BQ_CW'(BEATQ_DEPTH);
  assign issue = job_valid && (job.drop || credit);
  assign issue_beat = issue && !job.drop;
  assign job_pop = issue && (job.drop || beat_index == job.last_beat);

  always_comb begin
    logic [BEAT_IDX_W-1:0] free_beat;
    free_beat   = (job.pay_beats == '0) ? '0 : job.pay_beats - 1'b1;
    token.drop  = job.drop;
    token.read  = !job.drop && (beat_index < job.pay_beats);
    token.free  = job.free_slot && (job.drop || beat_index == free_beat);
    token.first = (beat_index == '0);
    token.last  = job.drop || (beat_index == job.last_beat);
    token.beat  = beat_index;
    token.job   = job;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= '0;
    end else if (job_pop) begin
      beat_index <= '0;
    end else if (issue_beat) begin
      beat_index <= beat_index + 1'b1;
    end
  end

  assign txbuf_rd.req_valid = issue && token.read;
  assign txbuf_rd.req.slot  = job.slot;
  assign txbuf_rd.req.beat  = beat_index;

  // byte p of the result is byte p - amount of the input, modulo the beat
  function automatic logic [MAC_DW-1:0] rotate(logic [MAC_DW-1:0] data, logic [7:0] amount);
    logic [MAC_DW-1:0] result;
    for (int p = 0; p < BYTES; p++) begin
      logic [7:0] from;
      from = 8'(p) - amount;
      result[8*p+:8] = data[8*from+:8];
    end
    return result;
  endfunction

  // TOKEN PIPELINE TO THE TX BUFFER DATA
  logic   [TXBUF_LAT:1] tok_valid;
  token_t [TXBUF_LAT:1] tok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tok_valid <= '0;
    end else begin
      tok_valid <= {tok_valid[TXBUF_LAT-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    tok <= {tok[TXBUF_LAT-1:1], token};
  end

  // SHIFT BEHIND THE HEADER, LOW NIBBLE
  // Payload byte q lands on frame byte hdr_len + q, so each beat is rotated
  // by hdr_len and its first hdr_len bytes come from the previous beat.
  token_t              rot_tok;
  logic                rot_valid;
  logic   [MAC_DW-1:0] rot_low;
  logic   [MAC_DW-1:0] payload;

  assign payload = tok[TXBUF_LAT].read ? txbuf_rd.rsp : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rot_valid <= 1'b0;
    end else begin
      rot_valid <= tok_valid[TXBUF_LAT];
    end
  end

  always_ff @(posedge clk) begin
    if (tok_valid[TXBUF_LAT]) begin
      rot_tok <= tok[TXBUF_LAT];
      rot_low <= rotate(payload, {4'h0, tok[TXBUF_LAT].job.hdr_len[3:0]});
    end
  end

  // SHIFT, HIGH NIBBLE, AND HEADER MERGE
  logic [MAC_DW-1:0] rotated;
  logic [MAC_DW-1:0] previous;
  logic [MAC_DW-1:0] merged;

  always_comb begin
    rotated = rotate(rot_low, {rot_tok.job.hdr_len[7:4], 4'h0});
    for (int p = 0; p < BYTES; p++) begin
      if (p < int'(rot_tok.job.hdr_len)) begin
        merged[8*p+:8] = rot_tok.first ? ((p < HDR_BYTES) ? rot_tok.job.hdr[p] : 8'h00) :
            previous[8*p+:8];
      end else begin
        merged[8*p+:8] = rotated[8*p+:8];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rot_valid && !rot_tok.drop) begin
      previous <= rotated;
    end
  end

  // FRAME BEAT
  logic   out_valid;
  token_t out_tok;
  beat_t  out_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= rot_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rot_valid) begin
      logic signed [FRAME_LEN_W+1:0] offset;
      offset = (FRAME_LEN_W + 2)'(rot_tok.job.crc_at) - (FRAME_LEN_W + 2)'({rot_tok.beat, 8'h00});
      out_tok <= rot_tok;
      out_beat.data <= merged;
      out_beat.last <= rot_tok.last;
      out_beat.last_bytes <= rot_tok.job.last_bytes;
      out_beat.has_crc <= (offset >= -15'sd3) && (offset <= 15'sd255);
      out_beat.crc_off <= offset[9:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_in_flight <= '0;
    end else begin
      beats_in_flight <= beats_in_flight + 4'(issue_beat) - 4'(out_valid && !out_tok.drop);
    end
  end

  // SLOT FREE AND COUNTS
  logic                 free_valid;
  logic    [SLOT_W-1:0] free_slot;
  logic                 cnt_valid;
  cnt_id_t              cnt_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
      cnt_valid  <= 1'b0;
    end else begin
      free_valid <= out_valid && out_tok.free;
      cnt_valid  <= out_valid && out_tok.first;
    end
  end

  always_ff @(posedge clk) begin
    free_slot <= out_tok.job.slot;
    cnt_id    <= out_tok.drop ? cnt_id_t'(DROP_DST_ADDR) : cnt_id_t'(CNT_TX_PKTS);
  end

  assign txbuf_free.valid = free_valid;
  assign txbuf_free.data = free_slot;
  assign cnt.valid = cnt_valid;
  assign cnt.data = cnt_id;

  // CRC-32C
  logic        crc_valid;
  logic [31:0] crc_value;
  logic        beat_push;
  logic        crc_in_valid;

  assign beat_push = out_valid && !out_tok.drop;
  assign crc_in_valid = beat_push && (out_tok.beat <= out_tok.job.crc_beat);

  jsl_crc32c #(
      .BYTES(BYTES)
  ) u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (crc_in_valid),
      .in_sop   (out_tok.first),
      .in_eop   (out_tok.beat == out_tok.job.crc_beat),
      .in_data  (out_beat.data),
      .in_first (out_tok.job.th_start),
      .in_last  (out_tok.job.crc_pos),
      .out_valid(crc_valid),
      .out_crc  (crc_value)
  );

  // QUEUES
  logic                             bq_push_ready;
  logic                             bq_valid;
  logic                             bq_pop;
  beat_t                            bq_head;
  logic                             cq_push_ready;
  logic                             cq_valid;
  logic                             cq_pop;
  logic  [                    31:0] cq_head;
  logic  [$clog2(CRCQ_DEPTH+1)-1:0] cq_count;

  jsl_tx_build_beatq #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BEATQ_DEPTH)
  ) u_beatq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(beat_push),
      .push_ready(bq_push_ready),
      .push_data (out_beat),
      .pop_valid (bq_valid),
      .pop_ready (bq_pop),
      .pop_data  (bq_head),
      .count     (beatq_count)
  );

  jsl_fifo #(
      .T    (logic [31:0]),
      .DEPTH(CRCQ_DEPTH)
  ) u_crcq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(crc_valid),
      .push_ready(cq_push_ready),
      .push_data (crc_value),
      .pop_valid (cq_valid),
      .pop_ready (cq_pop),
      .pop_data  (cq_head),
      .count     (cq_count)
  );

  // MAC OUTPUT
  // A frame starts only when its last beat is queued and its CRC is known,
  // so it streams without gaps once tvalid rises.
  logic [ BQ_CW-1:0] frames_ready;
  logic              sending;
  logic              advance;
  logic              take;
  logic              tx_valid;
  logic [MAC_DW-1:0] tx_data;
  logic [MAC_KW-1:0] tx_keep;
  logic              tx_last;
  logic [MAC_DW-1:0] with_crc;
  logic [MAC_KW-1:0] keep;

  assign advance = !tx_valid || mac_tx.tready;
  assign take = advance && bq_valid && (sending || (start_en && frames_ready != '0 && cq_valid));
  assign bq_pop = take;
  assign cq_pop = take && bq_head.last;

  always_comb begin
    for (int p = 0; p < BYTES; p++) begin
      logic [9:0] index;
      index = 10'(p) - bq_head.crc_off;
      with_crc[8*p+:8] = (bq_head.has_crc && index < 10'd4) ? cq_head[8*index[1:0]+:8] :
          bq_head.data[8*p+:8];
      keep[p] = !bq_head.last || (9'(p) < bq_head.last_bytes);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_valid     <= 1'b0;
      sending      <= 1'b0;
      frames_ready <= '0;
    end else begin
      if (take) begin
        tx_valid <= 1'b1;
        sending  <= !bq_head.last;
      end else if (advance) begin
        tx_valid <= 1'b0;
      end
      frames_ready <= frames_ready + BQ_CW'(beat_push && out_beat.last) - BQ_CW'(take && bq_head.last);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      tx_data <= with_crc;
      tx_keep <= keep;
      tx_last <= bq_head.last;
    end
  end

  assign mac_tx.tvalid = tx_valid;
  assign mac_tx.tdata  = tx_data;
  assign mac_tx.tkeep  = tx_keep;
  assign mac_tx.tlast  = tx_last;
  assign mac_tx.tuser  = 1'b0;

  // UNUSED
  // The remaining taps are read by the bound checker.
  logic unused;
  assign unused = ^{bq_push_ready, cq_push_ready, cq_count, txbuf_rd.rsp_valid, out_tok.read,
      out_tok.last};

endmodule
