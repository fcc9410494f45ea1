// Probe timer, probe verdicts and probe packets of the path selector.
module jsl_path_sel_probe
  import jsl_pkg::*;
#(
    parameter  int QPS = QP_NUM,
    localparam int QW  = $clog2(QPS)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the probe timer fields are read
    input  cfg_t                              cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              sweeping,
           jsl_bcast_if.dst                   verdict,          // verdict_t
           jsl_stream_if.src                  probe_pkt,        // tx_pkt_t
    output logic                              scan_active,
    output logic             [        QW-1:0] scan_qpn,
    input  logic                              scan_issue,
    output logic                              probe_room,       // room for a scan's probe
    output logic                              reinstate_valid,  // a probe reply waits
    output logic             [        QW-1:0] reinstate_qpn,
    output logic             [     GEN_W-1:0] reinstate_gen,
    output logic             [    PATH_W-1:0] reinstate_path,
    input  logic                              reinstate_take,
    input  logic                              probe_valid,      // probe of a scanned QP
    input  logic             [    PATH_W-1:0] probe_path,
    input  logic             [        QW-1:0] probe_qpn,
    input  logic             [    PEER_W-1:0] probe_peer,
    input  logic             [WIRE_QPN_W-1:0] probe_rqpn,
    input  logic             [     GEN_W-1:0] probe_rgen
);

  localparam int VQ_DEPTH = 32;
  localparam int PROBE_DEPTH = 8;

  typedef struct packed {
    opcode_e               opcode;
    logic [QPN_W-1:0]      qpn;
    logic [GEN_W-1:0]      gen;
    logic [PATH_W-1:0]     path;
    logic [PEER_W-1:0]     peer;
    logic [WIRE_QPN_W-1:0] rqpn;
    logic [GEN_W-1:0]      rgen;
  } vd_t;

  // VERDICT QUEUE
  logic                          vq_push;
  logic                          vq_pop;
  logic                          vq_valid;
  logic                          vq_room;
  vd_t                           vq_in;
  vd_t                           vq_head;
  logic [$clog2(VQ_DEPTH+1)-1:0] vq_count;

  assign vq_push = verdict.valid && verdict.data.kind == CTX_PKT &&
      verdict.data.decision == VD_ACCEPT &&
      (verdict.data.desc.th.opcode == OP_PROBE || verdict.data.desc.th.opcode == OP_PROBE_REPLY);
  assign vq_in = '{
          opcode: verdict.data.desc.th.opcode,
          qpn: verdict.data.qpn,
          gen: verdict.data.gen,
          path: verdict.data.desc.th.path,
          peer: verdict.data.peer,
          rqpn: verdict.data.rqpn,
          rgen: verdict.data.rgen
      };

  jsl_fifo #(
      .T    (vd_t),
      .DEPTH(VQ_DEPTH)
  ) u_vq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(vq_push && vq_room),
      .push_ready(vq_room),
      .push_data (vq_in),
      .pop_valid (vq_valid),
      .pop_ready (vq_pop),
      .pop_data  (vq_head),
      .count     (vq_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict.hold <= 1'b1;
    end else begin
      verdict.hold <= sweeping || (VQ_DEPTH - int'(vq_count) < VERDICT_SLACK + 2);
    end
  end

  // REPLIES AND REINSTATEMENTS
  logic                             reply_now;
  logic [$clog2(PROBE_DEPTH+1)-1:0] probe_count_q;

  assign reinstate_valid = vq_valid && vq_head.opcode == OP_PROBE_REPLY;
  assign reinstate_qpn = vq_head.qpn[QW-1:0];
  assign reinstate_gen = vq_head.gen;
  assign reinstate_path = vq_head.path;
  assign probe_room = int'(probe_count_q) + 5 <= PROBE_DEPTH;

  // Replies need no state, so they take the probe queue whenever the
  // write stage leaves it free.
  assign reply_now = vq_valid && vq_head.opcode == OP_PROBE && !probe_valid && probe_room;
  assign vq_pop = reinstate_take || reply_now;

  // PROBE TIMER
  logic [ 9:0] us_count;
  logic [15:0] probe_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      us_count    <= '0;
      probe_count <= '0;
      scan_active <= 1'b0;
      scan_qpn    <= '0;
    end else begin
      if (us_count + 1'b1 >= cfg.us_cycles) begin
        us_count <= '0;
        if (probe_count + 1'b1 >= cfg.probe_us) begin
          probe_count <= '0;
          if (!sweeping && cfg.enable) begin
            scan_active <= 1'b1;
          end
        end else begin
          probe_count <= probe_count + 1'b1;
        end
      end else begin
        us_count <= us_count + 1'b1;
      end
      if (scan_issue) begin
        scan_qpn <= scan_qpn + 1'b1;
        if (scan_qpn == QW'(QPS - 1)) begin
          scan_active <= 1'b0;
          scan_qpn    <= '0;
        end
      end
    end
  end

  // PROBES
  tx_pkt_t probe_in;
  logic    probe_push;
  logic    probe_space;

  always_comb begin
    probe_in   = '0;
    probe_push = 1'b0;
    if (probe_valid) begin
      probe_push         = 1'b1;
      probe_in.th.opcode = OP_PROBE;
      probe_in.th.path   = probe_path;
      probe_in.th.dqpn   = probe_rqpn;
      probe_in.th.dgen   = probe_rgen;
      probe_in.peer      = probe_peer;
      probe_in.udp_sport = sport_of(probe_path, QPN_W'(probe_qpn));
    end else if (reply_now) begin
      probe_push         = 1'b1;
      probe_in.th.opcode = OP_PROBE_REPLY;
      probe_in.th.path   = vq_head.path;
      probe_in.th.dqpn   = vq_head.rqpn;
      probe_in.th.dgen   = vq_head.rgen;
      probe_in.peer      = vq_head.peer;
      probe_in.udp_sport = sport_of(vq_head.path, vq_head.qpn);
    end
  end

  jsl_fifo #(
      .T    (tx_pkt_t),
      .DEPTH(PROBE_DEPTH)
  ) u_probe_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(probe_push && probe_space),
      .push_ready(probe_space),
      .push_data (probe_in),
      .pop_valid (probe_pkt.valid),
      .pop_ready (probe_pkt.ready),
      .pop_data  (probe_pkt.data),
      .count     (probe_count_q)
  );

endmodule
