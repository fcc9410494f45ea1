// Packet build-out: slot, path, payload read and in-order release.
module jsl_tx_sched_pkt
  import jsl_pkg::*;
  import jsl_tx_sched_pkg::*;
#(
    parameter int QPS = QP_NUM,
    parameter int SLOTS = TXBUF_SLOTS,
    parameter int CHUNKS = CHUNK_NUM,
    parameter int RDJOBS = RDJOB_NUM,
    localparam int QW = $clog2(QPS),
    localparam int SW = $clog2(SLOTS),
    localparam int JW = $clog2(RDJOBS),
    localparam int IW = $clog2(CHUNKS * SMT_PER_QP)
) (
    input logic clk,
    input logic rst_n,
    input logic [5:0] steer_bit,
    output logic init_done,
    input logic job_valid,
    input pkt_job_t job,
    output logic [3:0] job_level,
    jsl_lookup_if.client path,  // path_req_t, path_rsp_t
    input logic wqe_wr_valid,
    input logic [CNT_IDX_W-1:0] wqe_wr_idx,
    input smt_wqe_t wqe_wr,
    output logic rec_re,
    output logic [JW-1:0] rec_raddr,
    input job_rec_t rec_rdata,
    jsl_axi_rd_if.client pay_rd[HOST_PORTS],
    jsl_lookup_if.server txbuf_rd,  // txbuf_req_t, txbuf_rsp_t
    jsl_event_if.dst txbuf_free,  // logic [SLOT_W-1:0]
    jsl_stream_if.src tx_pkt,  // tx_pkt_t
    jsl_stream_if.src sent,  // sent_t
    output logic err_valid,
    output qp_err_t err,
    input logic err_ready,
    input logic halt_clr,
    input logic halt_set,  // the QP left RTS, its queued packets are dropped
    input logic restart,  // a new incarnation, every packet queued so far is dropped
    input logic [QW-1:0] halt_qpn,
    output logic mark_valid,
    output msgopen_t mark,
    input logic mark_ready
);

  localparam int JOBQ = 8;
  localparam int ARQ = 8;

  typedef struct packed {
    logic [SW-1:0]     slot;
    logic [AXI_AW-1:0] addr0;
    logic [5:0]        beats0;
    logic [AXI_AW-1:0] addr1;
    logic [5:0]        beats1;
  } ar_pair_t;

  // SLOT FREE LIST
  logic          sweeping;
  logic [SW-1:0] sweep_slot;
  logic          slot_valid;
  logic [SW-1:0] slot_head;
  logic          slot_space;
  logic          drop_free;
  logic [SW-1:0] drop_slot;
  logic          slot_push;
  logic [SW-1:0] slot_push_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping   <= 1'b1;
      sweep_slot <= '0;
      init_done  <= 1'b0;
    end else begin
      if (sweeping) begin
        sweep_slot <= sweep_slot + 1'b1;
        if (sweep_slot == SW'(SLOTS - 1)) begin
          sweeping <= 1'b0;
        end
      end
      init_done <= !sweeping;
    end
  end

  always_comb begin
    slot_push      = 1'b0;
    slot_push_data = sweep_slot;
    if (sweeping) begin
      slot_push = 1'b1;
    end else if (txbuf_free.valid) begin
      slot_push      = 1'b1;
      slot_push_data = txbuf_free.data[SW-1:0];
    end else if (drop_free) begin
      slot_push      = 1'b1;
      slot_push_data = drop_slot;
    end
  end

  logic take;

  jsl_fifo #(
      .T    (logic [SW-1:0]),
      .DEPTH(SLOTS)
  ) u_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(slot_push && slot_space),
      .push_ready(slot_space),
      .push_data (slot_push_data),
      .pop_valid (slot_valid),
      .pop_ready (take),
      .pop_data  (slot_head),
      /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // JOB QUEUE
  logic                          jq_valid;
  pkt_job_t                      jq_head;
  logic     [$clog2(JOBQ+1)-1:0] jq_count;
  logic                          jq_space;

  jsl_fifo #(
      .T    (pkt_job_t),
      .DEPTH(JOBQ)
  ) u_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_valid && jq_space),
      .push_ready(jq_space),
      .push_data (job),
      .pop_valid (jq_valid),
      .pop_ready (take),
      .pop_data  (jq_head),
      .count     (jq_count)
  );

  assign job_level = 4'(jq_count);

  // RESTART MARKS
  // Every packet queued when its QP restarts carries the old generation, so it
  // is marked where it waits and dropped at the output. The job queue keeps
  // the QP number and mark of each entry beside the FIFO, in step with it.
  localparam int JQW = $clog2(JOBQ);

  logic [JOBQ-1:0][QW-1:0] jq_qpn;
  logic [JOBQ-1:0]         jq_stale;
  logic [ JQW-1:0]         jq_wr;
  logic [ JQW-1:0]         jq_rd;
  logic                    jq_push;

  function automatic logic restart_hit(logic [QPN_W-1:0] qpn);
    return restart && qpn[QW-1:0] == halt_qpn;
  endfunction

  assign jq_push = job_valid && jq_space;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jq_wr <= '0;
      jq_rd <= '0;
    end else begin
      if (jq_push) begin
        jq_wr <= jq_wr + 1'b1;
      end
      if (take) begin
        jq_rd <= jq_rd + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < JOBQ; entry++) begin
      if (restart && jq_qpn[entry] == halt_qpn) begin
        jq_stale[entry] <= 1'b1;
      end
    end
    if (jq_push) begin
      jq_qpn[jq_wr]   <= job.qpn[QW-1:0];
      jq_stale[jq_wr] <= 1'b0;
    end
  end

  // TAKE
  logic [$clog2(ARQ+1)-1:0] arq_count;

  assign take = jq_valid && slot_valid && init_done && int'(arq_count) + PATH_LAT + 1 < ARQ;

  assign path.req_valid = take;
  assign path.req = '{qpn: jq_head.qpn, psn: jq_head.psn, resend: jq_head.retx};
  assign rec_re = take;
  assign rec_raddr = jq_head.job[JW-1:0];

  smt_wqe_t wqe_rdata;

  jsl_ram_1r1w #(
      .DEPTH(CHUNKS * SMT_PER_QP),
      .WIDTH($bits(smt_wqe_t))
  ) u_wqe (
      .clk  (clk),
      .re   (take),
      .raddr(jq_head.cnt_idx[IW-1:0]),
      .rdata(wqe_rdata),
      .we   (wqe_wr_valid),
      .waddr(wqe_wr_idx[IW-1:0]),
      .wdata(wqe_wr)
  );

  // PATH WAIT
  logic     [PATH_LAT:1]         st_valid;
  pkt_job_t [PATH_LAT:1]         st_job;
  logic     [PATH_LAT:1][SW-1:0] st_slot;
  smt_wqe_t [PATH_LAT:2]         st_wqe;
  job_rec_t [PATH_LAT:2]         st_rec;
  logic     [PATH_LAT:1]         st_stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st_valid <= '0;
    end else begin
      st_valid <= {st_valid[PATH_LAT-1:1], take};
    end
  end

  always_ff @(posedge clk) begin
    st_job[1]   <= jq_head;
    st_slot[1]  <= slot_head;
    st_stale[1] <= jq_stale[jq_rd] || restart_hit(jq_head.qpn);
    for (int s = 2; s <= PATH_LAT; s++) begin
      st_job[s]   <= st_job[s-1];
      st_slot[s]  <= st_slot[s-1];
      st_stale[s] <= st_stale[s-1] || restart_hit(st_job[s-1].qpn);
    end
    // RAM data arrives one cycle after the take
    st_wqe[2] <= wqe_rdata;
    st_rec[2] <= rec_rdata;
    for (int s = 3; s <= PATH_LAT; s++) begin
      st_wqe[s] <= st_wqe[s-1];
      st_rec[s] <= st_rec[s-1];
    end
  end

  if (PATH_LAT < 2) begin : g_lat_check
    $error("the path lookup must take at least two cycles");
  end

  // DESCRIPTOR
  /* verilator lint_off UNUSEDSIGNAL */  // job index and record owner are used before this stage
  pkt_job_t                pj;
  smt_wqe_t                pw;
  job_rec_t                pr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    build;
  logic     [      SW-1:0] build_slot;
  desc_t                   desc;
  logic     [        63:0] haddr;
  logic     [        12:0] first_room;
  logic     [PAYLEN_W-1:0] len0;
  logic     [PAYLEN_W-1:0] len1;
  ar_pair_t                pair;

  assign build = st_valid[PATH_LAT];
  assign pj = st_job[PATH_LAT];
  assign pw = st_wqe[PATH_LAT];
  assign pr = st_rec[PATH_LAT];
  assign build_slot = st_slot[PATH_LAT];

  always_comb begin
    desc = '0;
    desc.pkt.th.flags[FLAG_LAST] = pj.last;
    desc.pkt.th.flags[FLAG_ACKREQ] = pj.last;
    desc.pkt.th.flags[FLAG_RETX] = pj.retx;
    desc.pkt.th.path = path.rsp.path;
    desc.pkt.th.psn = pj.psn;
    desc.pkt.th.moff = pj.moff;
    desc.pkt.udp_sport = path.rsp.udp_sport;
    desc.pkt.has_payload = pj.pay_len != '0;
    desc.pkt.slot = SLOT_W'(build_slot);
    desc.pkt.pay_len = pj.pay_len;
    if (pj.resp) begin
      desc.pkt.th.opcode = OP_READ_RESP;
      desc.pkt.th.dqpn = pr.rqpn;
      desc.pkt.th.dgen = pr.rgen;
      desc.pkt.th.msn = pr.msn;
      desc.pkt.th.mlen = pr.mlen;
      desc.pkt.th.rd_tag = pr.rd_tag;
      desc.pkt.peer = pr.peer;
      haddr = pr.haddr + 64'(pj.moff);
    end else begin
      desc.pkt.th.opcode = pw.opcode;
      desc.pkt.th.dqpn = pj.rqpn;
      desc.pkt.th.dgen = pj.rgen;
      desc.pkt.th.msn = pj.msn;
      desc.pkt.th.mlen = pw.len;
      desc.pkt.peer = pj.peer;
      haddr = pw.local_va + 64'(pj.moff);
      case (pw.opcode)
        OP_WRITE: begin
          desc.pkt.th.va   = pw.remote_va;
          desc.pkt.th.rkey = pw.rkey;
        end
        OP_WRITE_IMM: begin
          desc.pkt.th.va   = pw.remote_va;
          desc.pkt.th.rkey = pw.rkey;
          desc.pkt.th.imm  = pw.imm;
        end
        OP_SEND: begin
          desc.pkt.th.recv_idx = pj.recv_idx;
        end
        OP_READ_REQ: begin
          desc.pkt.th.va     = pw.remote_va;
          desc.pkt.th.rkey   = pw.rkey;
          desc.pkt.th.rd_tag = {pj.msn[11:0], pj.cnt_idx};
        end
        default: ;
      endcase
    end
    desc.info = '{
        qpn: pj.qpn,
        gen: pj.gen,
        psn: pj.psn,
        msn: desc.pkt.th.msn,
        opcode: desc.pkt.th.opcode,
        last: pj.last,
        resend: pj.retx,
        read_resp: pj.resp,
        cnt_idx: pj.resp ? '0 : pj.cnt_idx
    };

    // split at the 4 KB boundary
    first_room = 13'd4096 - {1'b0, haddr[11:0]};
    len0 = (pj.pay_len > first_room) ? first_room : pj.pay_len;
    len1 = pj.pay_len - len0;
    pair.slot = build_slot;
    pair.addr0 = {haddr[63:7], 7'd0};
    pair.beats0 = (pj.pay_len == '0) ? '0 : 6'(({7'd0, haddr[6:0]} + {1'b0, len0} + 14'd127) >> 7);
    pair.addr1 = haddr + 64'(len0);
    pair.beats1 = 6'(({1'b0, len1} + 14'd127) >> 7);
  end

  // SLOT STATE
  logic   [     SLOTS-1:0][         5:0] expect0;
  logic   [     SLOTS-1:0][         5:0] expect1;
  logic   [     SLOTS-1:0][         5:0] arrived0;
  logic   [     SLOTS-1:0][         5:0] arrived1;
  logic   [     SLOTS-1:0][         6:0] offset0;  // host byte offset of the first burst
  logic   [     SLOTS-1:0][PAYLEN_W-1:0] split;
  logic   [     SLOTS-1:0]               failed;
  logic   [     SLOTS-1:0]               stale;  // built before a restart of its QP
  logic   [     SLOTS-1:0][      QW-1:0] owner;

  // PORT SIGNALS
  logic   [HOST_PORTS-1:0]               ar_busy;
  logic   [HOST_PORTS-1:0]               r_valid;
  axi_r_t [HOST_PORTS-1:0]               r_beat;

  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_port
    assign ar_busy[port] = pay_rd[port].ar_valid && !pay_rd[port].ar_ready;
    assign r_valid[port] = pay_rd[port].r_valid;
    assign r_beat[port]  = pay_rd[port].r;
  end

  // BEAT ARRIVAL
  logic        [HOST_PORTS-1:0]             bt_valid;
  logic        [HOST_PORTS-1:0][    SW-1:0] bt_slot;
  logic signed [HOST_PORTS-1:0][       7:0] bt_word;
  logic        [HOST_PORTS-1:0][       6:0] bt_rot;
  logic        [HOST_PORTS-1:0][AXI_DW-1:0] bt_data;
  logic        [HOST_PORTS-1:0]             bt_err;

  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_beat
    logic [SW-1:0] rslot;
    logic          rburst;
    logic [   5:0] index;

    assign rslot  = pay_rd[port].r.user[SW:1];
    assign rburst = pay_rd[port].r.user[0];
    assign index  = rburst ? arrived1[rslot] : arrived0[rslot];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bt_valid[port] <= 1'b0;
      end else begin
        bt_valid[port] <= pay_rd[port].r_valid;
      end
    end

    always_ff @(posedge clk) begin
      bt_slot[port] <= rslot;
      bt_data[port] <= pay_rd[port].r.data;
      bt_err[port]  <= pay_rd[port].r.err;
      if (rburst) begin
        bt_word[port] <= 8'(split[rslot] >> 7) + 8'(index);
        bt_rot[port]  <= split[rslot][6:0];
      end else begin
        bt_word[port] <= 8'(index) - ((offset0[rslot] != '0) ? 8'sd1 : 8'sd0);
        bt_rot[port]  <= 7'(8'd128 - {1'b0, offset0[rslot]});
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < HOST_PORTS; port++) begin
      if (r_valid[port]) begin
        if (r_beat[port].user[0]) begin
          arrived1[r_beat[port].user[SW:1]] <= arrived1[r_beat[port].user[SW:1]] + 1'b1;
        end else begin
          arrived0[r_beat[port].user[SW:1]] <= arrived0[r_beat[port].user[SW:1]] + 1'b1;
        end
      end
      if (bt_valid[port] && bt_err[port]) begin
        failed[bt_slot[port]] <= 1'b1;
      end
    end
    if (build) begin
      expect0[build_slot]  <= pair.beats0;
      expect1[build_slot]  <= pair.beats1;
      arrived0[build_slot] <= '0;
      arrived1[build_slot] <= '0;
      offset0[build_slot]  <= haddr[6:0];
      split[build_slot]    <= len0;
      failed[build_slot]   <= 1'b0;
    end
  end

  // A slot keeps its QP until it is built again, so a restart also marks
  // slots that are free, which is harmless.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (restart && owner[slot] == halt_qpn) begin
        stale[slot] <= 1'b1;
      end
    end
    if (build) begin
      owner[build_slot] <= pj.qpn[QW-1:0];
      stale[build_slot] <= st_stale[PATH_LAT] || restart_hit(pj.qpn);
    end
  end

  jsl_tx_sched_txbuf #(
      .SLOTS(SLOTS)
  ) u_txbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (bt_valid),
      .wr_slot   (bt_slot),
      .wr_word   (bt_word),
      .wr_rot    (bt_rot),
      .wr_data   (bt_data),
      .info_we   (build),
      .info_slot (build_slot),
      .info_split(pair.beats1 != '0 ? len0 : pj.pay_len),
      .info_port ({pair.addr1[steer_bit], pair.addr0[steer_bit]}),
      .txbuf_rd  (txbuf_rd)
  );

  // AR QUEUE
  logic     arq_valid;
  ar_pair_t arq_head;
  logic     arq_pop;
  logic     arq_space;
  logic     second;

  jsl_fifo #(
      .T    (ar_pair_t),
      .DEPTH(ARQ)
  ) u_arq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(build && pair.beats0 != '0 && arq_space),
      .push_ready(arq_space),
      .push_data (pair),
      .pop_valid (arq_valid),
      .pop_ready (arq_pop),
      .pop_data  (arq_head),
      .count     (arq_count)
  );

  logic [    AXI_AW-1:0] burst_addr;
  logic [           5:0] burst_beats;
  logic                  burst_port;
  logic [HOST_PORTS-1:0] ar_load;

  assign burst_addr  = second ? arq_head.addr1 : arq_head.addr0;
  assign burst_beats = second ? arq_head.beats1 : arq_head.beats0;
  assign burst_port  = burst_addr[steer_bit];

  always_comb begin
    ar_load = '0;
    arq_pop = 1'b0;
    if (arq_valid && !ar_busy[burst_port]) begin
      ar_load[burst_port] = 1'b1;
      arq_pop = second || arq_head.beats1 == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second <= 1'b0;
    end else if (ar_load != '0) begin
      second <= !arq_pop;
    end
  end

  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_ar
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pay_rd[port].ar_valid <= 1'b0;
      end else if (ar_load[port]) begin
        pay_rd[port].ar_valid <= 1'b1;
      end else if (pay_rd[port].ar_ready) begin
        pay_rd[port].ar_valid <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (ar_load[port]) begin
        pay_rd[port].ar.addr <= burst_addr;
        pay_rd[port].ar.len  <= 8'(burst_beats - 1'b1);
        pay_rd[port].ar.user <= AXI_USER_W'({arq_head.slot, second});
      end
    end
  end

  // RELEASE IN QP ORDER
  // The payload counts as in once its beats have arrived, a cycle before the
  // last one is written, because the failed flag is read in the cycle after
  // the pick and the TX buffer later.
  logic [SLOTS-1:0] payload_in;
  logic             out_valid;
  out_t             out_head;
  logic             out_pop;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      payload_in[slot] = arrived0[slot] == expect0[slot] && arrived1[slot] == expect1[slot];
    end
  end

  jsl_tx_sched_release #(
      .QPS  (QPS),
      .SLOTS(SLOTS)
  ) u_release (
      .clk       (clk),
      .rst_n     (rst_n),
      .build     (build),
      .build_slot(build_slot),
      .build_qpn (pj.qpn[QW-1:0]),
      .build_desc(desc),
      .payload_in(payload_in),
      .failed    (failed),
      .out_valid (out_valid),
      .out_head  (out_head),
      .out_pop   (out_pop)
  );

  // OUTPUT
  logic           sent_space;
  logic [QPS-1:0] halted;
  logic           head_halted;
  logic           head_stale;
  logic           head_drop;
  logic           first_fail;

  // After a failed payload read the QP sends nothing more, so the peer
  // never sees a packet behind the one that failed.
  assign head_halted = halted[out_head.desc.info.qpn[QW-1:0]];
  assign head_stale  = stale[out_head.desc.pkt.slot[SW-1:0]];
  assign head_drop   = out_head.failed || head_halted || head_stale;
  assign first_fail  = out_head.failed && !head_halted && !head_stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halted <= '0;
    end else begin
      if (halt_clr) begin
        halted[halt_qpn] <= 1'b0;
      end
      if (halt_set) begin
        halted[halt_qpn] <= 1'b1;
      end
      if (drop_free && first_fail) begin
        halted[out_head.desc.info.qpn[QW-1:0]] <= 1'b1;
      end
    end
  end

  assign tx_pkt.valid = out_valid && !head_drop && sent_space;
  assign tx_pkt.data = out_head.desc.pkt;

  // the first failed packet of a QP fails its WQE and reports the QP
  assign drop_slot = out_head.desc.pkt.slot[SW-1:0];
  logic     mark_space;
  msgopen_t mark_in;

  assign drop_free = out_valid && head_drop && !txbuf_free.valid &&
      (!first_fail || err_ready && mark_space);
  assign err_valid = drop_free && first_fail;
  assign err = '{
          qpn: out_head.desc.info.qpn,
          gen: out_head.desc.info.gen,
          status: ST_LOCAL_HOST
      };

  always_comb begin
    mark_in         = '0;
    mark_in.qpn     = out_head.desc.info.qpn;
    mark_in.gen     = out_head.desc.info.gen;
    mark_in.msn     = out_head.desc.info.msn;
    mark_in.cnt_idx = out_head.desc.info.cnt_idx;
    mark_in.opcode  = out_head.desc.info.opcode;
    mark_in.status  = ST_LOCAL_HOST;
    mark_in.mark    = 1'b1;
  end

  // a READ_RESP has no WQE here, only the QP error
  jsl_fifo #(
      .T    (msgopen_t),
      .DEPTH(2)
  ) u_mark (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(err_valid && !out_head.desc.info.read_resp),
      .push_ready(mark_space),
      .push_data (mark_in),
      .pop_valid (mark_valid),
      .pop_ready (mark_ready),
      .pop_data  (mark),
      /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );
  assign out_pop = tx_pkt.valid && tx_pkt.ready || drop_free;

  jsl_fifo #(
      .T    (sent_t),
      .DEPTH(4)
  ) u_sent (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tx_pkt.valid && tx_pkt.ready),
      .push_ready(sent_space),
      .push_data (out_head.desc.info),
      .pop_valid (sent.valid),
      .pop_ready (sent.ready),
      .pop_data  (sent.data),
      /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
