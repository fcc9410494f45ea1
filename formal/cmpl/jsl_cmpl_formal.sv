// Formal harness of the completion tracker with two QPs, two CQs and two counter chunks.
module jsl_cmpl_formal
  import jsl_pkg::*;
  import jsl_cmpl_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 watch_qp,      // watched QP and direction, held
    input logic                 watch_dir,
    // commands
    input logic                 c_go,
    input logic [          2:0] c_kind,
    input logic                 c_qp,
    input logic                 c_cq,
    input logic                 c_cq_valid,
    input logic [          1:0] c_cq_log2,
    input logic                 c_send_cq,
    input logic                 c_recv_cq,
    input logic                 c_place,       // placement reports the command done
    // receive opens
    input logic                 v_go,
    input logic                 v_qp,
    input logic [          2:0] v_ahead,       // MSN above the oldest open one
    input logic [          1:0] v_op,
    input logic [          3:0] v_len,
    // send opens
    input logic                 o_go,
    input logic                 o_qp,
    input logic [          1:0] o_op,
    input logic [          3:0] o_len,
    // chunks taken ahead of an open
    input logic [          1:0] t_go,
    input logic [          1:0] t_qp,
    // placement writes and their responses
    input logic                 w_issue,
    input logic                 w_qp,
    input logic                 b_go,
    input logic                 b_dir,
    input logic                 b_qp,
    input logic [          2:0] b_slot,
    input logic [          3:0] b_bytes,
    // acknowledgments
    input logic                 a_go,
    input logic                 a_qp,
    input logic [          2:0] a_slot,
    // consumer indices
    input logic                 d_go,
    input logic                 d_cq,
    input logic [          2:0] d_step,
    // sinks
    input logic                 op_ready,
    input logic                 tx_ready,
    input logic [HOST_PORTS-1:0] aw_ready,
    input logic [HOST_PORTS-1:0] w_ready
);

  localparam int QPS = 2;
  localparam int CQS = 2;
  localparam int CNTS = 16;
  localparam int CHUNKS = CNTS / MSG_WIN;

  typedef enum logic [1:0] {
    L_NONE,
    L_LIVE,
    L_ERROR
  } life_e;

  typedef enum logic [2:0] {
    K_CQ,
    K_CREATE,
    K_MODIFY_ERROR,
    K_QP_ERROR,
    K_MODIFY_RESET,
    K_DESTROY
  } kind_e;

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // INTERFACES
  cfg_t cfg;
  jsl_cmd_if cmd ();
  jsl_bcast_if #(.T(verdict_t)) verdict ();
  jsl_stream_if #(.T(bytes_t)) bytes ();
  jsl_stream_if #(.T(msgack_t)) msgack ();
  jsl_stream_if #(.T(msgopen_t)) msgopen ();
  jsl_stream_if #(.T(ctx_op_t)) op_retire ();
  jsl_stream_if #(.T(retire_t)) tx_retire ();
  jsl_stream_if #(.T(chunk_t)) rx_chunk ();
  jsl_event_if #(.T(chunk_t)) rx_chunk_free ();
  jsl_stream_if #(.T(chunk_t)) tx_chunk ();
  jsl_event_if #(.T(chunk_t)) tx_chunk_free ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) rx_want ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) tx_want ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) rx_owner ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) tx_owner ();
  jsl_event_if #(.T(logic [CNT_IDX_W-1:0])) rdtab_clr ();
  jsl_stream_if #(.T(cq_db_t)) cq_db ();
  jsl_event_if #(.T(logic [CQ_W-1:0])) cq_irq ();
  jsl_axi_wr_if cqe_wr[HOST_PORTS] ();
  jsl_event_if #(.T(cqe_err_t)) cqe_err[HOST_PORTS] ();
  jsl_event_if #(.T(cnt_id_t)) cnt ();
  jsl_event_if #(.T(cnt_id_t)) cq_full ();
  jsl_event_if #(.T(qp_err_t)) qp_err ();
  logic place_done;
  logic pool_short;

  always_comb begin
    cfg            = '0;
    cfg.steer_bit  = 6'd5;
    cfg.rx_reserve = '0;
    cfg.us_cycles  = 10'd4;
  end

  // UNIT
  jsl_cmpl #(
      .CNTS(CNTS),
      .CQS (CQS),
      .QPS (QPS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .cmd          (cmd),
      .place_done   (place_done),
      .verdict      (verdict),
      .bytes        (bytes),
      .msgack       (msgack),
      .msgopen      (msgopen),
      .op_retire    (op_retire),
      .tx_retire    (tx_retire),
      .rx_chunk     (rx_chunk),
      .rx_chunk_free(rx_chunk_free),
      .tx_chunk     (tx_chunk),
      .tx_chunk_free(tx_chunk_free),
      .rx_want      (rx_want),
      .tx_want      (tx_want),
      .rx_owner     (rx_owner),
      .tx_owner     (tx_owner),
      .pool_short   (pool_short),
      .rdtab_clr    (rdtab_clr),
      .cq_db        (cq_db),
      .cq_irq       (cq_irq),
      .cqe_wr       (cqe_wr),
      .cqe_err      (cqe_err),
      .cnt          (cnt),
      .cq_full      (cq_full),
      .qp_err       (qp_err)
  );

  // No QP is refused a chunk, so the waiter queues stay empty.
  assign rx_want.valid = 1'b0;
  assign rx_want.data = '0;
  assign tx_want.valid = 1'b0;
  assign tx_want.data = '0;
  assign op_retire.ready = op_ready;
  assign tx_retire.ready = tx_ready;

  logic [HOST_PORTS-1:0] aw_taken;
  logic [HOST_PORTS-1:0] aw_cq;

  for (genvar p = 0; p < HOST_PORTS; p++) begin : g_port
    assign aw_taken[p] = cqe_wr[p].aw_valid && cqe_wr[p].aw_ready;
    assign aw_cq[p] = cqe_wr[p].aw.user[16];
    assign cqe_wr[p].aw_ready = aw_ready[p];
    assign cqe_wr[p].w_ready  = w_ready[p];
    assign cqe_wr[p].b_valid  = 1'b0;
    assign cqe_wr[p].b        = '0;
  end

  // MODEL OF THE UPSTREAM UNITS
  // Per QP: its life, generation and first generation of the incarnation. Per QP and
  // direction: the chunk held, the oldest open MSN, the next send MSN, and per slot whether
  // a message is open, the bytes it still waits for and whether it was acknowledged.
  life_e [QPS-1:0] life;
  logic [QPS-1:0][GEN_W-1:0] gen;
  logic [QPS-1:0][GEN_W-1:0] first_gen;
  logic [QPS-1:0][2:0] writes_out;
  logic [1:0][QPS-1:0] has_chunk;
  chunk_t [1:0][QPS-1:0] chunk;
  logic [1:0][QPS-1:0][MSN_W-1:0] head;
  logic [QPS-1:0][MSN_W-1:0] next_msn;
  logic [1:0][QPS-1:0][7:0] slot_open;
  logic [1:0][QPS-1:0][7:0][3:0] slot_left;
  logic [QPS-1:0][7:0] slot_acked;
  logic [1:0][CHUNKS-1:0] free_pending;
  logic [CQS-1:0][15:0] cq_written;
  logic [CQS-1:0][15:0] cq_consumed;

  // command in progress, presented or taken and not yet done
  logic cmd_busy;
  logic cmd_taken;
  kind_e cmd_kind;
  logic cmd_qp;

  // new items offered this cycle
  logic v_ok;
  logic o_ok;
  logic b_ok;
  logic a_ok;
  logic d_ok;

  // STREAM ITEMS HELD UNTIL TAKEN
  logic open_held;
  logic bytes_held;
  logic ack_held;
  logic db_held;
  msgopen_t open_q;
  bytes_t bytes_q;
  msgack_t ack_q;
  cq_db_t db_q;

  function automatic logic [CNT_IDX_W-1:0] counter(chunk_t c, logic [2:0] slot);
    return CNT_IDX_W'({c, slot});
  endfunction

  function automatic opcode_e op_of(logic [1:0] code);
    case (code)
      2'd0: return OP_WRITE;
      2'd1: return OP_WRITE_IMM;
      2'd2: return OP_SEND;
      default: return OP_READ_REQ;
    endcase
  endfunction

  // an item of a QP is pending on one of the streams
  function automatic logic qp_pending(logic q);
    return (open_held && open_q.qpn[0] == q) || (bytes_held && bytes_q.qpn[0] == q) ||
        (ack_held && ack_q.qpn[0] == q) || (o_ok && o_qp == q) || (v_ok && v_qp == q) ||
        (b_ok && b_qp == q) || (a_ok && a_qp == q);
  endfunction

  // COMMANDS
  logic cmd_new;
  cmd_t cmd_item;
  logic cmd_ok;

  always_comb begin
    cmd_item = '0;
    cmd_item.qpn = QPN_W'(c_qp);
    cmd_item.cfg.send_cq = CQ_W'(c_send_cq);
    cmd_item.cfg.recv_cq = CQ_W'(c_recv_cq);
    cmd_item.gen = gen[c_qp] + 1'b1;
    cmd_ok = 1'b0;
    case (kind_e'(c_kind))
      K_CQ: begin
        cmd_item.op = CMD_CQ_WRITE;
        cmd_item.index = MR_IDX_W'(c_cq);
        cmd_item.cq.valid = c_cq_valid;
        cmd_item.cq.log2 = 5'(c_cq_log2);
        cmd_item.cq.base = 64'h1000 * (64'(c_cq) + 1);
        cmd_ok = 1'b1;
      end
      K_CREATE: begin
        cmd_item.op = CMD_QP_CREATE;
        cmd_item.cfg.state = QPS_RESET;
        cmd_ok = (life[c_qp] == L_NONE);
      end
      K_MODIFY_ERROR: begin
        cmd_item.op = CMD_QP_MODIFY;
        cmd_item.cfg.state = QPS_ERROR;
        cmd_ok = (life[c_qp] == L_LIVE);
      end
      K_QP_ERROR: begin
        cmd_item.op = CMD_QP_ERROR;
        cmd_item.gen = gen[c_qp];
        cmd_ok = (life[c_qp] == L_LIVE);
      end
      K_MODIFY_RESET: begin
        cmd_item.op = CMD_QP_MODIFY;
        cmd_item.cfg.state = QPS_RESET;
        cmd_ok = (life[c_qp] == L_ERROR);
      end
      K_DESTROY: begin
        cmd_item.op = CMD_QP_DESTROY;
        cmd_ok = (life[c_qp] != L_NONE);
      end
      default: ;
    endcase
    if (kind_e'(c_kind) != K_CQ && qp_pending(c_qp)) begin
      cmd_ok = 1'b0;
    end
  end

  logic [QPS-1:0][GEN_W-1:0] held_gen;
  cmd_t cmd_q;

  assign cmd_new = c_go && cmd_ok && !cmd_busy && rst_n;
  assign cmd.valid = cmd_busy ? !cmd_taken : cmd_new;
  assign cmd.cmd = cmd_busy ? cmd_q : cmd_item;

  // The command engine waits for the placement report of every command, and placement gives
  // it only once every write of the QP that was accepted ahead of the command has its response.
  assign place_done = cmd_busy && cmd_taken && c_place && (writes_out[cmd_qp] == '0);

  // CHUNKS
  logic [1:0] take;
  logic [1:0] take_qp;

  assign take[0] = t_go[0] && rx_chunk.valid && !has_chunk[0][t_qp[0]] &&
      (life[t_qp[0]] == L_LIVE) && !(cmd_busy && cmd_qp == t_qp[0]);
  assign take[1] = t_go[1] && tx_chunk.valid && !has_chunk[1][t_qp[1]] &&
      (life[t_qp[1]] == L_LIVE) && !(cmd_busy && cmd_qp == t_qp[1]);
  assign take_qp = t_qp;
  assign rx_chunk.ready = take[0];
  assign tx_chunk.ready = take[1];

  assign rx_chunk_free.valid = free_pending[0] != '0;
  assign rx_chunk_free.data = free_pending[0][0] ? chunk_t'(0) : chunk_t'(1);
  assign tx_chunk_free.valid = free_pending[1] != '0;
  assign tx_chunk_free.data = free_pending[1][0] ? chunk_t'(0) : chunk_t'(1);

  // RECEIVE OPENS
  logic [MSN_W-1:0] v_msn;
  logic [2:0] v_slot;

  assign v_msn  = head[DIR_RECV][v_qp] + MSN_W'(v_ahead);
  assign v_slot = v_msn[2:0];
  assign v_ok = v_go && rst_n && (life[v_qp] == L_LIVE) && !(cmd_busy && cmd_qp == v_qp) &&
      has_chunk[DIR_RECV][v_qp] && !slot_open[DIR_RECV][v_qp][v_slot] && !verdict.hold;

  always_comb begin
    verdict.valid = v_ok;
    verdict.data = '0;
    verdict.data.kind = CTX_PKT;
    verdict.data.decision = VD_ACCEPT;
    verdict.data.msg_open = 1'b1;
    verdict.data.qpn = QPN_W'(v_qp);
    verdict.data.gen = gen[v_qp];
    verdict.data.cnt_idx = counter(chunk[DIR_RECV][v_qp], v_slot);
    verdict.data.desc.th.opcode = op_of(v_op);
    verdict.data.desc.th.msn = v_msn;
    verdict.data.desc.th.mlen = 32'(v_len);
  end

  // SEND OPENS
  msgopen_t open_new;

  assign o_ok = o_go && rst_n && (life[o_qp] == L_LIVE) && !(cmd_busy && cmd_qp == o_qp) &&
      has_chunk[DIR_SEND][o_qp] && ((next_msn[o_qp] - head[DIR_SEND][o_qp]) < MSN_W'(MSG_WIN));

  always_comb begin
    open_new = '0;
    open_new.qpn = QPN_W'(o_qp);
    open_new.gen = gen[o_qp];
    open_new.msn = next_msn[o_qp];
    open_new.cnt_idx = counter(chunk[DIR_SEND][o_qp], next_msn[o_qp][2:0]);
    open_new.opcode = op_of(o_op);
    open_new.len = 32'(o_len);
    open_new.status = ST_OK;
  end

  assign msgopen.valid = open_held || o_ok;
  assign msgopen.data  = open_held ? open_q : open_new;

  // WRITE RESPONSES
  bytes_t bytes_new;

  assign b_ok = b_go && rst_n && slot_open[b_dir][b_qp][b_slot] && (b_bytes != '0) &&
      (b_bytes <= slot_left[b_dir][b_qp][b_slot]) && (writes_out[b_qp] != '0);

  always_comb begin
    bytes_new = '0;
    bytes_new.cnt_idx = counter(chunk[b_dir][b_qp], b_slot);
    bytes_new.qpn = QPN_W'(b_qp);
    bytes_new.gen = first_gen[b_qp];
    bytes_new.bytes = 13'(b_bytes);
    bytes_new.send_side = b_dir;
  end

  assign bytes.valid = bytes_held || b_ok;
  assign bytes.data  = bytes_held ? bytes_q : bytes_new;

  // ACKNOWLEDGMENTS
  msgack_t ack_new;

  assign a_ok = a_go && rst_n && slot_open[DIR_SEND][a_qp][a_slot] && !slot_acked[a_qp][a_slot];

  always_comb begin
    ack_new = '0;
    ack_new.qpn = QPN_W'(a_qp);
    ack_new.gen = first_gen[a_qp];
    ack_new.msn = head[DIR_SEND][a_qp] + MSN_W'(a_slot - head[DIR_SEND][a_qp][2:0]);
    ack_new.status = ST_OK;
  end

  assign msgack.valid = ack_held || a_ok;
  assign msgack.data  = ack_held ? ack_q : ack_new;

  // CONSUMER INDICES
  // Software moves a consumer index only over CQEs whose address was issued.
  cq_db_t db_new;

  assign d_ok = d_go && rst_n && (16'(d_step) <= (cq_written[d_cq] - cq_consumed[d_cq]));

  always_comb begin
    db_new    = '0;
    db_new.cq = CQ_W'(d_cq);
    db_new.ci = cq_consumed[d_cq] + 16'(d_step);
  end

  assign cq_db.valid = db_held || d_ok;
  assign cq_db.data  = db_held ? db_q : db_new;

  // RETIREMENTS SEEN BY THE UPSTREAM UNITS
  logic [1:0] ret_hs;
  logic [1:0] ret_qp;
  logic [1:0][MSN_W-1:0] ret_msn;
  logic [1:0][GEN_W-1:0] ret_gen;
  logic [1:0] ret_current;
  status_e [1:0] ret_status;

  assign ret_hs[DIR_RECV] = op_retire.valid && op_retire.ready;
  assign ret_qp[DIR_RECV] = op_retire.data.qpn[0];
  assign ret_msn[DIR_RECV] = op_retire.data.msn;
  assign ret_gen[DIR_RECV] = op_retire.data.gen;
  assign ret_status[DIR_RECV] = ST_OK;
  assign ret_hs[DIR_SEND] = tx_retire.valid && tx_retire.ready;
  assign ret_qp[DIR_SEND] = tx_retire.data.qpn[0];
  assign ret_msn[DIR_SEND] = tx_retire.data.msn;
  assign ret_gen[DIR_SEND] = tx_retire.data.gen;
  assign ret_status[DIR_SEND] = tx_retire.data.status;

  // a retirement of the QP's current incarnation carries its first generation or a later one
  always_comb begin
    for (int d = 0; d < 2; d++) begin
      ret_current[d] = GEN_W'(ret_gen[d] - first_gen[ret_qp[d]]) < GEN_W'(4);
    end
  end

  // MODEL UPDATE
  logic restart;

  assign restart = cmd.valid && cmd.ready && (cmd.cmd.op == CMD_QP_CREATE ||
      (cmd.cmd.op == CMD_QP_MODIFY && cmd.cmd.cfg.state == QPS_RESET));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      life         <= '{default: L_NONE};
      gen          <= '0;
      first_gen    <= '0;
      writes_out   <= '0;
      has_chunk    <= '0;
      head         <= '0;
      next_msn     <= '0;
      slot_open    <= '0;
      slot_left    <= '0;
      slot_acked   <= '0;
      free_pending <= '0;
      cq_written   <= '0;
      cq_consumed  <= '0;
      cmd_busy     <= 1'b0;
      cmd_taken    <= 1'b0;
      open_held    <= 1'b0;
      bytes_held   <= 1'b0;
      ack_held     <= 1'b0;
      db_held      <= 1'b0;
    end else begin
      // commands
      if (cmd_new) begin
        cmd_busy <= 1'b1;
        cmd_q    <= cmd_item;
        cmd_kind <= kind_e'(c_kind);
        cmd_qp   <= c_qp;
      end
      if (cmd.valid && cmd.ready) begin
        cmd_taken <= 1'b1;
      end
      if (cmd.done) begin
        cmd_busy  <= 1'b0;
        cmd_taken <= 1'b0;
      end
      if (cmd.valid && cmd.ready) begin
        case (cmd.cmd.op)
          CMD_CQ_WRITE: begin
            cq_written[cmd.cmd.index[0]]  <= '0;
            cq_consumed[cmd.cmd.index[0]] <= '0;
          end
          CMD_QP_CREATE, CMD_QP_MODIFY: begin
            gen[cmd.cmd.qpn[0]] <= cmd.cmd.gen;
            if (cmd.cmd.cfg.state == QPS_ERROR) begin
              life[cmd.cmd.qpn[0]] <= L_ERROR;
            end else begin
              life[cmd.cmd.qpn[0]]      <= L_LIVE;
              first_gen[cmd.cmd.qpn[0]] <= cmd.cmd.gen;
            end
          end
          CMD_QP_ERROR: life[cmd.cmd.qpn[0]] <= L_ERROR;
          CMD_QP_DESTROY: begin
            gen[cmd.cmd.qpn[0]]  <= cmd.cmd.gen;
            life[cmd.cmd.qpn[0]] <= L_NONE;
          end
          default: ;
        endcase
      end

      // placement writes
      for (int q = 0; q < QPS; q++) begin
        writes_out[q] <= writes_out[q] + 3'(w_issue && w_qp == q && life[q] == L_LIVE &&
            !(cmd_busy && cmd_qp == q) && writes_out[q] != '1) -
            3'(bytes.valid && bytes.ready && bytes.data.qpn[0] == q);
      end

      // stream items
      open_held  <= msgopen.valid && !msgopen.ready;
      bytes_held <= bytes.valid && !bytes.ready;
      ack_held   <= msgack.valid && !msgack.ready;
      db_held    <= cq_db.valid && !cq_db.ready;
      open_q     <= msgopen.data;
      bytes_q    <= bytes.data;
      ack_q      <= msgack.data;
      db_q       <= cq_db.data;

      // chunks
      for (int d = 0; d < 2; d++) begin
        if (take[d]) begin
          has_chunk[d][take_qp[d]] <= 1'b1;
          chunk[d][take_qp[d]]     <= (d == 0) ? rx_chunk.data : tx_chunk.data;
        end
      end
      if (rx_chunk_free.valid) begin
        free_pending[0][rx_chunk_free.data[0]] <= 1'b0;
      end
      if (tx_chunk_free.valid) begin
        free_pending[1][tx_chunk_free.data[0]] <= 1'b0;
      end

      // opens
      if (verdict.valid) begin
        slot_open[DIR_RECV][v_qp][v_slot] <= 1'b1;
        slot_left[DIR_RECV][v_qp][v_slot] <= (op_of(v_op) == OP_READ_REQ) ? 4'd0 : v_len;
      end
      if (msgopen.valid && msgopen.ready) begin
        slot_open[DIR_SEND][msgopen.data.qpn[0]][msgopen.data.msn[2:0]] <= 1'b1;
        slot_left[DIR_SEND][msgopen.data.qpn[0]][msgopen.data.msn[2:0]] <=
            (msgopen.data.opcode == OP_READ_REQ) ? msgopen.data.len[3:0] : 4'd0;
        slot_acked[msgopen.data.qpn[0]][msgopen.data.msn[2:0]] <= 1'b0;
        next_msn[msgopen.data.qpn[0]] <= msgopen.data.msn + 1'b1;
      end
      if (bytes.valid && bytes.ready) begin
        slot_left[bytes.data.send_side][bytes.data.qpn[0]][bytes.data.cnt_idx[2:0]] <=
            slot_left[bytes.data.send_side][bytes.data.qpn[0]][bytes.data.cnt_idx[2:0]] -
            bytes.data.bytes[3:0];
      end
      if (msgack.valid && msgack.ready) begin
        slot_acked[msgack.data.qpn[0]][msgack.data.msn[2:0]] <= 1'b1;
      end

      // CQE addresses and consumer indices
      for (int p = 0; p < HOST_PORTS; p++) begin
        if (aw_taken[p]) begin
          cq_written[aw_cq[p]] <= cq_written[aw_cq[p]] + 1'b1;
        end
      end
      if (cq_db.valid && cq_db.ready) begin
        cq_consumed[cq_db.data.cq[0]] <= cq_db.data.ci;
      end

      // retirements
      for (int d = 0; d < 2; d++) begin
        if (ret_hs[d] && ret_current[d]) begin
          slot_open[d][ret_qp[d]][ret_msn[d][2:0]] <= 1'b0;
          head[d][ret_qp[d]] <= head[d][ret_qp[d]] + 1'b1;
          // the window gives its chunk back once it is empty and no open is on its way
          if ((slot_open[d][ret_qp[d]] & ~(8'd1 << ret_msn[d][2:0])) == '0 &&
              !(d == DIR_SEND && open_held && open_q.qpn[0] == ret_qp[d]) &&
              !(d == DIR_SEND && o_ok && o_qp == ret_qp[d])) begin
            has_chunk[d][ret_qp[d]] <= 1'b0;
            free_pending[d][chunk[d][ret_qp[d]][0]] <= 1'b1;
          end
        end
      end

      // A restart clears both windows of the QP and returns their chunks.
      if (restart) begin
        for (int d = 0; d < 2; d++) begin
          head[d][cmd.cmd.qpn[0]]      <= '0;
          slot_open[d][cmd.cmd.qpn[0]] <= '0;
          if (has_chunk[d][cmd.cmd.qpn[0]]) begin
            has_chunk[d][cmd.cmd.qpn[0]] <= 1'b0;
            free_pending[d][chunk[d][cmd.cmd.qpn[0]][0]] <= 1'b1;
          end
        end
        next_msn[cmd.cmd.qpn[0]] <= '0;
      end
    end
  end

  // INPUT CONSTRAINTS
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // WATCHED QP AND DIRECTION
  logic watch_qp_q;
  logic watch_dir_q;

  always_ff @(posedge clk) begin
    watch_qp_q  <= watch_qp;
    watch_dir_q <= watch_dir;
  end

  always_comb begin
    if (started) begin
      assume (watch_qp == watch_qp_q);
      assume (watch_dir == watch_dir_q);
    end
  end

  // PROPERTIES
  // A retirement of the current incarnation names the oldest open MSN, so messages post in
  // MSN order and none twice. It names a message that was opened, with OK only once its bytes
  // are all written back and, on the send side, once it was acknowledged. A flushed message
  // posts only when no placement write of its QP is outstanding.
  logic w_hs;
  logic [2:0] w_slot;

  assign w_hs = ret_hs[watch_dir] && ret_current[watch_dir] && ret_qp[watch_dir] == watch_qp;
  assign w_slot = ret_msn[watch_dir][2:0];

  always_comb begin
    if (started && rst_n && w_hs) begin
      assert (ret_msn[watch_dir] == head[watch_dir][watch_qp]);
      assert (slot_open[watch_dir][watch_qp][w_slot]);
      if (ret_status[watch_dir] == ST_OK) begin
        assert (slot_left[watch_dir][watch_qp][w_slot] == '0);
        assert (watch_dir == DIR_RECV || slot_acked[watch_qp][w_slot]);
      end else begin
        assert (watch_dir == DIR_SEND && life[watch_qp] != L_LIVE);
        assert (writes_out[watch_qp] == '0);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (started && rst_n && w_hs) begin
      cover (ret_msn[watch_dir] == MSN_W'(1));
    end
  end

endmodule
