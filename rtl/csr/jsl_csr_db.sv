// Doorbell queues, kept in APB order against software commands.
module jsl_csr_db
  import jsl_pkg::*;
#(
    parameter int QPS   = QP_NUM,
    parameter int CQS   = CQ_NUM,
    parameter int DEPTH = 4
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                sweep_done,
    input  logic                busy,
    input  logic                epoch,
    output logic                old_pending,
    // APB side
    input  logic                sq_write,
    input  logic                rq_write,
    input  logic                cq_write,
    input  logic    [     27:0] wdata,
    input  logic                arm,
    output logic                sq_room,
    output logic                rq_room,
    output logic                cq_room,
    // table read for the RQ generation
    output logic                rq_req,
    output logic    [QPN_W-1:0] rq_qpn,
    input  logic                rq_grant,
    input  logic    [GEN_W-1:0] table_gen,
    // streams
    output logic                sq_valid,
    input  logic                sq_ready,
    output sq_db_t              sq_data,
    output logic                rq_valid,
    input  logic                rq_ready,
    output ctx_op_t             rq_data,
    output logic                cq_valid,
    input  logic                cq_ready,
    output cq_db_t              cq_data
);

  // Every entry carries the command epoch of its write. An entry of the
  // current epoch was written after the latest CMD and waits while that
  // command is busy. An older entry goes first and holds the command back.
  typedef struct packed {
    logic   epoch;
    sq_db_t db;
  } sq_entry_t;

  typedef struct packed {
    logic             epoch;
    logic [QPN_W-1:0] qpn;
    logic [15:0]      pi;
  } rq_entry_t;

  typedef struct packed {
    logic   epoch;
    cq_db_t db;
  } cq_entry_t;

  sq_entry_t sq_push;
  sq_entry_t sq_head;
  rq_entry_t rq_push;
  rq_entry_t rq_head;
  cq_entry_t cq_push;
  cq_entry_t cq_head;
  logic      sq_head_valid;
  logic      rq_head_valid;
  logic      cq_head_valid;
  logic      sq_go;
  logic      rq_go;
  logic      cq_go;
  logic      sq_fits;
  logic      rq_fits;
  logic      cq_fits;

  assign sq_push = '{epoch: epoch, db: '{qpn: wdata[16+:QPN_W], pi: wdata[15:0]}};
  assign rq_push = '{epoch: epoch, qpn: wdata[16+:QPN_W], pi: wdata[15:0]};
  assign cq_push = '{epoch: epoch, db: '{cq: wdata[16+:CQ_W], ci: wdata[15:0], arm: arm}};

  // INDEX CHECK
  // A doorbell for a QP or CQ beyond the build's tables is not queued, because
  // the units index their tables with the low bits and would take it for
  // another entry. Its write still waits for room like any other.
  assign sq_fits = 32'(sq_push.db.qpn) < QPS;
  assign rq_fits = 32'(rq_push.qpn) < QPS;
  assign cq_fits = 32'(cq_push.db.cq) < CQS;

  // QUEUES
  // The fill levels are not needed, only the full flags.
  /* verilator lint_off PINCONNECTEMPTY */
  jsl_fifo #(
      .T    (sq_entry_t),
      .DEPTH(DEPTH)
  ) u_sq_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(sq_write && sq_fits),
      .push_ready(sq_room),
      .push_data (sq_push),
      .pop_valid (sq_head_valid),
      .pop_ready (sq_valid && sq_ready),
      .pop_data  (sq_head),
      .count     ()
  );

  jsl_fifo #(
      .T    (rq_entry_t),
      .DEPTH(DEPTH)
  ) u_rq_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rq_write && rq_fits),
      .push_ready(rq_room),
      .push_data (rq_push),
      .pop_valid (rq_head_valid),
      .pop_ready (rq_grant),
      .pop_data  (rq_head),
      .count     ()
  );

  jsl_fifo #(
      .T    (cq_entry_t),
      .DEPTH(DEPTH)
  ) u_cq_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cq_write && cq_fits),
      .push_ready(cq_room),
      .push_data (cq_push),
      .pop_valid (cq_head_valid),
      .pop_ready (cq_valid && cq_ready),
      .pop_data  (cq_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // EPOCH GATES
  assign sq_go = sq_head_valid && ((sq_head.epoch != epoch) || !busy);
  assign rq_go = rq_head_valid && ((rq_head.epoch != epoch) || !busy);
  assign cq_go = cq_head_valid && ((cq_head.epoch != epoch) || !busy);

  // SQ AND CQ STREAMS
  assign sq_valid = sq_go;
  assign sq_data = sq_head.db;
  assign cq_valid = cq_go;
  assign cq_data = cq_head.db;

  // RQ GENERATION LOOKUP
  logic             rd_pending;
  logic [QPN_W-1:0] rd_qpn;
  logic [     15:0] rd_pi;

  assign rq_req = rq_go && sweep_done && !rd_pending && (!rq_valid || rq_ready);
  assign rq_qpn = rq_head.qpn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_pending <= 1'b0;
      rq_valid   <= 1'b0;
    end else begin
      rd_pending <= rq_grant;
      if (rd_pending) begin
        rq_valid <= 1'b1;
      end else if (rq_ready) begin
        rq_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rq_grant) begin
      rd_qpn <= rq_head.qpn;
      rd_pi  <= rq_head.pi;
    end
    if (rd_pending) begin
      rq_data       <= '0;
      rq_data.kind  <= CTX_RQ_POST;
      rq_data.qpn   <= rd_qpn;
      rq_data.gen   <= table_gen;
      rq_data.index <= 24'(rd_pi);
    end
  end

  // ORDER AGAINST COMMANDS
  assign old_pending = (sq_head_valid && sq_head.epoch != epoch) ||
      (rq_head_valid && rq_head.epoch != epoch) || (cq_head_valid && cq_head.epoch != epoch) ||
      rd_pending || rq_valid;

endmodule
