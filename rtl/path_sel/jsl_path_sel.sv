// Path selector with per-QP masks, exclusion and probes.
module jsl_path_sel
  import jsl_pkg::*;
#(
    parameter int QPS = QP_NUM
) (
    input logic                clk,
    input logic                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only the probe and strike fields are read
    input cfg_t                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
          jsl_cmd_if.unit      cmd,
          jsl_lookup_if.server path,       // path_req_t, path_rsp_t
          jsl_stream_if.dst    loss,       // loss_t
          jsl_bcast_if.dst     verdict,    // verdict_t
          jsl_stream_if.src    probe_pkt,  // tx_pkt_t
          jsl_stream_if.src    rate,       // rate_t
          jsl_event_if.src     cnt         // cnt_id_t
);

  localparam int QW = $clog2(QPS);
  localparam int PATH_KEY_W = 10;  // PSN bits in the path key
  localparam logic [11:0] HASH_MULT = 12'd1673;

  typedef logic [PATH_NUM-1:0][PATH_W-1:0] path_list_t;

  // usable paths in index order, shared by lookups and loss charging
  typedef struct packed {
    logic [PATH_W:0] count;
    path_list_t      list;
  } spread_t;

  typedef struct packed {
    qp_state_e                state;
    logic [GEN_W-1:0]         gen;
    logic [PEER_W-1:0]        peer;
    logic [WIRE_QPN_W-1:0]    rqpn;
    logic [GEN_W-1:0]         rgen;
    logic [PATH_NUM-1:0]      enabled;
    logic [PATH_NUM-1:0]      excluded;
    logic [PATH_NUM-1:0][3:0] strikes;
    logic [PATH_W-1:0]        probe_ptr;
    spread_t                  spread;
    spread_t                  old_spread;   // usable paths before the last change
    logic [PSN_W-1:0]         epoch;        // first PSN looked up after it
    logic                     lost_before;  // an older set was dropped while in use
    logic [PSN_W-1:0]         older_epoch;  // first PSN looked up under old_spread
  } qp_t;

  typedef enum logic [2:0] {
    OP_NONE,
    OP_CMD,
    OP_LOSS,
    OP_REINSTATE,
    OP_SCAN,
    OP_SWEEP
  } op_e;

  typedef struct packed {
    op_e                   kind;
    logic [QW-1:0]         qpn;
    logic [GEN_W-1:0]      gen;
    logic [PATH_KEY_W-1:0] key;
    logic [PSN_W-1:0]      psn;
    logic [PATH_W-1:0]     path;
    rate_kind_e            rate_kind;
  } op_t;

  typedef struct packed {
    op_e           kind;
    logic [QW-1:0] qpn;
    rate_kind_e    rate_kind;
  } late_op_t;

  // PATH FUNCTION
  // The multiplier was picked by a search over odd constants. At one PSN it
  // puts at most two of 32 consecutive QPs on a path, and one to three of 64
  // QPs at strides 1, 32, 33 and 64.
  function automatic logic [PATH_KEY_W-1:0] qpn_hash(logic [QPN_W-1:0] qpn);
    return PATH_KEY_W'((12'(qpn) * HASH_MULT) >> 2);
  endfunction

  // The low PSN bits are reversed into the top of the key, so every aligned
  // run of 32 PSNs takes all 32 top-bit values.
  function automatic logic [PATH_KEY_W-1:0] psn_key(logic [PSN_W-1:0] psn, logic [QPN_W-1:0] qpn);
    logic [PATH_KEY_W-1:0] reversed;
    for (int i = 0; i < PATH_KEY_W; i++) begin
      reversed[i] = psn[PATH_KEY_W-1-i];
    end
    return reversed ^ qpn_hash(qpn);
  endfunction

  // Scales the key by the path count, so an aligned run of 32 PSNs puts
  // either floor or ceil of 32/count packets on every usable path, and a run
  // of 1,024 floor or ceil of 1024/count.
  function automatic logic [PATH_W-1:0] pick(logic [PATH_KEY_W-1:0] key, spread_t spread,
                                             logic resend);
    logic [PATH_W:0] rank;
    rank = (PATH_W + 1)'(({{(PATH_W + 1) {1'b0}}, key} * {{PATH_KEY_W{1'b0}}, spread.count}) >> PATH_KEY_W);
    if (resend) begin
      rank = (rank + 1'b1 >= spread.count) ? '0 : rank + 1'b1;
    end
    return spread.list[rank[PATH_W-1:0]];
  endfunction

  function automatic logic sent_before(logic [PSN_W-1:0] psn, logic [PSN_W-1:0] epoch);
    logic [PSN_W-1:0] behind;
    behind = epoch - psn;
    return behind != '0 && !behind[PSN_W-1];
  endfunction

  // True when no PSN of the window can still be older than the epoch.
  function automatic logic window_past(logic [PSN_W-1:0] newest, logic [PSN_W-1:0] epoch);
    return (newest + 1'b1 - epoch) >= PSN_W'(WIN);
  endfunction

  function automatic logic [PATH_NUM-1:0] usable_of(logic [PATH_NUM-1:0] enabled,
                                                    logic [PATH_NUM-1:0] excluded);
    return ((enabled & ~excluded) != '0) ? (enabled & ~excluded) : enabled;
  endfunction

  // RESET SWEEP
  logic          sweeping;
  logic [QW-1:0] sweep_qpn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping  <= 1'b1;
      sweep_qpn <= '0;
    end else if (sweeping) begin
      sweep_qpn <= sweep_qpn + 1'b1;
      if (sweep_qpn == QW'(QPS - 1)) begin
        sweeping <= 1'b0;
      end
    end
  end

  // PIPELINE REGISTERS
  op_t                                  op_m;
  late_op_t                             op_p;
  late_op_t                             op_w;
  qp_t                                  qp_p;
  qp_t                                  qp_w;
  logic      [  PATH_NUM-1:0][PATH_W:0] prefix_w;
  logic      [  PATH_NUM-1:0]           usable_w;
  logic                                 probe_p;
  logic                                 probe_w;
  logic      [    PATH_W-1:0]           probe_path_p;
  logic      [    PATH_W-1:0]           probe_path_w;
  logic                                 rate_p;
  logic                                 rate_w;
  logic      [    PATH_W-1:0]           rate_path_p;
  logic      [    PATH_W-1:0]           rate_path_w;
  logic                                 cmd_busy;
  cmd_op_e                              cmd_op_q;
  logic      [     GEN_W-1:0]           cmd_gen_q;
  qp_state_e                            cmd_state_q;
  logic      [    PEER_W-1:0]           cmd_peer_q;
  logic      [WIRE_QPN_W-1:0]           cmd_rqpn_q;
  logic      [     GEN_W-1:0]           cmd_rgen_q;
  logic      [  PATH_NUM-1:0]           cmd_mask_q;

  // ISSUE
  logic                                 busy_qpn;
  logic                                 probe_room;
  logic                                 scan_active;
  logic      [        QW-1:0]           scan_qpn;
  logic                                 scan_issue;
  logic                                 reinstate_valid;
  logic      [        QW-1:0]           reinstate_qpn;
  logic      [     GEN_W-1:0]           reinstate_gen;
  logic      [    PATH_W-1:0]           reinstate_path;
  op_t                                  op_next;
  logic                                 cmd_take;
  logic                                 loss_take;
  logic                                 reinstate_take;

  logic                                 in_flight_m;
  logic                                 in_flight_p;
  logic                                 in_flight_w;

  function automatic logic in_flight(logic [QW-1:0] qpn);
    return (in_flight_m && op_m.qpn == qpn) || (in_flight_p && op_p.qpn == qpn) ||
        (in_flight_w && op_w.qpn == qpn);
  endfunction

  assign in_flight_m = op_m.kind != OP_NONE;
  assign in_flight_p = op_p.kind != OP_NONE;
  assign in_flight_w = op_w.kind != OP_NONE;

  always_comb begin
    op_next    = '0;
    cmd_take   = 1'b0;
    loss_take  = 1'b0;
    reinstate_take = 1'b0;
    scan_issue = 1'b0;
    busy_qpn   = 1'b0;

    if (sweeping) begin
      op_next.kind = OP_SWEEP;
      op_next.qpn  = sweep_qpn;
    end else if (cmd.valid && !cmd_busy) begin
      busy_qpn = in_flight(cmd.cmd.qpn[QW-1:0]);
      if (!busy_qpn) begin
        op_next.kind = OP_CMD;
        op_next.qpn  = cmd.cmd.qpn[QW-1:0];
        cmd_take     = 1'b1;
      end
    end else if (loss.valid) begin
      busy_qpn = in_flight(loss.data.qpn[QW-1:0]);
      if (!busy_qpn) begin
        op_next.kind      = OP_LOSS;
        op_next.qpn       = loss.data.qpn[QW-1:0];
        op_next.key       = psn_key(loss.data.psn, loss.data.qpn);
        op_next.psn       = loss.data.psn;
        op_next.path      = loss.data.path;
        op_next.rate_kind = loss.data.kind;
        loss_take         = 1'b1;
      end
    end else if (reinstate_valid) begin
      busy_qpn = in_flight(reinstate_qpn);
      if (!busy_qpn) begin
        op_next.kind = OP_REINSTATE;
        op_next.qpn = reinstate_qpn;
        op_next.gen = reinstate_gen;
        op_next.path = reinstate_path;
        reinstate_take = 1'b1;
      end
    end else if (scan_active && probe_room) begin
      busy_qpn = in_flight(scan_qpn);
      if (!busy_qpn) begin
        op_next.kind = OP_SCAN;
        op_next.qpn  = scan_qpn;
        scan_issue   = 1'b1;
      end
    end
  end

  assign cmd.ready  = cmd_take;
  assign loss.ready = loss_take;

  // STATE RAMS
  qp_t     qp_rdata;
  spread_t lookup_rdata;
  logic    qp_we;
  qp_t     qp_wdata;
  spread_t spread_wdata;

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH($bits(qp_t))
  ) u_qp_ram (
      .clk  (clk),
      .re   (op_next.kind != OP_NONE),
      .raddr(op_next.qpn),
      .rdata(qp_rdata),
      .we   (qp_we),
      .waddr(op_w.qpn),
      .wdata(qp_wdata)
  );

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH($bits(spread_t))
  ) u_lookup_ram (
      .clk  (clk),
      .re   (path.req_valid),
      .raddr(path.req.qpn[QW-1:0]),
      .rdata(lookup_rdata),
      .we   (qp_we),
      .waddr(op_w.qpn),
      .wdata(spread_wdata)
  );

  // NEWEST PSN LOOKED UP
  // A change of the usable paths records the PSN after it, so a later loss of
  // an older PSN is charged to the path that PSN was sent on.
  logic             last_we;
  logic [   QW-1:0] last_waddr;
  logic [PSN_W-1:0] last_wdata;
  logic [PSN_W-1:0] last_rdata;
  logic [PSN_W-1:0] last_m;
  logic [PSN_W-1:0] last_p;
  logic [PSN_W-1:0] last_w;
  logic             first_req;
  logic             first_q;
  logic [   QW-1:0] first_qpn_q;
  logic [PSN_W-1:0] first_psn_q;

  always_comb begin
    if (sweeping) begin
      last_we    = 1'b1;
      last_waddr = sweep_qpn;
      last_wdata = '0;
    end else begin
      last_we    = path.req_valid && !path.req.resend;
      last_waddr = path.req.qpn[QW-1:0];
      last_wdata = path.req.psn;
    end
  end

  assign first_req = path.req_valid && !path.req.resend && !sweeping;

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH(PSN_W)
  ) u_last_ram (
      .clk  (clk),
      .re   (op_next.kind != OP_NONE),
      .raddr(op_next.qpn),
      .rdata(last_rdata),
      .we   (last_we),
      .waddr(last_waddr),
      .wdata(last_wdata)
  );

  // A lookup in the write cycle of its QP already takes the new set, so the
  // first transmissions under the old set end in the cycle before the write.
  // Those looked up from the read of the state on are forwarded stage by stage
  // into last_w, and the epoch needs no PSN from the lookup port.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q <= 1'b0;
    end else begin
      first_q <= first_req;
    end
  end

  always_ff @(posedge clk) begin
    first_qpn_q <= path.req.qpn[QW-1:0];
    first_psn_q <= path.req.psn;
  end

  assign last_m = (first_q && first_qpn_q == op_m.qpn) ? first_psn_q : last_rdata;

  always_ff @(posedge clk) begin
    last_p <= (first_req && path.req.qpn[QW-1:0] == op_m.qpn) ? path.req.psn : last_m;
    last_w <= (first_req && path.req.qpn[QW-1:0] == op_p.qpn) ? path.req.psn : last_p;
  end

  // LOOKUP
  logic                     look_valid;
  logic    [PATH_KEY_W-1:0] look_key;
  logic                     look_resend;
  logic    [     QPN_W-1:0] look_qpn;
  logic    [    PATH_W-1:0] look_path;
  logic                     fresh_hit;  // looked up in the write cycle of its QP
  spread_t                  fresh_spread;  // set written in that cycle
  logic    [    PATH_W-1:0] fresh_path;
  logic    [    PATH_W-1:0] ram_path;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_valid     <= 1'b0;
      path.rsp_valid <= 1'b0;
    end else begin
      look_valid     <= path.req_valid;
      path.rsp_valid <= look_valid;
    end
  end

  always_ff @(posedge clk) begin
    look_key    <= psn_key(path.req.psn, path.req.qpn);
    look_resend <= path.req.resend;
    look_qpn    <= path.req.qpn;
  end

  // write-first bypass of the lookup RAM
  always_ff @(posedge clk) begin
    fresh_hit <= qp_we && path.req.qpn[QW-1:0] == op_w.qpn;
    if (qp_we) begin
      fresh_spread <= spread_wdata;
    end
  end

  // The bypass picks from both sets and chooses last, so the RAM read is
  // followed by the same logic as without it.
  assign fresh_path = pick(look_key, fresh_spread, look_resend);
  assign ram_path   = pick(look_key, lookup_rdata, look_resend);
  assign look_path  = fresh_hit ? fresh_path : ram_path;

  always_ff @(posedge clk) begin
    path.rsp.path      <= look_path;
    path.rsp.udp_sport <= sport_of(look_path, look_qpn);
  end

  // MODIFY STAGE
  qp_t                 qp_new;
  logic [  PATH_W-1:0] charged_path;
  logic                strike_off;  // sent under a set no longer kept
  logic                probe_hit;
  logic [  PATH_W-1:0] probe_path;
  logic [PATH_NUM-1:0] rotated;
  logic [  PATH_W-1:0] rot_index;

  always_comb begin
    qp_new       = qp_rdata;
    charged_path = op_m.path;
    strike_off   = 1'b0;
    probe_hit    = 1'b0;
    probe_path   = '0;
    rotated      = '0;
    rot_index    = '0;

    case (op_m.kind)
      OP_SWEEP: begin
        qp_new = '0;
      end
      OP_CMD: begin
        case (cmd_op_q)
          CMD_QP_CREATE, CMD_QP_MODIFY: begin
            qp_new.state    = (cmd_op_q == CMD_QP_CREATE) ? QPS_RESET : cmd_state_q;
            qp_new.gen      = cmd_gen_q;
            qp_new.peer     = cmd_peer_q;
            qp_new.rqpn     = cmd_rqpn_q;
            qp_new.rgen     = cmd_rgen_q;
            qp_new.enabled  = cmd_mask_q;
            qp_new.excluded = '0;
            qp_new.strikes  = '0;
          end
          CMD_QP_ATTR: begin
            qp_new.enabled = cmd_mask_q;
          end
          CMD_QP_ERROR: begin
            qp_new.state = QPS_ERROR;
          end
          CMD_QP_DESTROY: begin
            qp_new.state = QPS_NONE;
            qp_new.gen   = cmd_gen_q;
          end
          default: ;
        endcase
      end
      OP_LOSS: begin
        if (op_m.rate_kind != RATE_ECN) begin
          charged_path = pick(
            op_m.key,
            sent_before(
              op_m.psn, qp_rdata.epoch
            ) ? qp_rdata.old_spread : qp_rdata.spread,
            1'b0
          );
          strike_off = qp_rdata.lost_before && sent_before(op_m.psn, qp_rdata.older_epoch);
        end
        if (!strike_off) begin
          if (qp_rdata.strikes[charged_path] != 4'hf) begin
            qp_new.strikes[charged_path] = qp_rdata.strikes[charged_path] + 1'b1;
          end
          if (qp_new.strikes[charged_path] >= cfg.strike_limit) begin
            qp_new.excluded[charged_path] = 1'b1;
          end
        end
      end
      OP_REINSTATE: begin
        if (qp_rdata.gen == op_m.gen) begin
          qp_new.excluded[op_m.path] = 1'b0;
          qp_new.strikes[op_m.path]  = '0;
        end
      end
      OP_SCAN: begin
        // strikes of paths in use count within one probe interval
        for (int i = 0; i < PATH_NUM; i++) begin
          if (!qp_rdata.excluded[i]) begin
            qp_new.strikes[i] = '0;
          end
        end

        // next excluded path after the last one probed
        rotated = (qp_rdata.excluded >> (qp_rdata.probe_ptr + 1'b1)) |
            (qp_rdata.excluded << (PATH_NUM - 1 - int'(qp_rdata.probe_ptr)));
        for (int i = PATH_NUM - 1; i >= 0; i--) begin
          if (rotated[i]) begin
            rot_index = PATH_W'(i);
          end
        end
        if (qp_rdata.state == QPS_RTS && qp_rdata.excluded != '0) begin
          probe_hit        = 1'b1;
          probe_path       = qp_rdata.probe_ptr + 1'b1 + rot_index;
          qp_new.probe_ptr = probe_path;
        end
      end
      default: ;
    endcase
  end

  // PREFIX AND WRITE STAGES
  logic [PATH_NUM-1:0] usable_p;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_m.kind <= OP_NONE;
      op_p.kind <= OP_NONE;
      op_w.kind <= OP_NONE;
      probe_p   <= 1'b0;
      probe_w   <= 1'b0;
      rate_p    <= 1'b0;
      rate_w    <= 1'b0;
      cmd_busy  <= 1'b0;
    end else begin
      op_m    <= op_next;
      op_p    <= '{kind: op_m.kind, qpn: op_m.qpn, rate_kind: op_m.rate_kind};
      op_w    <= op_p;
      probe_p <= probe_hit;
      probe_w <= probe_p;
      rate_p  <= op_m.kind == OP_LOSS;
      rate_w  <= rate_p;
      if (cmd_take) begin
        cmd_busy <= 1'b1;
      end else if (op_w.kind == OP_CMD) begin
        cmd_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      cmd_op_q <= cmd.cmd.op;
      cmd_gen_q <= cmd.cmd.gen;
      cmd_state_q <= cmd.cmd.cfg.state;
      cmd_peer_q <= cmd.cmd.cfg.peer;
      cmd_rqpn_q <= cmd.cmd.cfg.rqpn;
      cmd_rgen_q <= cmd.cmd.cfg.rgen;
      cmd_mask_q <= cmd.cmd.cfg.path_mask;
    end
  end

  always_ff @(posedge clk) begin
    qp_p         <= qp_new;
    probe_path_p <= probe_path;
    probe_path_w <= probe_path_p;
    rate_path_p  <= charged_path;
    rate_path_w  <= rate_path_p;
    qp_w         <= qp_p;
    usable_w     <= usable_p;
    for (int i = 0; i < PATH_NUM; i++) begin
      prefix_w[i] <= (PATH_W + 1)'($countones(usable_p & ((PATH_NUM'(1) << i) - 1'b1)));
    end
  end

  assign usable_p = usable_of(qp_p.enabled, qp_p.excluded);

  // compact the usable mask into an ordered list
  always_comb begin
    spread_wdata.count = (usable_w != '0) ? prefix_w[PATH_NUM-1] + (PATH_W + 1)'(usable_w[PATH_NUM-1]) :
        (PATH_W + 1)'(1);
    spread_wdata.list = '0;
    for (int i = 0; i < PATH_NUM; i++) begin
      if (usable_w[i]) begin
        spread_wdata.list[prefix_w[i][PATH_W-1:0]] = PATH_W'(i);
      end
    end
    qp_wdata        = qp_w;
    qp_wdata.spread = spread_wdata;

    // a new QP incarnation starts without an older set
    if (op_w.kind == OP_SWEEP ||
        (op_w.kind == OP_CMD && (cmd_op_q == CMD_QP_CREATE || cmd_op_q == CMD_QP_MODIFY))) begin
      qp_wdata.old_spread  = spread_wdata;
      qp_wdata.epoch       = '0;
      qp_wdata.lost_before = 1'b0;
      qp_wdata.older_epoch = '0;
    end else if (spread_wdata != qp_w.spread) begin
      qp_wdata.old_spread  = qp_w.spread;
      qp_wdata.epoch       = last_w + 1'b1;
      qp_wdata.older_epoch = qp_w.epoch;
      qp_wdata.lost_before = qp_w.lost_before || (qp_w.old_spread != qp_w.spread);
    end else if (op_w.kind == OP_SCAN && window_past(last_w, qp_w.epoch)) begin
      // every PSN of the window is newer than the last change
      qp_wdata.old_spread  = qp_w.spread;
      qp_wdata.lost_before = 1'b0;
    end
  end

  assign qp_we = op_w.kind != OP_NONE;
  assign cmd.done = op_w.kind == OP_CMD;

  // PROBES
  jsl_path_sel_probe #(
      .QPS(QPS)
  ) u_probe (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .sweeping       (sweeping),
      .verdict        (verdict),
      .probe_pkt      (probe_pkt),
      .scan_active    (scan_active),
      .scan_qpn       (scan_qpn),
      .scan_issue     (scan_issue),
      .probe_room     (probe_room),
      .reinstate_valid(reinstate_valid),
      .reinstate_qpn  (reinstate_qpn),
      .reinstate_gen  (reinstate_gen),
      .reinstate_path (reinstate_path),
      .reinstate_take (reinstate_take),
      .probe_valid    (probe_w),
      .probe_path     (probe_path_w),
      .probe_qpn      (op_w.qpn),
      .probe_peer     (qp_w.peer),
      .probe_rqpn     (qp_w.rqpn),
      .probe_rgen     (qp_w.rgen)
  );

  // RATE HOOK
  rate_t rate_in;

  assign rate_in = '{qpn: QPN_W'(op_w.qpn), path: rate_path_w, kind: op_w.rate_kind};

  jsl_path_sel_rate u_rate (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_valid(rate_w),
      .event_data (rate_in),
      .rate       (rate),
      .cnt        (cnt)
  );

endmodule
