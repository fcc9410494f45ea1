// Assertions on the ACK generator handshakes and queues.
module jsl_ack_gen_chk
  import jsl_pkg::*;
#(
    parameter  int QPS = QP_NUM,
    parameter  int TCW = 13,
    localparam int QAW = (QPS > 1) ? $clog2(QPS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic sweeping,
    input logic verdict_hold,
    input logic verdict_push,
    input logic verdict_queue_ready,
    input logic ack_valid,
    input logic ack_ready,
    input tx_pkt_t ack_data,
    input logic ack_push,
    input logic ack_push_ready,
    input logic ev_valid,  // event in the modify stage
    input logic ev_cmd,
    input logic [QAW-1:0] ev_qp,
    input ctx_kind_e ev_kind,
    input decision_e ev_decision,
    input opcode_e ev_opcode,
    input nack_e ev_nack,
    input logic ev_ecn,
    input logic ev_hole,
    input logic enable,
    input logic discard,
    input logic cnt_valid,
    input cnt_id_t cnt_data,
    input logic probe_valid,
    input logic probe_ready,
    input ctx_op_t probe_data,
    input logic [TCW-1:0] timer_count,
    input logic [TCW-1:0] hole_timer_count,
    input logic hole_start,  // a hole took its tick, or a command met an armed hole timer
    input logic [QAW-1:0] hole_start_qp,
    input logic attr_take,  // QP_ATTR, which may change the reorder time
    input logic [QAW-1:0] attr_qp,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic cmd_done
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_ack_hold :
  assert property (ack_valid && !ack_ready |=> ack_valid && $stable(ack_data));
  a_probe_hold :
  assert property (probe_valid && !probe_ready |=> probe_valid && $stable(probe_data));
  a_probe_kind :
  assert property (probe_valid |-> probe_data.kind == CTX_PROBE);
  a_ack_opcode :
  assert property (ack_valid |-> ack_data.th.opcode == OP_ACK && !ack_data.has_payload);
  a_verdict_room :
  assert property (verdict_push |-> verdict_queue_ready);
  a_ack_room :
  assert property (ack_push |-> ack_push_ready);
  a_discard_disabled :
  assert property (discard |-> !$past(enable) && !ack_push);
  a_discard_counted :
  assert property (discard |=> cnt_valid && cnt_data == cnt_id_t'(DROP_ACK_FULL));
  a_count_source :
  assert property (cnt_valid |-> $past(discard));
  a_timer_bound :
  assert property (timer_count <= TCW'(QPS));
  a_hole_timer_bound :
  assert property (hole_timer_count <= TCW'(QPS));
  a_sweep_hold :
  assert property (sweeping |-> verdict_hold && !cmd_ready);
  // COMMANDS
  logic outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      outstanding <= 1'b1;
    end else if (cmd_done) begin
      outstanding <= 1'b0;
    end
  end

  a_done_once :
  assert property (cmd_done |-> outstanding);

  // HOLE PROBES
  // Each hole probe of a QP is paid for by a hole that took its tick at the QP's
  // cumulative point, by a command that met an armed hole timer, or by a QP_ATTR,
  // which may change the reorder time of a waiting hole.
  logic [7:0] credit[QPS];
  logic hole_take;
  logic [QAW-1:0] hole_qp;

  assign hole_take = probe_valid && probe_ready && probe_data.hole;
  assign hole_qp   = QAW'(probe_data.qpn);

  // Only the QPs named by this cycle's events can change, so only they are written.
  function automatic logic [7:0] credit_next(logic [QAW-1:0] q);
    logic [8:0] next;
    next = {1'b0, credit[q]};
    if (hole_start && (hole_start_qp == q)) next = next + 9'd1;
    if (attr_take && (attr_qp == q)) next = next + 9'd1;
    if (hole_take && (hole_qp == q) && (next != '0)) next = next - 9'd1;
    return next[8] ? 8'hFF : next[7:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < QPS; q++) begin
        credit[q] <= '0;
      end
    end else begin
      credit[hole_start_qp] <= credit_next(hole_start_qp);
      credit[attr_qp]       <= credit_next(attr_qp);
      credit[hole_qp]       <= credit_next(hole_qp);
    end
  end

  a_hole_probe_bound :
  assert property (hole_take |-> (credit[hole_qp] != '0) || (hole_start && (hole_start_qp == hole_qp)) ||
                   (attr_take && (attr_qp == hole_qp)));

  // ACK ALLOWANCE
  // Each accepted data packet or ACK_REQ, duplicate, NACK, ECN echo and ACK timer
  // probe allows its QP one ACK. Commands
  // leave the count alone, because a command overtakes the verdicts queued before it
  // and a retirement among them still sends its ACK.
  logic [15:0] allowance[QPS];
  logic [1:0] allow_add;
  logic [16:0] allow_sum;
  logic accepted;
  logic accepted_data;

  assign accepted = (ev_kind == CTX_PKT) && (ev_decision == VD_ACCEPT);
  assign accepted_data = accepted && (ev_opcode inside
      {OP_WRITE, OP_WRITE_IMM, OP_SEND, OP_READ_REQ, OP_READ_RESP});

  always_comb begin
    allow_add = '0;
    if (accepted_data || (accepted && (ev_opcode == OP_ACK_REQ))) begin
      allow_add = allow_add + 2'd1;
    end
    if ((ev_kind == CTX_PKT) && (ev_decision == VD_DUP)) begin
      allow_add = allow_add + 2'd1;
    end
    if (ev_nack != NACK_NONE) begin
      allow_add = allow_add + 2'd1;
    end
    if (accepted_data && ev_ecn) begin
      allow_add = allow_add + 2'd1;
    end
    if ((ev_kind == CTX_PROBE) && (ev_decision == VD_ACCEPT) && !ev_hole) begin
      allow_add = allow_add + 2'd1;
    end
    allow_sum = {1'b0, allowance[ev_qp]} + 17'(allow_add);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < QPS; q++) begin
        allowance[q] <= '0;
      end
    end else if (ev_valid && !ev_cmd) begin
      if (allow_sum[16]) begin
        allowance[ev_qp] <= 16'hFFFF;
      end else if (ack_push && (allow_sum != '0)) begin
        allowance[ev_qp] <= allow_sum[15:0] - 16'd1;
      end else begin
        allowance[ev_qp] <= allow_sum[15:0];
      end
    end
  end

  a_ack_allowance :
  assert property (ack_push |-> ev_valid && !ev_cmd && (allow_sum != '0));

  // COVER POINTS
  c_drop_ack_full :
  cover property (cnt_valid && cnt_data == cnt_id_t'(DROP_ACK_FULL));

endmodule
