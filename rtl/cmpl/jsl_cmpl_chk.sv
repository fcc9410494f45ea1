// Assertions on the completion tracker handshakes and pools.
module jsl_cmpl_chk
  import jsl_pkg::*;
#(
    parameter int CHUNKS = CHUNK_NUM,
    parameter int KCW = 10
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      go,
    input logic                      rx_chunk_valid,
    input logic                      rx_chunk_ready,
    input chunk_t                    rx_chunk_data,
    input logic                      rx_chunk_owned,
    input logic                      tx_chunk_valid,
    input logic                      tx_chunk_ready,
    input chunk_t                    tx_chunk_data,
    input logic                      tx_chunk_owned,
    input logic     [     QPN_W-1:0] rx_owner,
    input logic     [     QPN_W-1:0] tx_owner,
    input logic     [           1:0] pool_cancel,
    input logic     [     QPN_W-1:0] cancel_qpn,
    input logic     [       KCW-1:0] list_a_count,
    input logic     [       KCW-1:0] list_b_count,
    input logic     [           1:0] pool_loaded,         // output registers hold a chunk
    input logic     [     CHUNK_W:0] rx_reserve,
    input logic                      op_retire_valid,
    input logic                      op_retire_ready,
    input ctx_op_t                   op_retire_data,
    input logic                      tx_retire_valid,
    input logic                      tx_retire_ready,
    input retire_t                   tx_retire_data,
    input logic     [HOST_PORTS-1:0] aw_valid,
    input logic     [HOST_PORTS-1:0] aw_ready,
    input axi_req_t                  aw_data,
    input logic     [HOST_PORTS-1:0] w_valid,
    input logic     [HOST_PORTS-1:0] w_ready,
    input logic                      cmd_ready,
    input logic                      cmd_done,
    input logic                      cq_db_ready,
    input logic                      msgopen_ready,
    input logic                      bytes_ready,
    input logic                      msgack_ready,
    input logic                      verdict_queue_full,
    input logic                      verdict_push,
    input logic                      window_queue_full,
    input logic                      window_push,
    input logic                      retire_queue_full,
    input logic                      retire_push,
    input logic                      recv_event_full,
    input logic                      recv_event_push,
    input logic     [           3:0] recv_credit,
    input logic     [           5:0] refuse_pending,
    input logic                      refuse_out,
    input logic                      cq_full,
    input logic                      counter_pool_empty,
    input logic                      counter_wait,
    input logic     [HOST_PORTS-1:0] cqe_write_error,
    input logic                      cqe_written,
    input status_e                   cqe_status,
    input logic                      msgopen_valid,
    input logic                      msgopen_mark,
    input logic     [     QPN_W-1:0] msgopen_qpn,
    /* verilator lint_off UNUSEDSIGNAL */  // the chunk bits only
    input logic     [ CNT_IDX_W-1:0] msgopen_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      info_read,
    input logic                      info_read_send,
    input logic     [     QPN_W-1:0] info_read_qpn,
    /* verilator lint_off UNUSEDSIGNAL */  // the chunk bits only
    input logic     [ CNT_IDX_W-1:0] info_read_idx
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // STREAM HOLD
  a_rx_chunk_hold :
  assert property (rx_chunk_valid && !rx_chunk_ready |=> rx_chunk_valid && $stable(rx_chunk_data));
  // A chunk offered to the send side may be withdrawn for a receive window, but never replaced.
  a_tx_chunk_hold :
  assert property (tx_chunk_valid && !tx_chunk_ready |=> !tx_chunk_valid || $stable(tx_chunk_data));
  a_op_retire_hold :
  assert property (op_retire_valid && !op_retire_ready |=> op_retire_valid && $stable(
      op_retire_data
  ));
  a_tx_retire_hold :
  assert property (tx_retire_valid && !tx_retire_ready |=> tx_retire_valid && $stable(
      tx_retire_data
  ));

  for (genvar p = 0; p < HOST_PORTS; p++) begin : g_port
    a_aw_hold :
    assert property (aw_valid[p] && !aw_ready[p] |=> aw_valid[p] && $stable(aw_data));
    a_w_hold :
    assert property (w_valid[p] && !w_ready[p] |=> w_valid[p]);
  end
  a_aw_one_port :
  assert property ($onehot0(aw_valid));

  // SWEEP
  a_quiet_in_sweep :
  assert property (!go |-> !rx_chunk_valid && !tx_chunk_valid && !cmd_ready && !cq_db_ready &&
      !msgopen_ready && !bytes_ready && !msgack_ready);

  // POOLS AND QUEUES
  a_rx_owned_valid :
  assert property (rx_chunk_owned |-> rx_chunk_valid);
  a_tx_owned_valid :
  assert property (tx_chunk_owned |-> tx_chunk_valid);

  // a grant held for a QP that a command takes out of the queue passes on at once
  logic [QPN_W-1:0] cancel_last;

  always_ff @(posedge clk) begin
    cancel_last <= cancel_qpn;
  end

  a_rx_cancel_owner :
  assert property (pool_cancel[0] && rx_chunk_owned && rx_owner == cancel_qpn && !rx_chunk_ready
      |=> !(rx_chunk_owned && rx_owner == cancel_last));
  a_tx_cancel_owner :
  assert property (pool_cancel[1] && tx_chunk_owned && tx_owner == cancel_qpn && !tx_chunk_ready
      |=> !(tx_chunk_owned && tx_owner == cancel_last));

  // RECEIVE RESERVE
  // A reserve write takes effect in the next cycle.
  logic [KCW+1:0] chunks_free;  // chunks not given out

  assign chunks_free = (KCW + 2)'(list_a_count) + (KCW + 2)'(list_b_count) +
      (KCW + 2)'(pool_loaded[0]) + (KCW + 2)'(pool_loaded[1]);

  a_tx_reserve :
  assert property (tx_chunk_valid && tx_chunk_ready |-> 32'(chunks_free) > 32'($past(rx_reserve)));

  a_pool_bound :
  assert property ((KCW + 1)'(list_a_count) + (KCW + 1)'(list_b_count) <= (KCW + 1)'(CHUNKS));
  a_verdict_queue :
  assert property (verdict_push |-> !verdict_queue_full);
  a_window_queue :
  assert property (window_push |-> !window_queue_full);
  a_retire_queue :
  assert property (retire_push |-> !retire_queue_full);
  a_recv_event_credit :
  assert property (recv_event_push |-> !recv_event_full);
  a_recv_credit_bound :
  assert property (32'(recv_credit) <= jsl_cmpl_pkg::RECV_EVENTS);
  a_refuse_count :
  assert property (refuse_out |-> refuse_pending != '0);
  a_done_idle :
  assert property (cmd_done |-> !cmd_ready);

  // SEND CHUNK READS
  // A send CQE reads the counters of its chunk, and the QP whose message opened
  // there must still hold it. A grant in either direction hands the chunk to a
  // new holder, which is known again at its first send open.
  localparam int CIW = $clog2(CHUNKS);

  logic [CHUNKS-1:0]            chunk_known;
  logic [CHUNKS-1:0][QPN_W-1:0] chunk_holder;
  logic [   CIW-1:0]            read_chunk;

  assign read_chunk = info_read_idx[CIW+2:3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_known <= '0;
    end else begin
      if (rx_chunk_valid && rx_chunk_ready) begin
        chunk_known[rx_chunk_data[CIW-1:0]] <= 1'b0;
      end
      if (tx_chunk_valid && tx_chunk_ready) begin
        chunk_known[tx_chunk_data[CIW-1:0]] <= 1'b0;
      end
      if (msgopen_valid && msgopen_ready && !msgopen_mark) begin
        chunk_known[msgopen_idx[CIW+2:3]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (msgopen_valid && msgopen_ready && !msgopen_mark) begin
      chunk_holder[msgopen_idx[CIW+2:3]] <= msgopen_qpn;
    end
  end

  a_send_read_holder :
  assert property (info_read && info_read_send |->
      chunk_known[read_chunk] && chunk_holder[read_chunk] == info_read_qpn);

  // COVER POINTS
  c_cq_full :
  cover property (cq_full);
  c_counter_pool_empty :
  cover property (counter_pool_empty);
  c_counter_wait :
  cover property (counter_wait);
  c_cqe_write_error_port0 :
  cover property (cqe_write_error[0]);
  c_cqe_write_error_port1 :
  cover property (cqe_write_error[1]);
  c_flush_cqe :
  cover property (cqe_written && cqe_status == ST_FLUSH);
  c_retry_cqe :
  cover property (cqe_written && cqe_status == ST_RETRY);

endmodule
