// Commit decision and new receive state of one operation.
module jsl_qp_ctx_mod
  import jsl_pkg::*;
  import jsl_qp_ctx_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_pipe_t                  op,              // the caller addresses the QP
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctx_dyn_t                   dyn,
    input  ctx_flags_t                 flags,
    input  cmd_op_e                    cmd_op,
    input  logic       [    GEN_W-1:0] cmd_gen,
    input  qp_state_e                  cmd_state,
    input  logic       [    PSN_W-1:0] cmd_recv_psn,
    input  logic                       chk_valid,
    input  chk_rsp_t                   chk_rsp,
    input  logic                       psn_new,
    input  logic                       psn_dup,
    input  logic                       psn_pool_empty,
    input  logic       [    PSN_W-1:0] psn_cum,
    input  logic       [    PSN_W-1:0] psn_high,
    input  logic                       psn_bmp_valid,
    input  logic       [BMP_IDX_W-1:0] psn_bmp,
    input  logic                       psn_nacked,
    input  logic       [   TICK_W-1:0] psn_tick,
    input  logic                       psn_gap_nack,
    input  logic                       psn_gap_due,
    input  logic                       psn_gap_start,
    input  logic       [   LEFT_W-1:0] psn_gap_left,
    input  logic       [   LEFT_W-1:0] psn_gap_span,
    input  logic                       chunk_valid,     // a chunk this QP may take
    input  chunk_t                     chunk_data,
    input  logic                       pool_short,
    input  logic                       rdjob_valid,
    input  rdjob_t                     rdjob_data,
    output decision_e                  decision,
    output drop_e                      cause,
    output nack_e                      nack,
    output logic       [    PSN_W-1:0] nack_psn,
    output logic                       gap_wait,
    output logic                       gap_start,
    output logic       [   LEFT_W-1:0] gap_left,
    output logic                       psn_commit,
    output logic                       psn_release,
    output logic                       chunk_pop,
    output logic                       chunk_refused,
    output logic                       rdjob_pop,
    output ctx_dyn_t                   dyn_new,
    output logic                       msg_write,
    output logic                       msg_open,
    output logic       [CNT_IDX_W-1:0] cnt_idx,
    output logic       [         63:0] haddr,
    output logic                       credit_moved,
    output rdjob_t                     rdjob,
    output logic       [    GEN_W-1:0] gen,
    output logic                       chunk_free,
    output chunk_t                     chunk_freed,
    output logic                       fatal,
    output status_e                    err_status
);

  opcode_e opcode;
  logic [2:0] slot;
  logic is_pkt;
  logic prot_fail;
  logic accept_tracked;
  logic psn_checked;
  nack_e drop_nack;
  logic gap_check;
  logic gap_fire;
  logic abandon;
  logic retired;
  logic [MSG_WIN-1:0] open_left;

  assign opcode = op.desc.th.opcode;
  assign is_pkt = op.valid && (op.kind == CTX_PKT);
  assign slot   = (op.kind == CTX_RETIRE) ? op.op.msn[2:0] : op.desc.th.msn[2:0];

  // CHECKS IN COMMIT ORDER
  always_comb begin
    decision  = VD_ACCEPT;
    cause     = DROP_NONE;
    prot_fail = 1'b0;
    if (is_pkt) begin
      if (!op.in_range) begin
        cause = DROP_QPN_RANGE;
      end else if (!flags.state_ok) begin
        cause = DROP_QP_STATE;
      end else if (!flags.gen_ok) begin
        cause = DROP_GEN;
      end else if (!flags.peer_ok) begin
        cause = DROP_SRC;
      end else if (flags.control) begin
        cause = DROP_NONE;
      end else if (!flags.tracked) begin
        cause = DROP_OPCODE_ROLE;
      end else if (psn_dup) begin
        cause = DROP_DUPLICATE;
      end else if (!psn_new) begin
        cause = DROP_PSN_WINDOW;
      end else if (flags.opcode_bad) begin
        cause = DROP_OPCODE_ROLE;
      end else if (flags.range_bad) begin
        cause = DROP_MSG_RANGE;
      end else if (flags.mtu_bad) begin
        cause = DROP_PAY_MTU;
      end else if (!chk_valid || !chk_rsp.ok) begin
        prot_fail = 1'b1;
        cause = (chk_valid && (chk_rsp.cause != DROP_NONE)) ? chk_rsp.cause : DROP_KEY;
      end else if ((opcode == OP_SEND) && flags.rq_empty) begin
        cause = DROP_RQ_EMPTY;
      end else if ((opcode == OP_SEND) && flags.overrun) begin
        cause = DROP_RQ_OVERRUN;
      end else if (psn_pool_empty) begin
        cause = DROP_BMP_POOL;
      end else if (flags.window_op && (flags.msn_out ||
                   (!flags.slot_open && !dyn.chunk_valid && !chunk_valid))) begin
        cause = DROP_MSG_WINDOW;
      end else if (flags.window_op && flags.slot_open && flags.len_bad) begin
        cause = DROP_MSG_LEN;
      end else if ((opcode == OP_READ_REQ) && (flags.jobs_full || !rdjob_valid)) begin
        cause = DROP_READ_JOBS;
      end
      if (cause == DROP_DUPLICATE) begin
        decision = VD_DUP;
      end else if (cause != DROP_NONE) begin
        decision = VD_DROP;
      end
    end
  end

  assign accept_tracked = is_pkt && (cause == DROP_NONE) && flags.tracked && !flags.control;
  assign psn_checked = is_pkt && op.in_range && flags.state_ok && flags.gen_ok && flags.peer_ok &&
      flags.tracked && !flags.control;

  // NACK CODE
  always_comb begin
    drop_nack = NACK_NONE;
    if (prot_fail) begin
      drop_nack = NACK_PROT;
    end else begin
      case (cause)
        DROP_OPCODE_ROLE, DROP_MSG_RANGE, DROP_PAY_MTU, DROP_MSG_LEN, DROP_RQ_OVERRUN:
        drop_nack = NACK_INVALID;
        DROP_BMP_POOL, DROP_MSG_WINDOW, DROP_READ_JOBS: drop_nack = NACK_RESOURCE;
        DROP_RQ_EMPTY: drop_nack = NACK_RNR;
        default: drop_nack = NACK_NONE;
      endcase
    end
  end

  // LOSS DECISION
  // Every packet that reaches the PSN check and every live timer probe looks at
  // the age of the oldest hole. An operation that commits nothing, or a packet
  // whose verdict already carries another NACK, leaves the hole to the next one.
  assign gap_check = (psn_checked && !accept_tracked && (drop_nack == NACK_NONE)) ||
      (op.valid && op.in_range && (op.kind == CTX_PROBE) && flags.op_live);
  assign gap_fire = accept_tracked ? psn_gap_nack : (gap_check && psn_gap_due);

  assign nack = gap_fire ? NACK_GAP : drop_nack;

  assign nack_psn = !gap_fire ? op.desc.th.psn : accept_tracked ? psn_cum : dyn.cum;
  assign chunk_refused = is_pkt && (cause == DROP_MSG_WINDOW) && !flags.msn_out;
  assign fatal = is_pkt && ((drop_nack == NACK_PROT) || (drop_nack == NACK_INVALID));
  assign err_status = (drop_nack == NACK_INVALID) ? ST_REMOTE_INV :
                      (opcode == OP_READ_RESP) ? ST_LOCAL_PROT : ST_REMOTE_PROT;

  // NEW STATE
  always_comb begin
    dyn_new      = dyn;
    psn_commit   = 1'b0;
    chunk_pop    = 1'b0;
    rdjob_pop    = 1'b0;
    msg_write    = 1'b0;
    msg_open     = 1'b0;
    cnt_idx      = '0;
    haddr        = '0;
    credit_moved = 1'b0;
    retired      = 1'b0;
    rdjob        = op.op.rdjob;
    abandon      = 1'b0;
    open_left    = dyn.open & ~(MSG_WIN'(1) << slot);

    if (accept_tracked) begin
      psn_commit         = 1'b1;
      dyn_new.cum        = psn_cum;
      dyn_new.high       = psn_high;
      dyn_new.bmp_valid  = psn_bmp_valid;
      dyn_new.bmp        = psn_bmp;
      dyn_new.gap_nacked = psn_nacked;
      dyn_new.gap_tick   = psn_tick;
      haddr              = chk_rsp.haddr;
      if (flags.window_op) begin
        if (!flags.slot_open) begin
          dyn_new.open[slot] = 1'b1;
          msg_write = 1'b1;
          msg_open = 1'b1;
          if (!dyn.chunk_valid) begin
            chunk_pop           = 1'b1;
            dyn_new.chunk_valid = 1'b1;
            dyn_new.chunk       = chunk_data;
          end
        end
        cnt_idx = {dyn_new.chunk, slot};
      end
      if (opcode == OP_READ_REQ) begin
        rdjob_pop       = 1'b1;
        rdjob           = rdjob_data;
        dyn_new.rd_held = dyn.rd_held + 4'd1;
        // a zero-length Read sends no READ_RESP, so it never counts against max_rd
        if (op.desc.th.mlen != '0) begin
          dyn_new.rd_count = dyn.rd_count + 3'd1;
        end
      end
    end

    // A refused READ_RESP also names its Read, so the requester can fail it.
    if (is_pkt && (opcode == OP_READ_RESP)) begin
      cnt_idx = chk_rsp.cnt_idx;
    end

    if (gap_fire && !accept_tracked) begin
      dyn_new.gap_nacked = 1'b1;
    end

    if (fatal) begin
      dyn_new.state = QPS_ERROR;
      abandon = 1'b1;
    end

    if (op.valid && op.in_range) begin
      case (op.kind)
        CTX_RETIRE: begin
          if (flags.op_live) begin
            dyn_new.head = op.op.msn + MSN_W'(1);
            dyn_new.open = open_left;
            retired      = 1'b1;
            if (op.op.opcode == OP_SEND) begin
              dyn_new.rq_ci = dyn.rq_ci + 16'd1;
            end
          end
        end
        CTX_JOB_FREE: begin
          if (flags.op_live) begin
            dyn_new.rd_held = dyn.rd_held - 4'd1;
          end
        end
        CTX_JOB_SENT: begin
          if (flags.op_live) begin
            dyn_new.rd_count = dyn.rd_count - 3'd1;
          end
        end
        CTX_RQ_POST: begin
          if (dyn.state != QPS_NONE) begin
            dyn_new.rq_pi = op.op.index[15:0];
          end
        end
        CTX_CMD: begin
          case (cmd_op)
            CMD_QP_CREATE: begin
              dyn_new.state    = QPS_RESET;
              dyn_new.gen      = cmd_gen;
              dyn_new.cum      = cmd_recv_psn;
              dyn_new.head     = '0;
              dyn_new.rq_pi    = '0;
              dyn_new.rq_ci    = '0;
              dyn_new.rd_count = '0;
              dyn_new.rd_held  = '0;
              dyn_new.lag      = '0;
              abandon          = 1'b1;
            end
            CMD_QP_MODIFY: begin
              dyn_new.state    = cmd_state;
              dyn_new.gen      = cmd_gen;
              dyn_new.rd_count = '0;
              dyn_new.rd_held  = '0;
              if (((cmd_state == QPS_RTR) && (dyn.state != QPS_RTR)) ||
                  (cmd_state == QPS_RESET)) begin
                dyn_new.cum  = cmd_recv_psn;
                dyn_new.head = '0;
                dyn_new.lag  = '0;
                abandon      = 1'b1;
              end
              if (cmd_state == QPS_RESET) begin
                dyn_new.rq_pi = '0;
                dyn_new.rq_ci = '0;
              end
              if (cmd_state == QPS_ERROR) begin
                abandon = 1'b1;
              end
            end
            CMD_QP_DESTROY: begin
              dyn_new.state    = QPS_NONE;
              dyn_new.gen      = cmd_gen;
              dyn_new.head     = '0;
              dyn_new.lag      = '0;
              dyn_new.rq_pi    = '0;
              dyn_new.rq_ci    = '0;
              dyn_new.rd_count = '0;
              dyn_new.rd_held  = '0;
              abandon          = 1'b1;
            end
            CMD_QP_ERROR: begin
              if (dyn.state != QPS_NONE) begin
                dyn_new.state = QPS_ERROR;
                abandon       = 1'b1;
              end
            end
            default: ;
          endcase
        end
        default: ;
      endcase
    end

    // RETURN POOL ENTRIES
    chunk_free  = 1'b0;
    chunk_freed = dyn.chunk;
    psn_release = abandon && dyn.bmp_valid;
    if (abandon) begin
      dyn_new.bmp_valid   = 1'b0;
      dyn_new.gap_nacked  = 1'b0;
      dyn_new.open        = '0;
      dyn_new.chunk_valid = 1'b0;
      dyn_new.lag         = '0;
      chunk_free          = dyn.chunk_valid;
    end else if (retired && (open_left == '0) && dyn.chunk_valid) begin
      dyn_new.chunk_valid = 1'b0;
      chunk_free          = 1'b1;
    end

    // CREDIT WHILE THE POOL IS SHORT
    // A holder of a receive chunk keeps its advertised credit, so its peer opens
    // nothing beyond the current window and the chunk comes back.
    if (retired) begin
      if (pool_short && dyn_new.chunk_valid) begin
        dyn_new.lag = dyn.lag + 4'd1;
      end else begin
        dyn_new.lag  = '0;
        credit_moved = 1'b1;
      end
    end
  end

  // The ACK generator arms its hole timer from these while the hole waits.
  assign gap_wait = dyn_new.bmp_valid && !dyn_new.gap_nacked &&
      (dyn_new.state inside {QPS_RTR, QPS_RTS});
  assign gap_start = accept_tracked && psn_gap_start && dyn_new.bmp_valid;
  assign gap_left = gap_start ? psn_gap_span : psn_gap_left;

  assign gen = (op.kind inside {CTX_PROBE, CTX_RETIRE, CTX_JOB_FREE, CTX_JOB_SENT}) ? op.op.gen :
      dyn_new.gen;

endmodule
