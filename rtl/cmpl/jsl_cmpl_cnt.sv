// Counter pipeline of the completion tracker: opens and byte accounting.
module jsl_cmpl_cnt
  import jsl_pkg::*;
  import jsl_cmpl_pkg::*;
#(
    parameter int CNTS = CNT_NUM
) (
    input  logic                      clk,
    input  logic                      rst_n,
    output logic                      init_done,
    input  logic                      go,
    // verdicts
    input  logic                      verdict_valid,
    // Only the fields that open a receive message are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  verdict_t                  verdict_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      verdict_hold,
    // send opens and byte events
    input  logic                      msgopen_valid,
    output logic                      msgopen_ready,
    input  msgopen_t                  msgopen_data,
    input  logic                      bytes_valid,
    output logic                      bytes_ready,
    input  bytes_t                    bytes_data,
    // counter information for retirement
    output logic                      info_we,
    output logic      [CNT_IDX_W-1:0] info_waddr,
    output cnt_info_t                 info_wdata,
    // window events
    output logic                      win_valid,
    input  logic                      win_ready,
    output win_ev_t                   win_data,
    // write errors
    output logic                      err_valid,
    output qp_err_t                   err_data,
    // refused READ_RESP verdicts taken, and refusals that reach no open Read
    output logic                      refuse_in,
    output logic                      refuse_void
);

  localparam int CAW = $clog2(CNTS);
  localparam int VQ_DEPTH = 32;
  localparam int VQ_CW = $clog2(VQ_DEPTH + 5);
  localparam int WQ_DEPTH = 8;
  localparam int WQ_CW = $clog2(WQ_DEPTH + 1);

  typedef struct packed {
    cnt_ev_t   ev;
    cnt_info_t info;
  } open_t;

  // INIT SWEEP
  logic [CAW:0] sweep_addr;
  logic sweeping;

  assign sweeping  = (sweep_addr != (CAW + 1)'(CNTS));
  assign init_done = !sweeping;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_addr <= '0;
    end else if (sweeping) begin
      sweep_addr <= sweep_addr + 1'b1;
    end
  end

  // VERDICT QUEUE
  logic vq_push;
  open_t vq_in;
  // Only the checker reads this, because the hold threshold keeps the queue from filling.
  /* verilator lint_off UNUSEDSIGNAL */
  logic vq_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic vq_valid;
  logic vq_pop;
  open_t vq_head;
  logic [VQ_CW-1:0] vq_count;

  logic vq_open;
  logic vq_refuse;

  // A READ_RESP refused for protection with a live read tag fails its Read.
  assign vq_open = (verdict_data.kind == CTX_PKT) && (verdict_data.decision == VD_ACCEPT) &&
      verdict_data.msg_open;
  assign vq_refuse = (verdict_data.kind == CTX_PKT) && (verdict_data.decision == VD_DROP) &&
      (verdict_data.desc.th.opcode == OP_READ_RESP) && (verdict_data.nack == NACK_PROT) &&
      (verdict_data.cause != DROP_READ_TAG);
  assign vq_push = verdict_valid && (vq_open || vq_refuse);
  assign refuse_in = verdict_valid && vq_refuse;
  assign verdict_hold = (vq_count >= VQ_CW'(VQ_DEPTH - VERDICT_SLACK - 2)) || !go;

  always_comb begin
    vq_in               = '0;
    vq_in.ev.kind       = vq_refuse ? CEV_REFUSE : CEV_RX_OPEN;
    vq_in.ev.cnt_idx    = verdict_data.cnt_idx;
    vq_in.ev.qpn        = verdict_data.qpn;
    vq_in.ev.gen        = verdict_data.gen;
    vq_in.ev.opcode     = verdict_data.desc.th.opcode;
    vq_in.ev.mlen       = verdict_data.desc.th.mlen;
    vq_in.info.opcode   = verdict_data.desc.th.opcode;
    vq_in.info.msn      = verdict_data.desc.th.msn;
    vq_in.info.mlen     = verdict_data.desc.th.mlen;
    vq_in.info.imm      = verdict_data.desc.th.imm;
    vq_in.info.recv_idx = verdict_data.desc.th.recv_idx;
    vq_in.info.rdjob    = verdict_data.rdjob;
  end

  jsl_ram_fifo #(
      .T    (open_t),
      .DEPTH(VQ_DEPTH)
  ) u_vq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(vq_push),
      .push_data (vq_in),
      .pop_valid (vq_valid),
      .pop_ready (vq_pop),
      .pop_data  (vq_head),
      .count     (vq_count)
  );

  assign vq_push_ready = (vq_count < VQ_CW'(VQ_DEPTH));

  // ARBITRATION
  logic s1_valid;
  cnt_ev_t s1_ev;
  logic [WQ_CW-1:0] wq_count;
  logic room;
  logic issue;
  cnt_ev_t issue_ev;

  // Verdict opens go first so that a byte event never overtakes the open of
  // its own message.
  assign room = go && (WQ_CW'(wq_count) + WQ_CW'(s1_valid) < WQ_CW'(WQ_DEPTH));
  assign vq_pop = room && vq_valid;
  assign msgopen_ready = room && !vq_valid;
  assign bytes_ready = room && !vq_valid && !msgopen_valid;
  assign issue = vq_pop || (msgopen_valid && msgopen_ready) || (bytes_valid && bytes_ready);

  always_comb begin
    issue_ev   = '0;
    info_we    = 1'b0;
    info_waddr = '0;
    info_wdata = '0;
    if (vq_valid) begin
      issue_ev   = vq_head.ev;
      info_we    = vq_pop && (vq_head.ev.kind == CEV_RX_OPEN);
      info_waddr = vq_head.ev.cnt_idx;
      info_wdata = vq_head.info;
    end else if (msgopen_valid) begin
      issue_ev.kind      = CEV_TX_OPEN;
      issue_ev.cnt_idx   = msgopen_data.cnt_idx;
      issue_ev.qpn       = msgopen_data.qpn;
      issue_ev.gen       = msgopen_data.gen;
      issue_ev.opcode    = msgopen_data.opcode;
      issue_ev.mlen      = msgopen_data.len;
      issue_ev.status    = msgopen_data.status;
      issue_ev.mark      = msgopen_data.mark;
      info_we            = msgopen_ready && !msgopen_data.mark;
      info_waddr         = msgopen_data.cnt_idx;
      info_wdata.opcode  = msgopen_data.opcode;
      info_wdata.msn     = msgopen_data.msn;
      info_wdata.mlen    = msgopen_data.len;
      info_wdata.wr_id   = msgopen_data.wr_id;
      info_wdata.wqe_idx = msgopen_data.wqe_idx;
    end else begin
      issue_ev.kind      = CEV_BYTES;
      issue_ev.cnt_idx   = bytes_data.cnt_idx;
      issue_ev.qpn       = bytes_data.qpn;
      issue_ev.gen       = bytes_data.gen;
      issue_ev.bytes     = bytes_data.bytes;
      issue_ev.err       = bytes_data.err;
      issue_ev.send_side = bytes_data.send_side;
    end
  end

  // COUNTER RAM
  logic dyn_we;
  logic [CAW-1:0] dyn_waddr;
  cnt_dyn_t dyn_wdata;
  cnt_dyn_t dyn_rdata;
  logic last_we;
  logic [CAW-1:0] last_waddr;
  cnt_dyn_t last_wdata;

  jsl_ram_1r1w #(
      .DEPTH(CNTS),
      .WIDTH($bits(cnt_dyn_t))
  ) u_dyn (
      .clk  (clk),
      .re   (issue),
      .raddr(CAW'(issue_ev.cnt_idx)),
      .rdata(dyn_rdata),
      .we   (dyn_we),
      .waddr(dyn_waddr),
      .wdata(dyn_wdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      last_we  <= 1'b0;
    end else begin
      s1_valid <= issue;
      last_we  <= dyn_we;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_ev <= issue_ev;
    end
    last_waddr <= dyn_waddr;
    last_wdata <= dyn_wdata;
  end

  // MODIFY STAGE
  cnt_dyn_t cur;
  cnt_dyn_t upd;
  logic [31:0] sum;
  logic win_push;
  win_ev_t win_ev;
  logic match;
  logic refuse_miss;

  assign cur   = (last_we && (last_waddr == CAW'(s1_ev.cnt_idx))) ? last_wdata : dyn_rdata;
  assign sum   = cur.count + 32'(s1_ev.bytes);
  assign match = cur.open && (cur.qpn == s1_ev.qpn) && (cur.gen == s1_ev.gen);

  always_comb begin
    upd          = cur;
    win_push     = 1'b0;
    win_ev       = '0;
    err_valid    = 1'b0;
    err_data     = '0;
    refuse_miss  = 1'b0;
    win_ev.qpn   = s1_ev.qpn;
    win_ev.gen   = s1_ev.gen;
    win_ev.slot  = s1_ev.cnt_idx[2:0];
    win_ev.chunk = CHUNK_W'(s1_ev.cnt_idx >> 3);
    case (s1_ev.kind)
      CEV_RX_OPEN: begin
        upd.open    = 1'b1;
        upd.qpn     = s1_ev.qpn;
        upd.gen     = s1_ev.gen;
        upd.mlen    = s1_ev.mlen;
        upd.count   = '0;
        upd.done    = (s1_ev.mlen == '0) || (s1_ev.opcode == OP_READ_REQ);
        win_push    = 1'b1;
        win_ev.kind = WEV_OPEN;
        win_ev.dir  = DIR_RECV;
        win_ev.data = upd.done;
        win_ev.cqe  = (s1_ev.opcode == OP_SEND) || (s1_ev.opcode == OP_WRITE_IMM);
      end
      CEV_TX_OPEN: begin
        if (s1_ev.mark) begin
          // a failed payload read puts its status on the open message, if still open
          if (match) begin
            upd.done      = 1'b1;
            win_push      = 1'b1;
            win_ev.kind   = WEV_DONE;
            win_ev.dir    = DIR_SEND;
            win_ev.err    = 1'b1;
            win_ev.status = s1_ev.status;
          end
        end else begin
          upd.open = 1'b1;
          upd.qpn = s1_ev.qpn;
          upd.gen = s1_ev.gen;
          upd.mlen = s1_ev.mlen;
          upd.count = '0;
          upd.done = (s1_ev.mlen == '0) || (s1_ev.opcode != OP_READ_REQ) || (s1_ev.status != ST_OK);
          win_push = 1'b1;
          win_ev.kind = WEV_OPEN;
          win_ev.dir = DIR_SEND;
          win_ev.data = upd.done;
          win_ev.cqe = 1'b1;
          win_ev.err = (s1_ev.status != ST_OK);
          win_ev.status = s1_ev.status;
        end
      end
      CEV_REFUSE: begin
        if (match && !cur.done) begin
          upd.done      = 1'b1;
          win_push      = 1'b1;
          win_ev.kind   = WEV_DONE;
          win_ev.dir    = DIR_SEND;
          win_ev.err    = 1'b1;
          win_ev.status = ST_LOCAL_PROT;
        end else begin
          refuse_miss = 1'b1;
        end
      end
      default: begin
        if (match && !cur.done) begin
          upd.count = sum;
          if (s1_ev.err || (sum == cur.mlen)) begin
            upd.done      = 1'b1;
            win_push      = 1'b1;
            win_ev.kind   = WEV_DONE;
            win_ev.dir    = s1_ev.send_side ? DIR_SEND : DIR_RECV;
            win_ev.err    = s1_ev.err;
            win_ev.status = ST_LOCAL_HOST;
          end
          if (s1_ev.err) begin
            err_valid       = s1_valid;
            err_data.qpn    = s1_ev.qpn;
            err_data.gen    = s1_ev.gen;
            err_data.status = ST_LOCAL_HOST;
          end
        end
      end
    endcase
  end

  always_comb begin
    if (sweeping) begin
      dyn_we    = 1'b1;
      dyn_waddr = CAW'(sweep_addr);
      dyn_wdata = '0;
    end else begin
      dyn_we    = s1_valid;
      dyn_waddr = CAW'(s1_ev.cnt_idx);
      dyn_wdata = upd;
    end
  end

  assign refuse_void = s1_valid && refuse_miss;

  // WINDOW EVENT QUEUE
  // Only the checker reads this, because the issue credit keeps the queue from filling.
  /* verilator lint_off UNUSEDSIGNAL */
  logic wq_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  jsl_fifo #(
      .T    (win_ev_t),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s1_valid && win_push),
      .push_ready(wq_push_ready),
      .push_data (win_ev),
      .pop_valid (win_valid),
      .pop_ready (win_ready),
      .pop_data  (win_data),
      .count     (wq_count)
  );

endmodule
