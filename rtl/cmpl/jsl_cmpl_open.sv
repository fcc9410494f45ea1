// Send-open lane of the completion window, with its open table and state copy.
module jsl_cmpl_open
  import jsl_pkg::*;
  import jsl_cmpl_pkg::*;
#(
    parameter int QPS = QP_NUM
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         sweeping,
    input  logic       [$clog2(QPS)-1:0] sweep_qpn,
    // send opens from the counter pipeline
    input  logic                         open_take,
    output logic                         open_room,
    // The open lane takes only the fields of a send open.
    /* verilator lint_off UNUSEDSIGNAL */
    input  win_ev_t                      cnt_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // main lane read
    input  logic                         issue,
    input  logic       [$clog2(QPS)-1:0] issue_qpn,
    output open_row_t                    open_row,
    // state copy written by the main lane
    input  logic                         gate_write,
    input  logic       [$clog2(QPS)-1:0] gate_qpn,
    input  win_state_e                   gate_state,
    input  logic       [      GEN_W-1:0] gate_gen,
    // rechecks after late send opens
    output logic                         kick_valid,
    input  logic                         kick_pop,
    output wait_t                        kick_head
);

  localparam int QAW = $clog2(QPS);
  localparam int KICK_DEPTH = 4;
  localparam int KICK_CW = $clog2(KICK_DEPTH + 1);

  // RECHECK QUEUE
  // Only the main lane retires, so a send open taken by a flushing window
  // queues a recheck of its QP here.
  logic kick_push;
  wait_t kick_in;
  logic [KICK_CW-1:0] kick_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic kick_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lane_valid;

  jsl_fifo #(
      .T    (wait_t),
      .DEPTH(KICK_DEPTH)
  ) u_kick (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(kick_push),
      .push_ready(kick_push_ready),
      .push_data (kick_in),
      .pop_valid (kick_valid),
      .pop_ready (kick_pop),
      .pop_data  (kick_head),
      .count     (kick_count)
  );

  assign open_room = KICK_CW'(kick_count) + KICK_CW'(lane_valid) < KICK_CW'(KICK_DEPTH);

  // OPEN TABLE AND STATE COPY
  // The open table has one copy per reader, and both copies take every write.
  logic open_we;
  logic [QAW-1:0] open_waddr;
  open_row_t open_wdata;
  open_row_t open_last;
  open_row_t open_main_rdata;
  open_row_t open_lane_rdata;
  logic open_main_hit;
  logic gate_we;
  logic [QAW-1:0] gate_waddr;
  gate_t gate_wdata;
  gate_t gate_last;
  gate_t gate_rdata;
  logic gate_hit;
  logic open_hit;
  logic [QAW-1:0] open_addr;

  assign open_addr = QAW'(cnt_data.qpn);

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH($bits(open_row_t))
  ) u_open_main (
      .clk  (clk),
      .re   (issue),
      .raddr(issue_qpn),
      .rdata(open_main_rdata),
      .we   (open_we),
      .waddr(open_waddr),
      .wdata(open_wdata)
  );

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH($bits(open_row_t))
  ) u_open_lane (
      .clk  (clk),
      .re   (open_take),
      .raddr(open_addr),
      .rdata(open_lane_rdata),
      .we   (open_we),
      .waddr(open_waddr),
      .wdata(open_wdata)
  );

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH($bits(gate_t))
  ) u_gate (
      .clk  (clk),
      .re   (open_take),
      .raddr(open_addr),
      .rdata(gate_rdata),
      .we   (gate_we),
      .waddr(gate_waddr),
      .wdata(gate_wdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_main_hit <= 1'b0;
      open_hit      <= 1'b0;
      gate_hit      <= 1'b0;
    end else begin
      open_main_hit <= open_we && (open_waddr == issue_qpn);
      open_hit      <= open_we && (open_waddr == open_addr);
      gate_hit      <= gate_we && (gate_waddr == open_addr);
    end
  end

  always_ff @(posedge clk) begin
    open_last <= open_wdata;
    gate_last <= gate_wdata;
  end

  assign open_row = open_main_hit ? open_last : open_main_rdata;

  // OPEN LANE
  /* verilator lint_off UNUSEDSIGNAL */
  win_ev_t lane_ev;
  /* verilator lint_on UNUSEDSIGNAL */
  open_row_t lane_cur;
  open_row_t lane_upd;
  gate_t lane_gate;
  logic [GEN_W-1:0] lane_gap;
  logic lane_live;
  logic lane_apply;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid <= 1'b0;
    end else begin
      lane_valid <= open_take;
    end
  end

  always_ff @(posedge clk) begin
    if (open_take) begin
      lane_ev <= cnt_data;
    end
  end

  assign lane_cur = open_hit ? open_last : open_lane_rdata;
  assign lane_gate = gate_hit ? gate_last : gate_rdata;
  assign lane_gap = lane_gate.gen - lane_ev.gen;
  assign lane_live = (lane_gate.state == WS_LIVE) || (lane_gate.state == WS_FLUSH);
  assign lane_apply = lane_valid && lane_live && ((lane_gate.gen == lane_ev.gen) ||
      ((lane_gate.state == WS_FLUSH) && (lane_gap != '0) && !lane_gap[GEN_W-1]));

  always_comb begin
    lane_upd                      = lane_cur;
    lane_upd.opened[lane_ev.slot] = !lane_cur.opened[lane_ev.slot];
    lane_upd.data[lane_ev.slot]   = lane_ev.data;
    lane_upd.cqe[lane_ev.slot]    = lane_ev.cqe;
    lane_upd.err[lane_ev.slot]    = lane_ev.err;
    lane_upd.status[lane_ev.slot] = lane_ev.err ? 3'(lane_ev.status) : 3'(ST_OK);
    lane_upd.chunk                = lane_ev.chunk;
  end

  assign kick_push   = lane_apply && (lane_gate.state == WS_FLUSH);
  assign kick_in.qpn = lane_ev.qpn;
  assign kick_in.dir = DIR_SEND;

  always_comb begin
    if (sweeping) begin
      open_we    = 1'b1;
      open_waddr = sweep_qpn;
      open_wdata = '0;
    end else begin
      open_we    = lane_apply;
      open_waddr = QAW'(lane_ev.qpn);
      open_wdata = lane_upd;
    end
  end

  always_comb begin
    if (sweeping) begin
      gate_we    = 1'b1;
      gate_waddr = sweep_qpn;
      gate_wdata = '0;
    end else begin
      gate_we          = gate_write;
      gate_waddr       = gate_qpn;
      gate_wdata.state = gate_state;
      gate_wdata.gen   = gate_gen;
    end
  end

endmodule
