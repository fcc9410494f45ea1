// Assertions on the AXI rules and the client handshakes of a host port.
module jsl_axi_port_chk
  import jsl_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          jsl_axi_wr_if.port cqe_wr,
          jsl_axi_wr_if.port pay_wr,
          jsl_axi_rd_if.port wqe_rd,
          jsl_axi_rd_if.port pay_rd,
          jsl_axi_if.mgr     axi
);

  localparam int ORDER = 256;

  // AW AND AR CHANNELS
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.awvalid && !axi.awready |=> axi.awvalid && $stable(
      {axi.awid, axi.awaddr, axi.awlen}
  ));
  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.awvalid |-> axi.awsize == 3'd7 && axi.awburst == 2'b01 && axi.awlen < 8'(AXI_WR_MAX_BEATS));
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.awvalid |-> 9'(axi.awaddr[11:7]) + 9'(axi.awlen) < 9'd32);
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.arvalid && !axi.arready |=> axi.arvalid && $stable(
      {axi.arid, axi.araddr, axi.arlen}
  ));
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.arvalid |-> axi.arsize == 3'd7 && axi.arburst == 2'b01 && axi.arlen < 8'(AXI_RD_MAX_BEATS));
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.arvalid |-> 9'(axi.araddr[11:7]) + 9'(axi.arlen) < 9'd32);
  a_ar_id_range :
  assert property (@(posedge clk) disable iff (!rst_n) axi.arvalid |-> axi.arid < 6'(AXI_RD_IDS));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.wvalid && !axi.wready |=> axi.wvalid && $stable(
      {axi.wdata, axi.wstrb, axi.wlast}
  ));

  // OUTSTANDING IDS
  logic [AXI_WR_IDS-1:0] wr_busy;
  logic [AXI_WR_IDS-1:0] rd_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_busy <= '0;
      rd_busy <= '0;
    end else begin
      if (axi.awvalid && axi.awready) begin
        wr_busy[axi.awid] <= 1'b1;
      end
      if (axi.bvalid && axi.bready) begin
        wr_busy[axi.bid] <= 1'b0;
      end
      if (axi.arvalid && axi.arready) begin
        rd_busy[axi.arid] <= 1'b1;
      end
      if (axi.rvalid && axi.rready && axi.rlast) begin
        rd_busy[axi.rid] <= 1'b0;
      end
    end
  end

  a_aw_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.awvalid && axi.awready |-> !wr_busy[axi.awid]);
  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.arvalid && axi.arready |-> !rd_busy[axi.arid]);

  // W BEATS PER BURST
  // Lengths are compared in AW order, because W beats may go out before their AW is taken.
  logic [7:0] aw_len_log[ORDER];
  logic [8:0] w_cnt_log [ORDER];
  logic [7:0] aw_wp;
  logic [7:0] w_wp;
  logic [7:0] cmp_p;
  logic [8:0] w_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wp   <= '0;
      w_wp    <= '0;
      cmp_p   <= '0;
      w_beats <= '0;
    end else begin
      if (axi.awvalid && axi.awready) begin
        aw_len_log[aw_wp] <= axi.awlen;
        aw_wp <= aw_wp + 8'd1;
      end
      if (axi.wvalid && axi.wready) begin
        if (axi.wlast) begin
          w_cnt_log[w_wp] <= w_beats + 9'd1;
          w_wp <= w_wp + 8'd1;
          w_beats <= '0;
        end else begin
          w_beats <= w_beats + 9'd1;
        end
      end
      if (cmp_p != aw_wp && cmp_p != w_wp) begin
        cmp_p <= cmp_p + 8'd1;
      end
    end
  end

  a_w_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_p != aw_wp && cmp_p != w_wp |-> w_cnt_log[cmp_p] == 9'(aw_len_log[cmp_p]) + 9'd1);
  a_w_burst_max :
  assert property (@(posedge clk) disable iff (!rst_n) w_beats < 9'(AXI_WR_MAX_BEATS));

  // CQE PRIORITY
  logic [7:0] pay_open;  // payload bursts taken whose last W beat is not taken

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pay_open <= '0;
    end else begin
      pay_open <= pay_open + 8'(pay_wr.aw_valid && pay_wr.aw_ready) -
          8'(pay_wr.w_valid && pay_wr.w_ready && pay_wr.w.last);
    end
  end

  a_cqe_first :
  assert property (@(posedge clk) disable iff (!rst_n) cqe_wr.aw_valid |-> !pay_wr.aw_ready);
  a_pay_one_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) pay_open <= 8'd1);

  // CLIENT HANDSHAKES
  a_cqe_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cqe_wr.aw_valid && !cqe_wr.aw_ready |=> cqe_wr.aw_valid && $stable(
      cqe_wr.aw
  ));
  a_pay_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pay_wr.aw_valid && !pay_wr.aw_ready |=> pay_wr.aw_valid && $stable(
      pay_wr.aw
  ));
  a_wqe_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wqe_rd.ar_valid && !wqe_rd.ar_ready |=> wqe_rd.ar_valid && $stable(
      wqe_rd.ar
  ));
  a_pay_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pay_rd.ar_valid && !pay_rd.ar_ready |=> pay_rd.ar_valid && $stable(
      pay_rd.ar
  ));
  a_one_r_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(wqe_rd.r_valid && pay_rd.r_valid));
  a_one_b_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(cqe_wr.b_valid && pay_wr.b_valid));

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !cqe_wr.aw_ready && !pay_wr.aw_ready && !cqe_wr.w_ready && !pay_wr.w_ready &&
      !wqe_rd.ar_ready && !pay_rd.ar_ready);

endmodule
