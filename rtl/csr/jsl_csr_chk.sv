// Checker for the APB port, command ports and error queues of jsl_csr.
module jsl_csr_chk
  import jsl_pkg::*;
#(
    parameter int QPS   = QP_NUM,
    parameter int MRS   = MR_NUM,
    parameter int PEERS = PEER_NUM,
    parameter int CQS   = CQ_NUM
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     psel,
    input logic                     penable,
    input logic                     pwrite,
    input logic [       APB_AW-1:0] paddr,
    input logic [       APB_DW-1:0] pwdata,
    input logic [              3:0] pstrb,
    input logic                     pready,
    input logic                     pslverr,
    input logic [    CMD_UNITS-1:0] port_valid,
    input logic [    CMD_UNITS-1:0] port_ready,
    input logic [    CMD_UNITS-1:0] port_done,
    input logic [    CMD_UNITS-1:0] port_waiting,
    input cmd_t                     port_cmd,
    input logic [$clog2(QPS+5)-1:0] err_count   [ERR_SOURCES]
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
                                      logic [MR_IDX_W-1:0] index);
    case (op)
      CMD_MR_WRITE: return 32'(index) < MRS;
      CMD_PEER_WRITE: return 32'(index) < PEERS;
      CMD_CQ_WRITE: return 32'(index) < CQS;
      default: return 32'(qpn) < QPS;
    endcase
  endfunction

  a_cmd_index_fits :
  assert property (|port_valid |-> index_fits(port_cmd.op, port_cmd.qpn, port_cmd.index));

  // ERROR QUEUES
  // One entry per waiting QP, so the order FIFO never holds more than the QP count.
  for (genvar s = 0; s < ERR_SOURCES; s++) begin : g_err
    a_err_bounded :
    assert property (32'(err_count[s]) <= QPS);
  end

endmodule
