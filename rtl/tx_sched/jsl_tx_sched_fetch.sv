// WQE fetch over the host read ports and opening of the fetched messages.
module jsl_tx_sched_fetch
  import jsl_pkg::*;
  import jsl_tx_sched_pkg::*;
#(
    parameter  int QPS = QP_NUM,
    localparam int QW  = $clog2(QPS)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                [   5:0] steer_bit,
    input  logic                         req_valid,
    input  fetch_req_t                   req,
    output logic                [   2:0] req_level,
           jsl_axi_rd_if.client          wqe_rd      [HOST_PORTS],
    output logic                         wqe_wr_valid,
    output wqe_wr_t                      wqe_wr,
           jsl_stream_if.src             msgopen,                   // msgopen_t
           jsl_event_if.src              rdtab_wr,                  // rdtab_t
    output logic                         done_valid,
    output logic                [QW-1:0] done_qpn,
    input  logic                         done_ready,
    output logic                         err_valid,
    output qp_err_t                      err,
    input  logic                         restart,                   // the engine restarted a QP
    input  logic                [QW-1:0] restart_qpn
);

  localparam int TAGS = 16;
  localparam int TAG_W = $clog2(TAGS);
  localparam int TAG_BEATS = 4;  // a batch never spans more than four beats
  localparam int BEAT_W = $clog2(TAG_BEATS);
  localparam int BEATQ = 4;

  typedef struct packed {
    fetch_req_t      req;
    logic            half;      // first WQE sits in the upper half of beat 0
    logic            port;
    logic [BEAT_W:0] beats;
    logic [BEAT_W:0] received;
  } tag_t;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [BEAT_W-1:0] beat;
    logic              err;
    logic [AXI_DW-1:0] data;
  } beat_t;

  // REQUEST QUEUE
  logic                         head_valid;
  fetch_req_t                   head;
  logic                         head_take;
  logic       [$clog2(4+1)-1:0] req_count;
  logic                         req_space;

  jsl_fifo #(
      .T    (fetch_req_t),
      .DEPTH(4)
  ) u_req (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(req_valid && req_space),
      .push_ready(req_space),
      .push_data (req),
      .pop_valid (head_valid),
      .pop_ready (head_take),
      .pop_data  (head),
      .count     (req_count)
  );

  assign req_level = 3'(req_count);

  // TAG POOL
  // A batch takes the lowest free tag and gives it back when its last WQE
  // is opened. Batches of different QPs open in the order their beats come
  // in, and a batch waits only for the batch of its own QP requested before
  // it, so a slow burst holds back one QP and not the whole fetch.
  tag_t [ TAGS-1:0] tags;
  logic [ TAGS-1:0] live;
  logic [TAG_W-1:0] alloc_tag;
  logic [  TAG_W:0] tags_used;
  logic             tag_release;
  logic [TAG_W-1:0] release_tag;
  logic [ BEAT_W:0] head_beats;
  logic             head_port;

  assign head_beats = (BEAT_W + 1)'((11'(head.addr[6:0]) + 11'({head.count, 6'd0}) + 11'd127) >> 7);
  assign head_port = head.addr[steer_bit];

  always_comb begin
    alloc_tag = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (!live[t]) begin
        alloc_tag = TAG_W'(t);
      end
    end
  end

  // PORT SIGNALS
  logic [HOST_PORTS-1:0] ar_load;
  logic [HOST_PORTS-1:0] ar_busy;

  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_port
    assign ar_busy[port] = wqe_rd[port].ar_valid && !wqe_rd[port].ar_ready;
  end

  always_comb begin
    head_take = 1'b0;
    ar_load   = '0;
    if (head_valid && !(&live) && !ar_busy[head_port]) begin
      head_take          = 1'b1;
      ar_load[head_port] = 1'b1;
    end
  end

  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_ar
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wqe_rd[port].ar_valid <= 1'b0;
      end else if (ar_load[port]) begin
        wqe_rd[port].ar_valid <= 1'b1;
      end else if (wqe_rd[port].ar_ready) begin
        wqe_rd[port].ar_valid <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (ar_load[port]) begin
        wqe_rd[port].ar.addr <= {head.addr[AXI_AW-1:7], 7'd0};
        wqe_rd[port].ar.len  <= 8'(head_beats - 1'b1);
        wqe_rd[port].ar.user <= AXI_USER_W'(alloc_tag);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live      <= '0;
      tags_used <= '0;
    end else begin
      if (tag_release) begin
        live[release_tag] <= 1'b0;
      end
      if (head_take) begin
        live[alloc_tag] <= 1'b1;
      end
      tags_used <= tags_used + (TAG_W + 1)'(head_take) - (TAG_W + 1)'(tag_release);
    end
  end

  // BEAT STORE
  // Each port writes its beats at {tag, beat}, and the arrival bits tell the
  // reader which beats are in.
  logic [        TAGS-1:0][TAG_BEATS-1:0] arrived;
  logic [        TAGS-1:0][TAG_BEATS-1:0] beat_err;
  logic [  HOST_PORTS-1:0]                r_valid;
  logic [  HOST_PORTS-1:0]                r_err;
  logic [  HOST_PORTS-1:0][    TAG_W-1:0] r_tag;
  logic [  HOST_PORTS-1:0][   BEAT_W-1:0] r_beat;
  logic [  HOST_PORTS-1:0][   AXI_DW-1:0] store_rdata;
  logic                                   store_re;
  logic [TAG_W+BEAT_W-1:0]                store_raddr;

  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_store
    assign r_valid[port] = wqe_rd[port].r_valid;
    assign r_err[port]   = wqe_rd[port].r.err;
    assign r_tag[port]   = wqe_rd[port].r.user[TAG_W-1:0];
    assign r_beat[port]  = tags[r_tag[port]].received[BEAT_W-1:0];

    jsl_ram_1r1w #(
        .DEPTH(TAGS * TAG_BEATS),
        .WIDTH(AXI_DW)
    ) u_store (
        .clk  (clk),
        .re   (store_re),
        .raddr(store_raddr),
        .rdata(store_rdata[port]),
        .we   (wqe_rd[port].r_valid),
        .waddr({r_tag[port], r_beat[port]}),
        .wdata(wqe_rd[port].r.data)
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived <= '0;
    end else begin
      for (int port = 0; port < HOST_PORTS; port++) begin
        if (r_valid[port]) begin
          arrived[r_tag[port]][r_beat[port]] <= 1'b1;
        end
      end
      if (head_take) begin
        arrived[alloc_tag] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < HOST_PORTS; port++) begin
      if (r_valid[port]) begin
        tags[r_tag[port]].received <= tags[r_tag[port]].received + 1'b1;
        beat_err[r_tag[port]][r_beat[port]] <= r_err[port];
      end
    end
    if (head_take) begin
      tags[alloc_tag].req      <= head;
      tags[alloc_tag].half     <= head.addr[6];
      tags[alloc_tag].port     <= head_port;
      tags[alloc_tag].beats    <= head_beats;
      tags[alloc_tag].received <= '0;
    end
  end

  // BEAT PICK
  // A tag is read beat by beat once its next beat is in and the earlier
  // batch of its QP has been read. The tags take turns from the one after
  // the last pick, and the pick is registered before the store is read.
  logic  [           TAGS-1:0][BEAT_W-1:0] next_beat;
  logic  [           TAGS-1:0]             read_done;  // every beat of the batch read
  logic  [           TAGS-1:0]             pred_valid;  // waits for the batch in pred
  logic  [           TAGS-1:0][ TAG_W-1:0] pred;
  logic  [           TAGS-1:0]             same_head;
  logic  [           TAGS-1:0]             readable;
  logic  [           TAGS-1:0]             ahead;  // tags after the last pick
  logic  [           TAGS-1:0]             later;
  logic  [           TAGS-1:0]             pick_grant;
  logic                                    pick_valid;
  logic  [          TAG_W-1:0]             pick_tag;
  logic  [         BEAT_W-1:0]             pick_beat;
  logic                                    pick_q;
  logic  [          TAG_W-1:0]             pick_tag_q;
  logic  [         BEAT_W-1:0]             pick_beat_q;
  logic                                    read_q;
  logic  [          TAG_W-1:0]             read_tag_q;
  logic  [         BEAT_W-1:0]             read_beat_q;
  logic                                    read_port_q;
  logic                                    read_err_q;
  logic                                    pick_last;
  logic  [$clog2(BEATQ+1)-1:0]             bq_count;
  logic                                    bq_valid;
  beat_t                                   bq_head;
  logic                                    beat_pop;

  // bit t is set when a bit below t is set
  function automatic logic [TAGS-1:0] below_any(logic [TAGS-1:0] bits);
    logic [TAGS-1:0] span;
    span = bits << 1;
    for (int step = 1; step < TAGS; step = step * 2) begin
      span = span | (span << step);
    end
    return span;
  endfunction

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      readable[t] = live[t] && !read_done[t] && !pred_valid[t] && arrived[t][next_beat[t]];
    end
    later = readable & ahead;
    pick_grant = (|later) ? (later & ~below_any(later)) : (readable & ~below_any(readable));
    pick_tag = '0;
    for (int t = 0; t < TAGS; t++) begin
      if (pick_grant[t]) begin
        pick_tag = TAG_W'(t);
      end
    end
  end

  assign pick_valid = |readable && int'(bq_count) + int'(read_q) + int'(pick_q) < BEATQ;
  assign pick_beat  = next_beat[pick_tag];
  assign pick_last  = {1'b0, pick_beat} + 1'b1 == tags[pick_tag].beats;

  // The batch of the same QP still to be read, if any, goes before the one
  // taken now. One whose last beat is picked in this cycle is done.
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      same_head[t] = live[t] && !read_done[t] && tags[t].req.qpn == head.qpn &&
          !(pick_valid && pick_last && pick_tag == TAG_W'(t));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_q     <= 1'b0;
      read_q     <= 1'b0;
      ahead      <= '0;
      pred_valid <= '0;
    end else begin
      pick_q <= pick_valid;
      read_q <= pick_q;
      if (pick_valid) begin
        ahead <= below_any(pick_grant);
      end
      for (int t = 0; t < TAGS; t++) begin
        if (pick_valid && pick_last && pred[t] == pick_tag) begin
          pred_valid[t] <= 1'b0;
        end
      end
      if (head_take) begin
        pred_valid[alloc_tag] <= |same_head;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      next_beat[pick_tag] <= pick_beat + 1'b1;
      read_done[pick_tag] <= pick_last;
    end
    if (head_take) begin
      next_beat[alloc_tag] <= '0;
      read_done[alloc_tag] <= 1'b0;
      for (int t = 0; t < TAGS; t++) begin
        if (same_head[t]) begin
          pred[alloc_tag] <= TAG_W'(t);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      pick_tag_q  <= pick_tag;
      pick_beat_q <= pick_beat;
    end
  end

  // BEAT READ
  assign store_re    = pick_q;
  assign store_raddr = {pick_tag_q, pick_beat_q};

  always_ff @(posedge clk) begin
    if (pick_q) begin
      read_tag_q  <= pick_tag_q;
      read_beat_q <= pick_beat_q;
      read_port_q <= tags[pick_tag_q].port;
      read_err_q  <= beat_err[pick_tag_q][pick_beat_q];
    end
  end

  jsl_fifo #(
      .T    (beat_t),
      .DEPTH(BEATQ)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(read_q),
      /* verilator lint_off PINCONNECTEMPTY */  // reads are issued only with room
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data(
      '{tag: read_tag_q, beat: read_beat_q, err: read_err_q, data: store_rdata[read_port_q]}
      ),
      .pop_valid(bq_valid),
      .pop_ready(beat_pop),
      .pop_data(bq_head),
      .count(bq_count)
  );

  // A batch fails from the first WQE the serializer sees in a failed beat,
  // so the outcome does not depend on when later beats arrive. Later batches
  // of the QP already out are flushed without a second error.
  logic        [     TAGS-1:0] tag_failed;
  logic        [     TAGS-1:0] tag_flushed;
  logic                        fail_now;

  // SERIALIZER
  logic                        half;
  beat_t                       beat;
  /* verilator lint_off UNUSEDSIGNAL */  // the address is only needed at issue
  fetch_req_t                  entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        entry_half;
  logic                        entry_err;
  logic                        entry_flushed;
  logic        [          6:0] position;
  logic signed [          7:0] index;
  logic signed [          7:0] low_index;
  logic                        low_in;
  logic                        high_in;
  logic                        upper;
  logic                        beat_done;
  logic                        in_batch;
  logic                        batch_last;
  logic                        advance;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved WQE bytes are ignored
  wqe_t                        wqe;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    MSN_W-1:0] msn;
  logic        [CNT_IDX_W-1:0] cnt_idx;

  assign beat = bq_head;
  assign entry = tags[beat.tag].req;
  assign entry_half = tags[beat.tag].half;
  assign entry_err = tag_failed[beat.tag];
  assign entry_flushed = tag_flushed[beat.tag];

  // A half outside the batch is skipped in the same cycle, so every
  // serializer cycle opens one WQE.
  assign low_index = $signed({1'b0, 7'({beat.beat, 1'b0})}) - $signed({7'd0, entry_half});
  assign low_in = low_index >= 0 && low_index < $signed({4'd0, entry.count});
  assign high_in = low_index + 8'sd1 < $signed({4'd0, entry.count});
  assign upper = half || !low_in;
  assign beat_done = upper || !high_in;
  assign position = 7'({beat.beat, upper});
  assign index = $signed({1'b0, position}) - $signed({7'd0, entry_half});
  assign in_batch = index >= 0 && index < $signed({4'd0, entry.count});
  assign batch_last = in_batch && index == $signed({4'd0, entry.count}) - 8'sd1;
  assign wqe = wqe_t'(beat.data[upper*(WQE_BYTES*8)+:WQE_BYTES*8]);
  assign msn = entry.msn + MSN_W'(index);
  assign cnt_idx = {entry.chunk, msn[LANE_W-1:0]};

  // BATCH ENDS
  typedef struct packed {
    logic [QW-1:0]    qpn;
    logic             err;
    logic [GEN_W-1:0] gen;
  } end_t;

  logic failed;
  logic own_fail;

  assign failed   = entry_err || entry_flushed || beat.err;
  assign own_fail = (entry_err || beat.err) && !entry_flushed;

  // The first failure of a batch marks every later batch of the QP still
  // out, and a flag per QP flushes the batches taken from the request queue
  // afterwards, until the QP is restarted. Batches requested before the
  // engine halts the QP are flushed in this way.
  logic            spread;
  logic [TAGS-1:0] same_qp;
  logic [ QPS-1:0] qp_failed;
  logic            inherit;

  assign spread = fail_now && !entry_err && !entry_flushed;
  assign inherit = qp_failed[head.qpn[QW-1:0]] ||
      spread && entry.qpn == head.qpn && entry.gen == head.gen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qp_failed <= '0;
    end else begin
      if (restart) begin
        qp_failed[restart_qpn] <= 1'b0;
      end
      if (spread) begin
        qp_failed[entry.qpn[QW-1:0]] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      same_qp[t] = TAG_W'(t) != beat.tag && live[t] && tags[t].req.qpn == entry.qpn &&
          tags[t].req.gen == entry.gen;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_failed  <= '0;
      tag_flushed <= '0;
    end else begin
      if (fail_now) begin
        tag_failed[beat.tag] <= 1'b1;
      end
      if (spread) begin
        tag_flushed <= tag_flushed | same_qp;
      end
      if (head_take) begin
        tag_failed[alloc_tag]  <= 1'b0;
        tag_flushed[alloc_tag] <= inherit;
      end
    end
  end

  logic end_push;
  logic end_space;
  logic end_valid;
  end_t end_head;

  jsl_fifo #(
      .T    (end_t),
      .DEPTH(2)
  ) u_end (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(end_push),
      .push_ready(end_space),
      .push_data ('{qpn: entry.qpn[QW-1:0], err: own_fail && !entry.flush, gen: entry.gen}),
      .pop_valid (end_valid),
      .pop_ready (done_ready),
      .pop_data  (end_head),
      /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    advance        = 1'b0;
    wqe_wr_valid   = 1'b0;
    msgopen.valid  = 1'b0;
    rdtab_wr.valid = 1'b0;
    end_push       = 1'b0;
    fail_now       = 1'b0;
    if (bq_valid) begin
      if (!in_batch) begin
        advance = 1'b1;
      end else begin
        // A failed or flushed WQE is opened as done and never loaded, so it
        // sends nothing and completes in its MSN order.
        msgopen.valid  = end_space;
        advance        = msgopen.ready && end_space;
        wqe_wr_valid   = advance && !failed && !entry.flush;
        rdtab_wr.valid = wqe_wr_valid && wqe.opcode[3:0] == 4'(OP_READ_REQ);
        end_push       = batch_last && advance;
        fail_now       = advance && failed;
      end
    end
  end

  assign tag_release = end_push;
  assign release_tag = beat.tag;
  assign done_valid = end_valid;
  assign done_qpn = end_head.qpn;
  assign err_valid = end_valid && done_ready && end_head.err;
  assign err = '{qpn: QPN_W'(end_head.qpn), gen: end_head.gen, status: ST_LOCAL_HOST};
  assign beat_pop = advance && beat_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half <= 1'b0;
    end else if (advance) begin
      half <= !beat_done;
    end
  end

  // OUTPUTS
  assign wqe_wr.cnt_idx = cnt_idx;
  assign wqe_wr.wqe = '{
          opcode: opcode_e'(wqe.opcode[3:0]),
          len: wqe.length,
          remote_va: wqe.remote_va,
          rkey: wqe.rkey,
          imm: wqe.imm,
          local_va: wqe.local_va
      };
  assign wqe_wr.lane = '{
          opcode: opcode_e'(wqe.opcode[3:0]),
          len: wqe.length,
          npkts:
          (
          wqe.opcode[3:0] == 4'(OP_READ_REQ)
          ) ?
          PSN_W'(1)
          :
          packets_of
          (
              wqe.length, entry.mtu_log2
          )
      };

  // OPEN STATUS
  status_e open_status;

  always_comb begin
    open_status = ST_OK;
    if (failed) begin
      open_status = (entry.flush || entry_err || entry_flushed) ? ST_FLUSH : ST_LOCAL_HOST;
    end else if (entry.flush) begin
      open_status = ST_FLUSH;
    end
  end

  assign msgopen.data = '{
          qpn: entry.qpn,
          gen: entry.gen,
          msn: msn,
          cnt_idx: cnt_idx,
          opcode: failed ? OP_WRITE : opcode_e'(wqe.opcode[3:0]),
          len: failed ? '0 : wqe.length,
          wr_id: failed ? '0 : wqe.wr_id,
          wqe_idx: entry.wqe_idx + 16'(index),
          status: open_status,
          mark: 1'b0
      };

  assign rdtab_wr.data = '{
          valid: 1'b1,
          cnt_idx: cnt_idx,
          qpn: entry.qpn,
          gen: entry.gen,
          msn: msn,
          va: wqe.local_va,
          len: wqe.length,
          lkey: wqe.lkey
      };

endmodule
