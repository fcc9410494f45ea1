// Control and status: APB registers, command engine, counters, interrupt.
module jsl_csr
  import jsl_pkg::*;
#(
    parameter int QPS   = QP_NUM,
    parameter int MRS   = MR_NUM,
    parameter int PEERS = PEER_NUM,
    parameter int CQS   = CQ_NUM
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          psel,
    input  logic                          penable,
    input  logic                          pwrite,
    input  logic             [APB_AW-1:0] paddr,
    input  logic             [APB_DW-1:0] pwdata,
    input  logic             [       3:0] pstrb,
    output logic             [APB_DW-1:0] prdata,
    output logic                          pready,
    output logic                          pslverr,
    output logic                          irq,
    output logic                          init_done,               // STATUS[0]
    output cfg_t                          cfg,
           jsl_cmd_if.engine              cmd      [  CMD_UNITS],
           jsl_stream_if.src              sq_db,                   // sq_db_t
           jsl_stream_if.src              op_rq,                   // ctx_op_t
           jsl_stream_if.src              cq_db,                   // cq_db_t
           jsl_event_if.dst               qp_err   [ERR_SOURCES],  // qp_err_t
           jsl_event_if.dst               cnt      [CNT_SOURCES],  // cnt_id_t
           jsl_bcast_if.dst               verdict,                 // verdict_t
           jsl_event_if.dst               cq_irq,                  // logic [CQ_W-1:0]
           jsl_event_if.dst               cqe_err  [ HOST_PORTS]   // cqe_err_t
);

  // ADDRESSES
  localparam logic [APB_AW-1:0] A_ID = 16'h0000;
  localparam logic [APB_AW-1:0] A_VERSION = 16'h0004;
  localparam logic [APB_AW-1:0] A_CTRL = 16'h0008;
  localparam logic [APB_AW-1:0] A_STATUS = 16'h000C;
  localparam logic [APB_AW-1:0] A_UDP_DPORT = 16'h0010;
  localparam logic [APB_AW-1:0] A_MAC_LO = 16'h0014;
  localparam logic [APB_AW-1:0] A_MAC_HI = 16'h0018;
  localparam logic [APB_AW-1:0] A_IP4 = 16'h001C;
  localparam logic [APB_AW-1:0] A_IP6_0 = 16'h0020;
  localparam logic [APB_AW-1:0] A_IP6_1 = 16'h0024;
  localparam logic [APB_AW-1:0] A_IP6_2 = 16'h0028;
  localparam logic [APB_AW-1:0] A_IP6_3 = 16'h002C;
  localparam logic [APB_AW-1:0] A_IP_TTL = 16'h0030;
  localparam logic [APB_AW-1:0] A_STEER_BIT = 16'h0034;
  localparam logic [APB_AW-1:0] A_ACK_COUNT = 16'h0038;
  localparam logic [APB_AW-1:0] A_ACK_DELAY = 16'h003C;
  localparam logic [APB_AW-1:0] A_US_CYCLES = 16'h0040;
  localparam logic [APB_AW-1:0] A_RX_RESERVE = 16'h0044;
  localparam logic [APB_AW-1:0] A_STRIKE_LIMIT = 16'h0048;
  localparam logic [APB_AW-1:0] A_PROBE_US = 16'h004C;
  localparam logic [APB_AW-1:0] A_IRQ_STATUS = 16'h0050;
  localparam logic [APB_AW-1:0] A_IRQ_ENABLE = 16'h0054;
  localparam logic [APB_AW-1:0] A_QP_ERR = 16'h0058;
  localparam logic [APB_AW-1:0] A_CQE_ERR = 16'h005C;
  localparam logic [APB_AW-1:0] A_CMD_ARG0 = 16'h0100;
  localparam logic [APB_AW-1:0] A_CMD = 16'h0180;
  localparam logic [APB_AW-1:0] A_CMD_STATUS = 16'h0184;
  localparam logic [APB_AW-1:0] A_SQ_DB = 16'h0200;
  localparam logic [APB_AW-1:0] A_RQ_DB = 16'h0204;
  localparam logic [APB_AW-1:0] A_CQ_DB = 16'h0208;
  localparam logic [APB_AW-1:0] A_QP_QUERY = 16'h0210;
  localparam logic [APB_AW-1:0] A_QP_INFO = 16'h0214;
  localparam logic [APB_AW-1:0] A_CNT_CLEAR = 16'h03FC;
  localparam logic [APB_AW-1:0] A_CNT0 = 16'h0400;

  localparam logic [31:0] ID_VALUE = 32'h4A53_4C31;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam int ARGS = 32;

  // APB PHASES
  logic access;
  logic wr;
  logic rd;
  logic [31:0] wmask;
  logic [APB_AW-1:0] addr;
  logic is_arg;
  logic is_cnt;
  logic mapped;
  logic db_wait;

  assign access = psel && penable;
  assign wr = access && pwrite && pready;
  assign rd = access && !pwrite && pready;
  assign wmask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign addr = paddr;
  assign is_arg = (addr[APB_AW-1:7] == A_CMD_ARG0[APB_AW-1:7]) && (addr[1:0] == 2'b00);
  assign is_cnt = (addr[APB_AW-1:8] == A_CNT0[APB_AW-1:8]) && (addr[1:0] == 2'b00);

  always_comb begin
    case (addr)
      A_ID, A_VERSION, A_CTRL, A_STATUS, A_UDP_DPORT, A_MAC_LO, A_MAC_HI, A_IP4, A_IP6_0,
      A_IP6_1, A_IP6_2, A_IP6_3, A_IP_TTL, A_STEER_BIT, A_ACK_COUNT, A_ACK_DELAY, A_US_CYCLES,
      A_RX_RESERVE, A_STRIKE_LIMIT, A_PROBE_US, A_IRQ_STATUS, A_IRQ_ENABLE, A_QP_ERR, A_CQE_ERR, A_CMD,
      A_CMD_STATUS, A_SQ_DB, A_RQ_DB, A_CQ_DB, A_QP_QUERY, A_QP_INFO, A_CNT_CLEAR: begin
        mapped = 1'b1;
      end
      default: begin
        mapped = is_arg || is_cnt;
      end
    endcase
  end

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // CONFIGURATION REGISTERS
  logic             enable;
  logic [     15:0] udp_dport;
  logic [     31:0] mac_lo;
  logic [     15:0] mac_hi;
  logic [     31:0] ip4;
  logic [     31:0] ip6                                             [   4];
  logic [      7:0] ip_ttl;
  logic [      5:0] steer_bit;
  logic [      7:0] ack_count;
  logic [     15:0] ack_delay;
  logic [      9:0] us_cycles;
  logic [CHUNK_W:0] rx_reserve;
  logic [      3:0] strike_limit;
  logic [     15:0] probe_us;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     31:0] wvalue;  // bit 30 is reserved in every register
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     31:0] args                                            [ARGS];
  logic [     31:0] updated;
  logic [     31:0] read_value;

  assign wvalue  = pwdata & wmask;
  assign updated = merge(read_value, pwdata, wmask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable       <= 1'b0;
      udp_dport    <= 16'd4791;
      mac_lo       <= '0;
      mac_hi       <= '0;
      ip4          <= '0;
      ip6          <= '{default: '0};
      ip_ttl       <= 8'd64;
      steer_bit    <= 6'd12;
      ack_count    <= 8'd8;
      ack_delay    <= 16'd768;
      us_cycles    <= 10'd384;
      rx_reserve   <= (CHUNK_W + 1)'(128);
      strike_limit <= 4'd4;
      probe_us     <= 16'd100;
    end else if (wr) begin
      case (addr)
        A_CTRL: enable <= updated[0];
        A_UDP_DPORT: udp_dport <= updated[15:0];
        A_MAC_LO: mac_lo <= updated;
        A_MAC_HI: mac_hi <= updated[15:0];
        A_IP4: ip4 <= updated;
        A_IP6_0: ip6[0] <= updated;
        A_IP6_1: ip6[1] <= updated;
        A_IP6_2: ip6[2] <= updated;
        A_IP6_3: ip6[3] <= updated;
        A_IP_TTL: ip_ttl <= updated[7:0];
        A_STEER_BIT: steer_bit <= updated[5:0];
        A_ACK_COUNT: ack_count <= updated[7:0];
        A_ACK_DELAY: ack_delay <= updated[15:0];
        A_US_CYCLES: us_cycles <= updated[9:0];
        A_RX_RESERVE: rx_reserve <= updated[CHUNK_W:0];
        A_STRIKE_LIMIT: strike_limit <= updated[3:0];
        A_PROBE_US: probe_us <= updated[15:0];
        default: begin
        end
      endcase
    end
  end

  assign cfg = '{
          enable: enable,
          udp_dport: udp_dport,
          local_mac: {mac_hi, mac_lo},
          local_ip4: ip4,
          local_ip6: {ip6[3], ip6[2], ip6[1], ip6[0]},
          ip_ttl: ip_ttl,
          steer_bit: steer_bit,
          ack_count: ack_count,
          ack_delay: ack_delay,
          us_cycles: us_cycles,
          rx_reserve: rx_reserve,
          strike_limit: strike_limit,
          probe_us: probe_us
      };

  // COMMAND ARGUMENTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      args <= '{default: '0};
    end else if (wr && is_arg) begin
      args[addr[6:2]] <= merge(args[addr[6:2]], pwdata, wmask);
    end
  end

  // COMMAND ENGINE
  logic sweep_done;
  logic busy;
  logic epoch;
  logic [3:0] cmd_result;
  logic [GEN_W-1:0] cmd_gen;
  qp_state_e info_state;
  logic [GEN_W-1:0] info_gen;
  logic old_pending;
  logic rq_req;
  logic [QPN_W-1:0] rq_qpn;
  logic rq_grant;
  logic [GEN_W-1:0] table_gen;
  logic [ERR_SOURCES-1:0] err_valid;
  qp_err_t err_data[ERR_SOURCES];
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QPS+5)-1:0] err_count[ERR_SOURCES];  // read by the bound checker
  logic [CMD_UNITS-1:0] port_waiting;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic err_record;
  logic [QPN_W-1:0] err_qpn;
  status_e err_status;
  logic [CMD_UNITS-1:0] port_valid;
  logic [CMD_UNITS-1:0] port_ready;
  logic [CMD_UNITS-1:0] port_done;
  cmd_t port_cmd;

  for (genvar s = 0; s < ERR_SOURCES; s++) begin : g_err
    assign err_valid[s] = qp_err[s].valid;
    assign err_data[s]  = qp_err[s].data;
  end

  for (genvar u = 0; u < CMD_UNITS; u++) begin : g_port
    assign cmd[u].valid = port_valid[u];
    assign cmd[u].cmd = port_cmd;
    assign port_ready[u] = cmd[u].ready;
    assign port_done[u] = cmd[u].done;
  end

  jsl_csr_cmd #(
      .QPS  (QPS),
      .MRS  (MRS),
      .PEERS(PEERS),
      .CQS  (CQS)
  ) u_cmd (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_write     (wr && (addr == A_CMD)),
      .cmd_op        (cmd_op_e'(wvalue[3:0])),
      .cmd_index     (wvalue[29:16]),
      .args          (args),
      .db_old_pending(old_pending),
      .sweep_done    (sweep_done),
      .busy          (busy),
      .epoch         (epoch),
      .result        (cmd_result),
      .result_gen    (cmd_gen),
      .query_valid   (wr && (addr == A_QP_QUERY)),
      .query_qpn     (wvalue[QPN_W-1:0]),
      .info_state    (info_state),
      .info_gen      (info_gen),
      .rq_req        (rq_req),
      .rq_qpn        (rq_qpn),
      .rq_grant      (rq_grant),
      .table_gen     (table_gen),
      .err_valid     (err_valid),
      .err_data      (err_data),
      .err_count     (err_count),
      .err_record    (err_record),
      .err_qpn       (err_qpn),
      .err_status    (err_status),
      .port_valid    (port_valid),
      .port_ready    (port_ready),
      .port_done     (port_done),
      .port_cmd      (port_cmd),
      .port_waiting  (port_waiting)
  );

  // DOORBELLS
  logic sq_room;
  logic rq_room;
  logic cq_room;

  jsl_csr_db #(
      .QPS(QPS),
      .CQS(CQS)
  ) u_db (
      .clk        (clk),
      .rst_n      (rst_n),
      .sweep_done (sweep_done),
      .busy       (busy),
      .epoch      (epoch),
      .old_pending(old_pending),
      .sq_write   (wr && (addr == A_SQ_DB)),
      .rq_write   (wr && (addr == A_RQ_DB)),
      .cq_write   (wr && (addr == A_CQ_DB)),
      .wdata      (wvalue[27:0]),
      .arm        (wvalue[31]),
      .sq_room    (sq_room),
      .rq_room    (rq_room),
      .cq_room    (cq_room),
      .rq_req     (rq_req),
      .rq_qpn     (rq_qpn),
      .rq_grant   (rq_grant),
      .table_gen  (table_gen),
      .sq_valid   (sq_db.valid),
      .sq_ready   (sq_db.ready),
      .sq_data    (sq_db.data),
      .rq_valid   (op_rq.valid),
      .rq_ready   (op_rq.ready),
      .rq_data    (op_rq.data),
      .cq_valid   (cq_db.valid),
      .cq_ready   (cq_db.ready),
      .cq_data    (cq_db.data)
  );

  // A doorbell that finds its queue full stretches the access instead of
  // being lost.
  always_comb begin
    db_wait = 1'b0;
    if (psel && penable && pwrite) begin
      case (paddr)
        A_SQ_DB: db_wait = !sq_room;
        A_RQ_DB: db_wait = !rq_room;
        A_CQ_DB: db_wait = !cq_room;
        default: db_wait = 1'b0;
      endcase
    end
  end

  assign pready = rst_n && !db_wait;

  // COUNTERS
  localparam int EVENTS = CNT_SOURCES + 2 + HOST_PORTS;
  localparam int EV_VERDICT = CNT_SOURCES;
  localparam int EV_QP_ERR = CNT_SOURCES + 1;
  localparam int EV_CQE_ERR = CNT_SOURCES + 2;

  logic     [    EVENTS-1:0] ev_valid;
  cnt_id_t                   ev_id      [    EVENTS];
  logic     [          31:0] cnt_data;
  logic     [HOST_PORTS-1:0] cqe_err_in;
  cqe_err_t                  cqe_err_at [HOST_PORTS];

  for (genvar s = 0; s < CNT_SOURCES; s++) begin : g_cnt
    assign ev_valid[s] = cnt[s].valid;
    assign ev_id[s]    = cnt[s].data;
  end

  assign ev_valid[EV_VERDICT] = verdict.valid && (verdict.data.kind == CTX_PKT);
  always_comb begin
    case (verdict.data.decision)
      VD_ACCEPT: ev_id[EV_VERDICT] = cnt_id_t'(CNT_RX_PKTS);
      VD_DUP: ev_id[EV_VERDICT] = cnt_id_t'(DROP_DUPLICATE);
      default: ev_id[EV_VERDICT] = cnt_id_t'(verdict.data.cause);
    endcase
  end
  assign ev_valid[EV_QP_ERR] = err_record;
  assign ev_id[EV_QP_ERR] = cnt_id_t'(CNT_QP_ERRORS);
  for (genvar p = 0; p < HOST_PORTS; p++) begin : g_cqe_err
    assign ev_valid[EV_CQE_ERR+p] = cqe_err[p].valid;
    assign ev_id[EV_CQE_ERR+p]    = cnt_id_t'(CNT_CQE_ERRORS);
    assign cqe_err_in[p]          = cqe_err[p].valid;
    assign cqe_err_at[p]          = cqe_err[p].data;
  end

  // Every verdict is taken in the cycle it arrives, so hold never rises.
  assign verdict.hold = 1'b0;

  jsl_csr_cnt #(
      .EVENTS(EVENTS)
  ) u_cnt (
      .clk      (clk),
      .rst_n    (rst_n),
      .ev_valid (ev_valid),
      .ev_id    (ev_id),
      .clear    (wr && (addr == A_CNT_CLEAR) && wvalue[0]),
      .read_id  (cnt_id_t'(addr[7:2])),
      .read_data(cnt_data)
  );

  // INTERRUPT AND ERROR RECORDS
  logic     [      2:0] irq_status;
  logic     [      2:0] irq_enable;
  logic                 qp_err_valid;
  logic     [QPN_W-1:0] qp_err_qpn;
  status_e              qp_err_status;
  logic                 cqe_err_valid;
  cqe_err_t             cqe_err_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status    <= '0;
      irq_enable    <= '0;
      qp_err_valid  <= 1'b0;
      qp_err_qpn    <= '0;
      qp_err_status <= ST_OK;
      cqe_err_valid <= 1'b0;
      cqe_err_last  <= '0;
    end else begin
      if (wr && addr == A_IRQ_ENABLE) begin
        irq_enable <= 3'(merge(32'(irq_enable), pwdata, wmask));
      end
      irq_status <= (irq_status & ~((wr && addr == A_IRQ_STATUS) ? wvalue[2:0] : 3'b000)) |
          {|cqe_err_in, err_record, cq_irq.valid};
      if (rd && addr == A_CQE_ERR) begin
        cqe_err_valid <= 1'b0;
      end
      // port 1 wins a tie
      for (int p = 0; p < HOST_PORTS; p++) begin
        if (cqe_err_in[p]) begin
          cqe_err_valid <= 1'b1;
          cqe_err_last  <= cqe_err_at[p];
        end
      end
      if (rd && addr == A_QP_ERR) begin
        qp_err_valid <= 1'b0;
      end
      if (err_record) begin
        qp_err_valid  <= 1'b1;
        qp_err_qpn    <= err_qpn;
        qp_err_status <= err_status;
      end
    end
  end

  assign irq = |(irq_status & irq_enable);
  assign init_done = sweep_done;

  // READ DATA
  always_comb begin
    read_value = '0;
    case (addr)
      A_ID: read_value = ID_VALUE;
      A_VERSION: read_value = VERSION_VALUE;
      A_CTRL: read_value = 32'(enable);
      A_STATUS: read_value = 32'(sweep_done);
      A_UDP_DPORT: read_value = 32'(udp_dport);
      A_MAC_LO: read_value = mac_lo;
      A_MAC_HI: read_value = 32'(mac_hi);
      A_IP4: read_value = ip4;
      A_IP6_0: read_value = ip6[0];
      A_IP6_1: read_value = ip6[1];
      A_IP6_2: read_value = ip6[2];
      A_IP6_3: read_value = ip6[3];
      A_IP_TTL: read_value = 32'(ip_ttl);
      A_STEER_BIT: read_value = 32'(steer_bit);
      A_ACK_COUNT: read_value = 32'(ack_count);
      A_ACK_DELAY: read_value = 32'(ack_delay);
      A_US_CYCLES: read_value = 32'(us_cycles);
      A_RX_RESERVE: read_value = 32'(rx_reserve);
      A_STRIKE_LIMIT: read_value = 32'(strike_limit);
      A_PROBE_US: read_value = 32'(probe_us);
      A_IRQ_STATUS: read_value = 32'(irq_status);
      A_IRQ_ENABLE: read_value = 32'(irq_enable);
      A_QP_ERR: read_value = {qp_err_valid, 7'd0, qp_err_status, 4'd0, qp_err_qpn};
      A_CQE_ERR: read_value = {cqe_err_valid, 7'd0, cqe_err_last.index, cqe_err_last.cq};
      A_CMD_STATUS: read_value = {16'd0, cmd_gen, cmd_result, 3'd0, busy};
      A_QP_INFO: read_value = {16'd0, info_gen, 5'd0, info_state};
      default: begin
        if (is_arg) begin
          read_value = args[addr[6:2]];
        end else if (is_cnt) begin
          read_value = cnt_data;
        end
      end
    endcase
  end

  assign prdata  = access ? read_value : '0;

  assign pslverr = access && pready && !mapped;

endmodule
