// Formal harness of the context pipeline arbiter with three sources and four QPs.
module jsl_qp_ctx_arb_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       enable,
    input logic       desc_valid,
    input logic [1:0] desc_addr,
    input logic [2:0] op_valid,
    input logic [1:0] op_addr_0,
    input logic [1:0] op_addr_1,
    input logic [1:0] op_addr_2,
    input logic [2:0] op_free
);

  localparam int SOURCES = 3;
  localparam int AW = 2;

  logic [AW-1:0] op_addr[SOURCES];
  logic desc_grant;
  logic [SOURCES-1:0] op_grant;
  logic entered_valid;  // operation that entered the pipeline last cycle
  logic [AW-1:0] entered_addr;
  logic [AW-1:0] granted_addr;
  logic started = 1'b0;
  logic desc_eligible;
  logic [SOURCES-1:0] op_eligible;

  assign op_addr[0] = op_addr_0;
  assign op_addr[1] = op_addr_1;
  assign op_addr[2] = op_addr_2;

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

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (rst_n && desc_held) begin
      assume (desc_valid && desc_addr == desc_addr_q);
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

      // no idle cycle while someone may go
      if (enable && (desc_eligible || (|op_eligible))) begin
        assert (desc_grant || (|op_grant));
      end

      // a descriptor that lost once takes its next eligible cycle
      if (enable && desc_waiting && desc_eligible) begin
        assert (desc_grant);
      end

      // the arbiter remembers the lost turn, which makes the induction close
      assert (!desc_waiting || dut.desc_turn);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (desc_waiting && desc_grant);
      cover (op_grant[2] && op_free[2] && entered_valid && entered_addr == op_addr[2]);
      cover (enable && desc_eligible && !desc_grant && (|op_grant));
    end
  end

endmodule
