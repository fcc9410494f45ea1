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
    output qp_err_t                      err
);

  localparam int TAGS = 16;
  localparam int TAG_W = $clog2(TAGS);
  localparam int BEATQ = 16;  // beats buffered per port

  typedef struct packed {
    fetch_req_t req;
    logic       half;      // first WQE sits in the upper half of beat 0
    logic [5:0] received;
  } tag_t;

  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [5:0]        beat;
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

  // TAGS AND CREDITS
  tag_t [      TAGS-1:0]      tags;
  logic [      TAGS-1:0]      tag_busy;
  logic [     TAG_W-1:0]      free_tag;
  logic                       tag_free;
  logic [           5:0]      head_beats;
  logic                       head_port;
  logic [HOST_PORTS-1:0][5:0] reserved;  // beats issued and not yet serialized
  logic                       tag_release;
  logic [     TAG_W-1:0]      release_tag;
  logic                       advance;
  logic [HOST_PORTS-1:0]      beat_pop;

  always_comb begin
    tag_free = 1'b0;
    free_tag = '0;
    for (int t = TAGS - 1; t >= 0; t--) begin
      if (!tag_busy[t]) begin
        tag_free = 1'b1;
        free_tag = TAG_W'(t);
      end
    end
  end

  assign head_beats = 6'((11'(head.addr[6:0]) + 11'({head.count, 6'd0}) + 11'd127) >> 7);
  assign head_port  = head.addr[steer_bit];

  // PORT SIGNALS
  logic   [HOST_PORTS-1:0] ar_load;
  logic   [HOST_PORTS-1:0] ar_busy;
  logic   [HOST_PORTS-1:0] r_valid;
  axi_r_t [HOST_PORTS-1:0] r_beat;

  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_port
    assign ar_busy[port] = wqe_rd[port].ar_valid && !wqe_rd[port].ar_ready;
    assign r_valid[port] = wqe_rd[port].r_valid;
    assign r_beat[port]  = wqe_rd[port].r;
  end

  always_comb begin
    head_take = 1'b0;
    ar_load   = '0;
    if (head_valid && tag_free && int'(reserved[head_port]) + int'(head_beats) <= BEATQ &&
        !ar_busy[head_port]) begin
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
        wqe_rd[port].ar.user <= AXI_USER_W'(free_tag);
      end
    end
  end

  // BEAT CAPTURE
  logic  [HOST_PORTS-1:0] bq_valid;
  beat_t [HOST_PORTS-1:0] bq_head;
  beat_t [HOST_PORTS-1:0] bq_in;

  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_beat
    logic [TAG_W-1:0] rtag;
    logic             bq_space;

    assign rtag = wqe_rd[port].r.user[TAG_W-1:0];
    assign bq_in[port] = '{
            tag: rtag,
            beat: tags[rtag].received,
            err: wqe_rd[port].r.err,
            data: wqe_rd[port].r.data
        };

    jsl_fifo #(
        .T    (beat_t),
        .DEPTH(BEATQ)
    ) u_beats (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(wqe_rd[port].r_valid && bq_space),
        .push_ready(bq_space),
        .push_data (bq_in[port]),
        .pop_valid (bq_valid[port]),
        .pop_ready (beat_pop[port]),
        .pop_data  (bq_head[port]),
        /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
        .count     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // TAG TABLE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_busy <= '0;
      reserved <= '0;
    end else begin
      for (int port = 0; port < HOST_PORTS; port++) begin
        reserved[port] <= reserved[port] + ((head_take && head_port == 1'(port)) ? head_beats : 6'd0) -
            6'(beat_pop[port]);
      end
      if (tag_release) begin
        tag_busy[release_tag] <= 1'b0;
      end
      if (head_take) begin
        tag_busy[free_tag] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < HOST_PORTS; port++) begin
      if (r_valid[port]) begin
        tags[r_beat[port].user[TAG_W-1:0]].received <= tags[r_beat[port].user[TAG_W-1:0]].received +
            1'b1;
      end
    end
    if (head_take) begin
      tags[free_tag].req      <= head;
      tags[free_tag].half     <= head.addr[6];
      tags[free_tag].received <= '0;
    end
  end

  // A batch fails from the first WQE the serializer sees in a failed beat,
  // so the outcome does not depend on when later beats arrive.
  logic [TAGS-1:0] tag_failed;
  logic            fail_now;


  // SERIALIZER
  logic                        port_sel;
  logic                        port_turn;
  logic                        half;
  beat_t                       beat;
  /* verilator lint_off UNUSEDSIGNAL */  // the address is only needed at issue
  fetch_req_t                  entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        entry_half;
  logic                        entry_err;
  logic        [          6:0] position;
  logic signed [          7:0] index;
  logic signed [          7:0] low_index;
  logic                        low_in;
  logic                        high_in;
  logic                        upper;
  logic                        beat_done;
  logic                        in_batch;
  logic                        batch_last;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved WQE bytes are ignored
  wqe_t                        wqe;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    MSN_W-1:0] msn;
  logic        [CNT_IDX_W-1:0] cnt_idx;

  // The port is held for the second half of a beat and while a WQE waits
  // on msgopen, so the offered message never changes.
  logic                        port_held;
  logic                        stalled;

  assign port_sel = (half || stalled) ? port_held : bq_valid[1] && (port_turn || !bq_valid[0]);
  assign beat = bq_head[port_sel];
  assign entry = tags[beat.tag].req;
  assign entry_half = tags[beat.tag].half;
  assign entry_err = tag_failed[beat.tag];
  // A half outside the batch is skipped in the same cycle, so every
  // serializer cycle opens one WQE.
  assign low_index = $signed({1'b0, beat.beat, 1'b0}) - $signed({7'd0, entry_half});
  assign low_in = low_index >= 0 && low_index < $signed({4'd0, entry.count});
  assign high_in = low_index + 8'sd1 < $signed({4'd0, entry.count});
  assign upper = half || !low_in;
  assign beat_done = upper || !high_in;
  assign position = {beat.beat, upper};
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

  assign failed = entry_err || beat.err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_failed <= '0;
    end else begin
      if (fail_now) begin
        tag_failed[beat.tag] <= 1'b1;
      end
      if (head_take) begin
        tag_failed[free_tag] <= 1'b0;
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
      .push_data ('{qpn: entry.qpn[QW-1:0], err: failed && !entry.flush, gen: entry.gen}),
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
    if (bq_valid[port_sel]) begin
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
  assign beat_pop[0] = advance && beat_done && !port_sel;
  assign beat_pop[1] = advance && beat_done && port_sel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half      <= 1'b0;
      port_turn <= 1'b0;
    end else if (advance) begin
      half <= !beat_done;
      if (beat_done) begin
        port_turn <= !port_sel;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled <= 1'b0;
    end else begin
      stalled <= bq_valid[port_sel] && !advance;
    end
  end

  always_ff @(posedge clk) begin
    port_held <= port_sel;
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
      open_status = (entry.flush || entry_err) ? ST_FLUSH : ST_LOCAL_HOST;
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
