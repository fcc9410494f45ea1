// One randomized run of the PSN tracker against a serial reference model.
module tb_rx_psn_run
  import jsl_pkg::*;
#(
    parameter int WINDOW  = 256,
    parameter int BITMAPS = 4,
    parameter int QPS     = 8,
    parameter int CYCLES  = 20000,
    parameter int SEED    = 1
) (
    input  logic clk,
    output logic finished,
    output int   failures
);

  localparam int IDX_W = (BITMAPS > 1) ? $clog2(BITMAPS) : 1;
  localparam int unsigned PSN_MOD = 1 << PSN_W;

  // DUT
  logic rst_n;
  logic ready;
  logic rd_en;
  logic [IDX_W-1:0] rd_index;
  logic [WINDOW-1:0] rd_bitmap;
  logic upd_valid;
  logic upd_track;
  logic [PSN_W-1:0] upd_psn;
  logic [PSN_W-1:0] upd_cum;
  logic [PSN_W-1:0] upd_high;
  logic upd_bmp_valid;
  logic [IDX_W-1:0] upd_bmp;
  logic [WINDOW-1:0] upd_bitmap;
  logic upd_nacked;
  logic [TICK_W-1:0] upd_tick;
  logic [7:0] upd_reorder;
  logic [TICK_W-1:0] tick_now;
  logic res_new;
  logic res_dup;
  logic res_pool_empty;
  logic [PSN_W-1:0] res_cum;
  logic [PSN_W-1:0] res_high;
  logic res_bmp_valid;
  logic [IDX_W-1:0] res_bmp;
  logic res_nacked;
  logic [TICK_W-1:0] res_tick;
  logic res_gap_nack;
  logic res_gap_due;
  logic res_commit;
  logic res_release;
  logic [WINDOW-1:0] wb_bitmap;
  logic sack_present;
  logic [WINDOW-1:0] sack;

  jsl_rx_psn #(
      .WINDOW (WINDOW),
      .BITMAPS(BITMAPS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready         (ready),
      .rd_en         (rd_en),
      .rd_index      (rd_index),
      .rd_bitmap     (rd_bitmap),
      .upd_valid     (upd_valid),
      .upd_track     (upd_track),
      .upd_psn       (upd_psn),
      .upd_cum       (upd_cum),
      .upd_high      (upd_high),
      .upd_bmp_valid (upd_bmp_valid),
      .upd_bmp       (upd_bmp),
      .upd_bitmap    (upd_bitmap),
      .upd_nacked    (upd_nacked),
      .upd_tick      (upd_tick),
      .upd_reorder   (upd_reorder),
      .tick_now      (tick_now),
      .res_new       (res_new),
      .res_dup       (res_dup),
      .res_pool_empty(res_pool_empty),
      .res_cum       (res_cum),
      .res_high      (res_high),
      .res_bmp_valid (res_bmp_valid),
      .res_bmp       (res_bmp),
      .res_nacked    (res_nacked),
      .res_tick      (res_tick),
      .res_gap_nack  (res_gap_nack),
      .res_gap_due   (res_gap_due),
      .res_commit    (res_commit),
      .res_release   (res_release),
      .wb_bitmap     (wb_bitmap),
      .sack_present  (sack_present),
      .sack          (sack)
  );

  // CONTEXT KEPT FOR THE TRACKER, AS THE PIPELINE WOULD
  logic [PSN_W-1:0] ctx_cum[QPS];
  logic [PSN_W-1:0] ctx_high[QPS];
  logic ctx_bmp_valid[QPS];
  logic [IDX_W-1:0] ctx_bmp[QPS];
  logic ctx_nacked[QPS];
  logic [TICK_W-1:0] ctx_tick[QPS];
  logic [7:0] ctx_reorder[QPS];

  // REFERENCE MODEL
  int unsigned m_cum[QPS];
  int unsigned m_high[QPS];
  bit m_has[QPS];
  bit m_rcv[QPS][WINDOW];
  bit m_nacked[QPS];  // hole at the cumulative point NACKed
  int unsigned m_tick[QPS];  // tick at which that hole was first overtaken
  int m_avail;
  int free_stamp[$];

  // OPERATIONS IN FLIGHT
  typedef struct {
    bit valid;
    bit track;
    bit release_op;
    int q;
    int unsigned psn;
    bit present;
    logic [WINDOW-1:0] sack;
    int unsigned tick;  // tick seen in the first update cycle
  } op_t;

  op_t op_s1, op_m1, op_m2, op_wb, op_v;
  int cycle;
  int rr;
  int picks [QPS];

  // COVERAGE OF THE STIMULUS
  int n_new, n_dup, n_out, n_pool, n_gap, n_free, n_wrap, n_release, n_refuse;
  int n_young, n_keep, n_restart, n_open;
  int tick_period;
  int tick_phase;

  function automatic int unsigned wrap(longint value);
    return int'(value & (PSN_MOD - 1));
  endfunction

  function automatic bit model_any(int q);
    for (int i = 0; i < WINDOW; i++) begin
      if (m_rcv[q][i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void model_sack(int q, output bit present, output logic [WINDOW-1:0] bits);
    present = m_has[q];
    bits = '0;
    if (m_has[q]) begin
      for (int i = 0; i < WINDOW; i++) begin
        bits[i] = m_rcv[q][(m_cum[q]+i)%WINDOW];
      end
    end
  endfunction

  task automatic fail(string what);
    failures++;
    $error("run W=%0d B=%0d cycle %0d: %s", WINDOW, BITMAPS, cycle, what);
  endtask

  function automatic int unsigned start_psn(int q);
    if ((q % 2) == 0) begin
      return wrap(longint'(PSN_MOD) - 1 - longint'($urandom_range(0, 3 * WINDOW)));
    end
    return $urandom_range(0, PSN_MOD - 1);
  endfunction

  task automatic reset_all();
    for (int q = 0; q < QPS; q++) begin
      m_cum[q] = start_psn(q);
      m_has[q] = 1'b0;
      m_nacked[q] = 1'b0;
      m_high[q] = m_cum[q];
      m_tick[q] = 0;
      for (int i = 0; i < WINDOW; i++) m_rcv[q][i] = 1'b0;
      ctx_cum[q] = m_cum[q];
      ctx_high[q] = '0;
      ctx_bmp_valid[q] = 1'b0;
      ctx_bmp[q] = '0;
      ctx_nacked[q] = 1'b0;
      ctx_tick[q] = '0;
      ctx_reorder[q] = pick_reorder();
      picks[q] = 0;
    end
    m_avail = BITMAPS;
    free_stamp.delete();
    op_s1 = '{default: 0};
    op_m1 = '{default: 0};
    op_m2 = '{default: 0};
    op_wb = '{default: 0};
    op_v  = '{default: 0};
  endtask

  function automatic logic [7:0] pick_reorder();
    return ($urandom_range(0, 9) == 0) ? 8'($urandom_range(200, 255)) : 8'($urandom_range(0, 12));
  endfunction

  // A hole is old after R + 1 ticks, with 0 taken as 1, and ticks wrap.
  function automatic bit model_old(int q, int unsigned now);
    int unsigned age;
    int unsigned limit;
    age = (now - m_tick[q]) & ((1 << TICK_W) - 1);
    limit = (ctx_reorder[q] == 0) ? 2 : ctx_reorder[q] + 1;
    return age >= limit;
  endfunction

  function automatic int unsigned pick_psn(int q);
    int unsigned c;
    int r;
    c = m_cum[q];
    r = $urandom_range(0, 99);
    picks[q]++;
    // calm phases fill holes from the bottom so that bitmaps drain and return
    if (((picks[q] / 300) % 2) == 1 && r >= 12) r = (r < 40) ? 0 : 30;
    if (r < 20) return c;
    if (r < 60) begin
      int unsigned span;
      span = (WINDOW > 16) ? 16 : WINDOW;
      for (int k = 0; k < 8; k++) begin
        int unsigned candidate;
        candidate = wrap(longint'(c) + $urandom_range(0, span - 1));
        if (!m_has[q] || !m_rcv[q][candidate%WINDOW]) return candidate;
      end
      return c;
    end
    if (r < 70) return wrap(longint'(c) + $urandom_range(1, (WINDOW > 32) ? 32 : WINDOW - 1));
    if (r < 73) return wrap(longint'(c) + $urandom_range(1, WINDOW - 1));
    if (r < 88) return wrap(longint'(c) - $urandom_range(1, WINDOW));
    if (r < 96) return $urandom_range(0, PSN_MOD - 1);
    case ($urandom_range(
        0, 3
    ))
      0: return wrap(longint'(c) + WINDOW - 1);
      1: return wrap(longint'(c) + WINDOW);
      2: return wrap(longint'(c) - WINDOW);
      default: return wrap(longint'(c) - WINDOW - 1);
    endcase
  endfunction

  // SERIAL MODEL OF ONE PACKET AT THE SECOND UPDATE CYCLE
  task automatic model_packet(ref op_t op);
    int q;
    int unsigned p, c, ahead, behind;
    bit is_new, is_dup, need, empty, commit, gap_nack, passed, due, restart;
    int unsigned new_cum, new_high, new_tick;
    bit new_has, new_nacked;
    q = op.q;
    p = op.psn;
    c = m_cum[q];
    ahead = wrap(longint'(p) - c);
    behind = wrap(longint'(c) - p);
    is_new = 0;
    is_dup = 0;
    if (ahead < WINDOW) begin
      if (m_has[q] && m_rcv[q][p%WINDOW]) is_dup = 1;
      else is_new = 1;
    end else if (behind >= 1 && behind <= WINDOW) begin
      is_dup = 1;
    end
    if (res_new !== is_new || res_dup !== is_dup) begin
      fail($sformatf(
           "class of psn %0h at cum %0h: new %b dup %b, expected %b %b",
           p,
           c,
           res_new,
           res_dup,
           is_new,
           is_dup
           ));
    end
    if (is_dup) n_dup++;
    if (!is_new && !is_dup) n_out++;

    // age of the oldest hole while nothing commits
    due = m_has[q] && !m_nacked[q] && model_old(q, op.tick);
    if (res_gap_due !== due) begin
      fail($sformatf("hole at %0h due %b, expected %b (tick %0d, hole tick %0d, R %0d, nacked %b)", c,
                     res_gap_due, due, op.tick, m_tick[q], ctx_reorder[q], m_nacked[q]));
    end
    if (m_has[q] && !m_nacked[q] && !due) n_young++;
    res_commit = 1'b0;
    if (!is_new) begin
      // the pipeline NACKs the hole with the verdict of this packet
      if (due) keep_nack(q);
      return;
    end
    n_new++;
    need  = (ahead != 0) && !m_has[q];
    empty = need && (m_avail == 0);
    if (res_pool_empty !== empty) begin
      fail($sformatf("pool empty %b, expected %b (avail %0d)", res_pool_empty, empty, m_avail));
    end
    if (empty) begin
      n_pool++;
      if (due) keep_nack(q);
      return;
    end

    // state if the packet commits
    new_cum  = c;
    new_high = m_high[q];
    new_has  = m_has[q];
    passed   = 0;
    if (ahead == 0) begin
      new_cum = wrap(longint'(c) + 1);
      while (m_has[q] && m_rcv[q][new_cum%WINDOW] && new_cum != c) begin
        new_cum = wrap(longint'(new_cum) + 1);
      end
      if (m_has[q] && wrap(longint'(m_high[q]) - new_cum) >= WINDOW) begin
        passed  = 1;
        new_has = 0;
      end
    end else begin
      if (!m_has[q] || ahead > wrap(longint'(m_high[q]) - c)) new_high = p;
      new_has = 1;
    end
    // The tick restarts when the gap opens and when the cumulative point moves to
    // a further hole. Only a packet ahead of an old hole NACKs it.
    restart = (ahead == 0) ? new_has : !m_has[q];
    gap_nack = (ahead != 0) && due;
    new_tick = restart ? op.tick : m_tick[q];
    new_nacked = new_has && !restart && (m_nacked[q] || gap_nack);
    if (res_cum !== PSN_W'(new_cum)) begin
      fail($sformatf("cum after psn %0h: %0h, expected %0h", p, res_cum, new_cum));
    end
    if (res_gap_nack !== gap_nack) begin
      fail($sformatf("gap nack after psn %0h: %b, expected %b", p, res_gap_nack, gap_nack));
    end
    if (res_bmp_valid !== new_has) begin
      fail($sformatf("bitmap held after psn %0h: %b, expected %b", p, res_bmp_valid, new_has));
    end
    if (new_has && (res_nacked !== new_nacked || res_tick !== TICK_W'(new_tick))) begin
      fail($sformatf("hole after psn %0h: nacked %b tick %0d, expected %b %0d", p, res_nacked, res_tick,
                     new_nacked, new_tick));
    end

    // some packets fail a later check of the pipeline and commit nothing
    commit = ($urandom_range(0, 99) >= 8);
    res_commit = commit;
    if (!commit) begin
      n_refuse++;
      if (due && $urandom_range(0, 1) == 0) keep_nack(q);
      return;
    end

    if (ahead == 0) begin
      for (longint s = c; wrap(s) != new_cum; s++) m_rcv[q][wrap(s)%WINDOW] = 1'b0;
      if (wrap(longint'(new_cum)) < c) n_wrap++;
    end else begin
      if (!m_has[q]) m_avail--;
      m_rcv[q][p%WINDOW] = 1'b1;
    end
    if (passed) begin
      n_free++;
      free_stamp.push_back(cycle);
      if (model_any(q)) fail("bitmap freed while bits remain");
    end
    if (gap_nack) n_gap++;
    if (restart && ahead == 0) n_restart++;
    if (restart && ahead != 0) n_open++;
    m_cum[q] = new_cum;
    m_high[q] = new_high;
    m_has[q] = new_has;
    m_nacked[q] = new_nacked;
    m_tick[q] = new_tick;

    ctx_cum[q] = res_cum;
    ctx_high[q] = res_high;
    ctx_bmp_valid[q] = res_bmp_valid;
    ctx_bmp[q] = res_bmp;
    ctx_nacked[q] = res_nacked;
    ctx_tick[q] = res_tick;
  endtask

  // a packet that commits nothing, or a timer probe, NACKs an old hole
  task automatic keep_nack(int q);
    n_keep++;
    m_nacked[q] = 1'b1;
    ctx_nacked[q] = 1'b1;
  endtask

  task automatic model_release(ref op_t op);
    int q;
    q = op.q;
    res_release = 1'b1;
    n_release++;
    if (m_has[q]) free_stamp.push_back(cycle);
    m_has[q] = 1'b0;
    m_nacked[q] = 1'b0;
    m_cum[q] = op.psn;
    for (int i = 0; i < WINDOW; i++) m_rcv[q][i] = 1'b0;
    ctx_cum[q] = op.psn;
    ctx_bmp_valid[q] = 1'b0;
    ctx_nacked[q] = 1'b0;
    ctx_reorder[q] = pick_reorder();
  endtask

  task automatic drive_idle();
    rd_en = 1'b0;
    rd_index = '0;
    upd_valid = 1'b0;
    upd_track = 1'b0;
    upd_psn = '0;
    upd_cum = '0;
    upd_high = '0;
    upd_bmp_valid = 1'b0;
    upd_bmp = '0;
    upd_bitmap = '0;
    upd_nacked = 1'b0;
    upd_tick = '0;
    upd_reorder = '0;
    res_commit = 1'b0;
    res_release = 1'b0;
  endtask

  // ONE CYCLE OF TRAFFIC
  task automatic step(bit issue);
    // tick counter of the context pipeline, wrapping
    tick_phase++;
    if (tick_phase >= tick_period) begin
      tick_phase = 0;
      tick_now = tick_now + TICK_W'(1);
    end
    op_v  = op_wb;
    op_wb = op_m2;
    op_m2 = op_m1;
    op_m1 = op_s1;
    op_s1 = '{default: 0};

    // sack of the operation one cycle after write-back
    if (op_v.valid) begin
      if (sack_present !== op_v.present || (op_v.present && sack !== op_v.sack)) begin
        fail($sformatf(
             "sack of qp %0d: present %b %h, expected %b %h",
             op_v.q,
             sack_present,
             sack,
             op_v.present,
             op_v.sack
             ));
      end
    end

    // second update cycle
    res_commit  = 1'b0;
    res_release = 1'b0;
    while (free_stamp.size() != 0 && free_stamp[0] <= cycle - 2) begin
      void'(free_stamp.pop_front());
      m_avail++;
    end
    if (op_m2.valid) begin
      if (op_m2.release_op) model_release(op_m2);
      else model_packet(op_m2);
      model_sack(op_m2.q, op_m2.present, op_m2.sack);
    end

    // first update cycle
    upd_valid = op_m1.valid;
    upd_track = op_m1.valid && op_m1.track;
    if (op_m1.valid) begin
      upd_psn       = PSN_W'(op_m1.psn);
      upd_cum       = ctx_cum[op_m1.q];
      upd_high      = ctx_high[op_m1.q];
      upd_bmp_valid = ctx_bmp_valid[op_m1.q];
      upd_bmp       = ctx_bmp[op_m1.q];
      upd_bitmap    = rd_bitmap;
      upd_nacked    = ctx_nacked[op_m1.q];
      upd_tick      = ctx_tick[op_m1.q];
      upd_reorder   = ctx_reorder[op_m1.q];
      op_m1.tick    = tick_now;
    end

    // bitmap read of a new operation
    rd_en = 1'b0;
    if (issue && ($urandom_range(0, 99) >= 10)) begin
      op_s1.valid = 1'b1;
      op_s1.q = rr;
      if ($urandom_range(0, 99) < 2) begin
        op_s1.release_op = 1'b1;
        op_s1.psn = start_psn($urandom_range(0, 1));
      end else begin
        op_s1.track = 1'b1;
        op_s1.psn   = pick_psn(rr);
      end
      rd_en = 1'b1;
      rd_index = ctx_bmp[rr];
    end
    rr = (rr + 1) % QPS;
  endtask

  // SEQUENCE
  initial begin
    void'($urandom(SEED));
    finished = 1'b0;
    failures = 0;
    {n_new, n_dup, n_out, n_pool, n_gap, n_free, n_wrap, n_release, n_refuse} = '0;
    {n_young, n_keep, n_restart, n_open} = '0;
    tick_period = 3;
    tick_phase = 0;
    tick_now = TICK_W'((1 << TICK_W) - 40);
    rr = 0;
    cycle = 0;
    rst_n = 1'b0;
    drive_idle();
    reset_all();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    if (ready !== 1'b0) fail("ready in the first cycle after reset");
    while (!ready) begin
      @(posedge clk);
      #1;
      cycle++;
    end
    for (int n = 0; n < CYCLES; n++) begin
      @(posedge clk);
      #1;
      cycle++;

      // reset in mid-traffic
      if (n == CYCLES / 2) begin
        rst_n = 1'b0;
        drive_idle();
        repeat (3) @(posedge clk);
        #1 rst_n = 1'b1;
        reset_all();
        if (ready !== 1'b0) fail("ready in the first cycle after a mid-traffic reset");
        while (!ready) begin
          @(posedge clk);
          #1;
          cycle++;
        end
      end
      step(n < CYCLES - 8);
    end
    if (n_new == 0 || n_dup == 0 || n_out == 0 || n_pool == 0 || n_gap == 0 || n_free == 0 ||
        n_wrap == 0 || n_release == 0 || n_refuse == 0 || n_young == 0 || n_keep == 0 ||
        n_restart == 0 || n_open == 0) begin
      fail($sformatf(
           "stimulus missed a case: new %0d dup %0d out %0d pool %0d gap %0d free %0d wrap %0d release %0d refuse %0d young %0d keep %0d restart %0d open %0d",
           n_new,
           n_dup,
           n_out,
           n_pool,
           n_gap,
           n_free,
           n_wrap,
           n_release,
           n_refuse,
           n_young,
           n_keep,
           n_restart,
           n_open
           ));
    end
    $display(
        "run W=%0d B=%0d: new %0d dup %0d out %0d pool %0d gap %0d keep %0d young %0d restart %0d free %0d wrap %0d release %0d",
        WINDOW, BITMAPS, n_new, n_dup, n_out, n_pool, n_gap, n_keep, n_young, n_restart, n_free, n_wrap,
        n_release);
    finished = 1'b1;
  end

endmodule
