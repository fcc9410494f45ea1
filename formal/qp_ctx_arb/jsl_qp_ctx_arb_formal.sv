// Formal harness of the context pipeline arbiter with four QPs.
module jsl_qp_ctx_arb_formal #(
    parameter int SOURCES = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 enable,
    input logic                 desc_valid,
    input logic [          1:0] desc_addr,
    input logic [  SOURCES-1:0] op_valid,
    input logic [2*SOURCES-1:0] op_addr_flat,
    input logic [  SOURCES-1:0] op_free
);

  localparam int AW = 2;
  localparam int OP_WAIT_MAX = 5 * SOURCES;  // the specification's bounds
  localparam int DESC_WAIT_MAX = 4;
  localparam int WAIT_W = 5;

  logic [AW-1:0] op_addr[SOURCES];
  logic desc_grant;
  logic [SOURCES-1:0] op_grant;
  logic entered_valid;  // operation that entered the pipeline last cycle
  logic [AW-1:0] entered_addr;
  logic [AW-1:0] granted_addr;
  logic started = 1'b0;
  logic desc_eligible;
  logic [SOURCES-1:0] op_eligible;
  logic [SOURCES-1:0] op_free_q;
  logic [AW-1:0] op_addr_q[SOURCES];
  logic [SOURCES-1:0] op_held;  // waited last cycle and may not change
  logic [WAIT_W-1:0] op_wait[SOURCES];  // enabled cycles waited without a grant
  logic [WAIT_W-1:0] desc_wait;
  logic [1:0] desc_losses;  // eligible cycles the descriptor lost

  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      op_addr[i] = op_addr_flat[AW*i+:AW];
    end
  end

  jsl_qp_ctx_arb #(
      .SOURCES(SOURCES),
      .AW     (AW)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .desc_valid(desc_valid),
      .desc_addr (desc_addr),
      .op_valid  (op_valid),
      .op_addr   (op_addr),
      .op_free   (op_free),
      .last_valid(entered_valid),
      .last_addr (entered_addr),
      .desc_grant(desc_grant),
      .op_grant  (op_grant)
  );

  // PIPELINE ENTRY
  always_comb begin
    granted_addr = desc_addr;
    for (int i = 0; i < SOURCES; i++) begin
      if (op_grant[i]) begin
        granted_addr = op_addr[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entered_valid <= 1'b0;
      entered_addr  <= '0;
    end else begin
      entered_valid <= desc_grant || (|op_grant);
      entered_addr  <= granted_addr;
    end
  end

  // INPUT CONSTRAINTS
  // A descriptor is a stream item, so it stays valid and unchanged until granted.
  logic desc_waiting;  // the descriptor lost an eligible cycle and is still held
  logic [AW-1:0] desc_addr_q;
  logic desc_held;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      desc_held    <= 1'b0;
      desc_waiting <= 1'b0;
    end else begin
      desc_held    <= desc_valid && !desc_grant;
      desc_addr_q  <= desc_addr;
      desc_waiting <= desc_valid && !desc_grant && (desc_waiting || (enable && desc_eligible));
    end
  end

  // An internal request may be withdrawn, but it does not change while it stays.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_held <= '0;
    end else begin
      op_held <= op_valid & ~op_grant;
    end
    op_free_q <= op_free;
    for (int i = 0; i < SOURCES; i++) begin
      op_addr_q[i] <= op_addr[i];
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n && desc_held) begin
      assume (desc_valid && desc_addr == desc_addr_q);
    end
    for (int i = 0; i < SOURCES; i++) begin
      if (rst_n && op_held[i] && op_valid[i]) begin
        assume (op_addr[i] == op_addr_q[i] && op_free[i] == op_free_q[i]);
      end
    end
  end

  // WAIT COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_wait   <= '0;
      desc_losses <= '0;
      for (int i = 0; i < SOURCES; i++) begin
        op_wait[i] <= '0;
      end
    end else begin
      if (!desc_valid || desc_grant) begin
        desc_losses <= '0;
      end else if (enable && desc_eligible && desc_losses != '1) begin
        desc_losses <= desc_losses + 1'b1;
      end
      if (!desc_valid || desc_grant) begin
        desc_wait <= '0;
      end else if (enable && desc_wait != '1) begin
        desc_wait <= desc_wait + 1'b1;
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

  // ELIGIBILITY
  assign desc_eligible = desc_valid && !(entered_valid && entered_addr == desc_addr);

  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      op_eligible[i] = op_valid[i] && (op_free[i] || !(entered_valid && entered_addr == op_addr[i]));
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      assert (($countones({desc_grant, op_grant})) <= 1);
      assert (!desc_grant || (enable && desc_valid));
      assert ((op_grant & ~op_valid) == '0);
      assert (enable || !(desc_grant || (|op_grant)));

      // exclusive ownership of the modify stage
      assert (!(desc_grant && entered_valid && entered_addr == desc_addr));
      for (int i = 0; i < SOURCES; i++) begin
        assert (!(op_grant[i] && !op_free[i] && entered_valid && entered_addr == op_addr[i]));
      end

      // no idle cycle while a request that needs a slot may go
      if (enable && (desc_eligible || (|(op_eligible & ~op_free)))) begin
        assert (desc_grant || (|op_grant));
      end

      // a descriptor loses at most two cycles it is free to take
      assert (desc_losses <= 2'd2);

      // the arbiter remembers the lost turn, which makes the induction close
      assert (!desc_waiting || dut.desc_turn);

      // bounded waits, counted in enabled cycles
      assert (desc_wait <= DESC_WAIT_MAX);
      for (int i = 0; i < SOURCES; i++) begin
        assert (op_wait[i] <= OP_WAIT_MAX);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (desc_waiting && desc_grant);
      cover (op_grant[2] && op_free[2] && entered_valid && entered_addr == op_addr[2]);
      cover (enable && desc_eligible && !desc_grant && (|op_grant));
      cover (desc_losses == 2'd2 && desc_grant);
    end
  end

endmodule
