// Command engine with the QP state table, init sweep and hardware error queues.
module jsl_csr_cmd
  import jsl_pkg::*;
#(
    parameter int QPS = QP_NUM,
    parameter int MRS = MR_NUM,
    parameter int PEERS = PEER_NUM,
    parameter int CQS = CQ_NUM,
    localparam int TW = (QPS > 1) ? $clog2(QPS) : 1,
    localparam int SW = $clog2(ERR_SOURCES),
    localparam int ECW = $clog2(QPS + 5)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // software command
    input  logic                        cmd_write,
    input  cmd_op_e                     cmd_op,
    input  logic      [   MR_IDX_W-1:0] cmd_index,
    input  logic      [           31:0] args          [         32],
    input  logic                        db_old_pending,
    output logic                        sweep_done,
    output logic                        busy,
    output logic                        epoch,
    output logic      [            3:0] result,
    output logic      [      GEN_W-1:0] result_gen,
    // table reads for QP_QUERY and the RQ doorbells
    input  logic                        query_valid,
    input  logic      [      QPN_W-1:0] query_qpn,
    output qp_state_e                   info_state,
    output logic      [      GEN_W-1:0] info_gen,
    input  logic                        rq_req,
    input  logic      [      QPN_W-1:0] rq_qpn,
    output logic                        rq_grant,
    output logic      [      GEN_W-1:0] table_gen,
    // hardware errors
    input  logic      [ERR_SOURCES-1:0] err_valid,
    input  qp_err_t                     err_data      [ERR_SOURCES],
    output logic      [        ECW-1:0] err_count     [ERR_SOURCES],
    output logic                        err_record,
    output logic      [      QPN_W-1:0] err_qpn,
    output status_e                     err_status,
    // command ports
    output logic      [  CMD_UNITS-1:0] port_valid,
    input  logic      [  CMD_UNITS-1:0] port_ready,
    input  logic      [  CMD_UNITS-1:0] port_done,
    output cmd_t                        port_cmd,
    output logic      [  CMD_UNITS-1:0] port_waiting
);

  localparam logic [3:0] RES_OK = 4'd0;
  localparam logic [3:0] RES_STATE = 4'd1;
  localparam logic [3:0] RES_BUSY = 4'd2;
  localparam logic [3:0] RES_INDEX = 4'd3;
  localparam int ARG_WORDS = 13;  // argument words read by any command

  typedef struct packed {
    qp_state_e        state;
    logic [GEN_W-1:0] gen;
  } entry_t;

  typedef enum logic [1:0] {
    E_IDLE,
    E_READ,
    E_CHECK,
    E_ISSUE
  } engine_e;

  // COMMAND WORD FROM ARGUMENTS
  function automatic cmd_t build_cmd(cmd_op_e op, logic [MR_IDX_W-1:0] index,
                                     logic [31:0] a[ARG_WORDS]);
    cmd_t c;
    c = '0;
    c.op = op;
    c.cfg.state = qp_state_e'(a[0][2:0]);
    c.cfg.max_rd = a[0][6:4];
    c.cfg.mtu_log2 = a[0][11:8];
    c.cfg.sq_log2 = a[0][15:12];
    c.cfg.rq_log2 = a[0][19:16];
    c.cfg.rq_slot_log2 = a[0][24:20];
    c.cfg.peer = a[1][PEER_W-1:0];
    c.cfg.send_cq = a[1][23:16];
    c.cfg.rqpn = a[2][23:0];
    c.cfg.rgen = a[2][31:24];
    c.cfg.pd = a[3][15:0];
    c.cfg.reorder_us = a[3][23:16];
    c.cfg.recv_cq = a[3][31:24];
    c.cfg.timeout_us = a[4][9:0];
    c.cfg.path_mask = a[5];
    c.cfg.send_psn = a[6][23:0];
    c.cfg.recv_psn = a[7][23:0];
    c.cfg.sq_base = {a[9], a[8]};
    c.cfg.rq_base = {a[11], a[10]};
    c.cfg.rq_lkey = a[12];
    case (op)
      CMD_QP_CREATE, CMD_QP_MODIFY, CMD_QP_DESTROY, CMD_QP_ATTR: begin
        c.qpn = index[QPN_W-1:0];
      end
      CMD_MR_WRITE: begin
        c.index = index;
        c.mr.valid = a[0][0];
        c.mr.rights = a[0][6:4];
        c.mr.tag = a[1][MR_TAG_W-1:0];
        c.mr.pd = a[2][15:0];
        c.mr.base = {a[4], a[3]};
        c.mr.len = {a[6][15:0], a[5]};
      end
      CMD_PEER_WRITE: begin
        c.index = index;
        c.peer.valid = a[0][0];
        c.peer.vlan_en = a[0][1];
        c.peer.ipv6 = a[0][2];
        c.peer.mac = {a[2][15:0], a[1]};
        c.peer.vlan_tci = a[3][15:0];
        c.peer.ip = {a[7], a[6], a[5], a[4]};
      end
      CMD_CQ_WRITE: begin
        c.index = index;
        c.cq.valid = a[0][0];
        c.cq.irq_en = a[0][1];
        c.cq.log2 = a[0][12:8];
        c.cq.base = {a[2], a[1]};
      end
      default: begin
        c.index = '0;
      end
    endcase
    return c;
  endfunction

  // TABLE INDEXES OF THE BUILD
  // The units index their tables with the low bits of peer, send_cq and recv_cq, so a value
  // beyond the build's table would reach another entry.
  function automatic logic in_range(cmd_op_e op, logic [MR_IDX_W-1:0] index,
                                    logic [PEER_W-1:0] peer, logic [CQ_W-1:0] send_cq,
                                    logic [CQ_W-1:0] recv_cq);
    case (op)
      CMD_QP_CREATE, CMD_QP_MODIFY: begin
        return (32'(index) < QPS) && (32'(peer) < PEERS) && (32'(send_cq) < CQS) &&
            (32'(recv_cq) < CQS);
      end
      CMD_QP_DESTROY, CMD_QP_ATTR: return 32'(index) < QPS;
      CMD_MR_WRITE: return 32'(index) < MRS;
      CMD_PEER_WRITE: return 32'(index) < PEERS;
      CMD_CQ_WRITE: return 32'(index) < CQS;
      default: return 1'b1;
    endcase
  endfunction

  // LEGAL SOFTWARE TRANSITIONS
  function automatic logic legal(cmd_op_e op, qp_state_e from, qp_state_e to_state);
    case (op)
      CMD_QP_CREATE: return from == QPS_NONE;
      CMD_QP_DESTROY: return from != QPS_NONE;
      CMD_QP_ATTR: return (from == QPS_RTR) || (from == QPS_RTS);
      CMD_QP_MODIFY: begin
        case (to_state)
          QPS_RTR:   return from == QPS_RESET;
          QPS_RTS:   return from == QPS_RTR;
          QPS_ERROR: return from != QPS_NONE;
          QPS_RESET: return from == QPS_ERROR;
          default:   return 1'b0;
        endcase
      end
      default: return 1'b0;
    endcase
  endfunction

  function automatic qp_state_e next_state(cmd_op_e op, qp_state_e from, qp_state_e to_state);
    case (op)
      CMD_QP_CREATE: return QPS_RESET;
      CMD_QP_DESTROY: return QPS_NONE;
      CMD_QP_MODIFY: return to_state;
      CMD_QP_ERROR: return QPS_ERROR;
      default: return from;
    endcase
  endfunction

  // INIT SWEEP
  logic [TW-1:0] sweep_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_idx  <= '0;
      sweep_done <= 1'b0;
    end else if (!sweep_done) begin
      sweep_idx <= sweep_idx + TW'(1);
      if (sweep_idx == TW'(QPS - 1)) begin
        sweep_done <= 1'b1;
      end
    end
  end

  // HARDWARE ERROR QUEUES
  logic                      table_we;
  logic    [         TW-1:0] table_waddr;
  entry_t                    table_wdata;
  logic    [ERR_SOURCES-1:0] err_head_valid;
  logic    [ERR_SOURCES-1:0] err_pop;
  qp_err_t                   err_head                        [ERR_SOURCES];
  logic    [ERR_SOURCES-1:0] err_grant;
  logic    [         SW-1:0] err_last;  // last source served

  for (genvar s = 0; s < ERR_SOURCES; s++) begin : g_err
    jsl_csr_err #(
        .QPS(QPS)
    ) u_err (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (err_valid[s]),
        .in_data  (err_data[s]),
        .gen_we   (table_we),
        .gen_qpn  (table_waddr),
        .gen_value(table_wdata.gen),
        .out_valid(err_head_valid[s]),
        .out_ready(err_pop[s]),
        .out_data (err_head[s]),
        .count    (err_count[s])
    );
  end

  always_comb begin
    err_grant = '0;
    for (int step = 1; step <= ERR_SOURCES; step++) begin
      if (err_grant == '0 && err_head_valid[err_last+SW'(step)]) begin
        err_grant[err_last+SW'(step)] = 1'b1;
      end
    end
  end

  qp_err_t err_pick;

  logic [SW-1:0] grant_idx;

  always_comb begin
    grant_idx = '0;
    for (int s = 0; s < ERR_SOURCES; s++) begin
      if (err_grant[s]) begin
        grant_idx = SW'(s);
      end
    end
  end

  assign err_pick = err_head[grant_idx];

  // ENGINE STATE
  engine_e state;
  logic sw_pending;
  cmd_op_e sw_op;
  logic [MR_IDX_W-1:0] sw_index;
  logic [31:0] sw_args[ARG_WORDS];
  logic run_sw;
  logic turn_hw;
  logic [QPN_W-1:0] cur_qpn;
  logic [GEN_W-1:0] cur_gen;
  status_e cur_status;
  qp_state_e target;
  cmd_t cmd_q;
  logic [CMD_UNITS-1:0] valid_q;
  logic [CMD_UNITS-1:0] done_q;

  logic start_sw;
  logic start_hw;
  logic eng_read;
  logic table_re;
  logic [TW-1:0] table_raddr;
  entry_t table_rdata;
  entry_t check_entry;
  logic check_ok;
  logic [GEN_W-1:0] check_gen;
  qp_state_e check_state;
  logic [CMD_UNITS-1:0] done_now;
  logic finish;
  cmd_t sw_cmd;
  logic sw_fits;

  assign busy = !sweep_done || sw_pending;
  assign start_sw = sweep_done && (state == E_IDLE) && sw_pending && !db_old_pending &&
      (!turn_hw || (err_grant == '0));
  assign start_hw = sweep_done && (state == E_IDLE) && !start_sw && (err_grant != '0);
  assign err_pop = start_hw ? err_grant : '0;

  // TABLE READ PORT
  // The query read goes first because QP_INFO must be loaded before the next
  // APB access can read it. The engine and the doorbells retry a cycle later.
  assign eng_read = (state == E_READ) && !query_valid;
  assign rq_grant = rq_req && !query_valid && (state != E_READ) && sweep_done;
  assign table_re = query_valid || eng_read || rq_grant;

  always_comb begin
    if (query_valid) begin
      table_raddr = query_qpn[TW-1:0];
    end else if (state == E_READ) begin
      table_raddr = cur_qpn[TW-1:0];
    end else begin
      table_raddr = rq_qpn[TW-1:0];
    end
  end

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH($bits(entry_t))
  ) u_table (
      .clk  (clk),
      .re   (table_re),
      .raddr(table_raddr),
      .rdata(table_rdata),
      .we   (table_we),
      .waddr(table_waddr),
      .wdata(table_wdata)
  );

  assign table_gen = table_rdata.gen;

  // QP QUERY
  logic query_q;
  logic query_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      query_q    <= 1'b0;
      query_live <= 1'b0;
      info_state <= QPS_NONE;
      info_gen   <= '0;
    end else begin
      query_q    <= query_valid;
      query_live <= sweep_done && (32'(query_qpn) < QPS);
      if (query_q) begin
        info_state <= query_live ? table_rdata.state : QPS_NONE;
        info_gen   <= query_live ? table_rdata.gen : '0;
      end
    end
  end

  // TRANSITION CHECK
  assign check_entry = table_rdata;
  always_comb begin
    check_state = next_state(run_sw ? cmd_q.op : CMD_QP_ERROR, check_entry.state, target);
    if (run_sw) begin
      check_ok  = legal(cmd_q.op, check_entry.state, target);
      check_gen = (cmd_q.op == CMD_QP_ATTR) ? check_entry.gen : check_entry.gen + GEN_W'(1);
    end else begin
      check_ok = (check_entry.gen == cur_gen) && (check_entry.state != QPS_ERROR) &&
          (check_entry.state != QPS_NONE);
      check_gen = check_entry.gen;
    end
  end

  always_comb begin
    table_we = 1'b0;
    table_waddr = cur_qpn[TW-1:0];
    table_wdata = '{state: check_state, gen: check_gen};
    if (!sweep_done) begin
      table_we = 1'b1;
      table_waddr = sweep_idx;
      table_wdata = '{state: QPS_NONE, gen: '0};
    end else if (state == E_CHECK && check_ok && run_sw) begin
      table_we = 1'b1;
    end else if (state == E_ISSUE && finish && !run_sw) begin
      // A hardware error shows in QP_INFO only once its run is done, together with QP_ERR.
      table_we = 1'b1;
      table_wdata = '{state: QPS_ERROR, gen: cur_gen};
    end
  end

  // COMMAND PORTS
  assign port_valid = valid_q;
  assign port_cmd = cmd_q;
  assign port_waiting = (state == E_ISSUE) ? ~done_q : '0;
  assign done_now = done_q | port_done;
  assign finish = (state == E_ISSUE) && ((valid_q & ~port_ready) == '0) && (&done_now);

  // ARGUMENT CAPTURE
  // The command can start long after its CMD write, behind a hardware error
  // run or an older doorbell, so its arguments are taken with the write.
  always_ff @(posedge clk) begin
    if (cmd_write && !busy) begin
      for (int word = 0; word < ARG_WORDS; word++) begin
        sw_args[word] <= args[word];
      end
    end
  end

  // ENGINE
  assign sw_cmd = build_cmd(sw_op, sw_index, sw_args);
  assign sw_fits = in_range(
      sw_op, sw_index, sw_cmd.cfg.peer, sw_cmd.cfg.send_cq, sw_cmd.cfg.recv_cq
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= E_IDLE;
      sw_pending <= 1'b0;
      sw_op      <= CMD_NOP;
      sw_index   <= '0;
      run_sw     <= 1'b0;
      turn_hw    <= 1'b0;
      epoch      <= 1'b0;
      result     <= RES_OK;
      result_gen <= '0;
      valid_q    <= '0;
      done_q     <= '0;
      err_record <= 1'b0;
      err_last   <= '0;
      err_qpn    <= '0;
      err_status <= ST_OK;
      cur_qpn    <= '0;
      cur_gen    <= '0;
      cur_status <= ST_OK;
      target     <= QPS_NONE;
      cmd_q      <= '0;
    end else begin
      err_record <= 1'b0;

      case (state)
        E_IDLE: begin
          if (start_sw) begin
            run_sw  <= 1'b1;
            turn_hw <= 1'b1;
            cmd_q   <= sw_cmd;
            target  <= qp_state_e'(sw_args[0][2:0]);
            cur_qpn <= sw_index[QPN_W-1:0];
            case (sw_op)
              CMD_QP_CREATE, CMD_QP_MODIFY, CMD_QP_DESTROY, CMD_QP_ATTR: begin
                if (sw_fits) begin
                  state <= E_READ;
                end else begin
                  sw_pending <= 1'b0;
                  result     <= RES_INDEX;
                  result_gen <= '0;
                end
              end
              CMD_MR_WRITE, CMD_PEER_WRITE, CMD_CQ_WRITE: begin
                if (sw_fits) begin
                  state   <= E_ISSUE;
                  valid_q <= '1;
                  done_q  <= '0;
                end else begin
                  sw_pending <= 1'b0;
                  result     <= RES_INDEX;
                  result_gen <= '0;
                end
              end
              CMD_NOP: begin
                sw_pending <= 1'b0;
                result     <= RES_OK;
                result_gen <= '0;
              end
              default: begin
                sw_pending <= 1'b0;
                result     <= RES_STATE;
                result_gen <= '0;
              end
            endcase
          end else if (start_hw) begin
            run_sw     <= 1'b0;
            turn_hw    <= 1'b0;
            err_last   <= grant_idx;
            cur_qpn    <= err_pick.qpn;
            cur_gen    <= err_pick.gen;
            cur_status <= err_pick.status;
            target     <= QPS_ERROR;
            if (32'(err_pick.qpn) < QPS) begin
              state <= E_READ;
            end
          end
        end

        E_READ: begin
          if (eng_read) begin
            state <= E_CHECK;
          end
        end

        E_CHECK: begin
          if (check_ok) begin
            state   <= E_ISSUE;
            valid_q <= '1;
            done_q  <= '0;
            if (run_sw) begin
              cmd_q.gen       <= check_gen;
              cmd_q.cfg.state <= check_state;
            end else begin
              cmd_q           <= '0;
              cmd_q.op        <= CMD_QP_ERROR;
              cmd_q.qpn       <= cur_qpn;
              cmd_q.gen       <= check_gen;
              cmd_q.cfg.state <= QPS_ERROR;
            end
          end else begin
            state <= E_IDLE;
            if (run_sw) begin
              sw_pending <= 1'b0;
              result     <= RES_STATE;
              result_gen <= check_entry.gen;
            end
          end
        end

        E_ISSUE: begin
          valid_q <= valid_q & ~port_ready;
          done_q  <= done_now;
          if (finish) begin
            state <= E_IDLE;
            if (run_sw) begin
              sw_pending <= 1'b0;
              result     <= RES_OK;
              result_gen <= cmd_q.gen;
            end else begin
              err_record <= 1'b1;
              err_qpn    <= cur_qpn;
              err_status <= cur_status;
            end
          end
        end

        default: begin
          state <= E_IDLE;
        end
      endcase

      // A write while busy reports result 2 even when the running command
      // finishes in the same cycle, so software can tell the write was lost.
      if (cmd_write) begin
        if (busy) begin
          result <= RES_BUSY;
        end else begin
          sw_pending <= 1'b1;
          sw_op      <= cmd_op;
          sw_index   <= cmd_index;
          epoch      <= !epoch;
        end
      end
    end
  end

endmodule
