// Protection check and out-of-order placement into host memory.
module jsl_place
  import jsl_pkg::*;
  import jsl_place_pkg::*;
#(
    parameter int MRS = MR_NUM
) (
    input logic                clk,
    input logic                rst_n,
    input cfg_t                cfg,
          jsl_cmd_if.unit      cmd,
          jsl_lookup_if.server chk,                        // chk_req_t, chk_rsp_t
          jsl_bcast_if.dst     verdict,                    // verdict_t
          jsl_lookup_if.client rxbuf_rd,                   // rxbuf_req_t, rxbuf_rsp_t
          jsl_event_if.src     rxbuf_release,              // logic [ROW_W-1:0]
          jsl_axi_wr_if.client wr           [HOST_PORTS],
          jsl_stream_if.src    bytes,                      // bytes_t
          jsl_event_if.dst     rdtab_wr,                   // rdtab_t
          jsl_event_if.dst     rdtab_clr                   // logic [CNT_IDX_W-1:0]
);

  localparam int JOB_DEPTH = 32;
  localparam int JOB_CW = $clog2(JOB_DEPTH + 1);
  localparam int REL_DEPTH = 16;
  localparam int BYTES_DEPTH = 64;
  localparam int TOKEN_W = 12;
  localparam int TICKET_W = 8;
  localparam int SLOT_TO_VERDICT = 6;  // check request of a pipeline slot to its verdict

  typedef struct packed {
    logic                 place;      // accepted with payload to write
    logic                 epoch;
    logic [ROW_W-1:0]     row;
    logic [ROW_W-1:0]     end_row;
    logic [7:0]           pay_off;
    logic [PAYLEN_W-1:0]  pay_len;
    logic [63:0]          haddr;
    logic                 send_side;
    logic [GEN_W-1:0]     gen;
    logic [QPN_W-1:0]     qpn;
    logic [CNT_IDX_W-1:0] cnt_idx;
  } job_t;

  typedef struct packed {
    logic [ROW_W-1:0]    end_row;
    logic [TICKET_W-1:0] ticket0;
    logic [TICKET_W-1:0] ticket1;
  } rel_t;

  // PROTECTION CHECK
  logic prot_ready;
  logic mr_busy;
  logic mr_we;

  jsl_place_prot #(
      .MRS(MRS)
  ) u_prot (
      .clk      (clk),
      .rst_n    (rst_n),
      .ready    (prot_ready),
      .mr_busy  (mr_busy),
      .mr_we    (mr_we),
      .mr_index (cmd.cmd.index),
      .mr_data  (cmd.cmd.mr),
      .chk      (chk),
      .rdtab_wr (rdtab_wr),
      .rdtab_clr(rdtab_clr)
  );

  // EPOCHS
  // Each command that takes memory away closes the current epoch and waits until every burst of
  // it has its response. Tokens count jobs, segments and bursts, handed on so none is dropped.
  logic epoch;
  logic [TOKEN_W-1:0] tokens[2];
  logic job_push;
  logic seg_b_push;
  logic [LANES-1:0] lane_split;
  logic [LANES-1:0] lane_split_epoch;
  logic [LANES-1:0] b_done;
  logic [LANES-1:0] b_epoch;
  job_t job_in;
  job_t job;
  logic seg_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tokens[0] <= '0;
      tokens[1] <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        tokens[e] <= tokens[e] + TOKEN_W'(job_push && job_in.place && job_in.epoch == 1'(e)) +
            TOKEN_W'(seg_b_push && job.epoch == 1'(e)) +
            TOKEN_W'(lane_split[0] && lane_split_epoch[0] == 1'(e)) +
            TOKEN_W'(lane_split[1] && lane_split_epoch[1] == 1'(e)) -
            TOKEN_W'(b_done[0] && b_epoch[0] == 1'(e)) - TOKEN_W'(b_done[1] && b_epoch[1] == 1'(e));
      end
    end
  end

  // COMMANDS
  // A QP command leaves one CTX_CMD verdict in the receive pipeline. A draining QP command
  // closes the epoch at its own verdict rather than when it is taken here, so the writes of
  // packets still ahead of it in the pipeline are waited for as well.
  logic cmd_wait;
  logic cmd_fire;
  logic cmd_is_qp;
  logic cmd_drains_qp;
  logic [1:0] qp_cmds;
  logic [1:0] qp_verdicts;
  logic [1:0] qp_verdicts_next;
  logic verdict_cmd;
  logic close_pending;
  logic close_now;
  logic mr_closing;  // the epoch closes at the MR write's slot, not at a QP verdict
  logic [SLOT_TO_VERDICT-1:0] mr_slot;
  logic mr_close;

  assign cmd.ready = rst_n && prot_ready && !cmd_wait && !cmd.done &&
      !(cmd.cmd.op == CMD_MR_WRITE && mr_busy);
  assign cmd_fire = cmd.valid && cmd.ready;
  assign cmd_is_qp = cmd.cmd.op inside {CMD_QP_CREATE, CMD_QP_MODIFY, CMD_QP_DESTROY, CMD_QP_ATTR,
                                         CMD_QP_ERROR};
  assign cmd_drains_qp = (cmd.cmd.op == CMD_QP_DESTROY) || (cmd.cmd.op == CMD_QP_ERROR) ||
      ((cmd.cmd.op == CMD_QP_MODIFY) && (cmd.cmd.cfg.state == QPS_ERROR));
  assign mr_we = cmd_fire && (cmd.cmd.op == CMD_MR_WRITE);
  assign verdict_cmd = verdict.valid && (verdict.data.kind == CTX_CMD);
  assign qp_verdicts_next = qp_verdicts + 2'(verdict_cmd);
  assign close_now = close_pending && (mr_closing ? mr_close : (qp_verdicts_next == qp_cmds));

  // An MR write's slot carries no verdict. Its check request is delayed to the cycle its verdict
  // would take, so the verdicts of the packets ahead of it still fall into the closing epoch.
  assign mr_close = mr_slot[SLOT_TO_VERDICT-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mr_slot <= '0;
    end else begin
      mr_slot <= {mr_slot[SLOT_TO_VERDICT-2:0], chk.req_valid && (chk.req.kind == CHK_MR_WRITE)};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch <= 1'b0;
      cmd_wait <= 1'b0;
      cmd.done <= 1'b0;
      qp_cmds <= '0;
      qp_verdicts <= '0;
      close_pending <= 1'b0;
      mr_closing <= 1'b0;
    end else begin
      cmd.done <= 1'b0;
      qp_verdicts <= qp_verdicts_next;
      if (cmd_fire && cmd_is_qp) begin
        qp_cmds <= qp_cmds + 2'd1;
      end
      if (close_now) begin
        epoch <= !epoch;
        close_pending <= 1'b0;
        mr_closing <= 1'b0;
      end
      if (cmd_fire && (cmd_drains_qp || mr_we)) begin
        close_pending <= 1'b1;
        mr_closing <= mr_we;
        cmd_wait <= 1'b1;
      end else if (cmd_fire) begin
        cmd.done <= 1'b1;
      end else if (cmd_wait && !close_pending && tokens[!epoch] == '0) begin
        cmd_wait <= 1'b0;
        cmd.done <= 1'b1;
      end
    end
  end

  // VERDICTS
  logic job_ready;
  logic job_valid;
  logic job_pop;
  job_t job_head;
  logic [JOB_CW-1:0] job_count;
  logic has_payload;

  always_comb begin
    case (verdict.data.desc.th.opcode)
      OP_WRITE, OP_WRITE_IMM, OP_SEND, OP_READ_RESP: has_payload = 1'b1;
      default: has_payload = 1'b0;
    endcase
  end

  assign job_push = verdict.valid && (verdict.data.kind == CTX_PKT);
  assign job_in.place = (verdict.data.decision == VD_ACCEPT) && has_payload &&
      (verdict.data.desc.pay_len != '0);
  assign job_in.epoch = epoch;
  assign job_in.row = verdict.data.desc.row;
  assign job_in.end_row = verdict.data.desc.end_row;
  assign job_in.pay_off = verdict.data.desc.pay_off;
  assign job_in.pay_len = verdict.data.desc.pay_len;
  assign job_in.haddr = verdict.data.haddr;
  assign job_in.send_side = (verdict.data.desc.th.opcode == OP_READ_RESP);
  assign job_in.gen = verdict.data.gen;
  assign job_in.qpn = verdict.data.qpn;
  assign job_in.cnt_idx = verdict.data.cnt_idx;

  // The job queue is kept as two halves, so no flop array passes the macro threshold.
  localparam int JOB_W = $bits(job_t);
  localparam int JOB_LO_W = JOB_W / 2;

  logic [JOB_W-1:0] job_in_bits;
  logic [JOB_W-1:0] job_head_bits;
  logic job_hi_ready;
  logic job_hi_valid;
  logic [JOB_CW-1:0] job_hi_count;

  assign job_in_bits = job_in;
  assign job_head = job_t'(job_head_bits);

  jsl_fifo #(
      .T    (logic [JOB_W-JOB_LO_W-1:0]),
      .DEPTH(JOB_DEPTH)
  ) u_jobs_hi (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_push),
      .push_ready(job_hi_ready),
      .push_data (job_in_bits[JOB_W-1:JOB_LO_W]),
      .pop_valid (job_hi_valid),
      .pop_ready (job_pop),
      .pop_data  (job_head_bits[JOB_W-1:JOB_LO_W]),
      .count     (job_hi_count)
  );

  jsl_fifo #(
      .T    (logic [JOB_LO_W-1:0]),
      .DEPTH(JOB_DEPTH)
  ) u_jobs_lo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_push),
      .push_ready(job_ready),
      .push_data (job_in_bits[JOB_LO_W-1:0]),
      .pop_valid (job_valid),
      .pop_ready (job_pop),
      .pop_data  (job_head_bits[JOB_LO_W-1:0]),
      .count     (job_count)
  );

  assign verdict.hold = !rst_n || !prot_ready || (job_count > JOB_CW'(JOB_DEPTH - VERDICT_SLACK));

  // JOB SPLIT
  // The first segment runs to the end of the page and the second, if any, starts the next page.
  logic job_busy;
  logic job_second;  // second segment is next
  logic [PAYLEN_W-1:0] len_first;
  logic [PAYLEN_W-1:0] len_second;
  logic [63:0] haddr_second;
  logic [PAYLEN_W-1:0] head_page_room;
  logic job_last_part;
  logic job_done;

  assign head_page_room = PAYLEN_W'(PAGE_BYTES) - PAYLEN_W'(job_head.haddr[11:0]);
  assign job_last_part = !job.place || job_second || (len_second == '0);
  assign job_pop = job_valid && (!job_busy || job_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_busy   <= 1'b0;
      job_second <= 1'b0;
    end else begin
      if (job_pop) begin
        job_busy   <= 1'b1;
        job_second <= 1'b0;
      end else if (job_done) begin
        job_busy <= 1'b0;
      end else if (seg_push) begin
        job_second <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop) begin
      job <= job_head;
      if (job_head.pay_len <= head_page_room) begin
        len_first  <= job_head.pay_len;
        len_second <= '0;
      end else begin
        len_first  <= head_page_room;
        len_second <= job_head.pay_len - head_page_room;
      end
      haddr_second <= {job_head.haddr[63:12] + 52'd1, 12'd0};
    end
  end

  // SEGMENT FIELDS
  logic [LANES-1:0] seg_ready;
  logic [LANES-1:0] seg_valid;
  seg_t seg;
  logic seg_lane;
  logic [12:0] src_pos;
  logic [12:0] half_pos;
  logic [5:0] half_first;
  logic [6:0] half_last;
  logic rel_ready;

  assign seg.haddr = job_second ? haddr_second : job.haddr;
  assign seg.len = job_second ? len_second : len_first;
  assign src_pos = 13'(job.pay_off) + (job_second ? len_first : '0);
  assign half_pos = src_pos + 13'd256 - 13'(seg.haddr[6:0]);
  assign half_first = half_pos[12:7];
  assign seg.beats = 6'((13'(seg.haddr[6:0]) + seg.len + 13'd127) >> 7);
  assign half_last = 7'(half_first) + 7'(seg.beats);
  assign seg.rot = half_pos[6:0];
  assign seg.odd_start = half_first[0];
  assign seg.row_first = job.row - ROW_W'(1) + ROW_W'(half_first[5:1]);
  assign seg.row_count = 6'(half_last >> 1) - 6'(half_first[5:1]) + 6'd1;
  assign seg.epoch = job.epoch;
  assign seg.send_side = job.send_side;
  assign seg.gen = job.gen;
  assign seg.qpn = job.qpn;
  assign seg.cnt_idx = job.cnt_idx;
  assign seg_lane = seg.haddr[cfg.steer_bit];

  assign seg_push = job_busy && job.place && seg_ready[seg_lane] && (!job_last_part || rel_ready);
  assign seg_b_push = seg_push && job_second;
  assign job_done = job_busy && job_last_part && rel_ready && (!job.place || seg_ready[seg_lane]);

  always_comb begin
    seg_valid = '0;
    seg_valid[seg_lane] = job_busy && job.place && (!job_last_part || rel_ready);
  end

  // RELEASE ORDER
  // A frame is released once every segment given to a lane up to and including its own has
  // all its rows read, so releases leave in verdict order.
  logic [TICKET_W-1:0] seg_given[LANES];
  logic [TICKET_W-1:0] seg_read[LANES];
  logic [LANES-1:0] seg_read_done;
  rel_t rel_in;
  rel_t rel_head;
  logic [$clog2(REL_DEPTH+1)-1:0] rel_count;
  logic rel_valid;
  logic rel_pop;
  logic [TICKET_W-1:0] ticket_gap0;
  logic [TICKET_W-1:0] ticket_gap1;

  assign rel_in.end_row = job.end_row;
  assign rel_in.ticket0 = seg_given[0] + TICKET_W'(seg_push && seg_lane == 1'b0);
  assign rel_in.ticket1 = seg_given[1] + TICKET_W'(seg_push && seg_lane == 1'b1);

  jsl_fifo #(
      .T    (rel_t),
      .DEPTH(REL_DEPTH)
  ) u_release (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_done),
      .push_ready(rel_ready),
      .push_data (rel_in),
      .pop_valid (rel_valid),
      .pop_ready (rel_pop),
      .pop_data  (rel_head),
      .count     (rel_count)
  );

  assign ticket_gap0 = rel_head.ticket0 - seg_read[0];
  assign ticket_gap1 = rel_head.ticket1 - seg_read[1];
  assign rel_pop = rel_valid && (ticket_gap0 == '0 || ticket_gap0[TICKET_W-1]) &&
      (ticket_gap1 == '0 || ticket_gap1[TICKET_W-1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        seg_given[l] <= '0;
        seg_read[l]  <= '0;
      end
      rxbuf_release.valid <= 1'b0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        seg_given[l] <= seg_given[l] + TICKET_W'(seg_push && seg_lane == l[0]);
        seg_read[l]  <= seg_read[l] + TICKET_W'(seg_read_done[l]);
      end
      rxbuf_release.valid <= rel_pop;
    end
  end

  always_ff @(posedge clk) begin
    rxbuf_release.data <= rel_head.end_row;
  end

  // RX BUFFER READS
  // Lanes share the read port, and responses are steered back by a delay line of the latency.
  logic [LANES-1:0] rd_req;
  logic [ROW_W-1:0] rd_row[LANES];
  logic [LANES-1:0] rd_last;
  logic [LANES-1:0] rd_grant;
  logic rd_turn;  // lane 1 wins a tie
  logic [RXBUF_LAT-1:0] pipe_valid;
  logic [RXBUF_LAT-1:0] pipe_lane;
  logic [RXBUF_LAT-1:0] pipe_last;
  logic [LANES-1:0] row_valid;

  assign rd_grant[0] = rd_req[0] && !(rd_req[1] && rd_turn);
  assign rd_grant[1] = rd_req[1] && !rd_grant[0];
  assign rxbuf_rd.req_valid = |rd_grant;
  assign rxbuf_rd.req = rd_grant[1] ? rd_row[1] : rd_row[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_turn <= 1'b0;
      pipe_valid <= '0;
    end else begin
      if (|rd_grant) begin
        rd_turn <= rd_grant[0];
      end
      pipe_valid <= {pipe_valid[RXBUF_LAT-2:0], |rd_grant};
    end
  end

  always_ff @(posedge clk) begin
    pipe_lane <= {pipe_lane[RXBUF_LAT-2:0], rd_grant[1]};
    pipe_last <= {pipe_last[RXBUF_LAT-2:0], rd_grant[1] ? rd_last[1] : rd_last[0]};
  end

  for (genvar l = 0; l < LANES; l++) begin : g_row
    assign row_valid[l] = pipe_valid[RXBUF_LAT-1] && (pipe_lane[RXBUF_LAT-1] == l[0]);
    assign seg_read_done[l] = row_valid[l] && pipe_last[RXBUF_LAT-1];
  end

  // LANES AND WRITE RESPONSES
  logic [LANES-1:0] bytes_valid;
  logic [LANES-1:0] bytes_pop;
  bytes_t bytes_in[LANES];
  bytes_t bytes_head[LANES];
  logic [LANES-1:0] bytes_room;
  logic [$clog2(BYTES_DEPTH+1)-1:0] bytes_count[LANES];
  logic bytes_turn;  // port 1 wins a tie

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    place_user_t b_user;

    jsl_place_lane u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .seg_valid    (seg_valid[l]),
        .seg_ready    (seg_ready[l]),
        .seg          (seg),
        .rd_req       (rd_req[l]),
        .rd_row       (rd_row[l]),
        .rd_last      (rd_last[l]),
        .rd_grant     (rd_grant[l]),
        .row_valid    (row_valid[l]),
        .row_data     (rxbuf_rd.rsp),
        .wr           (wr[l]),
        .credit_return(bytes_pop[l]),
        .aw_split     (lane_split[l]),
        .aw_epoch     (lane_split_epoch[l])
    );

    assign b_user = place_user_t'(wr[l].b.user[$bits(place_user_t)-1:0]);
    assign b_done[l] = wr[l].b_valid;
    assign b_epoch[l] = b_user.epoch;
    assign bytes_in[l].cnt_idx = b_user.cnt_idx;
    assign bytes_in[l].qpn = b_user.qpn;
    assign bytes_in[l].gen = b_user.gen;
    assign bytes_in[l].bytes = b_user.bytes;
    assign bytes_in[l].err = wr[l].b.err;
    assign bytes_in[l].send_side = b_user.send_side;

    // Never full, because a lane holds no more bursts than this FIFO has entries.
    jsl_fifo #(
        .T    (bytes_t),
        .DEPTH(BYTES_DEPTH)
    ) u_bytes (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(wr[l].b_valid),
        .push_ready(bytes_room[l]),
        .push_data (bytes_in[l]),
        .pop_valid (bytes_valid[l]),
        .pop_ready (bytes_pop[l]),
        .pop_data  (bytes_head[l]),
        .count     (bytes_count[l])
    );
  end

  // BYTES STREAM
  // The offered port is held while the sink stalls, so valid and data never change under it.
  logic bytes_pick;  // port whose head is offered
  logic bytes_locked;
  logic bytes_locked_pick;

  assign bytes_pick = bytes_locked ? bytes_locked_pick :
      (bytes_valid[1] && (!bytes_valid[0] || bytes_turn));
  assign bytes.valid = |bytes_valid;
  assign bytes.data = bytes_pick ? bytes_head[1] : bytes_head[0];
  assign bytes_pop[0] = bytes.valid && bytes.ready && !bytes_pick;
  assign bytes_pop[1] = bytes.valid && bytes.ready && bytes_pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bytes_turn   <= 1'b0;
      bytes_locked <= 1'b0;
    end else begin
      if (bytes.valid && bytes.ready) begin
        bytes_turn <= !bytes_pick;
      end
      bytes_locked <= bytes.valid && !bytes.ready;
    end
  end

  always_ff @(posedge clk) begin
    bytes_locked_pick <= bytes_pick;
  end

  // Most verdict fields are for other units, and job FIFO room is watched by the checker.
  logic unused_inputs;
  assign unused_inputs = ^{
    cfg, verdict.data, job.pay_len, job_ready, job_hi_ready, job_hi_valid, job_hi_count, rel_count, bytes_room, bytes_count[0],
    bytes_count[1], wr[0].b.user, wr[1].b.user
  };

endmodule
