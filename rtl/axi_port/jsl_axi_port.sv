// Host port: AXI4 manager shared by CQE, payload, WQE and read clients.
module jsl_axi_port
  import jsl_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input cfg_t              cfg,
          jsl_axi_wr_if.port cqe_wr,
          jsl_axi_wr_if.port pay_wr,
          jsl_axi_rd_if.port wqe_rd,
          jsl_axi_rd_if.port pay_rd,
          jsl_axi_if.mgr     axi
);

  localparam int PAY_IDS = AXI_WR_IDS - AXI_CQE_IDS;
  localparam int WORDER_DEPTH = 16;
  localparam int WORDER_CW = $clog2(WORDER_DEPTH + 1);
  localparam logic [2:0] AXI_SIZE_128 = 3'd7;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  typedef struct packed {
    logic                  client;  // 1 for the payload reader
    logic [AXI_USER_W-1:0] user;
  } rd_user_t;

  typedef struct packed {
    logic   payload;
    axi_w_t beat;
  } w_beat_t;

  // WRITE IDS
  logic cqe_id_avail;
  logic [AXI_IDW-1:0] cqe_id;
  logic cqe_id_take;
  logic cqe_id_busy;
  logic pay_id_avail;
  logic [AXI_IDW-1:0] pay_id;
  logic pay_id_take;
  logic pay_id_busy;
  logic b_free;
  logic b_cqe;  // response stage belongs to a CQE
  logic b_cqe_pool;  // its ID returns to the CQE pool
  logic b_valid_q;
  logic b_err_q;
  logic [AXI_IDW-1:0] b_id_q;

  jsl_axi_idpool #(
      .FIRST(0),
      .COUNT(AXI_CQE_IDS)
  ) u_cqe_ids (
      .clk      (clk),
      .rst_n    (rst_n),
      .avail    (cqe_id_avail),
      .id       (cqe_id),
      .take     (cqe_id_take),
      .give     (b_free && b_cqe_pool),
      .give_id  (b_id_q),
      .test_id  (axi.bid),
      .test_busy(cqe_id_busy)
  );

  jsl_axi_idpool #(
      .FIRST(AXI_CQE_IDS),
      .COUNT(PAY_IDS)
  ) u_pay_ids (
      .clk      (clk),
      .rst_n    (rst_n),
      .avail    (pay_id_avail),
      .id       (pay_id),
      .take     (pay_id_take),
      .give     (b_free && !b_cqe_pool),
      .give_id  (b_id_q),
      .test_id  (axi.bid),
      .test_busy(pay_id_busy)
  );

  // AW SELECTION
  logic aw_free;
  logic worder_ready;
  logic worder_valid;
  logic worder_head;  // 1 for a CQE burst
  logic [WORDER_CW-1:0] worder_count;
  logic pay_room;
  logic pay_last_beat;
  logic [1:0] pay_queued;  // payload bursts whose last W beat is not yet on the bus
  logic cqe_go;
  logic pay_go;
  logic [AXI_IDW-1:0] aw_id;
  axi_req_t aw_req;
  logic [AXI_WR_IDS-1:0] id_cqe;  // write ID carries a CQE

  assign aw_free = !axi.awvalid || axi.awready;
  assign pay_room = (pay_queued == 2'd0) || ((pay_queued == 2'd1) && pay_last_beat);
  // A CQE borrows a free payload ID when its own IDs are all out, because
  // eight IDs carry only one CQE per 48 cycles at the nominal host latency.
  assign cqe_go = rst_n && aw_free && worder_ready && cqe_wr.aw_valid &&
      (cqe_id_avail || pay_id_avail);
  assign pay_go = rst_n && aw_free && worder_ready && !cqe_wr.aw_valid && pay_wr.aw_valid &&
      pay_id_avail && pay_room;
  assign cqe_id_take = cqe_go && cqe_id_avail;
  assign pay_id_take = pay_go || (cqe_go && !cqe_id_avail);
  assign cqe_wr.aw_ready = cqe_go;
  assign pay_wr.aw_ready = pay_go;
  assign aw_id = (cqe_go && cqe_id_avail) ? cqe_id : pay_id;
  assign aw_req = cqe_go ? cqe_wr.aw : pay_wr.aw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi.awvalid <= 1'b0;
      pay_queued  <= '0;
    end else begin
      if (cqe_go || pay_go) begin
        axi.awvalid <= 1'b1;
      end else if (axi.awready) begin
        axi.awvalid <= 1'b0;
      end
      pay_queued <= pay_queued + 2'(pay_go) - 2'(pay_last_beat);
    end
  end

  always_ff @(posedge clk) begin
    if (cqe_go || pay_go) begin
      axi.awid <= aw_id;
      axi.awaddr <= aw_req.addr;
      axi.awlen <= aw_req.len;
      id_cqe[aw_id] <= cqe_go;
    end
  end

  assign axi.awsize  = AXI_SIZE_128;
  assign axi.awburst = AXI_BURST_INCR;

  // W ORDER
  logic w_in_valid;
  logic w_in_ready;
  w_beat_t w_in;
  w_beat_t w_out;

  jsl_fifo #(
      .T    (logic),
      .DEPTH(WORDER_DEPTH)
  ) u_worder (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cqe_go || pay_go),
      .push_ready(worder_ready),
      .push_data (cqe_go),
      .pop_valid (worder_valid),
      .pop_ready (w_in_valid && w_in_ready && w_in.beat.last),
      .pop_data  (worder_head),
      .count     (worder_count)
  );

  // W BEATS
  assign w_in_valid = rst_n && worder_valid && (worder_head ? cqe_wr.w_valid : pay_wr.w_valid);
  assign w_in.payload = !worder_head;
  assign w_in.beat = worder_head ? cqe_wr.w : pay_wr.w;
  assign cqe_wr.w_ready = rst_n && worder_valid && worder_head && w_in_ready;
  assign pay_wr.w_ready = rst_n && worder_valid && !worder_head && w_in_ready;
  // A payload burst counts as committed until its last beat leaves the output register, so a
  // waiting CQE never has more than one payload burst ahead of it.
  assign pay_last_beat = axi.wvalid && axi.wready && w_out.payload && w_out.beat.last;

  jsl_reg_slice #(
      .T(w_beat_t)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_in_valid),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(axi.wvalid),
      .out_ready(axi.wready),
      .out_data (w_out)
  );

  assign axi.wdata = w_out.beat.data;
  assign axi.wstrb = w_out.beat.strb;
  assign axi.wlast = w_out.beat.last;

  // WRITE USER TABLE
  logic [AXI_USER_W-1:0] b_user;

  jsl_ram_1r1w #(
      .DEPTH(AXI_WR_IDS),
      .WIDTH(AXI_USER_W)
  ) u_wr_user (
      .clk  (clk),
      .re   (axi.bvalid),
      .raddr(axi.bid),
      .rdata(b_user),
      .we   (cqe_go || pay_go),
      .waddr(aw_id),
      .wdata(aw_req.user)
  );

  // WRITE RESPONSES
  // A response whose ID is not outstanding is left over from before a reset and is dropped.
  assign axi.bready = 1'b1;
  assign b_free = b_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= axi.bvalid && (cqe_id_busy || pay_id_busy);
    end
  end

  always_ff @(posedge clk) begin
    b_id_q     <= axi.bid;
    b_err_q    <= (axi.bresp != 2'b00);
    b_cqe      <= id_cqe[axi.bid];
    b_cqe_pool <= cqe_id_busy;
  end

  assign cqe_wr.b_valid = b_valid_q && b_cqe;
  assign pay_wr.b_valid = b_valid_q && !b_cqe;
  assign cqe_wr.b.user  = b_user;
  assign cqe_wr.b.err   = b_err_q;
  assign pay_wr.b.user  = b_user;
  assign pay_wr.b.err   = b_err_q;

  // READ IDS
  logic rd_id_avail;
  logic [AXI_IDW-1:0] rd_id;
  logic rd_id_busy;
  logic r_valid_q;
  logic r_last_q;
  logic r_err_q;
  logic [AXI_IDW-1:0] r_id_q;
  logic [AXI_DW-1:0] r_data_q;
  rd_user_t r_user;
  logic wqe_go;
  logic rd_pay_go;

  jsl_axi_idpool #(
      .FIRST(0),
      .COUNT(AXI_RD_IDS)
  ) u_rd_ids (
      .clk      (clk),
      .rst_n    (rst_n),
      .avail    (rd_id_avail),
      .id       (rd_id),
      .take     (wqe_go || rd_pay_go),
      .give     (r_valid_q && r_last_q),
      .give_id  (r_id_q),
      .test_id  (axi.rid),
      .test_busy(rd_id_busy)
  );

  // AR SELECTION
  logic ar_free;
  logic rr_pay_next;  // payload reader wins a tie
  logic ar_can;
  rd_user_t ar_user;

  assign ar_free = !axi.arvalid || axi.arready;
  assign ar_can = rst_n && ar_free && rd_id_avail;
  assign wqe_go = ar_can && wqe_rd.ar_valid && !(pay_rd.ar_valid && rr_pay_next);
  assign rd_pay_go = ar_can && pay_rd.ar_valid && !(wqe_rd.ar_valid && !rr_pay_next);
  assign wqe_rd.ar_ready = wqe_go;
  assign pay_rd.ar_ready = rd_pay_go;
  assign ar_user.client = rd_pay_go;
  assign ar_user.user = rd_pay_go ? pay_rd.ar.user : wqe_rd.ar.user;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi.arvalid <= 1'b0;
      rr_pay_next <= 1'b0;
    end else begin
      if (wqe_go || rd_pay_go) begin
        axi.arvalid <= 1'b1;
        rr_pay_next <= wqe_go;
      end else if (axi.arready) begin
        axi.arvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wqe_go || rd_pay_go) begin
      axi.arid   <= rd_id;
      axi.araddr <= rd_pay_go ? pay_rd.ar.addr : wqe_rd.ar.addr;
      axi.arlen  <= rd_pay_go ? pay_rd.ar.len : wqe_rd.ar.len;
    end
  end

  assign axi.arsize  = AXI_SIZE_128;
  assign axi.arburst = AXI_BURST_INCR;

  // READ USER TABLE
  jsl_ram_1r1w #(
      .DEPTH(AXI_RD_IDS),
      .WIDTH($bits(rd_user_t))
  ) u_rd_user (
      .clk  (clk),
      .re   (axi.rvalid),
      .raddr(axi.rid[$clog2(AXI_RD_IDS)-1:0]),
      .rdata(r_user),
      .we   (wqe_go || rd_pay_go),
      .waddr(rd_id[$clog2(AXI_RD_IDS)-1:0]),
      .wdata(ar_user)
  );

  // READ BEATS
  assign axi.rready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= axi.rvalid && rd_id_busy;
    end
  end

  always_ff @(posedge clk) begin
    r_id_q   <= axi.rid;
    r_last_q <= axi.rlast;
    r_err_q  <= (axi.rresp != 2'b00);
    r_data_q <= axi.rdata;
  end

  assign wqe_rd.r_valid = r_valid_q && !r_user.client;
  assign pay_rd.r_valid = r_valid_q && r_user.client;
  assign wqe_rd.r.data  = r_data_q;
  assign wqe_rd.r.last  = r_last_q;
  assign wqe_rd.r.user  = r_user.user;
  assign wqe_rd.r.err   = r_err_q;
  assign pay_rd.r.data  = r_data_q;
  assign pay_rd.r.last  = r_last_q;
  assign pay_rd.r.user  = r_user.user;
  assign pay_rd.r.err   = r_err_q;

  // The port takes no configuration, and the order FIFO count is not needed.
  logic unused_inputs;
  assign unused_inputs = ^{cfg, worder_count};

endmodule
