// Protection properties of the check pipeline, for binding into the simulator.
module jsl_place_prot_props
  import jsl_pkg::*;
#(
    parameter  int MRS   = MR_NUM,
    localparam int MR_AW = (MRS > 1) ? $clog2(MRS) : 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ready,
    input logic                     mr_we,
    input logic     [ MR_IDX_W-1:0] mr_index,
    input mr_t                      mr_data,
    input logic                     req_valid,
    input chk_req_t                 req,
    input logic                     rsp_valid,
    input chk_rsp_t                 rsp,
    input logic                     rdtab_wr_valid,
    input rdtab_t                   rdtab_wr_data,
    input logic                     rdtab_clr_valid,
    input logic     [CNT_IDX_W-1:0] rdtab_clr_data
);

  // REFERENCE TABLES
  mr_t mr_ref[MRS];
  logic [MRS-1:0] mr_live;
  rdtab_t rd_ref[CNT_NUM];
  logic [CNT_NUM-1:0] rd_live;
  logic mark;  // the MR write's slot of the receive pipeline
  logic mr_write;
  logic [MR_IDX_W-1:0] pend_index;
  mr_t pend_data;

  assign mark = req_valid && (req.kind == CHK_MR_WRITE);
  assign mr_write = ready && mark && (32'(pend_index) < MRS);

  always_ff @(posedge clk) begin
    if (mr_we) begin
      pend_index <= mr_index;
      pend_data  <= mr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !ready) begin
      mr_live <= '0;
    end else if (mr_write) begin
      mr_ref[MR_AW'(pend_index)]  <= pend_data;
      mr_live[MR_AW'(pend_index)] <= pend_data.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_live <= '0;
    end else begin
      if (rdtab_clr_valid) begin
        rd_live[rdtab_clr_data] <= 1'b0;
      end
      if (rdtab_wr_valid) begin
        rd_live[rdtab_wr_data.cnt_idx] <= rdtab_wr_data.valid;
      end
    end
    if (rdtab_wr_valid) begin
      rd_ref[rdtab_wr_data.cnt_idx] <= rdtab_wr_data;
    end
  end

  // EXPECTATION AT THE REQUEST
  // The MR entry is the one the slots of MR writes ahead of the request have left, and the read
  // table is taken without the write of the request's own cycle.
  logic                 is_resp;
  logic                 tag_live;
  logic [    KEY_W-1:0] key;
  logic                 in_range;
  mr_t                  entry;
  logic                 entry_live;
  logic [         63:0] target;
  logic [         65:0] base;
  logic [         65:0] limit;
  logic [CNT_IDX_W-1:0] rd_index;
  logic                 right;  // the right the kind needs

  assign rd_index = req.rd_tag[CNT_IDX_W-1:0];
  assign is_resp = (req.kind == CHK_READ_RESP);
  assign tag_live = rd_live[rd_index];
  assign key = is_resp ? rd_ref[rd_index].lkey : req.key;
  assign in_range = (32'(key[MR_IDX_W-1:0]) < MRS);
  assign target = is_resp ? rd_ref[rd_index].va + req.addr : req.addr;

  always_comb begin
    entry = '0;
    entry_live = 1'b0;
    if (in_range) begin
      entry = mr_ref[MR_AW'(key[MR_IDX_W-1:0])];
      entry_live = mr_live[MR_AW'(key[MR_IDX_W-1:0])];
    end
  end

  assign base  = 66'(entry.base);
  assign limit = 66'(entry.base) + 66'(entry.len);

  always_comb begin
    case (req.kind)
      CHK_WRITE: right = entry.rights[RIGHT_REMOTE_WRITE];
      CHK_READ_REQ: right = entry.rights[RIGHT_REMOTE_READ];
      default: right = entry.rights[RIGHT_LOCAL_WRITE];
    endcase
  end

  // PROPERTIES
  logic ok;

  logic [CHK_LAT-1:0] mark_line;  // slots whose responses are not looked at

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_line <= '0;
    end else begin
      mark_line <= {mark_line[CHK_LAT-2:0], mark};
    end
  end

  assign ok = rsp_valid && rsp.ok && !mark_line[CHK_LAT-1];

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> ##CHK_LAT rsp_valid);

  a_key_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) ok |-> $past(in_range, CHK_LAT));

  a_read_tag_live :
  assert property (@(posedge clk) disable iff (!rst_n) ok && $past(
      is_resp, CHK_LAT
  ) |-> $past(
      tag_live, CHK_LAT
  ));

  a_entry_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ok |-> $past(entry_live, CHK_LAT));

  a_tag_match :
  assert property (@(posedge clk) disable iff (!rst_n) ok |-> $past(
      entry.tag == key[KEY_W-1:MR_IDX_W], CHK_LAT
  ));

  a_pd_match :
  assert property (@(posedge clk) disable iff (!rst_n) ok |-> $past(entry.pd == req.pd, CHK_LAT));

  a_right :
  assert property (@(posedge clk) disable iff (!rst_n) ok |-> $past(right, CHK_LAT));

  a_address :
  assert property (@(posedge clk) disable iff (!rst_n) ok |-> rsp.haddr == $past(target, CHK_LAT));

  a_above_base :
  assert property (@(posedge clk) disable iff (!rst_n) ok |-> 66'(rsp.haddr) >= $past(
      base, CHK_LAT
  ));

  a_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n) ok |-> 66'(rsp.haddr) + 66'($past(
      req.len, CHK_LAT
  )) <= $past(
      limit, CHK_LAT
  ));

  // TRIGGER COUNTS
  // A simulation run passes only when each antecedent above was met at least once.
  int unsigned hits_request = 0;
  int unsigned hits_ok = 0;
  int unsigned hits_ok_resp = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid) hits_request <= hits_request + 1;
      if (ok) hits_ok <= hits_ok + 1;
      if (ok && $past(is_resp, CHK_LAT)) hits_ok_resp <= hits_ok_resp + 1;
    end
  end

  final begin
    $display("PROPERTY %m.a_latency triggered %0d times", hits_request);
    $display("PROPERTY %m.a_read_tag_live triggered %0d times", hits_ok_resp);
    $display("PROPERTY %m.a_key_in_range triggered %0d times", hits_ok);
    $display("PROPERTY %m.a_entry_valid triggered %0d times", hits_ok);
    $display("PROPERTY %m.a_tag_match triggered %0d times", hits_ok);
    $display("PROPERTY %m.a_pd_match triggered %0d times", hits_ok);
    $display("PROPERTY %m.a_right triggered %0d times", hits_ok);
    $display("PROPERTY %m.a_address triggered %0d times", hits_ok);
    $display("PROPERTY %m.a_above_base triggered %0d times", hits_ok);
    $display("PROPERTY %m.a_below_limit triggered %0d times", hits_ok);
  end

endmodule
