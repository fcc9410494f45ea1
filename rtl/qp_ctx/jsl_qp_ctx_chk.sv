// Assertions on the queue-pair context pipeline ports and stage spacing.
module jsl_qp_ctx_chk
  import jsl_pkg::*;
#(
    parameter int AW = 12
) (
    input logic              clk,
    input logic              rst_n,
    input logic              init_done,
    input logic              desc_valid,
    input logic              desc_ready,
    input rx_desc_t          desc_data,
    input logic     [   4:0] op_valid,
    input logic     [   4:0] op_ready,
    input logic              arb_enable,
    input logic              cmd_valid,
    input logic              cmd_ready,
    input logic              cmd_done,
    input logic              chk_req_valid,
    input logic              chk_rsp_valid,
    input logic              chunk_valid,
    input logic              chunk_ready,
    input logic              rdjob_valid,
    input logic              rdjob_ready,
    input logic     [   6:0] v_valid,
    input logic     [   6:0] v_hold,
    /* verilator lint_off UNUSEDSIGNAL */
    input verdict_t          verdict,        // decision fields only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              qp_err_valid,
    input logic              stage1_valid,
    input logic     [AW-1:0] stage1_addr,
    input logic              stage2_valid,
    input logic     [AW-1:0] stage2_addr,
    input logic              table_read,     // configuration and reorder tables, stage 0
    input logic              table_write,
    input logic     [AW-1:0] table_raddr,
    input logic     [AW-1:0] table_waddr,
    input logic              peer_write
);

  // NOTHING TAKEN BEFORE THE SWEEP ENDS
  a_desc_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) desc_ready |-> init_done && desc_valid);

  a_ops_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) (op_ready != '0) |-> init_done);

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({desc_ready, op_ready}));

  // SINGLE-PORT TABLES
  // A configuration or reorder write meets a read only in the cycle of its own command, at the
  // same entry, and a peer write never meets the stage-1 read.
  a_table_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_write && table_read |-> op_ready[0] && table_raddr == table_waddr);

  a_peer_port :
  assert property (@(posedge clk) disable iff (!rst_n) peer_write |-> !stage1_valid);

  // SOURCE HANDSHAKES
  a_desc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && !desc_ready |=> desc_valid && $stable(
      desc_data
  ));

  // internal streams, the command source is gated by its own busy flag
  for (genvar i = 1; i < 5; i++) begin : g_op_held
    a_op_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        op_valid[i] && !op_ready[i] |=> op_valid[i]);
  end

  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid[0] && !op_ready[0] |=> cmd_valid);

  a_chunk_pop :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_ready |-> chunk_valid);

  a_rdjob_pop :
  assert property (@(posedge clk) disable iff (!rst_n) rdjob_ready |-> rdjob_valid);

  // ARBITER WAITS
  // Every request is granted within the specification's bound of enabled
  // cycles, five per internal source and four for a descriptor.
  localparam int OP_WAIT_MAX = 5 * 5;
  localparam int DESC_WAIT_MAX = 4;

  logic [4:0] op_wait[5];
  logic [4:0] desc_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_wait <= '0;
      for (int i = 0; i < 5; i++) begin
        op_wait[i] <= '0;
      end
    end else begin
      if (!desc_valid || desc_ready) begin
        desc_wait <= '0;
      end else if (arb_enable && desc_wait != '1) begin
        desc_wait <= desc_wait + 5'd1;
      end
      for (int i = 0; i < 5; i++) begin
        if (!op_valid[i] || op_ready[i]) begin
          op_wait[i] <= '0;
        end else if (arb_enable && op_wait[i] != '1) begin
          op_wait[i] <= op_wait[i] + 5'd1;
        end
      end
    end
  end

  a_desc_wait :
  assert property (@(posedge clk) disable iff (!rst_n) desc_wait <= 5'(DESC_WAIT_MAX));

  for (genvar i = 0; i < 5; i++) begin : g_op_wait
    a_op_wait :
    assert property (@(posedge clk) disable iff (!rst_n) op_wait[i] <= 5'(OP_WAIT_MAX));
  end

  // CHECK PORT LATENCY
  logic [CHK_LAT-1:0] chk_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_shift <= '0;
    end else begin
      chk_shift <= {chk_shift[CHK_LAT-2:0], chk_req_valid};
    end
  end

  a_chk_answer :
  assert property (@(posedge clk) disable iff (!rst_n) chk_shift[CHK_LAT-1] |-> chk_rsp_valid);

  // TWO OPERATIONS OF ONE QP NEVER ENTER IN CONSECUTIVE CYCLES
  a_qp_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage1_valid && stage2_valid |-> stage1_addr != stage2_addr);

  // VERDICTS
  a_verdict_same :
  assert property (@(posedge clk) disable iff (!rst_n) (v_valid == '0) || (v_valid == '1));

  a_dup_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      v_valid[0] && (verdict.decision == VD_DUP) |-> verdict.cause == DROP_DUPLICATE);

  a_accept_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      v_valid[0] && (verdict.decision == VD_ACCEPT) |-> verdict.cause == DROP_NONE);

  a_drop_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      v_valid[0] && (verdict.decision == VD_DROP) |-> verdict.cause != DROP_NONE);

  a_fatal_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      qp_err_valid |=> v_valid[0] && (verdict.nack inside {NACK_PROT, NACK_INVALID}));

  // HOLD SLACK
  logic [7:0] since_hold;
  logic hold_any;

  assign hold_any = |v_hold;

  always_ff @(posedge clk) begin
    if (!rst_n || !hold_any) begin
      since_hold <= '0;
    end else if (v_valid[0] && (since_hold != 8'hFF)) begin
      since_hold <= since_hold + 8'd1;
    end
  end

  a_hold_slack :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_any |-> (32'(since_hold) + 32'(v_valid[0]) <= VERDICT_SLACK));

  // COMMANDS
  logic [1:0] cmd_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_open <= '0;
    end else begin
      cmd_open <= cmd_open + 2'(cmd_valid && cmd_ready) - 2'(cmd_done);
    end
  end

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |-> cmd_open != '0);

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_open <= 2'd1);

  // COVER POINTS
  // Verdicts of packets of the receive sequence. The window straddles zero when a
  // packet is taken ahead of the cumulative point with its PSN wrapped past zero.
  logic v_pkt;
  logic v_seq;
  logic [PSN_W-1:0] v_ahead;  // PSN - cumulative point
  logic [PSN_W-1:0] v_behind;  // cumulative point - PSN

  assign v_pkt = v_valid[6] && verdict.kind == CTX_PKT;
  assign v_seq = v_pkt && verdict.desc.th.opcode inside {OP_WRITE, OP_WRITE_IMM, OP_SEND, OP_READ_REQ};
  assign v_ahead = verdict.desc.th.psn - verdict.cum_psn;
  assign v_behind = verdict.cum_psn - verdict.desc.th.psn;

  c_psn_wrap_straddle :
  cover property (@(posedge clk) disable iff (!rst_n)
      v_seq && verdict.decision == VD_ACCEPT && verdict.sack_present &&
      verdict.desc.th.psn < verdict.cum_psn && v_ahead < PSN_W'(WIN));

  c_retx_after_bitmap_freed :
  cover property (@(posedge clk) disable iff (!rst_n)
      v_seq && verdict.decision == VD_DUP && verdict.desc.th.flags[FLAG_RETX] &&
      v_behind != '0 && v_behind <= PSN_W'(WIN) && !verdict.sack_present);

  c_recreated_old_packet :
  cover property (@(posedge clk) disable iff (!rst_n)
      v_pkt && verdict.decision == VD_DROP && verdict.cause == DROP_GEN);

  c_last_packet_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      v_seq && verdict.decision == VD_ACCEPT && verdict.msg_open &&
      verdict.desc.th.flags[FLAG_LAST] && verdict.desc.th.moff != '0);

  // One point per drop cause that the verdict carries.
  c_drop_qpn_range :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_QPN_RANGE);
  c_drop_qp_state :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_QP_STATE);
  c_drop_gen :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_GEN);
  c_drop_src :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_SRC);
  c_drop_psn_window :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_PSN_WINDOW);
  c_drop_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_DUPLICATE);
  c_drop_bmp_pool :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_BMP_POOL);
  c_drop_msg_window :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_MSG_WINDOW);
  c_drop_msg_len :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_MSG_LEN);
  c_drop_pay_mtu :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_PAY_MTU);
  c_drop_key :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_KEY);
  c_drop_pd :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_PD);
  c_drop_access :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_ACCESS);
  c_drop_bounds :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_BOUNDS);
  c_drop_rq_empty :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_RQ_EMPTY);
  c_drop_rq_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_RQ_OVERRUN);
  c_drop_read_tag :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_READ_TAG);
  c_drop_read_len :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_READ_LEN);
  c_drop_read_jobs :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_READ_JOBS);
  c_drop_opcode_role :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_OPCODE_ROLE);
  c_drop_msg_range :
  cover property (@(posedge clk) disable iff (!rst_n) v_pkt && verdict.cause == DROP_MSG_RANGE);

endmodule
