// Formal harness of the protection check with a reduced MR table.
module jsl_place_prot_formal
  import jsl_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     mr_we,
    input logic     [ MR_IDX_W-1:0] mr_index,
    input mr_t                      mr_data,
    input logic                     req_valid,
    input chk_req_t                 req,
    input logic                     rdtab_wr_valid,
    input rdtab_t                   rdtab_wr_data,
    input logic                     rdtab_clr_valid,
    input logic     [CNT_IDX_W-1:0] rdtab_clr_data,
    input logic     [ MR_IDX_W-1:0] watch_mr,
    input logic     [CNT_IDX_W-1:0] watch_rd
);

  localparam int MRS = 4;
  localparam int LAT = CHK_LAT;

  // UNIT
  logic ready;
  logic mr_busy;

  jsl_lookup_if #(
      .REQ_T(chk_req_t),
      .RSP_T(chk_rsp_t)
  ) chk ();
  jsl_event_if #(.T(rdtab_t)) rdtab_wr ();
  jsl_event_if #(.T(logic [CNT_IDX_W-1:0])) rdtab_clr ();

  assign chk.req_valid = req_valid;
  assign chk.req = req;
  assign rdtab_wr.valid = rdtab_wr_valid;
  assign rdtab_wr.data = rdtab_wr_data;
  assign rdtab_clr.valid = rdtab_clr_valid;
  assign rdtab_clr.data = rdtab_clr_data;

  jsl_place_prot #(
      .MRS(MRS)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .ready    (ready),
      .mr_busy  (mr_busy),
      .mr_we    (mr_we),
      .mr_index (mr_index),
      .mr_data  (mr_data),
      .chk      (chk),
      .rdtab_wr (rdtab_wr),
      .rdtab_clr(rdtab_clr)
  );

  // WATCHED ENTRIES
  // One MR entry and one read table entry are tracked, at indices the solver picks and then holds,
  // so every entry is covered without a copy of the whole table.
  logic [MR_IDX_W-1:0] watch_mr_q;
  logic [CNT_IDX_W-1:0] watch_rd_q;

  // INPUT CONSTRAINTS
  logic started = 1'b0;
  logic mark;  // the MR write's slot of the receive pipeline
  logic mark_q;
  logic pend_ref;
  logic [MR_IDX_W-1:0] pend_index;
  mr_t pend_data;

  assign mark = req_valid && (req.kind == CHK_MR_WRITE);

  always_ff @(posedge clk) begin
    started <= 1'b1;
    watch_mr_q <= watch_mr;
    watch_rd_q <= watch_rd;
  end

  always_comb begin
    assume (watch_mr < MR_IDX_W'(MRS));
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (watch_mr == watch_mr_q);
      assume (watch_rd == watch_rd_q);
    end
    if (!rst_n || !ready) begin
      assume (!req_valid);
    end
    // the place unit takes an MR write only after the sweep and never while one waits
    if (!ready || mr_busy) begin
      assume (!mr_we);
    end
    // the slot of an MR write follows the write taken at the command port
    if (mark) begin
      assume (pend_ref && !mark_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_ref <= 1'b0;
      mark_q   <= 1'b0;
    end else begin
      mark_q <= mark;
      if (mr_we && mr_index < MR_IDX_W'(MRS)) begin
        pend_ref <= 1'b1;
      end else if (mark_q) begin
        pend_ref <= 1'b0;
      end
    end
    if (mr_we) begin
      pend_index <= mr_index;
      pend_data  <= mr_data;
    end
  end

  // REFERENCE MR ENTRY
  mr_t  mr_ref;
  mr_t  mr_ref_next;
  logic mr_hit;

  assign mr_hit = ready && mark && (pend_index == watch_mr);
  assign mr_ref_next = !ready ? '0 : (mr_hit ? pend_data : mr_ref);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mr_ref <= '0;
    end else begin
      mr_ref <= mr_ref_next;
    end
  end

  // REFERENCE READ TABLE ENTRY
  rdtab_t rd_ref;
  logic   rd_live;

  always_ff @(posedge clk) begin
    if (rdtab_wr_valid && rdtab_wr_data.cnt_idx == watch_rd) begin
      rd_ref <= rdtab_wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_live <= 1'b0;
    end else if (rdtab_wr_valid && rdtab_wr_data.cnt_idx == watch_rd) begin
      rd_live <= rdtab_wr_data.valid;
    end else if (rdtab_clr_valid && rdtab_clr_data == watch_rd) begin
      rd_live <= 1'b0;
    end
  end

  // REQUESTS IN FLIGHT
  // A request sees the MR entry as the slots of MR writes ahead of it have left it, and the read
  // table as it stands before the writes of its own cycle.
  logic                  is_resp;
  logic                  watched;
  logic                  in_range;
  logic      [KEY_W-1:0] key;
  logic      [     63:0] target;
  logic                  pipe_valid   [LAT];
  logic                  pipe_mark    [LAT];
  logic                  pipe_watched [LAT];
  logic                  pipe_in_range[LAT];
  logic                  pipe_resp    [LAT];
  logic                  pipe_tagged  [LAT];
  logic                  pipe_live    [LAT];
  chk_kind_e             pipe_kind    [LAT];
  logic      [KEY_W-1:0] pipe_key     [LAT];
  logic      [     15:0] pipe_pd      [LAT];
  logic      [     63:0] pipe_target  [LAT];
  logic      [     31:0] pipe_len     [LAT];
  mr_t                   pipe_mr      [LAT];

  assign is_resp = (req.kind == CHK_READ_RESP);
  assign key = is_resp ? rd_ref.lkey : req.key;
  assign target = is_resp ? rd_ref.va + req.addr : req.addr;
  assign watched = is_resp ? (req.rd_tag[CNT_IDX_W-1:0] == watch_rd && rd_live &&
                              key[MR_IDX_W-1:0] == watch_mr) : (key[MR_IDX_W-1:0] == watch_mr);
  assign in_range = (req.key[MR_IDX_W-1:0] < MR_IDX_W'(MRS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < LAT; i++) begin
        pipe_valid[i] <= 1'b0;
      end
    end else begin
      pipe_valid[0] <= req_valid;
      for (int i = 1; i < LAT; i++) begin
        pipe_valid[i] <= pipe_valid[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    pipe_mark[0] <= mark;
    pipe_watched[0] <= watched;
    pipe_in_range[0] <= in_range;
    pipe_resp[0] <= is_resp;
    pipe_tagged[0] <= (req.rd_tag[CNT_IDX_W-1:0] == watch_rd);
    pipe_live[0] <= rd_live;
    pipe_kind[0] <= req.kind;
    pipe_key[0] <= key;
    pipe_pd[0] <= req.pd;
    pipe_target[0] <= target;
    pipe_len[0] <= req.len;
    pipe_mr[0] <= mr_ref_next;
    for (int i = 1; i < LAT; i++) begin
      pipe_mark[i] <= pipe_mark[i-1];
      pipe_watched[i] <= pipe_watched[i-1];
      pipe_in_range[i] <= pipe_in_range[i-1];
      pipe_resp[i] <= pipe_resp[i-1];
      pipe_tagged[i] <= pipe_tagged[i-1];
      pipe_live[i] <= pipe_live[i-1];
      pipe_kind[i] <= pipe_kind[i-1];
      pipe_key[i] <= pipe_key[i-1];
      pipe_pd[i] <= pipe_pd[i-1];
      pipe_target[i] <= pipe_target[i-1];
      pipe_len[i] <= pipe_len[i-1];
      pipe_mr[i] <= pipe_mr[i-1];
    end
  end

  // PROPERTIES
  logic        ok;
  mr_t         entry;
  logic [65:0] first_byte;
  logic [65:0] end_byte;
  logic [65:0] base;
  logic [65:0] limit;

  logic [ 1:0] right;  // index of the right the kind needs

  assign ok = chk.rsp_valid && chk.rsp.ok && !pipe_mark[LAT-1];
  assign entry = pipe_mr[LAT-1];
  assign first_byte = 66'(chk.rsp.haddr);
  assign end_byte = 66'(chk.rsp.haddr) + 66'(pipe_len[LAT-1]);
  assign base = 66'(entry.base);
  assign limit = 66'(entry.base) + 66'(entry.len);

  always_comb begin
    case (pipe_kind[LAT-1])
      CHK_WRITE: right = 2'(RIGHT_REMOTE_WRITE);
      CHK_READ_REQ: right = 2'(RIGHT_REMOTE_READ);
      default: right = 2'(RIGHT_LOCAL_WRITE);
    endcase
  end

  always_comb begin
    if (rst_n) begin
      assert (chk.rsp_valid == pipe_valid[LAT-1]);
      assert (mr_busy == pend_ref);
    end
    if (rst_n && ok && !pipe_resp[LAT-1]) begin
      assert (pipe_in_range[LAT-1]);
    end
    if (rst_n && ok && pipe_resp[LAT-1] && pipe_tagged[LAT-1]) begin
      assert (pipe_live[LAT-1]);
    end
    if (rst_n && ok && pipe_valid[LAT-1] && pipe_watched[LAT-1]) begin
      assert (entry.valid);
      assert (entry.tag == pipe_key[LAT-1][KEY_W-1:MR_IDX_W]);
      assert (entry.pd == pipe_pd[LAT-1]);
      assert (entry.rights[right] == 1'b1);
      assert (chk.rsp.haddr == pipe_target[LAT-1]);
      assert (first_byte >= base);
      assert (end_byte <= limit);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n && ok && pipe_valid[LAT-1] && pipe_watched[LAT-1]) begin
      cover (!pipe_resp[LAT-1]);
      cover (pipe_resp[LAT-1]);
    end
  end

endmodule
