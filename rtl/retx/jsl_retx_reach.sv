// Table of recently sent QPs that tells whether an ACK lies at or before its window's next.
module jsl_retx_reach
  import jsl_pkg::*;
#(
    parameter  int DEPTH = 16,
    localparam int AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    // first sends taken by the sent queue
    input  logic             sent_valid,
    input  logic [QPN_W-1:0] sent_qpn,
    input  logic [GEN_W-1:0] sent_gen,
    input  logic [PSN_W-1:0] sent_psn,
    // commands taken by the send window
    input  logic             cmd_valid,
    input  logic [QPN_W-1:0] cmd_qpn,
    // staged ACK
    input  logic [QPN_W-1:0] ack_qpn,
    input  logic [GEN_W-1:0] ack_gen,
    input  logic [PSN_W-1:0] ack_psn,
    output logic             ack_reach
);

  localparam logic [PSN_W-1:0] SPAN = PSN_W'(WIN);

  // INPUT REGISTERS
  // Both streams are registered, so the table's write decode starts from a
  // flop. The cycle of lag only lowers high, which keeps an ACK in reach
  // at or before next.
  logic             write_valid;
  logic [QPN_W-1:0] write_qpn;
  logic [GEN_W-1:0] write_gen;
  logic [PSN_W-1:0] write_high;
  logic             clear_valid;
  logic [QPN_W-1:0] clear_qpn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      clear_valid <= 1'b0;
    end else begin
      write_valid <= sent_valid;
      clear_valid <= cmd_valid;
    end
  end

  always_ff @(posedge clk) begin
    write_qpn  <= sent_qpn;
    write_gen  <= sent_gen;
    write_high <= sent_psn + 1'b1;
    clear_qpn  <= cmd_qpn;
  end

  // TABLE
  logic [DEPTH-1:0] valid;
  logic [QPN_W-1:0] qpn                                [DEPTH];
  logic [GEN_W-1:0] gen                                [DEPTH];
  logic [PSN_W-1:0] high                               [DEPTH];
  logic [   AW-1:0] victim;  // round-robin replacement

  logic [DEPTH-1:0] held;  // entry of the written QPN
  logic [DEPTH-1:0] cleared;
  logic [DEPTH-1:0] fill;
  logic             write;
  logic             miss;

  // A command and a send of one QPN in the same cycle write nothing, because
  // the send may belong to the generation that the command ends.
  assign write = write_valid && !(clear_valid && (clear_qpn == write_qpn));

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      held[i]    = valid[i] && (qpn[i] == write_qpn);
      cleared[i] = clear_valid && valid[i] && (qpn[i] == clear_qpn);
    end
  end

  assign miss = (held == '0);

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      fill[i] = write && (held[i] || (miss && (victim == AW'(i))));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid  <= '0;
      victim <= '0;
    end else begin
      valid <= (valid & ~cleared) | fill;
      if (write && miss) begin
        victim <= (victim == AW'(DEPTH - 1)) ? '0 : victim + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (fill[i]) begin
        qpn[i]  <= write_qpn;
        gen[i]  <= write_gen;
        high[i] <= write_high;
      end
    end
  end

  // LOOKUP
  // Every entry has its own distance, so the match and the range check run
  // side by side and meet in one OR.
  logic [DEPTH-1:0] match;
  logic [DEPTH-1:0] near;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic [PSN_W-1:0] distance;
      distance = high[i] - ack_psn;
      match[i] = valid[i] && (qpn[i] == ack_qpn) && (gen[i] == ack_gen);
      near[i]  = (distance <= SPAN);
    end
  end

  assign ack_reach = ((match & near) != '0);

endmodule
