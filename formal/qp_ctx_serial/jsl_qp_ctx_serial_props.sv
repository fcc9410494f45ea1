// Serial copy of the context pipeline that replays the unit's operations, for binding into the simulator.
module jsl_qp_ctx_serial_props
  import jsl_pkg::*;
  import jsl_qp_ctx_pkg::*;
#(
    parameter  int QPS     = QP_NUM,
    parameter  int BITMAPS = BMP_NUM,
    parameter  int PEERS   = PEER_NUM,
    parameter  int WINDOW  = WIN,
    parameter  int DEPTH   = 4096,                            // operations A may run ahead of B
    localparam int QA_W    = (QPS > 1) ? $clog2(QPS) : 1,
    localparam int BI_W    = (BITMAPS > 1) ? $clog2(BITMAPS) : 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input cfg_t                  cfg,
    // operations into A
    input logic                  desc_valid,
    input logic                  desc_ready,
    input rx_desc_t              desc_data,
    input logic                  cmd_valid,
    input logic                  cmd_ready,
    input cmd_t                  cmd_data,
    input logic                  retire_ready,
    input ctx_op_t               retire_data,
    input logic                  job_ready,
    input ctx_op_t               job_data,
    input logic                  rq_ready,
    input ctx_op_t               rq_data,
    input logic                  probe_ready,
    input ctx_op_t               probe_data,
    // port answers A sees
    input logic                  chk_rsp_valid,
    input chk_rsp_t              chk_rsp,
    input logic                  chunk_valid,
    input chunk_t                chunk_data,
    input logic                  owner_valid,
    input logic      [QPN_W-1:0] owner_data,
    input logic                  pool_short,
    input logic                  rdjob_valid,
    input rdjob_t                rdjob_data,
    input logic                  pool_late,
    input logic      [TICK_W-1:0] tick_now,
    // results of A
    input logic                  chk_req_valid,
    input chk_req_t              chk_req,
    input logic                  chunk_ready,
    input logic                  rdjob_ready,
    input logic                  dyn_write,
    input logic      [ QA_W-1:0] dyn_addr,
    input ctx_dyn_t              dyn_data,
    input logic                  msg_write,
    input logic      [ QA_W+2:0] msg_addr,
    input ctx_msg_t              msg_data,
    input logic                  bmp_write,
    input logic      [ BI_W-1:0] bmp_index,
    input logic      [WINDOW-1:0] bmp_data,
    input logic                  bmp_free,
    input logic      [ BI_W-1:0] bmp_free_index,
    input logic                  chunk_free_valid,
    input chunk_t                chunk_free_data,
    input logic                  want_valid,
    input logic      [QPN_W-1:0] want_data,
    input logic                  err_valid,
    input qp_err_t               err_data,
    input logic                  verdict_valid,
    input verdict_t              verdict
);

  localparam int ST_S2 = 2;
  localparam int ST_M2 = 6;
  localparam int ST_WB = 7;
  localparam int ST_V = 8;

  typedef enum logic [2:0] {
    SRC_CMD,
    SRC_RETIRE,
    SRC_JOB,
    SRC_RQ,
    SRC_PROBE,
    SRC_DESC
  } src_e;

  typedef struct packed {
    src_e     src;
    rx_desc_t desc;
    cmd_t     cmd;
    ctx_op_t  op;
  } op_rec_t;

  typedef struct packed {
    logic             chk_valid;
    chk_rsp_t         chk;
    logic             chunk_valid;
    chunk_t           chunk;
    logic             owner_valid;
    logic [QPN_W-1:0] owner;
    logic             pool_short;
    logic             rdjob_valid;
    rdjob_t           rdjob;
    logic             pool_late;    // A found the bitmap pool empty while an index was on its way back
  } side_t;

  typedef struct packed {
    logic              write;
    logic [QA_W-1:0]   addr;
    ctx_dyn_t          dyn;
    logic              msg_write;
    logic [QA_W+2:0]   msg_addr;
    ctx_msg_t          msg;
    logic              bmp_write;
    logic [BI_W-1:0]   bmp_index;
    logic [WINDOW-1:0] bmp;
    logic              bmp_free;
    logic [BI_W-1:0]   bmp_free_index;
    logic              chunk_free;
    chunk_t            chunk;
    logic              want;
    logic [QPN_W-1:0]  want_qpn;
    logic              err;
    qp_err_t           err_data;
  } wb_t;

  typedef struct packed {
    logic     valid;
    chk_req_t req;
  } req_t;

  function automatic wb_t wb_mask(wb_t w);
    wb_t m;
    m = w;
    if (!w.write) begin
      m.addr = '0;
      m.dyn  = '0;
    end
    if (!w.msg_write) begin
      m.msg_addr = '0;
      m.msg = '0;
    end
    if (!w.bmp_write) begin
      m.bmp_index = '0;
      m.bmp = '0;
    end
    if (!w.bmp_free) begin
      m.bmp_free_index = '0;
    end
    if (!w.chunk_free) begin
      m.chunk = '0;
    end
    if (!w.want) begin
      m.want_qpn = '0;
    end
    if (!w.err) begin
      m.err_data = '0;
    end
    return m;
  endfunction

  function automatic logic is_qp_cmd(cmd_op_e op);
    return op inside {CMD_QP_CREATE, CMD_QP_MODIFY, CMD_QP_DESTROY, CMD_QP_ATTR, CMD_QP_ERROR};
  endfunction

  // SERIAL COPY
  jsl_stream_if #(.T(rx_desc_t)) b_desc ();
  jsl_cmd_if b_cmd ();
  jsl_stream_if #(.T(ctx_op_t)) b_probe ();
  jsl_stream_if #(.T(ctx_op_t)) b_retire ();
  jsl_stream_if #(.T(ctx_op_t)) b_job ();
  jsl_stream_if #(.T(ctx_op_t)) b_rq ();
  jsl_lookup_if #(
      .REQ_T(chk_req_t),
      .RSP_T(chk_rsp_t)
  ) b_chk ();
  jsl_stream_if #(.T(chunk_t)) b_chunk ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) b_owner ();
  jsl_event_if #(.T(chunk_t)) b_chunk_free ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) b_want ();
  logic b_pool_short;
  jsl_stream_if #(.T(rdjob_t)) b_rdjob ();
  jsl_bcast_if #(.T(verdict_t)) b_v_place ();
  jsl_bcast_if #(.T(verdict_t)) b_v_cmpl ();
  jsl_bcast_if #(.T(verdict_t)) b_v_ack ();
  jsl_bcast_if #(.T(verdict_t)) b_v_retx ();
  jsl_bcast_if #(.T(verdict_t)) b_v_path ();
  jsl_bcast_if #(.T(verdict_t)) b_v_sched ();
  jsl_bcast_if #(.T(verdict_t)) b_v_csr ();
  jsl_event_if #(.T(qp_err_t)) b_qp_err ();

  jsl_qp_ctx #(
      .QPS    (QPS),
      .BITMAPS(BITMAPS),
      .PEERS  (PEERS),
      .WINDOW (WINDOW)
  ) u_serial (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .desc         (b_desc),
      .cmd          (b_cmd),
      .op_probe     (b_probe),
      .op_retire    (b_retire),
      .op_job       (b_job),
      .op_rq        (b_rq),
      .chk          (b_chk),
      .rx_chunk     (b_chunk),
      .rx_owner     (b_owner),
      .rx_chunk_free(b_chunk_free),
      .rx_want      (b_want),
      .pool_short   (b_pool_short),
      .rdjob        (b_rdjob),
      .v_place      (b_v_place),
      .v_cmpl       (b_v_cmpl),
      .v_ack        (b_v_ack),
      .v_retx       (b_v_retx),
      .v_path       (b_v_path),
      .v_sched      (b_v_sched),
      .v_csr        (b_v_csr),
      .qp_err       (b_qp_err)
  );

  // OPERATIONS OF A IN GRANT ORDER
  logic a_grant;
  logic a_enter;
  op_rec_t a_op;
  int unsigned a_taken;  // operations recorded since reset
  int unsigned a_entered;  // pipeline entries among them
  int unsigned b_taken;
  logic frozen;  // A ran DEPTH operations ahead, so later ones are not replayed
  op_rec_t op_ring[DEPTH];

  assign a_grant = desc_ready || cmd_ready || retire_ready || job_ready || rq_ready || probe_ready;
  assign a_enter = a_grant && !(cmd_ready && !is_qp_cmd(cmd_data.op));

  always_comb begin
    a_op = '0;
    if (desc_ready) begin
      a_op.src  = SRC_DESC;
      a_op.desc = desc_data;
    end else if (cmd_ready) begin
      a_op.src = SRC_CMD;
      a_op.cmd = cmd_data;
    end else if (retire_ready) begin
      a_op.src = SRC_RETIRE;
      a_op.op  = retire_data;
    end else if (job_ready) begin
      a_op.src = SRC_JOB;
      a_op.op  = job_data;
    end else if (rq_ready) begin
      a_op.src = SRC_RQ;
      a_op.op  = rq_data;
    end else begin
      a_op.src = SRC_PROBE;
      a_op.op  = probe_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_taken   <= 0;
      a_entered <= 0;
      frozen    <= 1'b0;
    end else if (a_grant && !frozen) begin
      if (a_taken - b_taken < DEPTH) begin
        op_ring[a_taken%DEPTH] <= a_op;
        a_taken <= a_taken + 1;
        a_entered <= a_entered + (a_enter ? 1 : 0);
      end else begin
        frozen <= 1'b1;
      end
    end
  end

  // STAGE TIMING
  logic [ST_V:1] a_stage;
  logic [ST_V:1] b_stage;
  logic b_grant;
  logic b_enter;

  assign b_grant = b_desc.ready || b_cmd.ready || b_retire.ready || b_job.ready || b_rq.ready ||
      b_probe.ready;
  assign b_enter = b_grant && !(b_cmd.ready && !is_qp_cmd(b_cmd.cmd.op));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_stage <= '0;
      b_stage <= '0;
    end else begin
      a_stage <= {a_stage[ST_V-1:1], a_enter};
      b_stage <= {b_stage[ST_V-1:1], b_enter};
    end
  end

  // OFFER TO B ONCE THE PREVIOUS OPERATION HAS WRITTEN BACK
  logic b_offer;
  op_rec_t b_op;

  assign b_offer = (b_taken < a_taken) && (b_stage[ST_WB:1] == '0);
  assign b_op = op_ring[b_taken%DEPTH];

  assign b_desc.valid = b_offer && (b_op.src == SRC_DESC);
  assign b_desc.data = b_op.desc;
  assign b_cmd.valid = b_offer && (b_op.src == SRC_CMD);
  assign b_cmd.cmd = b_op.cmd;
  assign b_retire.valid = b_offer && (b_op.src == SRC_RETIRE);
  assign b_retire.data = b_op.op;
  assign b_job.valid = b_offer && (b_op.src == SRC_JOB);
  assign b_job.data = b_op.op;
  assign b_rq.valid = b_offer && (b_op.src == SRC_RQ);
  assign b_rq.data = b_op.op;
  assign b_probe.valid = b_offer && (b_op.src == SRC_PROBE);
  assign b_probe.data = b_op.op;

  assign b_v_place.hold = 1'b0;
  assign b_v_cmpl.hold = 1'b0;
  assign b_v_ack.hold = 1'b0;
  assign b_v_retx.hold = 1'b0;
  assign b_v_path.hold = 1'b0;
  assign b_v_sched.hold = 1'b0;
  assign b_v_csr.hold = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_taken <= 0;
    end else if (b_grant) begin
      b_taken <= b_taken + 1;
    end
  end

  // RESULTS OF BOTH COPIES
  side_t a_side;
  side_t b_side;
  req_t a_req;
  req_t b_req;
  logic [1:0] a_pops;
  logic [1:0] b_pops;
  wb_t a_wb;
  wb_t b_wb;

  always_comb begin
    a_side.chk_valid = chk_rsp_valid;
    a_side.chk = chk_rsp;
    a_side.chunk_valid = chunk_valid;
    a_side.chunk = chunk_data;
    a_side.owner_valid = owner_valid;
    a_side.owner = owner_data;
    a_side.pool_short = pool_short;
    a_side.rdjob_valid = rdjob_valid;
    a_side.rdjob = rdjob_data;
    a_side.pool_late = pool_late;
  end

  assign a_req.valid = chk_req_valid;
  assign a_req.req = chk_req_valid ? chk_req : '0;
  assign b_req.valid = b_chk.req_valid;
  assign b_req.req = b_chk.req_valid ? b_chk.req : '0;
  assign a_pops = {chunk_ready, rdjob_ready};
  assign b_pops = {b_chunk.ready, b_rdjob.ready};

  always_comb begin
    a_wb = '0;
    a_wb.write = dyn_write;
    a_wb.addr = dyn_addr;
    a_wb.dyn = dyn_data;
    a_wb.msg_write = msg_write;
    a_wb.msg_addr = msg_addr;
    a_wb.msg = msg_data;
    a_wb.bmp_write = bmp_write;
    a_wb.bmp_index = bmp_index;
    a_wb.bmp = bmp_data;
    a_wb.bmp_free = bmp_free;
    a_wb.bmp_free_index = bmp_free_index;
    a_wb.chunk_free = chunk_free_valid;
    a_wb.chunk = chunk_free_data;
    a_wb.want = want_valid;
    a_wb.want_qpn = want_data;
    a_wb.err = err_valid;
    a_wb.err_data = err_data;
    a_wb = wb_mask(a_wb);
    b_wb = '0;
    b_wb.write = u_serial.w_write;
    b_wb.addr = u_serial.dyn_waddr;
    b_wb.dyn = u_serial.w_dyn;
    b_wb.msg_write = u_serial.w_msg_we;
    b_wb.msg_addr = u_serial.w_msg_addr;
    b_wb.msg = u_serial.w_msg;
    b_wb.bmp_write = u_serial.u_rx_psn.wb_write;
    b_wb.bmp_index = u_serial.u_rx_psn.wb_index;
    b_wb.bmp = u_serial.u_rx_psn.wb_bitmap;
    b_wb.bmp_free = u_serial.u_rx_psn.wb_free;
    b_wb.bmp_free_index = u_serial.u_rx_psn.wb_free_index;
    b_wb.chunk_free = b_chunk_free.valid;
    b_wb.chunk = b_chunk_free.data;
    b_wb.want = b_want.valid;
    b_wb.want_qpn = b_want.data;
    b_wb.err = b_qp_err.valid;
    b_wb.err_data = b_qp_err.data;
    b_wb = wb_mask(b_wb);
  end

  // RECORDS OF A BY ENTRY NUMBER
  int unsigned a_count[4];
  int unsigned b_count[4];
  side_t side_ring[DEPTH];
  req_t req_ring[DEPTH];
  logic [1:0] pops_ring[DEPTH];
  wb_t wb_ring[DEPTH];
  verdict_t verdict_ring[DEPTH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < 4; k++) begin
        a_count[k] <= 0;
        b_count[k] <= 0;
      end
    end else begin
      a_count[0] <= a_count[0] + (a_stage[ST_S2] ? 1 : 0);
      a_count[1] <= a_count[1] + (a_stage[ST_M2] ? 1 : 0);
      a_count[2] <= a_count[2] + (a_stage[ST_WB] ? 1 : 0);
      a_count[3] <= a_count[3] + (a_stage[ST_V] ? 1 : 0);
      b_count[0] <= b_count[0] + (b_stage[ST_S2] ? 1 : 0);
      b_count[1] <= b_count[1] + (b_stage[ST_M2] ? 1 : 0);
      b_count[2] <= b_count[2] + (b_stage[ST_WB] ? 1 : 0);
      b_count[3] <= b_count[3] + (b_stage[ST_V] ? 1 : 0);
    end
    if (a_stage[ST_S2] && (a_count[0] < a_entered)) begin
      req_ring[a_count[0]%DEPTH] <= a_req;
    end
    if (a_stage[ST_M2] && (a_count[1] < a_entered)) begin
      side_ring[a_count[1]%DEPTH] <= a_side;
      pops_ring[a_count[1]%DEPTH] <= a_pops;
    end
    if (a_stage[ST_WB] && (a_count[2] < a_entered)) begin
      wb_ring[a_count[2]%DEPTH] <= a_wb;
    end
    if (a_stage[ST_V] && (a_count[3] < a_entered)) begin
      verdict_ring[a_count[3]%DEPTH] <= verdict;
    end
  end

  // B hears in its modify cycle what A heard in the same operation's.
  assign b_side = b_stage[ST_M2] ? side_ring[b_count[1]%DEPTH] : '0;
  assign b_chk.rsp_valid = b_side.chk_valid;
  assign b_chk.rsp = b_side.chk;
  assign b_chunk.valid = b_side.chunk_valid;
  assign b_chunk.data = b_side.chunk;
  assign b_owner.valid = b_side.owner_valid;
  assign b_owner.data = b_side.owner;
  assign b_pool_short = b_side.pool_short;
  assign b_rdjob.valid = b_side.rdjob_valid;
  assign b_rdjob.data = b_side.rdjob;

  // POOL ANSWER
  // An index freed in write-back can be popped from the next cycle on, so an
  // allocation right behind the release can find the pool empty, which serial
  // execution never does. B is given A's answer in that case, like a port answer.
  int unsigned hits_late = 0;

  always @(*) begin
    if (b_side.pool_late) begin
      force u_serial.u_rx_psn.free_valid = 1'b0;
    end else begin
      release u_serial.u_rx_psn.free_valid;
    end
  end

  // TIME
  // The age of a hole is measured in microsecond ticks, so B takes each entry at the tick A
  // read in the same entry's first modify cycle.
  localparam int ST_M1 = 5;

  int unsigned a_m1_count;
  int unsigned b_m1_count;
  logic [TICK_W-1:0] tick_ring[DEPTH];
  logic [TICK_W-1:0] b_tick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_m1_count <= 0;
      b_m1_count <= 0;
    end else begin
      a_m1_count <= a_m1_count + (a_stage[ST_M1] ? 1 : 0);
      b_m1_count <= b_m1_count + (b_stage[ST_M1] ? 1 : 0);
    end
    if (a_stage[ST_M1] && (a_m1_count < a_entered)) begin
      tick_ring[a_m1_count%DEPTH] <= tick_now;
    end
  end

  assign b_tick = tick_ring[b_m1_count%DEPTH];

  always @(*) begin
    force u_serial.tick_now = b_tick;
  end

  // COMPARISON
  logic req_same;
  logic pops_same;
  logic wb_same;
  logic verdict_same;

  assign req_same = b_req == req_ring[b_count[0]%DEPTH];
  assign pops_same = b_pops == pops_ring[b_count[1]%DEPTH];
  assign wb_same = b_wb == wb_ring[b_count[2]%DEPTH];
  assign verdict_same = b_v_place.data == verdict_ring[b_count[3]%DEPTH];

  a_serial_req :
  assert property (@(posedge clk) disable iff (!rst_n) b_stage[ST_S2] |-> req_same);

  a_serial_pops :
  assert property (@(posedge clk) disable iff (!rst_n) b_stage[ST_M2] |-> pops_same);

  a_serial_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) b_stage[ST_WB] |-> wb_same);

  a_serial_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) b_stage[ST_V] |-> verdict_same);

  // A's verdict of an entry is recorded before B gives its own.
  a_serial_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) b_stage[ST_V] |-> b_count[3] < a_count[3]);

  // TRIGGER COUNTS
  // A simulation run passes only when each antecedent above was met at least once.
  int unsigned hits_req = 0;
  int unsigned hits_pops = 0;
  int unsigned hits_wb = 0;
  int unsigned hits_verdict = 0;
  int unsigned hits_close = 0;  // compared entries that met an entry of their own QP in A
  logic [QPN_W-1:0] a_qpn[1:ST_WB];
  logic [QPN_W-1:0] enter_qpn;
  logic enter_close;
  logic close_ring[DEPTH];

  always_comb begin
    enter_qpn = a_op.op.qpn;
    if (desc_ready) begin
      enter_qpn = QPN_W'(desc_data.th.dqpn);
    end else if (cmd_ready) begin
      enter_qpn = cmd_data.qpn;
    end
    enter_close = 1'b0;
    for (int k = 1; k <= ST_WB; k++) begin
      if (a_stage[k] && (a_qpn[k][QA_W-1:0] == enter_qpn[QA_W-1:0])) begin
        enter_close = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    a_qpn[1] <= enter_qpn;
    for (int k = 2; k <= ST_WB; k++) begin
      a_qpn[k] <= a_qpn[k-1];
    end
    if (rst_n && a_enter && !frozen && (a_taken - b_taken < DEPTH)) begin
      close_ring[a_entered%DEPTH] <= enter_close;
    end
    if (rst_n) begin
      if (b_stage[ST_S2]) hits_req <= hits_req + 1;
      if (b_stage[ST_M2]) hits_pops <= hits_pops + 1;
      if (b_stage[ST_WB]) hits_wb <= hits_wb + 1;
      if (b_stage[ST_V]) hits_verdict <= hits_verdict + 1;
      if (b_stage[ST_V] && close_ring[b_count[3]%DEPTH]) hits_close <= hits_close + 1;
      if (b_side.pool_late) hits_late <= hits_late + 1;
    end
  end

  final begin
    $display("PROPERTY %m.a_serial_req triggered %0d times", hits_req);
    $display("PROPERTY %m.a_serial_pops triggered %0d times", hits_pops);
    $display("PROPERTY %m.a_serial_write_back triggered %0d times", hits_wb);
    $display("PROPERTY %m.a_serial_verdict triggered %0d times", hits_verdict);
    $display("PROPERTY %m.a_serial_ahead triggered %0d times", hits_verdict);
    $display("SERIAL %m: %0d entries compared, %0d of them entered A behind their own QP, %0d took A's late pool answer",
             hits_verdict, hits_close, hits_late);
  end

endmodule
