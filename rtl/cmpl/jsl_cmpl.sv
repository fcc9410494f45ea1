// Message completion tracker and CQE writer.
module jsl_cmpl
  import jsl_pkg::*;
  import jsl_cmpl_pkg::*;
#(
    parameter int CNTS = CNT_NUM,
    parameter int CQS  = CQ_NUM,
    parameter int QPS  = QP_NUM
) (
    input  logic                clk,
    input  logic                rst_n,
    // Only the steering bit, the receive reserve and the microsecond length are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           jsl_cmd_if.unit      cmd,
    input  logic                place_done,                 // placement finished the command
           jsl_bcast_if.dst     verdict,                    // verdict_t
           jsl_stream_if.dst    bytes,                      // bytes_t
           jsl_stream_if.dst    msgack,                     // msgack_t
           jsl_stream_if.dst    msgopen,                    // msgopen_t
           jsl_stream_if.src    op_retire,                  // ctx_op_t
           jsl_stream_if.src    tx_retire,                  // retire_t
           jsl_stream_if.src    rx_chunk,                   // chunk_t
           jsl_event_if.dst     rx_chunk_free,              // chunk_t
           jsl_stream_if.src    tx_chunk,                   // chunk_t
           jsl_event_if.dst     tx_chunk_free,              // chunk_t
           jsl_event_if.dst     rx_want,                    // logic [QPN_W-1:0]
           jsl_event_if.dst     tx_want,                    // logic [QPN_W-1:0]
           jsl_event_if.src     rx_owner,                   // logic [QPN_W-1:0], level
           jsl_event_if.src     tx_owner,                   // logic [QPN_W-1:0], level
    output logic                pool_short,
           jsl_event_if.src     rdtab_clr,                  // logic [CNT_IDX_W-1:0]
           jsl_stream_if.dst    cq_db,                      // cq_db_t
           jsl_event_if.src     cq_irq,                     // logic [CQ_W-1:0]
           jsl_axi_wr_if.client cqe_wr       [HOST_PORTS],
           jsl_event_if.src     cqe_err      [HOST_PORTS],  // cqe_err_t
           jsl_event_if.src     cnt,                        // cnt_id_t
           jsl_event_if.src     cq_full,                    // cnt_id_t
           jsl_event_if.src     qp_err                      // qp_err_t
);

  localparam int CHUNKS = CNTS / MSG_WIN;

  logic init_cnt;
  logic init_win;
  logic init_pool;
  logic go;

  assign go = init_cnt && init_win && init_pool;

  logic [      1:0] pool_cancel;
  logic             restart_fence;
  logic [QPN_W-1:0] hold_qpn;

  // CHUNK POOL
  jsl_cmpl_pool #(
      .CHUNKS(CHUNKS),
      .QPS   (QPS)
  ) u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .go           (go),
      .init_done    (init_pool),
      .rx_reserve   (cfg.rx_reserve),
      .us_cycles    (cfg.us_cycles),
      .rx_valid     (rx_chunk.valid),
      .rx_ready     (rx_chunk.ready),
      .rx_data      (rx_chunk.data),
      .rx_owned     (rx_owner.valid),
      .rx_owner     (rx_owner.data),
      .rx_free_valid(rx_chunk_free.valid),
      .rx_free_data (rx_chunk_free.data),
      .rx_want_valid(rx_want.valid),
      .rx_want_qpn  (rx_want.data),
      .tx_valid     (tx_chunk.valid),
      .tx_ready     (tx_chunk.ready),
      .tx_data      (tx_chunk.data),
      .tx_owned     (tx_owner.valid),
      .tx_owner     (tx_owner.data),
      .tx_free_valid(tx_chunk_free.valid),
      .tx_free_data (tx_chunk_free.data),
      .tx_want_valid(tx_want.valid),
      .tx_want_qpn  (tx_want.data),
      .cancel_valid (pool_cancel),
      .cancel_qpn   (hold_qpn),
      .cancel_end   (cmd.valid && cmd.ready),
      .restart_fence(restart_fence),
      .pool_short   (pool_short),
      .join_event   (cnt.valid)
  );

  assign cnt.data = cnt_id_t'(CNT_CHUNK_WAITS);
  assign cq_full.data = cnt_id_t'(CNT_CQ_FULL);

  // COMMANDS
  typedef enum logic [3:0] {
    C_IDLE,
    C_ORDER,
    C_EVENTS,
    C_SETTLE,
    C_FLUSH,
    C_DRAIN_RET,
    C_DRAIN_Q,
    C_DRAIN_W,
    C_DONE
  } cmd_state_e;

  cmd_state_e cmd_state;
  cmd_op_e hold_op;
  qp_state_e hold_state;
  logic [GEN_W-1:0] hold_gen;
  logic [CQ_W-1:0] hold_send_cq;
  logic [CQ_W-1:0] hold_recv_cq;
  logic cmd_flush;
  win_cmd_e cmd_kind;
  logic cmd_dir;
  logic [1:0] settle;
  logic cev_valid;
  logic cev_ready;
  win_ev_t cev;
  logic flush_empty;
  logic [QPN_W-1:0] flush_qpn;
  logic [15:0] ret_pushed;
  logic [15:0] ret_popped;
  logic [15:0] ev_pushed;
  logic [15:0] ev_popped;
  logic [15:0] ev_target;
  logic [15:0] cqe_pushed;
  logic [15:0] cqe_popped;
  logic [15:0] cqe_target;
  logic queues_drained;
  logic [15:0] ret_target;
  logic [HOST_PORTS-1:0][15:0] w_pushed;
  logic [HOST_PORTS-1:0][15:0] w_popped;
  logic [HOST_PORTS-1:0][15:0] w_target;
  logic [15:0] ret_left;
  logic w_drained;
  logic cq_write;
  logic refuse_in;
  logic refuse_void;
  logic refuse_done;
  logic [5:0] refuse_pending;
  logic place_settled;

  // REFUSED READ_RESPONSES AHEAD OF A FLUSH
  // The verdict of a refused READ_RESP arrives before the QP_ERROR command that
  // it causes, but its window event could lose to the command's flush. A flush
  // therefore waits until every refusal taken so far has reached the window.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refuse_pending <= '0;
    end else begin
      refuse_pending <= refuse_pending + 6'(refuse_in) - 6'(refuse_void) - 6'(refuse_done);
    end
  end

  // PLACEMENT SETTLED
  // A flushing command is reported done by placement only once every write of a packet
  // ahead of it has its response, so the flush CQEs wait for that report.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      place_settled <= 1'b0;
    end else if (cmd.valid && cmd.ready) begin
      place_settled <= 1'b0;
    end else if (place_done) begin
      place_settled <= 1'b1;
    end
  end

  assign cmd.ready = go && (cmd_state == C_IDLE);
  assign cmd.done  = (cmd_state == C_DONE);

  always_comb begin
    cmd_kind  = WCMD_MODIFY;
    cmd_flush = 1'b0;
    case (hold_op)
      CMD_QP_CREATE: cmd_kind = WCMD_CREATE;
      CMD_QP_DESTROY: begin
        cmd_kind  = WCMD_DESTROY;
        cmd_flush = 1'b1;
      end
      CMD_QP_ERROR: begin
        cmd_kind  = WCMD_ERROR;
        cmd_flush = 1'b1;
      end
      CMD_QP_MODIFY: begin
        if (hold_state == QPS_ERROR) begin
          cmd_kind  = WCMD_ERROR;
          cmd_flush = 1'b1;
        end else if (hold_state == QPS_RESET) begin
          cmd_kind = WCMD_RESET;
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    cev      = '0;
    cev.kind = WEV_CMD;
    cev.cmd  = cmd_kind;
    cev.dir  = cmd_dir;
    cev.qpn  = hold_qpn;
    cev.gen  = hold_gen;
    cev.cq   = (cmd_dir == DIR_SEND) ? hold_send_cq : hold_recv_cq;
  end
  assign cev_valid = (cmd_state == C_EVENTS);

  // WAITERS LEFT BY A COMMAND
  // A send waiter stays through a move to ERROR, because the QP still fetches its WQEs to flush them.
  always_comb begin
    pool_cancel = '0;
    if (cev_valid && cev_ready) begin
      if (cmd_kind inside {WCMD_CREATE, WCMD_RESET, WCMD_DESTROY}) begin
        pool_cancel[cmd_dir] = 1'b1;
      end else if (cmd_kind == WCMD_ERROR && cmd_dir == DIR_RECV) begin
        pool_cancel[DIR_RECV] = 1'b1;
      end
    end
  end

  assign restart_fence = cmd.valid && (cmd.cmd.op inside {CMD_QP_CREATE, CMD_QP_DESTROY} ||
      cmd.cmd.op == CMD_QP_MODIFY && cmd.cmd.cfg.state == QPS_RESET) ||
      cmd_state != C_IDLE && cmd_kind inside {WCMD_CREATE, WCMD_RESET, WCMD_DESTROY};

  assign cq_write = (cmd_state == C_IDLE) && cmd.valid && cmd.ready && (cmd.cmd.op == CMD_CQ_WRITE);

  assign ret_left = ret_target - ret_popped;
  assign queues_drained = ((ev_popped - ev_target) < 16'h8000) &&
      ((cqe_popped - cqe_target) < 16'h8000);
  always_comb begin
    w_drained = 1'b1;
    for (int p = 0; p < HOST_PORTS; p++) begin
      if (!((w_popped[p] - w_target[p]) < 16'h8000)) begin
        w_drained = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_state  <= C_IDLE;
      cmd_dir    <= DIR_RECV;
      settle     <= '0;
      ret_target <= '0;
      ev_target  <= '0;
      cqe_target <= '0;
      w_target   <= '0;
    end else begin
      case (cmd_state)
        C_IDLE: begin
          if (cmd.valid && cmd.ready) begin
            cmd_dir   <= DIR_RECV;
            cmd_state <= C_DONE;
            if (cmd.cmd.op inside {CMD_QP_CREATE, CMD_QP_MODIFY, CMD_QP_DESTROY, CMD_QP_ERROR}) begin
              cmd_state <= C_ORDER;
            end
          end
        end
        C_ORDER: begin
          if (!cmd_flush || ((refuse_pending == '0) && place_settled)) begin
            cmd_state <= C_EVENTS;
          end
        end
        C_EVENTS: begin
          if (cev_ready) begin
            cmd_dir <= DIR_SEND;
            if (cmd_dir == DIR_SEND) begin
              settle    <= 2'd3;
              cmd_state <= cmd_flush ? C_FLUSH : C_SETTLE;
            end
          end
        end
        // A RESET discards what the window has not retired, and is done only
        // once the CQEs retired before it are written.
        C_SETTLE: begin
          settle <= settle - 1'b1;
          if (settle == 2'd0 && cmd_kind == WCMD_RESET) begin
            ret_target <= ret_pushed;
            cmd_state  <= C_DRAIN_RET;
          end else if (settle == 2'd0) begin
            cmd_state <= C_DONE;
          end
        end
        C_FLUSH: begin
          if (flush_empty && (flush_qpn == hold_qpn)) begin
            ret_target <= ret_pushed;
            cmd_state  <= C_DRAIN_RET;
          end
        end
        C_DRAIN_RET: begin
          if ((ret_left == '0) || ret_left[15]) begin
            ev_target  <= ev_pushed;
            cqe_target <= cqe_pushed;
            cmd_state  <= C_DRAIN_Q;
          end
        end
        C_DRAIN_Q: begin
          if (queues_drained) begin
            w_target  <= w_pushed;
            cmd_state <= C_DRAIN_W;
          end
        end
        C_DRAIN_W: begin
          if (w_drained) begin
            cmd_state <= C_DONE;
          end
        end
        default: cmd_state <= C_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (cmd.valid && cmd.ready) begin
      hold_op      <= cmd.cmd.op;
      hold_state   <= cmd.cmd.cfg.state;
      hold_qpn     <= cmd.cmd.qpn;
      hold_gen     <= cmd.cmd.gen;
      hold_send_cq <= cmd.cmd.cfg.send_cq;
      hold_recv_cq <= cmd.cmd.cfg.recv_cq;
    end
  end

  // COUNTER PIPELINE
  logic cw_valid;
  logic cw_ready;
  win_ev_t cw_data;
  logic info_we;
  logic [CNT_IDX_W-1:0] info_waddr;
  cnt_info_t info_wdata;

  jsl_cmpl_cnt #(
      .CNTS(CNTS)
  ) u_cnt (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_cnt),
      .go           (go),
      .verdict_valid(verdict.valid),
      .verdict_data (verdict.data),
      .verdict_hold (verdict.hold),
      .msgopen_valid(msgopen.valid),
      .msgopen_ready(msgopen.ready),
      .msgopen_data (msgopen.data),
      .bytes_valid  (bytes.valid),
      .bytes_ready  (bytes.ready),
      .bytes_data   (bytes.data),
      .info_we      (info_we),
      .info_waddr   (info_waddr),
      .info_wdata   (info_wdata),
      .win_valid    (cw_valid),
      .win_ready    (cw_ready),
      .win_data     (cw_data),
      .err_valid    (qp_err.valid),
      .err_data     (qp_err.data),
      .refuse_in    (refuse_in),
      .refuse_void  (refuse_void)
  );

  // WINDOW PIPELINE
  logic ret_valid;
  logic ret_ready;
  ret_item_t ret_data;
  logic recv_taken;

  assign cq_db.ready = go;

  jsl_cmpl_win #(
      .QPS(QPS),
      .CQS(CQS)
  ) u_win (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_win),
      .go            (go),
      .cmd_valid     (cev_valid),
      .cmd_ready     (cev_ready),
      .cmd_data      (cev),
      .cnt_valid     (cw_valid),
      .cnt_ready     (cw_ready),
      .cnt_data      (cw_data),
      .freeze        (cmd_flush && ((cmd_state == C_ORDER) || (cmd_state == C_EVENTS))),
      .freeze_qpn    (hold_qpn),
      .ack_valid     (msgack.valid),
      .ack_ready     (msgack.ready),
      .ack_data      (msgack.data),
      .cq_write      (cq_write),
      .cq_write_idx  (CQ_W'(cmd.cmd.index)),
      .cq_write_valid(cmd.cmd.cq.valid),
      .cq_write_log2 (cmd.cmd.cq.log2),
      .db_valid      (cq_db.valid && cq_db.ready),
      .db_cq         (cq_db.data.cq),
      .db_ci         (cq_db.data.ci),
      .ret_valid     (ret_valid),
      .ret_ready     (ret_ready),
      .ret_data      (ret_data),
      .ret_pushed    (ret_pushed),
      .recv_taken    (recv_taken),
      .refuse_done   (refuse_done),
      .flush_empty   (flush_empty),
      .cq_full       (cq_full.valid),
      .flush_qpn     (flush_qpn)
  );

  // RETIREMENT OUTPUT
  logic [HOST_PORTS-1:0] aw_valid;
  logic [HOST_PORTS-1:0] aw_ready;
  axi_req_t aw_data;
  logic [HOST_PORTS-1:0] w_valid;
  logic [HOST_PORTS-1:0] w_ready;
  axi_w_t [HOST_PORTS-1:0] w_data;

  jsl_cmpl_ret #(
      .CNTS(CNTS),
      .CQS (CQS)
  ) u_ret (
      .clk            (clk),
      .rst_n          (rst_n),
      .steer_bit      (cfg.steer_bit),
      .ret_valid      (ret_valid),
      .ret_ready      (ret_ready),
      .ret_data       (ret_data),
      .info_we        (info_we),
      .info_waddr     (info_waddr),
      .info_wdata     (info_wdata),
      .cq_write       (cq_write),
      .cq_write_idx   (CQ_W'(cmd.cmd.index)),
      .cq_write_base  (cmd.cmd.cq.base),
      .cq_write_irq_en(cmd.cmd.cq.irq_en),
      .db_valid       (cq_db.valid && cq_db.ready),
      .db_cq          (cq_db.data.cq),
      .db_arm         (cq_db.data.arm),
      .op_retire_valid(op_retire.valid),
      .op_retire_ready(op_retire.ready),
      .op_retire_data (op_retire.data),
      .recv_taken     (recv_taken),
      .tx_retire_valid(tx_retire.valid),
      .tx_retire_ready(tx_retire.ready),
      .tx_retire_data (tx_retire.data),
      .rdtab_clr_valid(rdtab_clr.valid),
      .rdtab_clr_data (rdtab_clr.data),
      .irq_valid      (cq_irq.valid),
      .irq_data       (cq_irq.data),
      .aw_valid       (aw_valid),
      .aw_ready       (aw_ready),
      .aw_data        (aw_data),
      .w_valid        (w_valid),
      .w_ready        (w_ready),
      .w_data         (w_data),
      .ret_popped     (ret_popped),
      .ev_pushed      (ev_pushed),
      .ev_popped      (ev_popped),
      .cqe_pushed     (cqe_pushed),
      .cqe_popped     (cqe_popped),
      .w_pushed       (w_pushed),
      .w_popped       (w_popped)
  );

  // HOST PORTS
  for (genvar p = 0; p < HOST_PORTS; p++) begin : g_port
    logic b_err;
    cqe_err_t b_where;

    assign cqe_wr[p].aw_valid = aw_valid[p];
    assign cqe_wr[p].aw       = aw_data;
    assign aw_ready[p]        = cqe_wr[p].aw_ready;
    assign cqe_wr[p].w_valid  = w_valid[p];
    assign cqe_wr[p].w        = w_data[p];
    assign w_ready[p]         = cqe_wr[p].w_ready;

    // CQE write errors
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        b_err <= 1'b0;
      end else begin
        b_err <= cqe_wr[p].b_valid && cqe_wr[p].b.err;
      end
    end

    always_ff @(posedge clk) begin
      b_where <= cqe_err_t'(cqe_wr[p].b.user[$bits(cqe_err_t)-1:0]);
    end

    assign cqe_err[p].valid = b_err;
    assign cqe_err[p].data  = b_where;
  end

endmodule
