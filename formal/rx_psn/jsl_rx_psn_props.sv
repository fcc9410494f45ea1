// Acceptance properties of the PSN tracker, for binding into the simulator.
module jsl_rx_psn_props
  import jsl_pkg::*;
#(
    parameter  int WINDOW = WIN,
    localparam int POS_W  = $clog2(WINDOW)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              m2_valid,
    input logic              m2_at_cum,
    input logic [ PSN_W-1:0] m2_psn,
    input logic [ PSN_W-1:0] m2_cum,
    input logic [WINDOW-1:0] m2_bitmap,
    input logic              res_new,
    input logic [ PSN_W-1:0] res_cum,
    input logic              commit,
    input logic              res_release,
    input logic              wb_write,
    input logic [WINDOW-1:0] wb_bitmap
);

  logic [PSN_W-1:0] ahead;
  logic [POS_W-1:0] position;

  assign ahead = m2_psn - m2_cum;
  assign position = m2_psn[POS_W-1:0];

  // ADMISSION
  a_new_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_valid && res_new |-> ahead < PSN_W'(WINDOW));

  a_new_not_received :
  assert property (@(posedge clk) disable iff (!rst_n)
      m2_valid && res_new && !m2_at_cum |-> !m2_bitmap[position]);

  // MARKING
  // An accepted PSN ahead of the cumulative point is set in the bitmap written back, and one at
  // the cumulative point is passed by it, so neither can be admitted again.
  a_new_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && !m2_at_cum && !res_release |=> wb_write && wb_bitmap[$past(
      position
  )]);

  a_cum_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && m2_at_cum |-> (res_cum - m2_cum) != '0);

  // CUMULATIVE POINT
  a_cum_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> (res_cum - m2_cum) <= PSN_W'(WINDOW));

  // TRIGGER COUNTS
  // A simulation run passes only when each antecedent above was met at least once.
  int unsigned hits_in_window = 0;
  int unsigned hits_not_received = 0;
  int unsigned hits_marked = 0;
  int unsigned hits_at_cum = 0;
  int unsigned hits_commit = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m2_valid && res_new) hits_in_window <= hits_in_window + 1;
      if (m2_valid && res_new && !m2_at_cum) hits_not_received <= hits_not_received + 1;
      if (commit && !m2_at_cum && !res_release) hits_marked <= hits_marked + 1;
      if (commit && m2_at_cum) hits_at_cum <= hits_at_cum + 1;
      if (commit) hits_commit <= hits_commit + 1;
    end
  end

  final begin
    $display("PROPERTY %m.a_new_in_window triggered %0d times", hits_in_window);
    $display("PROPERTY %m.a_new_not_received triggered %0d times", hits_not_received);
    $display("PROPERTY %m.a_new_marked triggered %0d times", hits_marked);
    $display("PROPERTY %m.a_cum_passes triggered %0d times", hits_at_cum);
    $display("PROPERTY %m.a_cum_forward triggered %0d times", hits_commit);
  end

endmodule
