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

  localparam int OP_WAIT_MAX = 5 * SOURCES;  // the specification's bounds
  localparam int DESC_WAIT_MAX = 4;
  localparam int WAIT_W = $clog2(OP_WAIT_MAX + 2);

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
      desc_eligible || (|(op_eligible & ~op_free)) |-> desc_grant || (|op_grant));

  // BOUNDED WAITS
  // Waits count enabled cycles from the first cycle a request is valid.
  logic [WAIT_W-1:0] op_wait[SOURCES];
  logic [WAIT_W-1:0] desc_wait;
  logic [1:0] desc_losses;  // cycles the descriptor lost while not held

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_wait   <= '0;
      desc_losses <= '0;
      for (int i = 0; i < SOURCES; i++) begin
        op_wait[i] <= '0;
      end
    end else begin
      if (!desc_valid || desc_grant) begin
        desc_wait   <= '0;
        desc_losses <= '0;
      end else begin
        if (enable && desc_wait != '1) desc_wait <= desc_wait + 1'b1;
        if (desc_eligible && desc_losses != '1) desc_losses <= desc_losses + 1'b1;
      end
      for (int i = 0; i < SOURCES; i++) begin
        if (!op_valid[i] || op_grant[i]) begin
          op_wait[i] <= '0;
        end else if (enable && op_wait[i] != '1) begin
          op_wait[i] <= op_wait[i] + 1'b1;
        end
      end
    end
  end

  a_desc_losses :
  assert property (@(posedge clk) disable iff (!rst_n) desc_losses <= 2'd2);

  a_desc_wait :
  assert property (@(posedge clk) disable iff (!rst_n) desc_wait <= WAIT_W'(DESC_WAIT_MAX));

  for (genvar i = 0; i < SOURCES; i++) begin : g_op_wait
    a_op_wait :
    assert property (@(posedge clk) disable iff (!rst_n) op_wait[i] <= WAIT_W'(OP_WAIT_MAX));
  end

  // TRIGGER COUNTS
  // A simulation run passes only when each antecedent above was met at least once.
  int unsigned hits_desc = 0;
  int unsigned hits_op = 0;
  int unsigned hits_held = 0;
  int unsigned hits_eligible = 0;
  int unsigned hits_losses = 0;
  int unsigned hits_desc_wait = 0;
  int unsigned hits_op_wait = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (desc_grant) hits_desc <= hits_desc + 1;
      if (|op_grant) hits_op <= hits_op + 1;
      if (|op_held) hits_held <= hits_held + 1;
      if (desc_eligible || (|op_eligible)) hits_eligible <= hits_eligible + 1;
      if (desc_grant && desc_losses != '0) hits_losses <= hits_losses + 1;
      if (desc_grant && desc_wait != '0) hits_desc_wait <= hits_desc_wait + 1;
      for (int i = 0; i < SOURCES; i++) begin
        if (op_grant[i] && op_wait[i] != '0) hits_op_wait <= hits_op_wait + 1;
      end
    end
  end

  final begin
    $display("PROPERTY %m.a_one_grant triggered %0d times", hits_desc + hits_op);
    $display("PROPERTY %m.a_desc_grant_valid triggered %0d times", hits_desc);
    $display("PROPERTY %m.a_op_grant_valid triggered %0d times", hits_op);
    $display("PROPERTY %m.a_desc_hold triggered %0d times", hits_desc);
    $display("PROPERTY %m.a_op_hold triggered %0d times", hits_held);
    $display("PROPERTY %m.a_work_conserving triggered %0d times", hits_eligible);
    $display("PROPERTY %m.a_desc_losses triggered %0d times", hits_losses);
    $display("PROPERTY %m.a_desc_wait triggered %0d times", hits_desc_wait);
    $display("PROPERTY %m.a_op_wait triggered %0d times", hits_op_wait);
  end

endmodule
