// Grant properties of the context pipeline arbiter, for binding into the simulator.
module jsl_qp_ctx_arb_props #(
    parameter int SOURCES = 5,
    parameter int AW = 12
) (
    input logic               clk,
    input logic               rst_n,
    input logic               enable,
    input logic               desc_valid,
    input logic [     AW-1:0] desc_addr,
    input logic [SOURCES-1:0] op_valid,
    input logic [     AW-1:0] op_addr   [SOURCES],
    input logic [SOURCES-1:0] op_free,
    input logic               last_valid,
    input logic [     AW-1:0] last_addr,
    input logic               desc_grant,
    input logic [SOURCES-1:0] op_grant
);

  // ELIGIBILITY
  logic desc_eligible;
  logic [SOURCES-1:0] op_eligible;
  logic [SOURCES-1:0] op_held;  // eligible but for its own QP ahead of it

  assign desc_eligible = enable && desc_valid && !(last_valid && last_addr == desc_addr);

  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      op_held[i] = op_valid[i] && !op_free[i] && last_valid && last_addr == op_addr[i];
      op_eligible[i] = enable && op_valid[i] && !op_held[i];
    end
  end

  // PROPERTIES
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({desc_grant, op_grant}));

  a_desc_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) desc_grant |-> enable && desc_valid);

  a_op_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      |op_grant |-> enable && (op_grant & ~op_valid) == '0);

  // exclusive ownership of the modify stage
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_grant |-> !(last_valid && last_addr == desc_addr));

  a_op_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (op_grant & op_held) == '0);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_eligible || (|op_eligible) |-> desc_grant || (|op_grant));

  a_desc_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_eligible && !desc_grant ##1 desc_eligible |-> desc_grant);

  // TRIGGER COUNTS
  // A simulation run passes only when each antecedent above was met at least once.
  int unsigned hits_desc = 0;
  int unsigned hits_op = 0;
  int unsigned hits_held = 0;
  int unsigned hits_eligible = 0;
  int unsigned hits_turn = 0;
  logic desc_lost = 1'b0;

  always @(posedge clk) begin
    desc_lost <= rst_n && desc_eligible && !desc_grant;
    if (rst_n) begin
      if (desc_grant) hits_desc <= hits_desc + 1;
      if (|op_grant) hits_op <= hits_op + 1;
      if (|op_held) hits_held <= hits_held + 1;
      if (desc_eligible || (|op_eligible)) hits_eligible <= hits_eligible + 1;
      if (desc_lost && desc_eligible) hits_turn <= hits_turn + 1;
    end
  end

  final begin
    $display("PROPERTY %m.a_one_grant triggered %0d times", hits_desc + hits_op);
    $display("PROPERTY %m.a_desc_grant_valid triggered %0d times", hits_desc);
    $display("PROPERTY %m.a_op_grant_valid triggered %0d times", hits_op);
    $display("PROPERTY %m.a_desc_hold triggered %0d times", hits_desc);
    $display("PROPERTY %m.a_op_hold triggered %0d times", hits_held);
    $display("PROPERTY %m.a_work_conserving triggered %0d times", hits_eligible);
    $display("PROPERTY %m.a_desc_turn triggered %0d times", hits_turn);
  end

endmodule
