// QPs waiting for a send chunk, woken one at a time as chunks come free.
module jsl_tx_sched_chunkq
  import jsl_pkg::*;
#(
    parameter  int QPS = QP_NUM,
    localparam int QW  = $clog2(QPS)
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          wait_valid,   // from the decision, only with room
    input  logic [QW-1:0] wait_qpn,
    output logic          wait_space,
    input  logic          chunk_free,   // a chunk is offered by the pool
    input  logic          chunk_taken,
    input  logic          owner_valid,  // the pool grants to one QP only
    input  logic [QW-1:0] owner_qpn,
    input  logic          decided,      // a POP decision of decided_qpn
    input  logic [QW-1:0] decided_qpn,
    output logic          wake_valid,
    input  logic          wake_ready,
    output logic [QW-1:0] wake_qpn
);

  localparam int WAITQ = 8;

  logic          head_valid;
  logic          head_take;
  logic [QW-1:0] head_qpn;
  logic          offered;
  logic [QW-1:0] offered_qpn;
  logic          owner_woken;
  logic [QW-1:0] woken_qpn;
  logic          owner_wake;

  jsl_fifo #(
      .T    (logic [QW-1:0]),
      .DEPTH(WAITQ)
  ) u_wait (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wait_valid),
      .push_ready(wait_space),
      .push_data (wait_qpn),
      .pop_valid (head_valid),
      .pop_ready (head_take),
      .pop_data  (head_qpn),
      /* verilator lint_off PINCONNECTEMPTY */  // fill level not needed
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // One waiter is woken per free chunk, and the next only once that one has
  // taken the chunk or been decided without it. While the pool grants to an
  // owner, every waiter is woken and polls until the owner has its chunk.
  // The owner of a new grant is woken first, whether it waits here or not.
  assign owner_wake = owner_valid && !(owner_woken && woken_qpn == owner_qpn);
  assign wake_valid = owner_wake || head_valid && (owner_valid || chunk_free && !offered);
  assign wake_qpn   = owner_wake ? owner_qpn : head_qpn;
  assign head_take  = !owner_wake && wake_valid && wake_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_woken <= 1'b0;
    end else if (!owner_valid) begin
      owner_woken <= 1'b0;
    end else if (owner_wake && wake_ready) begin
      owner_woken <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (owner_wake && wake_ready) begin
      woken_qpn <= owner_qpn;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered <= 1'b0;
    end else if (head_take && !owner_valid) begin
      offered <= 1'b1;
    end else if (chunk_taken || decided && decided_qpn == offered_qpn) begin
      offered <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_take) begin
      offered_qpn <= head_qpn;
    end
  end

endmodule
