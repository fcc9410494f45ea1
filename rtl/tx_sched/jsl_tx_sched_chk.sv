// Assertions on the send scheduler ports.
module jsl_tx_sched_chk
  import jsl_pkg::*;
  import jsl_tx_sched_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic     [           5:0] steer_bit,
    input logic                      cmd_valid,
    input logic                      cmd_ready,
    input logic                      cmd_done,
    /* verilator lint_off UNUSEDSIGNAL */  // op, QP, generation and target state only
    input cmd_t                      cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      pkt_valid,
    input logic                      pkt_ready,
    input tx_pkt_t                   pkt,
    input logic                      sent_valid,
    input logic                      sent_ready,
    input sent_t                     sent,
    input logic                      open_valid,
    input logic                      open_ready,
    input msgopen_t                  open,
    input logic                      job_valid,
    input logic                      job_ready,
    input ctx_op_t                   job,
    input logic                      txbuf_req,
    input logic                      txbuf_rsp,
    input logic     [HOST_PORTS-1:0] wqe_ar_valid,
    input logic     [HOST_PORTS-1:0] wqe_ar_ready,
    input axi_req_t [HOST_PORTS-1:0] wqe_ar,
    input logic     [HOST_PORTS-1:0] pay_ar_valid,
    input logic     [HOST_PORTS-1:0] pay_ar_ready,
    input axi_req_t [HOST_PORTS-1:0] pay_ar
);

  // STREAM HOLD
  a_pkt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid && !pkt_ready |=> pkt_valid && $stable(
      pkt
  ));
  a_sent_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid && !sent_ready |=> sent_valid && $stable(
      sent
  ));
  a_open_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid && !open_ready |=> open_valid && $stable(
      open
  ));
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job
  ));

  // PACKET FIELDS
  a_pkt_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid |-> pkt.has_payload == (pkt.pay_len != '0) && pkt.pay_len <= PAYLEN_W'(MTU_MAX));
  a_pkt_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid |-> pkt.th.flags[FLAG_ACKREQ] == pkt.th.flags[FLAG_LAST]);
  a_read_req_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid && pkt.th.opcode == OP_READ_REQ |-> !pkt.has_payload);
  a_sent_resend :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid |-> sent.read_resp == (sent.opcode == OP_READ_RESP));
  a_job_kind :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job.kind inside {CTX_JOB_FREE, CTX_JOB_SENT});

  // TX BUFFER LATENCY
  logic rst_q;
  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  a_txbuf_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      txbuf_req |-> ##TXBUF_LAT txbuf_rsp);

  // HOST READS
  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_port
    a_wqe_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        wqe_ar_valid[port] && !wqe_ar_ready[port] |=> wqe_ar_valid[port] && $stable(
        wqe_ar[port]
    ));
    a_pay_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        pay_ar_valid[port] && !pay_ar_ready[port] |=> pay_ar_valid[port] && $stable(
        pay_ar[port]
    ));
    a_wqe_burst :
    assert property (@(posedge clk) disable iff (!rst_n)
        wqe_ar_valid[port] |-> wqe_ar[port].len < 8'(AXI_RD_MAX_BEATS) &&
        13'(wqe_ar[port].addr[11:0]) + 13'((int'(wqe_ar[port].len) + 1) * AXI_BEAT_BYTES) <= 13'd4096 &&
        wqe_ar[port].addr[steer_bit] == 1'(port));
    a_pay_burst :
    assert property (@(posedge clk) disable iff (!rst_n)
        pay_ar_valid[port] |-> pay_ar[port].len < 8'(AXI_RD_MAX_BEATS) &&
        13'(pay_ar[port].addr[11:0]) + 13'((int'(pay_ar[port].len) + 1) * AXI_BEAT_BYTES) <= 13'd4096 &&
        pay_ar[port].addr[steer_bit] == 1'(port));
  end

  // ONE DONE PER COMMAND
  logic cmd_open;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_open <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      cmd_open <= 1'b1;
    end else if (cmd_done) begin
      cmd_open <= 1'b0;
    end
  end

  a_done_after_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |-> cmd_open);
  a_no_ready_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_open |-> !cmd_ready);


  // NO OPEN AFTER A RESTART
  // Once a restart of a QP is taken, no WQE fetched for an earlier incarnation
  // opens. The last restart taken is kept.
  logic             restart_taken;
  logic             restart_now;
  logic [QPN_W-1:0] restart_qpn;
  logic [GEN_W-1:0] restart_gen;
  logic [GEN_W-1:0] open_age;

  assign restart_now = cmd_valid && cmd_ready && restarts_qp(cmd.op, cmd.cfg.state);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_taken <= 1'b0;
    end else if (restart_now) begin
      restart_taken <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (restart_now) begin
      restart_qpn <= cmd.qpn;
      restart_gen <= cmd.gen;
    end
  end

  assign open_age = open.gen - restart_gen;

  a_no_open_after_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid && !open.mark && restart_taken && open.qpn == restart_qpn |-> !open_age[GEN_W-1]);

endmodule
