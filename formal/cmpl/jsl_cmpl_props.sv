// Posting properties of the completion tracker, for binding into the simulator.
module jsl_cmpl_props
  import jsl_pkg::*;
#(
    parameter int CNTS = CNT_NUM,
    parameter int QPS  = QP_NUM
) (
    input logic     clk,
    input logic     rst_n,
    input logic     cmd_valid,
    input logic     cmd_ready,
    input cmd_t     cmd_data,
    input logic     place_done,
    input logic     verdict_valid,
    input verdict_t verdict_data,
    input logic     msgopen_valid,
    input logic     msgopen_ready,
    input msgopen_t msgopen_data,
    input logic     bytes_valid,
    input logic     bytes_ready,
    input bytes_t   bytes_data,
    input logic     msgack_valid,
    input logic     msgack_ready,
    input msgack_t  msgack_data,
    input logic     op_retire_valid,
    input logic     op_retire_ready,
    input ctx_op_t  op_retire_data,
    input logic     tx_retire_valid,
    input logic     tx_retire_ready,
    input retire_t  tx_retire_data
);

  localparam int CAW = $clog2(CNTS);
  localparam int QAW = (QPS > 1) ? $clog2(QPS) : 1;
  localparam logic RECV = 1'b0;
  localparam logic SEND = 1'b1;

  // REFERENCE STATE
  // Per counter: the message it holds, the bytes still to be written back, whether it was
  // acknowledged and whether it failed. Per QP: the generations of its incarnation and whether
  // placement settled after its last flushing command. Per QP and direction: the next MSN to
  // post and the counter of each window slot.
  logic [CNTS-1:0] c_open;
  logic [CNTS-1:0] c_dir;
  logic [CNTS-1:0][QPN_W-1:0] c_qpn;
  logic [CNTS-1:0][GEN_W-1:0] c_gen;
  logic [CNTS-1:0][MSN_W-1:0] c_msn;
  logic [CNTS-1:0][31:0] c_left;
  logic [CNTS-1:0] c_acked;
  logic [CNTS-1:0] c_failed;
  logic [QPS-1:0][(1<<GEN_W)-1:0] incarnation;
  logic [QPS-1:0] settled;
  logic [1:0][QPS-1:0][MSN_W-1:0] head;
  logic [1:0][QPS-1:0][7:0][CAW-1:0] slot_cnt;
  logic flushing;
  logic [QAW-1:0] flush_qp;

  // EVENTS
  logic rx_open;
  logic rx_refuse;
  logic tx_open;
  logic bytes_take;
  logic ack_take;
  logic [CAW-1:0] rx_cnt;
  logic [CAW-1:0] tx_cnt;
  logic [CAW-1:0] bytes_cnt;
  logic [CAW-1:0] ack_cnt;
  logic bytes_match;
  logic ack_match;
  logic restart;
  logic flush_cmd;

  assign rx_open = verdict_valid && verdict_data.kind == CTX_PKT &&
      verdict_data.decision == VD_ACCEPT && verdict_data.msg_open;
  assign rx_refuse = verdict_valid && verdict_data.kind == CTX_PKT &&
      verdict_data.decision == VD_DROP && verdict_data.desc.th.opcode == OP_READ_RESP &&
      verdict_data.nack == NACK_PROT && verdict_data.cause != DROP_READ_TAG;
  assign tx_open = msgopen_valid && msgopen_ready;
  assign bytes_take = bytes_valid && bytes_ready;
  assign ack_take = msgack_valid && msgack_ready;
  assign rx_cnt = CAW'(verdict_data.cnt_idx);
  assign tx_cnt = CAW'(msgopen_data.cnt_idx);
  assign bytes_cnt = CAW'(bytes_data.cnt_idx);
  assign ack_cnt = slot_cnt[SEND][QAW'(msgack_data.qpn)][msgack_data.msn[2:0]];
  assign bytes_match = c_open[bytes_cnt] && c_qpn[bytes_cnt] == bytes_data.qpn &&
      c_gen[bytes_cnt] == bytes_data.gen;
  assign ack_match = c_open[ack_cnt] && c_dir[ack_cnt] == SEND &&
      c_qpn[ack_cnt] == msgack_data.qpn && c_gen[ack_cnt] == msgack_data.gen &&
      c_msn[ack_cnt] == msgack_data.msn;
  assign restart = cmd_valid && cmd_ready && (cmd_data.op == CMD_QP_CREATE ||
      (cmd_data.op == CMD_QP_MODIFY && cmd_data.cfg.state == QPS_RESET));
  assign flush_cmd = cmd_data.op == CMD_QP_DESTROY || cmd_data.op == CMD_QP_ERROR ||
      (cmd_data.op == CMD_QP_MODIFY && cmd_data.cfg.state == QPS_ERROR);

  // RETIREMENTS
  logic [1:0] ret;
  logic [1:0][QAW-1:0] ret_qp;
  logic [1:0][MSN_W-1:0] ret_msn;
  logic [1:0][CAW-1:0] ret_cnt;
  logic [1:0] ret_ok;

  assign ret_qp[RECV] = QAW'(op_retire_data.qpn);
  assign ret_msn[RECV] = op_retire_data.msn;
  assign ret_cnt[RECV] = slot_cnt[RECV][ret_qp[RECV]][op_retire_data.msn[2:0]];
  assign ret_ok[RECV] = 1'b1;
  assign ret[RECV] = op_retire_valid && op_retire_ready &&
      incarnation[ret_qp[RECV]][op_retire_data.gen];
  assign ret_qp[SEND] = QAW'(tx_retire_data.qpn);
  assign ret_msn[SEND] = tx_retire_data.msn;
  assign ret_cnt[SEND] = CAW'(tx_retire_data.cnt_idx);
  assign ret_ok[SEND] = tx_retire_data.status == ST_OK;
  assign ret[SEND] = tx_retire_valid && tx_retire_ready &&
      incarnation[ret_qp[SEND]][tx_retire_data.gen];

  // MODEL UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_open      <= '0;
      incarnation <= '0;
      settled     <= '0;
      head        <= '0;
      flushing    <= 1'b0;
    end else begin
      // opens
      if (rx_open) begin
        c_open[rx_cnt]   <= 1'b1;
        c_dir[rx_cnt]    <= RECV;
        c_qpn[rx_cnt]    <= verdict_data.qpn;
        c_gen[rx_cnt]    <= verdict_data.gen;
        c_msn[rx_cnt]    <= verdict_data.desc.th.msn;
        c_left[rx_cnt]   <= (verdict_data.desc.th.opcode == OP_READ_REQ) ? '0 :
            verdict_data.desc.th.mlen;
        c_acked[rx_cnt]  <= 1'b1;
        c_failed[rx_cnt] <= 1'b0;
        slot_cnt[RECV][QAW'(verdict_data.qpn)][verdict_data.desc.th.msn[2:0]] <= rx_cnt;
      end
      if (rx_refuse && c_open[rx_cnt] && c_qpn[rx_cnt] == verdict_data.qpn &&
          c_gen[rx_cnt] == verdict_data.gen) begin
        c_failed[rx_cnt] <= 1'b1;
      end
      if (tx_open && msgopen_data.mark) begin
        if (c_open[tx_cnt] && c_qpn[tx_cnt] == msgopen_data.qpn &&
            c_gen[tx_cnt] == msgopen_data.gen) begin
          c_failed[tx_cnt] <= 1'b1;
        end
      end else if (tx_open) begin
        c_open[tx_cnt]   <= 1'b1;
        c_dir[tx_cnt]    <= SEND;
        c_qpn[tx_cnt]    <= msgopen_data.qpn;
        c_gen[tx_cnt]    <= msgopen_data.gen;
        c_msn[tx_cnt]    <= msgopen_data.msn;
        c_left[tx_cnt]   <= (msgopen_data.opcode == OP_READ_REQ) ? msgopen_data.len : '0;
        c_acked[tx_cnt]  <= 1'b0;
        c_failed[tx_cnt] <= msgopen_data.status != ST_OK;
        slot_cnt[SEND][QAW'(msgopen_data.qpn)][msgopen_data.msn[2:0]] <= tx_cnt;
      end

      // write responses and acknowledgments
      if (bytes_take && bytes_match) begin
        c_left[bytes_cnt] <= (32'(bytes_data.bytes) >= c_left[bytes_cnt]) ? '0 :
            c_left[bytes_cnt] - 32'(bytes_data.bytes);
        if (bytes_data.err) begin
          c_failed[bytes_cnt] <= 1'b1;
        end
      end
      if (ack_take && ack_match) begin
        c_acked[ack_cnt] <= 1'b1;
        if (msgack_data.status != ST_OK) begin
          c_failed[ack_cnt] <= 1'b1;
        end
      end

      // postings
      for (int d = 0; d < 2; d++) begin
        if (ret[d]) begin
          head[d][ret_qp[d]] <= head[d][ret_qp[d]] + 1'b1;
          c_open[ret_cnt[d]] <= 1'b0;
        end
      end

      // commands
      if (place_done && flushing) begin
        settled[flush_qp] <= 1'b1;
      end
      if (cmd_valid && cmd_ready && cmd_data.op inside {CMD_QP_CREATE, CMD_QP_MODIFY,
                                                         CMD_QP_DESTROY, CMD_QP_ERROR}) begin
        flushing <= flush_cmd;
        flush_qp <= QAW'(cmd_data.qpn);
        settled[QAW'(cmd_data.qpn)] <= 1'b0;
        incarnation[QAW'(cmd_data.qpn)][cmd_data.gen] <= 1'b1;
        if (restart) begin
          incarnation[QAW'(cmd_data.qpn)] <= '0;
          incarnation[QAW'(cmd_data.qpn)][cmd_data.gen] <= 1'b1;
          head[RECV][QAW'(cmd_data.qpn)] <= '0;
          head[SEND][QAW'(cmd_data.qpn)] <= '0;
        end
      end
    end
  end

  // POSTING
  // A posting of the current incarnation names the next MSN of its QP and direction, so
  // messages post in MSN order and none twice, and it names a message that was opened.
  a_recv_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret[RECV] |-> ret_msn[RECV] == head[RECV][ret_qp[RECV]]);

  a_send_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret[SEND] |-> ret_msn[SEND] == head[SEND][ret_qp[SEND]]);

  a_recv_opened :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret[RECV] |-> c_open[ret_cnt[RECV]] && c_dir[ret_cnt[RECV]] == RECV &&
      c_msn[ret_cnt[RECV]] == ret_msn[RECV]);

  a_send_opened :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret[SEND] |-> c_open[ret_cnt[SEND]] && c_dir[ret_cnt[SEND]] == SEND &&
      c_msn[ret_cnt[SEND]] == ret_msn[SEND]);

  // DONE BEFORE POSTING
  // A message that did not fail posts only once every byte is written back, and a send
  // message posts OK only once it was acknowledged. A flushed send message posts only after
  // placement settled behind the flushing command.
  a_recv_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret[RECV] && !c_failed[ret_cnt[RECV]] |-> c_left[ret_cnt[RECV]] == '0);

  a_send_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret[SEND] && ret_ok[SEND] |-> c_left[ret_cnt[SEND]] == '0 && c_acked[ret_cnt[SEND]]);

  a_flush_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret[SEND] && !ret_ok[SEND] && !c_failed[ret_cnt[SEND]] |-> settled[ret_qp[SEND]]);

  // TRIGGER COUNTS
  // A simulation run passes only when each antecedent above was met at least once.
  int unsigned hits_recv = 0;
  int unsigned hits_send = 0;
  int unsigned hits_recv_written = 0;
  int unsigned hits_send_written = 0;
  int unsigned hits_flush = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ret[RECV]) hits_recv <= hits_recv + 1;
      if (ret[SEND]) hits_send <= hits_send + 1;
      if (ret[RECV] && !c_failed[ret_cnt[RECV]]) hits_recv_written <= hits_recv_written + 1;
      if (ret[SEND] && ret_ok[SEND]) hits_send_written <= hits_send_written + 1;
      if (ret[SEND] && !ret_ok[SEND] && !c_failed[ret_cnt[SEND]]) hits_flush <= hits_flush + 1;
    end
  end

  final begin
    $display("PROPERTY %m.a_recv_order triggered %0d times", hits_recv);
    $display("PROPERTY %m.a_send_order triggered %0d times", hits_send);
    $display("PROPERTY %m.a_recv_opened triggered %0d times", hits_recv);
    $display("PROPERTY %m.a_send_opened triggered %0d times", hits_send);
    $display("PROPERTY %m.a_recv_written triggered %0d times", hits_recv_written);
    $display("PROPERTY %m.a_send_written triggered %0d times", hits_send_written);
    $display("PROPERTY %m.a_flush_settled triggered %0d times", hits_flush);
  end

endmodule
