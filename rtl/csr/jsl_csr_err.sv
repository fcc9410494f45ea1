// Hardware error queue of one source, one waiting entry per QP.
module jsl_csr_err
  import jsl_pkg::*;
#(
    parameter  int QPS = QP_NUM,
    localparam int TW  = (QPS > 1) ? $clog2(QPS) : 1,
    localparam int CW  = $clog2(QPS + 5)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  qp_err_t             in_data,
    // generation writes of the command table
    input  logic                gen_we,
    input  logic    [   TW-1:0] gen_qpn,
    input  logic    [GEN_W-1:0] gen_value,
    output logic                out_valid,
    input  logic                out_ready,
    output qp_err_t             out_data,
    output logic    [   CW-1:0] count
);

  typedef struct packed {
    logic [GEN_W-1:0] gen;
    status_e          status;
  } record_t;

  // INPUT STAGE
  logic in_q_valid;
  logic [TW-1:0] in_q_qpn;
  record_t in_q_record;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_q_valid <= 1'b0;
    end else begin
      in_q_valid <= in_valid && (32'(in_data.qpn) < QPS);
    end
  end

  always_ff @(posedge clk) begin
    in_q_qpn    <= in_data.qpn[TW-1:0];
    in_q_record <= '{gen: in_data.gen, status: in_data.status};
  end

  // GENERATION FILTER
  // A copy of the table's generations is read as the event arrives. The RAM
  // returns the old word for a write in the read cycle, so that write is
  // forwarded.
  logic [GEN_W-1:0] gen_read;
  logic [GEN_W-1:0] gen_forward;
  logic gen_forward_hit;
  logic current;

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH(GEN_W)
  ) u_gen (
      .clk  (clk),
      .re   (in_valid),
      .raddr(in_data.qpn[TW-1:0]),
      .rdata(gen_read),
      .we   (gen_we),
      .waddr(gen_qpn),
      .wdata(gen_value)
  );

  always_ff @(posedge clk) begin
    gen_forward_hit <= gen_we && (gen_qpn == in_data.qpn[TW-1:0]);
    gen_forward     <= gen_value;
  end

  assign current = (gen_forward_hit ? gen_forward : gen_read) == in_q_record.gen;

  // WAITING SET
  // A QP taken in the cycle its new event lands is queued again, because the
  // record read of the take may return the older word.
  logic [QPS-1:0] waiting;
  logic take;
  logic [TW-1:0] take_qpn;
  logic in_waits;
  logic keep;
  logic push;

  assign in_waits = waiting[in_q_qpn] && !(take && (take_qpn == in_q_qpn));
  assign keep = in_q_valid && current;
  assign push = keep && !in_waits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
    end else begin
      if (take) begin
        waiting[take_qpn] <= 1'b0;
      end
      if (push) begin
        waiting[in_q_qpn] <= 1'b1;
      end
    end
  end

  // ORDER OF ARRIVAL
  logic head_valid;

  jsl_ram_fifo #(
      .T    (logic [TW-1:0]),
      .DEPTH(QPS)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push),
      .push_data (in_q_qpn),
      .pop_valid (head_valid),
      .pop_ready (take),
      .pop_data  (take_qpn),
      .count     (count)
  );

  // RECORDS
  record_t take_record;

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH($bits(record_t))
  ) u_record (
      .clk  (clk),
      .re   (take),
      .raddr(take_qpn),
      .rdata(take_record),
      .we   (keep),
      .waddr(in_q_qpn),
      .wdata(in_q_record)
  );

  // OUTPUT
  logic read_pending;
  logic [QPN_W-1:0] read_qpn;
  logic out_full;
  qp_err_t out_q;

  assign take = head_valid && !read_pending && (!out_full || out_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      out_full     <= 1'b0;
    end else begin
      read_pending <= take;
      if (read_pending) begin
        out_full <= 1'b1;
      end else if (out_ready) begin
        out_full <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      read_qpn <= QPN_W'(take_qpn);
    end
    if (read_pending) begin
      out_q <= '{qpn: read_qpn, gen: take_record.gen, status: take_record.status};
    end
  end

  assign out_valid = out_full;
  assign out_data  = out_q;

endmodule
