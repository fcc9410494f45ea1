// Checker for the APB port, command ports and error queues of jsl_csr.
module jsl_csr_chk
  import jsl_pkg::*;
#(
    parameter int QPS   = QP_NUM,
    parameter int MRS   = MR_NUM,
    parameter int PEERS = PEER_NUM,
    parameter int CQS   = CQ_NUM
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic    [       APB_AW-1:0] paddr,
    input logic    [       APB_DW-1:0] pwdata,
    input logic    [              3:0] pstrb,
    input logic                        pready,
    input logic                        pslverr,
    input logic    [    CMD_UNITS-1:0] port_valid,
    input logic    [    CMD_UNITS-1:0] port_ready,
    input logic    [    CMD_UNITS-1:0] port_done,
    input logic    [    CMD_UNITS-1:0] port_waiting,
    input cmd_t                        port_cmd,
    input logic                        cmd_write,
    input cmd_op_e                     cmd_op,
    input logic    [     MR_IDX_W-1:0] cmd_index,
    input logic    [             31:0] args        [         32],
    input logic                        busy,
    input logic    [$clog2(QPS+5)-1:0] err_count   [ERR_SOURCES],
    input logic                        sq_valid,
    input logic    [        QPN_W-1:0] sq_qpn,
    input logic                        rq_valid,
    input logic    [        QPN_W-1:0] rq_qpn,
    input logic                        cq_valid,
    input logic    [         CQ_W-1:0] cq_index
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // APB MANAGER
  a_apb_setup_to_access :
  assert property ((psel && !penable) |=> (psel && penable));
  a_apb_hold :
  assert property ((psel && penable && !pready) |=> (psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  )));

  // APB SUBORDINATE
  a_apb_err_in_access :
  assert property (pslverr |-> (psel && penable && pready));
  a_apb_wait_only_write :
  assert property ((psel && penable && !pready) |-> pwrite);

  // COMMAND PORTS
  for (genvar u = 0; u < CMD_UNITS; u++) begin : g_port
    a_cmd_hold :
    assert property ((port_valid[u] && !port_ready[u]) |=> (port_valid[u] && $stable(port_cmd)));
    a_cmd_done_expected :
    assert property (port_done[u] |-> port_waiting[u]);
    a_cmd_valid_waits :
    assert property (port_valid[u] |-> port_waiting[u]);
  end

  // TABLE INDEXES
  function automatic logic index_fits(cmd_op_e op, logic [QPN_W-1:0] qpn,
                                      logic [MR_IDX_W-1:0] index, logic [PEER_W-1:0] peer,
                                      logic [CQ_W-1:0] send_cq, logic [CQ_W-1:0] recv_cq);
    case (op)
      CMD_MR_WRITE: return 32'(index) < MRS;
      CMD_PEER_WRITE: return 32'(index) < PEERS;
      CMD_CQ_WRITE: return 32'(index) < CQS;
      CMD_QP_CREATE, CMD_QP_MODIFY: begin
        return (32'(qpn) < QPS) && (32'(peer) < PEERS) && (32'(send_cq) < CQS) &&
            (32'(recv_cq) < CQS);
      end
      default: return 32'(qpn) < QPS;
    endcase
  endfunction

  a_cmd_index_fits :
  assert property (|port_valid |-> index_fits(
      port_cmd.op,
      port_cmd.qpn,
      port_cmd.index,
      port_cmd.cfg.peer,
      port_cmd.cfg.send_cq,
      port_cmd.cfg.recv_cq
  ));

  // DOORBELL INDEXES
  a_sq_db_fits :
  assert property (sq_valid |-> 32'(sq_qpn) < QPS);
  a_rq_db_fits :
  assert property (rq_valid |-> 32'(rq_qpn) < QPS);
  a_cq_db_fits :
  assert property (cq_valid |-> 32'(cq_index) < CQS);

  // ARGUMENTS TAKEN WITH THE CMD WRITE
  logic    [        31:0] held_args  [32];
  cmd_op_e                held_op;
  logic    [MR_IDX_W-1:0] held_index;

  always_ff @(posedge clk) begin
    if (cmd_write && !busy) begin
      held_args  <= args;
      held_op    <= cmd_op;
      held_index <= cmd_index;
    end
  end

  // The generation and state come from the QP table, not from the arguments.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic from_args(cmd_t c, cmd_op_e op, logic [MR_IDX_W-1:0] index,
                                     logic [31:0] a[32]);
    if (c.op != op) return 1'b0;
    case (op)
      CMD_QP_CREATE, CMD_QP_MODIFY, CMD_QP_DESTROY, CMD_QP_ATTR: begin
        return c.qpn == index[QPN_W-1:0] && c.cfg.max_rd == a[0][6:4] &&
            c.cfg.mtu_log2 == a[0][11:8] && c.cfg.sq_log2 == a[0][15:12] &&
            c.cfg.rq_log2 == a[0][19:16] && c.cfg.rq_slot_log2 == a[0][24:20] &&
            c.cfg.peer == a[1][PEER_W-1:0] && c.cfg.send_cq == a[1][23:16] &&
            c.cfg.rqpn == a[2][23:0] && c.cfg.rgen == a[2][31:24] && c.cfg.pd == a[3][15:0] &&
            c.cfg.reorder_us == a[3][23:16] && c.cfg.recv_cq == a[3][31:24] &&
            c.cfg.timeout_us == a[4][9:0] && c.cfg.path_mask == a[5] &&
            c.cfg.send_psn == a[6][23:0] && c.cfg.recv_psn == a[7][23:0] &&
            c.cfg.sq_base == {a[9], a[8]} && c.cfg.rq_base == {a[11], a[10]} &&
            c.cfg.rq_lkey == a[12];
      end
      CMD_MR_WRITE: begin
        return c.index == index && c.mr.valid == a[0][0] && c.mr.rights == a[0][6:4] &&
            c.mr.tag == a[1][MR_TAG_W-1:0] && c.mr.pd == a[2][15:0] &&
            c.mr.base == {a[4], a[3]} && c.mr.len == {a[6][15:0], a[5]};
      end
      CMD_PEER_WRITE: begin
        return c.index == index && c.peer.valid == a[0][0] && c.peer.vlan_en == a[0][1] &&
            c.peer.ipv6 == a[0][2] && c.peer.mac == {a[2][15:0], a[1]} &&
            c.peer.vlan_tci == a[3][15:0] && c.peer.ip == {a[7], a[6], a[5], a[4]};
      end
      CMD_CQ_WRITE: begin
        return c.index == index && c.cq.valid == a[0][0] && c.cq.irq_en == a[0][1] &&
            c.cq.log2 == a[0][12:8] && c.cq.base == {a[2], a[1]};
      end
      default: return 1'b0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Commands are parted by at least one cycle without valid, so a rise of
  // valid is the start of a command.
  logic valid_before;
  logic sw_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_before <= 1'b0;
    end else begin
      valid_before <= |port_valid;
    end
  end

  assign sw_start = (|port_valid) && !valid_before && (port_cmd.op != CMD_QP_ERROR);

  a_cmd_args_at_write :
  assert property (sw_start |-> from_args(port_cmd, held_op, held_index, held_args));

  // ERROR QUEUES
  // One entry per waiting QP, so the order FIFO never holds more than the QP count.
  for (genvar s = 0; s < ERR_SOURCES; s++) begin : g_err
    a_err_bounded :
    assert property (32'(err_count[s]) <= QPS);
  end

endmodule
