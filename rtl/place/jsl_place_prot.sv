// Protection check against the MR table and the read placement table.
module jsl_place_prot
  import jsl_pkg::*;
#(
    parameter  int MRS   = MR_NUM,
    localparam int MR_AW = $clog2(MRS)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    output logic                               ready,     // MR sweep finished
    output logic                               mr_busy,   // an MR write waits for its slot
    input  logic                               mr_we,
    input  logic                [MR_IDX_W-1:0] mr_index,
    input  mr_t                                mr_data,
           jsl_lookup_if.server                chk,
           jsl_event_if.dst                    rdtab_wr,
           jsl_event_if.dst                    rdtab_clr
);

  localparam int RD_W = $bits(rdtab_t);

  // MR TABLE AND SWEEP
  logic [MR_AW-1:0] sweep_index;
  logic cmd_in_range;
  logic mr_re;
  logic [MR_AW-1:0] mr_raddr;
  mr_t mr_rdata;
  mr_t mr;
  logic pend_valid;  // a taken MR write waits for its slot
  logic [MR_AW-1:0] pend_index;
  mr_t pend_data;
  logic s1_mark;
  logic drain;
  logic table_we;
  logic [MR_AW-1:0] table_waddr;
  mr_t table_wdata;

  // An MR write taken from the command port is held until its slot of the receive pipeline
  // reaches the table read stage, and is written there. The slot reads nothing, so the port is
  // free, and the checks ahead of it read the old entry and those behind it the new one.
  assign cmd_in_range = (MR_AW == MR_IDX_W) || ((mr_index >> MR_AW) == '0);
  assign drain = pend_valid && s1_mark;
  assign table_we = ready ? drain : !mr_re;
  assign table_waddr = ready ? pend_index : sweep_index;
  assign table_wdata = ready ? pend_data : '0;
  assign mr_busy = pend_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
      sweep_index <= '0;
    end else if (!ready && !mr_re) begin
      sweep_index <= sweep_index + MR_AW'(1);
      if (sweep_index == MR_AW'(MRS - 1)) begin
        ready <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
    end else if (mr_we && cmd_in_range) begin
      pend_valid <= 1'b1;
    end else if (drain) begin
      pend_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (mr_we) begin
      pend_index <= MR_AW'(mr_index);
      pend_data  <= mr_data;
    end
  end

  jsl_ram_1rw #(
      .DEPTH(MRS),
      .WIDTH($bits(mr_t))
  ) u_mr (
      .clk  (clk),
      .en   (mr_re || table_we),
      .we   (table_we),
      .addr (table_we ? table_waddr : mr_raddr),
      .wdata(table_wdata),
      .rdata(mr_rdata)
  );

  assign mr = mr_rdata;

  // READ PLACEMENT TABLE
  // Valid bits sit in flops, so the table needs no sweep and a clear never meets a write.
  logic [CNT_NUM-1:0] rd_live;
  rdtab_t rd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_live <= '0;
    end else begin
      if (rdtab_clr.valid) begin
        rd_live[rdtab_clr.data] <= 1'b0;
      end
      if (rdtab_wr.valid) begin
        rd_live[rdtab_wr.data.cnt_idx] <= rdtab_wr.data.valid;
      end
    end
  end

  jsl_ram_1r1w #(
      .DEPTH(CNT_NUM),
      .WIDTH(RD_W)
  ) u_rdtab (
      .clk  (clk),
      .re   (chk.req_valid),
      .raddr(chk.req.rd_tag[CNT_IDX_W-1:0]),
      .rdata(rd),
      .we   (rdtab_wr.valid),
      .waddr(rdtab_wr.data.cnt_idx),
      .wdata(rdtab_wr.data)
  );

  // STAGE 1: REQUEST
  logic s1_valid;
  chk_req_t s1_req;
  logic s1_live;
  logic [32:0] s1_off_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= chk.req_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_req <= chk.req;
    s1_live <= rd_live[chk.req.rd_tag[CNT_IDX_W-1:0]];
    s1_off_len <= {1'b0, chk.req.addr[31:0]} + {1'b0, chk.req.len};
  end

  // STAGE 2: READ TABLE ENTRY, LOW HALVES
  // Address sums are built from 32-bit halves, and each carry is added one stage later, because a
  // full 64-bit add does not fit the clock.
  logic s1_resp;
  logic [KEY_W-1:0] s1_key;
  logic [63:0] s1_va;
  logic s2_valid;
  chk_kind_e s2_kind;
  logic [15:0] s2_pd;
  logic [KEY_W-1:0] s2_key;
  logic s2_tag_ok;
  logic s2_len_ok;
  logic [32:0] s2_target_lo;  // target = va + addr
  logic [32:0] s2_hi_sum;  // high halves of va and addr
  logic [32:0] s2_end_lo;  // end = target + len
  logic s2_len_carry;  // carry of addr + len in the low half
  logic [CNT_IDX_W-1:0] s2_cnt_idx;

  assign s1_resp = (s1_req.kind == CHK_READ_RESP);
  assign s1_mark = s1_valid && (s1_req.kind == CHK_MR_WRITE);
  assign s1_key = s1_resp ? rd.lkey : s1_req.key;
  assign s1_va = s1_resp ? rd.va : '0;
  assign mr_re = s1_valid && !s1_mark;
  assign mr_raddr = s1_key[MR_AW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_kind <= s1_req.kind;
    s2_pd <= s1_req.pd;
    s2_key <= s1_key;
    s2_tag_ok <= !s1_resp || (s1_live && rd.qpn == s1_req.qpn && rd.gen == s1_req.gen &&
                              rd.msn[11:0] == s1_req.rd_tag[23:12]);
    s2_len_ok <= !s1_resp || (rd.len == s1_req.mlen && s1_req.addr[63:32] == '0 &&
                              s1_off_len <= {1'b0, rd.len});
    s2_target_lo <= {1'b0, s1_va[31:0]} + {1'b0, s1_req.addr[31:0]};
    s2_hi_sum <= {1'b0, s1_va[63:32]} + {1'b0, s1_req.addr[63:32]};
    s2_end_lo <= {1'b0, s1_va[31:0]} + {1'b0, s1_off_len[31:0]};
    s2_len_carry <= s1_off_len[32];
    s2_cnt_idx <= s1_resp ? rd.cnt_idx : '0;
  end

  // STAGE 3: MR ENTRY, HIGH HALVES
  logic s2_key_ok;
  logic s2_right;
  logic s3_valid;
  logic s3_tag_ok;
  logic s3_len_ok;
  logic s3_key_ok;
  logic s3_pd_ok;
  logic s3_acc_ok;
  logic s3_lo_ge;
  logic [31:0] s3_target_lo;
  logic [33:0] s3_target_hi;
  logic [31:0] s3_end_lo;
  logic [33:0] s3_end_hi;
  logic [31:0] s3_base_hi;
  logic [32:0] s3_limit_lo;  // limit = base + len of the region
  logic [32:0] s3_limit_hi_sum;
  logic [32:0] s3_limit_hi_inc;  // the same plus the carry of the low half
  logic [CNT_IDX_W-1:0] s3_cnt_idx;

  assign s2_key_ok = ready && mr.valid && mr.tag == s2_key[KEY_W-1:MR_IDX_W] &&
      ((MR_AW == MR_IDX_W) || ((s2_key[MR_IDX_W-1:0] >> MR_AW) == '0));

  always_comb begin
    case (s2_kind)
      CHK_WRITE: s2_right = mr.rights[RIGHT_REMOTE_WRITE];
      CHK_READ_REQ: s2_right = mr.rights[RIGHT_REMOTE_READ];
      default: s2_right = mr.rights[RIGHT_LOCAL_WRITE];
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_tag_ok <= s2_tag_ok;
    s3_len_ok <= s2_len_ok;
    s3_key_ok <= s2_key_ok;
    s3_pd_ok <= (mr.pd == s2_pd);
    s3_acc_ok <= s2_right;
    s3_lo_ge <= (s2_target_lo[31:0] >= mr.base[31:0]);
    s3_target_lo <= s2_target_lo[31:0];
    s3_target_hi <= {1'b0, s2_hi_sum} + 34'(s2_target_lo[32]);
    s3_end_lo <= s2_end_lo[31:0];
    s3_end_hi <= {1'b0, s2_hi_sum} + 34'(s2_end_lo[32]) + 34'(s2_len_carry);
    s3_base_hi <= mr.base[63:32];
    s3_limit_lo <= {1'b0, mr.base[31:0]} + {1'b0, mr.len[31:0]};
    s3_limit_hi_sum <= {1'b0, mr.base[63:32]} + 33'(mr.len[47:32]);
    s3_limit_hi_inc <= {1'b0, mr.base[63:32]} + 33'(mr.len[47:32]) + 33'd1;
    s3_cnt_idx <= s2_cnt_idx;
  end

  // STAGE 4: BOUNDS AND CAUSE
  localparam logic [33:0] TOP_HI = 34'h1_0000_0000;

  logic  s3_above_base;
  logic  s3_below_sum;
  logic  s3_below_inc;
  logic  s3_below_limit;
  logic  s3_in_memory;
  logic  s3_bounds_ok;
  drop_e s3_cause;

  assign s3_above_base = (s3_target_hi > 34'(s3_base_hi)) ||
      ((s3_target_hi == 34'(s3_base_hi)) && s3_lo_ge);
  // Both upper halves of the limit are compared at once and the low carry picks one,
  // so no adder sits in front of the 34-bit compare.
  assign s3_below_sum = (s3_end_hi < 34'(s3_limit_hi_sum)) ||
      ((s3_end_hi == 34'(s3_limit_hi_sum)) && (s3_end_lo <= s3_limit_lo[31:0]));
  assign s3_below_inc = (s3_end_hi < 34'(s3_limit_hi_inc)) ||
      ((s3_end_hi == 34'(s3_limit_hi_inc)) && (s3_end_lo <= s3_limit_lo[31:0]));
  assign s3_below_limit = s3_limit_lo[32] ? s3_below_inc : s3_below_sum;
  assign s3_in_memory = (s3_target_hi < TOP_HI) &&
      ((s3_end_hi < TOP_HI) || ((s3_end_hi == TOP_HI) && (s3_end_lo == '0)));
  assign s3_bounds_ok = s3_above_base && s3_below_limit && s3_in_memory;

  always_comb begin
    if (!s3_tag_ok) begin
      s3_cause = DROP_READ_TAG;
    end else if (!s3_len_ok) begin
      s3_cause = DROP_READ_LEN;
    end else if (!s3_key_ok) begin
      s3_cause = DROP_KEY;
    end else if (!s3_pd_ok) begin
      s3_cause = DROP_PD;
    end else if (!s3_acc_ok) begin
      s3_cause = DROP_ACCESS;
    end else if (!s3_bounds_ok) begin
      s3_cause = DROP_BOUNDS;
    end else begin
      s3_cause = DROP_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk.rsp_valid <= 1'b0;
    end else begin
      chk.rsp_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    chk.rsp.ok <= (s3_cause == DROP_NONE);
    chk.rsp.cause <= s3_cause;
    chk.rsp.haddr <= {s3_target_hi[31:0], s3_target_lo};
    chk.rsp.cnt_idx <= s3_cnt_idx;
  end

  // The live bit of an entry is kept in flops, and the length is summed before stage 1.
  logic unused_fields;
  assign unused_fields = ^{rd.valid, s1_req.len};

endmodule
