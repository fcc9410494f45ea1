// Picks one operation per cycle for the context pipeline.
module jsl_qp_ctx_arb #(
    parameter int SOURCES = 5,
    parameter int AW = 12
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               enable,
    input  logic               desc_valid,
    input  logic [     AW-1:0] desc_addr,
    input  logic [SOURCES-1:0] op_valid,
    input  logic [     AW-1:0] op_addr   [SOURCES],
    input  logic [SOURCES-1:0] op_free,              // needs no pipeline slot of its QP
    input  logic               last_valid,           // operation entering the pipeline
    input  logic [     AW-1:0] last_addr,
    output logic               desc_grant,
    output logic [SOURCES-1:0] op_grant
);

  localparam int SW = (SOURCES > 1) ? $clog2(SOURCES) : 1;

  logic [SW-1:0] pointer;
  logic desc_turn;  // a descriptor waited and goes next
  logic desc_ok;
  logic [SOURCES-1:0] op_ok;
  logic op_any;
  logic [SW-1:0] op_pick;

  // ELIGIBILITY
  // An operation of the QP that entered the pipeline last cycle waits one
  // cycle, because the modify stage needs two cycles per QP.
  assign desc_ok = enable && desc_valid && !(last_valid && (last_addr == desc_addr));

  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      op_ok[i] = enable && op_valid[i] && (op_free[i] || !(last_valid && (last_addr == op_addr[i])));
    end
  end

  // ROUND ROBIN OVER INTERNAL SOURCES
  // The first eligible source at or above the pointer wins, else the first
  // eligible one below it.
  always_comb begin
    logic found_above;
    logic [SW-1:0] pick_above;
    logic [SW-1:0] pick_any;
    found_above = 1'b0;
    pick_above = '0;
    pick_any = '0;
    op_any = 1'b0;
    for (int i = SOURCES - 1; i >= 0; i--) begin
      if (op_ok[i]) begin
        op_any   = 1'b1;
        pick_any = SW'(i);
        if (SW'(i) >= pointer) begin
          found_above = 1'b1;
          pick_above  = SW'(i);
        end
      end
    end
    op_pick = found_above ? pick_above : pick_any;
  end

  // DESCRIPTORS AGAINST INTERNAL OPERATIONS
  // An internal operation wins over a waiting descriptor, but a descriptor
  // that lost once takes the next slot, so neither side can starve.
  always_comb begin
    desc_grant = 1'b0;
    op_grant   = '0;
    if (desc_ok && (desc_turn || !op_any)) begin
      desc_grant = 1'b1;
    end else if (op_any) begin
      op_grant[op_pick] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer   <= '0;
      desc_turn <= 1'b0;
    end else begin
      if (|op_grant) begin
        pointer <= (op_pick == SW'(SOURCES - 1)) ? '0 : op_pick + SW'(1);
      end
      if (desc_grant) begin
        desc_turn <= 1'b0;
      end else if (enable && desc_valid) begin
        desc_turn <= 1'b1;
      end
    end
  end

endmodule
