// Beat queue room of the frame assembly, for binding into the simulator.
module jsl_tx_build_beatq_props
  import jsl_pkg::*;
#(
    parameter  int DEPTH = 32,
    localparam int CW    = $clog2(DEPTH + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 beat_push,
    input logic                 push_ready,
    input logic [       CW-1:0] count,
    input logic [          3:0] beats_in_flight,
    input logic [TXBUF_LAT:1]   tok_valid,
    input logic [TXBUF_LAT:1]   tok_drop,
    input logic                 rot_valid,
    input logic                 rot_drop,
    input logic                 out_valid,
    input logic                 out_drop
);

  logic [3:0] in_pipe;

  always_comb begin
    in_pipe = '0;
    for (int s = 1; s <= TXBUF_LAT; s++) begin
      in_pipe += 4'(tok_valid[s] && !tok_drop[s]);
    end
    in_pipe += 4'(rot_valid && !rot_drop);
    in_pipe += 4'(out_valid && !out_drop);
  end

  // ROOM
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> push_ready);

  // CREDIT
  // The in-flight count matches the beats in the pipeline, and with the queue it never
  // exceeds the depth.
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_pipe != '0 || beats_in_flight != '0 |-> beats_in_flight == in_pipe);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      beats_in_flight != '0 |-> (CW + 1)'(count) + (CW + 1)'(beats_in_flight) <= (CW + 1)'(DEPTH));

  // TRIGGER COUNTS
  // A simulation run passes only when each antecedent above was met at least once.
  int unsigned hits_push = 0;
  int unsigned hits_pipe = 0;
  int unsigned hits_flight = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (beat_push) hits_push <= hits_push + 1;
      if (in_pipe != '0 || beats_in_flight != '0) hits_pipe <= hits_pipe + 1;
      if (beats_in_flight != '0) hits_flight <= hits_flight + 1;
    end
  end

  final begin
    $display("PROPERTY %m.a_push_room triggered %0d times", hits_push);
    $display("PROPERTY %m.a_in_flight triggered %0d times", hits_pipe);
    $display("PROPERTY %m.a_credit_bound triggered %0d times", hits_flight);
  end

endmodule
