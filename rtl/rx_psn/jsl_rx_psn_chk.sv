// Assertions on the receive PSN tracker and its bitmap pool.
module jsl_rx_psn_chk
  import jsl_pkg::*;
#(
    parameter  int WINDOW  = WIN,
    parameter  int BITMAPS = BMP_NUM,
    localparam int IDX_W   = (BITMAPS > 1) ? $clog2(BITMAPS) : 1,
    localparam int CW      = $clog2(BITMAPS + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             sweeping,
    input logic             m2_valid,
    input logic             commit,
    input logic             release_bmp,
    input logic             res_new,
    input logic             res_dup,
    input logic [PSN_W-1:0] m2_cum,
    input logic [PSN_W-1:0] res_cum,
    input logic             m2_at_cum,
    input logic             alloc,
    input logic [IDX_W-1:0] alloc_index,
    input logic             free_valid,
    input logic             push_valid,
    input logic [IDX_W-1:0] push_index,
    input logic [   CW-1:0] free_count
);

  // CLASSIFICATION
  a_class_one :
  assert property (@(posedge clk) disable iff (!rst_n) m2_valid |-> !(res_new && res_dup));

  a_commit_new_only :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> res_new);

  a_commit_not_release :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit && release_bmp));

  // The cumulative point moves only forward and by at most one window.
  a_cum_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> ((res_cum - m2_cum) <= PSN_W'(WINDOW)));

  a_cum_moves_on_cum :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && !m2_at_cum |-> (res_cum == m2_cum));

  a_cum_advances :
  assert property (@(posedge clk) disable iff (!rst_n) commit && m2_at_cum |-> (res_cum != m2_cum));

  // POOL OWNERSHIP
  logic [BITMAPS-1:0] owned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      if (alloc) begin
        owned[alloc_index] <= 1'b1;
      end
      if (push_valid && !sweeping) begin
        owned[push_index] <= 1'b0;
      end
    end
  end

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free_valid && !owned[alloc_index]);

  a_free_owned_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && !sweeping |-> owned[push_index]);

  a_free_never_dry :
  assert property (@(posedge clk) disable iff (!rst_n) free_count != '0 |-> free_valid);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= CW'(BITMAPS));

  // BITMAP POOL LOW-WATER MARK
  // The mark spans resets, so it is set once at time zero rather than by a reset.
  int pool_low;

  initial pool_low = BITMAPS;

  always @(posedge clk) begin
    if (rst_n && !sweeping && 32'(free_count) < pool_low) begin
      pool_low <= 32'(free_count);
    end
  end

  final $display("POOL %m.bitmaps low-water %0d of %0d", pool_low, BITMAPS);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) !sweeping |-> (32'(free_count) + $countones(
      owned
  ) == BITMAPS));

  // COVER POINTS
  c_bitmap_pool_empty :
  cover property (@(posedge clk) disable iff (!rst_n) !sweeping && free_count == '0);

endmodule
