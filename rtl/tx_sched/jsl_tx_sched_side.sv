// Retirements and SQ doorbells, written beside the decision pipeline.
module jsl_tx_sched_side
  import jsl_pkg::*;
#(
    parameter  int QPS = QP_NUM,
    localparam int QW  = $clog2(QPS)
) (
    input logic clk,
    input logic rst_n,
    jsl_stream_if.dst tx_retire,  // retire_t
    jsl_stream_if.dst sq_db,  // sq_db_t
    input logic retire_hold,  // a command is near
    input logic db_hold,  // a command is presented or busy, or the sweep runs
    // reads by the engine
    input logic read,
    input logic [QW-1:0] read_qpn,
    output logic [MSN_W-1:0] ret_rdata,
    output logic [15:0] pi_rdata,
    // clears by the engine
    input logic clear_all,  // reset sweep
    input logic ret_clear,
    input logic pi_clear,
    input logic [QW-1:0] clear_qpn,
    input logic [GEN_W-1:0] clear_gen,  // first generation of the new incarnation
    // retired records and wakes
    output logic rt_hit,
    output logic [CNT_IDX_W-1:0] rt_cnt_idx,
    output logic retire_wake,
    input logic retire_wake_ready,
    output logic [QW-1:0] retire_wake_qpn,
    output logic db_wake,
    input logic db_wake_ready,
    output logic [QW-1:0] db_wake_qpn
);

  // RETIREMENTS
  // Retirements bypass the decision pipeline, so they never take an issue
  // slot. msn_retire lives in its own RAM, updated by a read-modify-write
  // with a one-entry bypass, with a second copy read by the decision. The
  // decision may see a value a few cycles old, which only delays a fetch or
  // a chunk release, and each retirement offers a wake of its QP.
  localparam int WAKEQ = 4;

  typedef struct packed {
    logic [GEN_W-1:0] gen;  // generation at the last restart of the QP
    logic [MSN_W-1:0] msn;
  } ret_t;

  logic                          rt_take;
  logic                          rt_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // opcode and status are not needed here
  retire_t                       rt;
  /* verilator lint_on UNUSEDSIGNAL */
  ret_t                          rt_rdata;
  ret_t                          rt_cur;
  logic    [          GEN_W-1:0] rt_age;
  logic                          fw_valid;
  logic    [             QW-1:0] fw_qpn;
  ret_t                          fw_data;
  logic                          ret_we;
  logic    [             QW-1:0] ret_waddr;
  ret_t                          ret_wdata;
  /* verilator lint_off UNUSEDSIGNAL */  // room is checked before a retirement is taken
  logic                          wake_space;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [$clog2(WAKEQ+1)-1:0] wake_count;

  assign tx_retire.ready = !retire_hold && int'(wake_count) + int'(rt_valid) < WAKEQ;
  assign rt_take = tx_retire.valid && tx_retire.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rt_valid <= 1'b0;
      fw_valid <= 1'b0;
    end else begin
      rt_valid <= rt_take;
      fw_valid <= rt_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (rt_take) begin
      rt <= tx_retire.data;
    end
    fw_qpn  <= rt.qpn[QW-1:0];
    fw_data <= ret_wdata;
  end

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH($bits(ret_t))
  ) u_ret_rmw (
      .clk  (clk),
      .re   (rt_take),
      .raddr(tx_retire.data.qpn[QW-1:0]),
      .rdata(rt_rdata),
      .we   (ret_we),
      .waddr(ret_waddr),
      .wdata(ret_wdata)
  );

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH(MSN_W)
  ) u_ret_view (
      .clk  (clk),
      .re   (read),
      .raddr(read_qpn),
      .rdata(ret_rdata),
      .we   (ret_we),
      .waddr(ret_waddr),
      .wdata(ret_wdata.msn)
  );

  // A retirement of an earlier incarnation carries a generation from before
  // the last restart and is dropped, whatever its MSN. Generations after the
  // restart (RTS, ERROR, destroy) all belong to the incarnation.
  assign rt_cur = (fw_valid && fw_qpn == rt.qpn[QW-1:0]) ? fw_data : rt_rdata;
  assign rt_age = rt.gen - rt_cur.gen;
  assign rt_hit = rt_valid && rt.msn == rt_cur.msn && !rt_age[GEN_W-1];

  always_comb begin
    ret_we    = rt_hit;
    ret_waddr = rt.qpn[QW-1:0];
    ret_wdata = '{gen: rt_cur.gen, msn: rt.msn + 1'b1};
    if (clear_all || ret_clear) begin
      ret_we    = 1'b1;
      ret_waddr = clear_qpn;
      ret_wdata = '{gen: clear_all ? '0 : clear_gen, msn: '0};
    end
  end

  jsl_fifo #(
      .T    (logic [QW-1:0]),
      .DEPTH(WAKEQ)
  ) u_wake (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rt_hit),
      .push_ready(wake_space),
      .push_data (rt.qpn[QW-1:0]),
      .pop_valid (retire_wake),
      .pop_ready (retire_wake_ready),
      .pop_data  (retire_wake_qpn),
      .count     (wake_count)
  );

  // DOORBELLS
  // An SQ doorbell only raises the producer index, so it is written beside
  // the pipeline and wakes its QP without a decision slot.
  localparam int DBQ = 4;

  logic          db_take;
  logic          db_space;
  logic          pi_we;
  logic [QW-1:0] pi_waddr;
  logic [  15:0] pi_wdata;

  assign sq_db.ready = db_space && !db_hold;
  assign db_take = sq_db.valid && sq_db.ready;

  always_comb begin
    pi_we    = db_take;
    pi_waddr = sq_db.data.qpn[QW-1:0];
    pi_wdata = sq_db.data.pi;
    if (clear_all || pi_clear) begin
      pi_we    = 1'b1;
      pi_waddr = clear_qpn;
      pi_wdata = '0;
    end
  end

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH(16)
  ) u_pi_ram (
      .clk  (clk),
      .re   (read),
      .raddr(read_qpn),
      .rdata(pi_rdata),
      .we   (pi_we),
      .waddr(pi_waddr),
      .wdata(pi_wdata)
  );

  jsl_fifo #(
      .T    (logic [QW-1:0]),
      .DEPTH(DBQ)
  ) u_db_wake (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(db_take),
      .push_ready(db_space),
      .push_data (sq_db.data.qpn[QW-1:0]),
      .pop_valid (db_wake),
      .pop_ready (db_wake_ready),
      .pop_data  (db_wake_qpn),
      /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rt_cnt_idx = rt.cnt_idx;

endmodule
