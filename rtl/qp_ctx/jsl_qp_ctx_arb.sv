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
  localparam int PADDED = 1 << SW;  // sources padded to every index value

  logic [SW-1:0] pointer;
  logic desc_turn;  // a descriptor waited and goes next
  logic head_first;  // the head source goes first when it meets the descriptor's QP
  logic desc_ok;
  logic [SOURCES-1:0] op_ok;
  logic op_any;
  logic [SW-1:0] op_pick;
  logic head_valid;
  logic [SW-1:0] head;
  logic [AW-1:0] head_addr;
  logic head_reserve;
  logic desc_reserve;
  logic meet;
  logic [AW-1:0] addr_padded[PADDED];
  logic [PADDED-1:0] free_padded;
  logic [PADDED-1:0] grant_padded;

  // Index of the first set bit at or above from, else of the first set bit below it.
  function automatic logic [SW-1:0] first_from(logic [SOURCES-1:0] bits, logic [SW-1:0] from);
    logic found_above;
    logic [SW-1:0] above;
    logic [SW-1:0] any;
    found_above = 1'b0;
    above = '0;
    any = '0;
    for (int i = SOURCES - 1; i >= 0; i--) begin
      if (bits[i]) begin
        any = SW'(i);
        if (SW'(i) >= from) begin
          found_above = 1'b1;
          above = SW'(i);
        end
      end
    end
    return found_above ? above : any;
  endfunction

  // PADDED SOURCES
  // Reads by a source index go to copies padded to 2^SW entries, so that no
  // index can pass the end of an array. The padding entries are never picked.
  always_comb begin
    addr_padded = '{default: '0};
    for (int i = 0; i < SOURCES; i++) begin
      addr_padded[i] = op_addr[i];
    end
  end

  assign free_padded = PADDED'(op_free);
  assign grant_padded = PADDED'(op_grant);

  // HEAD OF THE ROUND
  // The pointer rests on the first valid source at or above it. That source
  // keeps the pointer until it is granted, so a source held by its QP for a
  // cycle is never passed over.
  assign head_valid = |op_valid;
  assign head = first_from(op_valid, pointer);

  assign head_addr = addr_padded[head];

  // QP RESERVATIONS
  // No other operation enters the QP of the head source or of a waiting
  // descriptor. Without this, grants to that QP every other cycle would hold
  // the waiter on every cycle it could go. Where the head source and the
  // descriptor wait on one QP they take turns.
  assign head_reserve = enable && head_valid && !free_padded[head];
  assign desc_reserve = enable && desc_valid && desc_turn;
  assign meet = head_reserve && desc_valid && (head_addr == desc_addr);

  // ELIGIBILITY
  // An operation of the QP that entered the pipeline last cycle waits one
  // cycle, because the modify stage needs two cycles per QP.
  assign desc_ok = enable && desc_valid && !(last_valid && (last_addr == desc_addr))
      && !(meet && head_first);

  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      op_ok[i] = enable && op_valid[i] && (op_free[i] || !(last_valid && (last_addr == op_addr[i])));
      if (SW'(i) == head && head_reserve) begin
        op_ok[i] = op_ok[i] && !(meet && !head_first);
      end else begin
        op_ok[i] = op_ok[i] && !(head_reserve && (head_addr == op_addr[i]))
            && !(desc_reserve && (desc_addr == op_addr[i]));
      end
    end
  end

  // ROUND ROBIN OVER INTERNAL SOURCES
  // The first eligible source at or above the pointer wins, else the first
  // eligible one below it.
  assign op_any  = |op_ok;
  assign op_pick = first_from(op_ok, pointer);

  // DESCRIPTORS AGAINST INTERNAL OPERATIONS
  // An internal operation wins over a waiting descriptor, but a descriptor
  // that lost once takes the next slot, so neither side can starve.
  always_comb begin
    desc_grant = 1'b0;
    op_grant   = '0;
    if (desc_ok && (desc_turn || meet || !op_any)) begin
      desc_grant = 1'b1;
    end else if (op_any) begin
      op_grant[op_pick] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer    <= '0;
      desc_turn  <= 1'b0;
      head_first <= 1'b1;
    end else begin
      if (grant_padded[head] && head_valid) begin
        pointer <= (head == SW'(SOURCES - 1)) ? '0 : head + SW'(1);
      end else if (head_valid) begin
        pointer <= head;
      end
      if (desc_grant) begin
        desc_turn <= 1'b0;
      end else if (enable && desc_valid) begin
        desc_turn <= 1'b1;
      end
      if (meet && desc_grant) begin
        head_first <= 1'b1;
      end else if (meet && grant_padded[head]) begin
        head_first <= 1'b0;
      end
    end
  end

endmodule
