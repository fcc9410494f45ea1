// Packet checks made ahead of the commit, up to the first modify cycle.
module jsl_qp_ctx_flags
  import jsl_pkg::*;
  import jsl_qp_ctx_pkg::*;
#(
    parameter int ST_M1 = 5,
    parameter int ST_V  = 8
) (
    input  logic       clk,
    input  logic       rst_n,
    // Only the read stage, the peer stage and the first modify cycle are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_pipe_t  pipe      [ 1:ST_V],
    input  ctx_cfg_t   cfg_s1,
    input  ctx_cfg_t   cfg_q     [ 2:ST_V],
    input  ctx_msg_t   msg_e     [1:ST_M1],
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctx_peer_t  peer_rdata,
    input  ctx_dyn_t   m1_dyn,
    input  logic       mr_mark,              // the slot of an MR_WRITE, which marks the check
    output logic       req_valid,
    output chk_req_t   req,
    output ctx_flags_t m2_flags,
    output ctx_dyn_t   m2_dyn
);

  // PROTECTION CHECK REQUEST
  chk_req_t chk_req;
  logic chk_req_valid;

  always_comb begin
    logic [23:0] ring_mask;
    logic [63:0] slot_offset;
    ring_mask = ~(24'hFF_FFFF << cfg_s1.rq_log2);
    slot_offset = 64'(pipe[1].desc.th.recv_idx & ring_mask) << cfg_s1.rq_slot_log2;
    chk_req = '0;
    chk_req.qpn = pipe[1].qpn;
    chk_req.gen = pipe[1].desc.th.dgen;
    chk_req.pd = cfg_s1.pd;
    chk_req.rd_tag = pipe[1].desc.th.rd_tag;
    chk_req.mlen = pipe[1].desc.th.mlen;
    chk_req.len = 32'(pipe[1].desc.pay_len);
    case (pipe[1].desc.th.opcode)
      OP_SEND: begin
        chk_req.kind = CHK_SEND;
        chk_req.key  = cfg_s1.rq_lkey;
        chk_req.addr = cfg_s1.rq_base + slot_offset + 64'(pipe[1].desc.th.moff);
      end
      OP_READ_REQ: begin
        chk_req.kind = CHK_READ_REQ;
        chk_req.key  = pipe[1].desc.th.rkey;
        chk_req.addr = pipe[1].desc.th.va;
        chk_req.len  = pipe[1].desc.th.mlen;
      end
      OP_READ_RESP: begin
        chk_req.kind = CHK_READ_RESP;
        chk_req.addr = 64'(pipe[1].desc.th.moff);
      end
      default: begin
        chk_req.kind = CHK_WRITE;
        chk_req.key  = pipe[1].desc.th.rkey;
        chk_req.addr = pipe[1].desc.th.va + 64'(pipe[1].desc.th.moff);
      end
    endcase
    chk_req_valid = pipe[1].valid && (pipe[1].kind == CTX_PKT) && pipe[1].in_range &&
        is_tracked(pipe[1].desc.th.opcode);
    if (mr_mark) begin
      chk_req.kind  = CHK_MR_WRITE;
      chk_req_valid = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else begin
      req_valid <= chk_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    req <= chk_req;
  end

  // SOURCE AND STATIC CHECKS
  logic peer_ok_q[3:ST_M1];
  logic opcode_static_q[3:ST_M1];
  logic range_bad_q[3:ST_M1];
  logic mtu_bad_q[3:ST_M1];
  logic overrun_q[3:ST_M1];

  always_ff @(posedge clk) begin
    logic [32:0] msg_end;
    logic [32:0] slot_size;
    msg_end   = {1'b0, pipe[2].desc.th.moff} + 33'(pipe[2].desc.pay_len);
    slot_size = 33'd1 << cfg_q[2].rq_slot_log2;
    peer_ok_q[3] <= peer_rdata.valid && (peer_rdata.ipv6 == pipe[2].desc.ipv6) &&
                    (pipe[2].desc.ipv6 ? (peer_rdata.ip == pipe[2].desc.src_ip) : (peer_rdata.ip[31:0] == pipe[2].desc.src_ip[31:0]));
    opcode_static_q[3] <= (pipe[2].desc.th.opcode == OP_READ_REQ) && (pipe[2].desc.pay_len != '0);
    range_bad_q[3] <= msg_end > {1'b0, pipe[2].desc.th.mlen};
    mtu_bad_q[3] <= 14'(pipe[2].desc.pay_len) > (14'd1 << cfg_q[2].mtu_log2);
    overrun_q[3] <= (msg_end > slot_size) || ({1'b0, pipe[2].desc.th.mlen} > slot_size);
    for (int k = 4; k <= ST_M1; k++) begin
      peer_ok_q[k] <= peer_ok_q[k-1];
      opcode_static_q[k] <= opcode_static_q[k-1];
      range_bad_q[k] <= range_bad_q[k-1];
      mtu_bad_q[k] <= mtu_bad_q[k-1];
      overrun_q[k] <= overrun_q[k-1];
    end
  end

  // MODIFY, FIRST CYCLE
  ctx_flags_t m1_flags;

  always_comb begin
    opcode_e opcode;
    logic [MSN_W-1:0] msn_dist;
    logic [2:0] slot;
    opcode = pipe[ST_M1].desc.th.opcode;
    msn_dist = pipe[ST_M1].desc.th.msn - m1_dyn.head;
    slot = pipe[ST_M1].desc.th.msn[2:0];
    m1_flags = '0;
    m1_flags.peer_ok = peer_ok_q[ST_M1];
    m1_flags.tracked = is_tracked(opcode);
    m1_flags.control = is_control(opcode);
    m1_flags.window_op = is_window_op(opcode);
    m1_flags.state_ok = is_control(opcode) ?
        (m1_dyn.state == QPS_RTS) : (m1_dyn.state inside {QPS_RTR, QPS_RTS});
    m1_flags.gen_ok = pipe[ST_M1].desc.th.dgen == m1_dyn.gen;
    m1_flags.msn_out = msn_dist >= MSN_W'(MSG_WIN);
    m1_flags.slot_open = !m1_flags.msn_out && m1_dyn.open[slot];
    m1_flags.opcode_bad = opcode_static_q[ST_M1] ||
                          ((opcode == OP_READ_RESP) && (m1_dyn.state == QPS_RTR)) ||
                          (is_window_op(opcode) && m1_flags.slot_open &&
        (msg_e[ST_M1].opcode != opcode));
    m1_flags.range_bad = range_bad_q[ST_M1];
    m1_flags.mtu_bad = mtu_bad_q[ST_M1];
    m1_flags.overrun = overrun_q[ST_M1];
    m1_flags.rq_empty = (pipe[ST_M1].desc.th.recv_idx[15:0] - m1_dyn.rq_ci) >= (m1_dyn.rq_pi - m1_dyn.rq_ci);
    m1_flags.len_bad = msg_e[ST_M1].mlen != pipe[ST_M1].desc.th.mlen;
    m1_flags.jobs_full = m1_dyn.rd_count >= cfg_q[ST_M1].max_rd || m1_dyn.rd_held >= 4'(RD_HELD);
    case (pipe[ST_M1].kind)
      CTX_RETIRE:
      m1_flags.op_live = (pipe[ST_M1].op.gen == m1_dyn.gen) && (m1_dyn.state inside {QPS_RTR, QPS_RTS});
      CTX_JOB_FREE:
      m1_flags.op_live = (pipe[ST_M1].op.gen == m1_dyn.gen) && (m1_dyn.state != QPS_NONE) &&
                         (m1_dyn.rd_held != '0);
      CTX_JOB_SENT:
      m1_flags.op_live = (pipe[ST_M1].op.gen == m1_dyn.gen) && (m1_dyn.state != QPS_NONE) &&
                         (m1_dyn.rd_count != '0);
      // A probe armed before a command carries the old generation and still
      // checks the hole of the QP as it is now.
      CTX_PROBE: m1_flags.op_live = m1_dyn.state inside {QPS_RTR, QPS_RTS};
      default: m1_flags.op_live = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    m2_flags <= m1_flags;
    m2_dyn   <= m1_dyn;
  end

endmodule
