// Release of built packets from the TX buffer in QP order.
module jsl_tx_sched_release
  import jsl_pkg::*;
  import jsl_tx_sched_pkg::*;
#(
    parameter  int QPS   = QP_NUM,
    parameter  int SLOTS = TXBUF_SLOTS,
    localparam int QW    = $clog2(QPS),
    localparam int SW    = $clog2(SLOTS)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              build,
    input  logic  [   SW-1:0] build_slot,
    input  logic  [   QW-1:0] build_qpn,
    input  desc_t             build_desc,
    input  logic  [SLOTS-1:0] payload_in,
    input  logic  [SLOTS-1:0] failed,
    output logic              out_valid,
    output out_t              out_head,
    input  logic              out_pop
);

  localparam int OUTQ = 4;

  // PICK STATE
  // A packet leaves once its payload is in and the packet built before it on
  // the same QP has left, so a slow payload read holds back only its own QP.
  // The pick is registered as a one-hot grant and its index, and applied to
  // the slot list in the next cycle, which also reads the descriptor. The
  // loop from one pick to the next is the index compare of the follower's
  // link and one arbiter, with no search and no mux on the slot number.
  logic                               pick_valid;
  logic                               order_valid;
  logic  [         SLOTS-1:0]         pick_grant;
  logic  [            SW-1:0]         pick_slot;
  logic  [         SLOTS-1:0]         rel_grant;  // picked last cycle, zero when none
  logic                               rel_valid;
  logic  [            SW-1:0]         rel_slot;
  logic                               desc_valid;  // descriptor of the slot released last cycle
  logic                               desc_failed;
  desc_t                              out_rdata;
  logic                               out_space;
  logic  [$clog2(OUTQ+1)-1:0]         out_count;

  logic  [         SLOTS-1:0]         pend;  // built and not yet released
  logic  [         SLOTS-1:0]         tail;  // newest pending slot of its QP
  logic  [         SLOTS-1:0][QW-1:0] slot_qpn;
  logic  [         SLOTS-1:0]         pred_valid;  // waits for the slot in pred
  logic  [         SLOTS-1:0][SW-1:0] pred;
  logic  [         SLOTS-1:0]         same_tail;
  logic                               build_pred_valid;
  logic  [            SW-1:0]         build_pred;
  logic  [         SLOTS-1:0]         held;  // pending after last cycle's pick
  logic  [         SLOTS-1:0]         pred_held;  // predecessor not yet released
  logic  [         SLOTS-1:0]         slot_ready;
  logic  [         SLOTS-1:0]         ahead;  // slots above the last pick
  logic  [         SLOTS-1:0]         upper;
  logic  [         SLOTS-1:0]         upper_first;
  logic  [         SLOTS-1:0]         any_first;

  // bit s is set when a bit below s is set, in log2(SLOTS) levels
  function automatic logic [SLOTS-1:0] below_any(logic [SLOTS-1:0] bits);
    logic [SLOTS-1:0] span;
    span = bits << 1;
    for (int step = 1; step < SLOTS; step = step * 2) begin
      span = span | (span << step);
    end
    return span;
  endfunction

  // index of a one-hot or empty vector, one OR tree per bit
  function automatic logic [SW-1:0] slot_index(logic [SLOTS-1:0] onehot);
    logic [SW-1:0]    index;
    logic [SLOTS-1:0] with_bit;
    for (int b = 0; b < SW; b++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        with_bit[slot] = onehot[slot] && ((slot >> b) & 1) == 1;
      end
      index[b] = |with_bit;
    end
    return index;
  endfunction

  // LAST PICK
  // A packet built in the cycle of its predecessor's pick still links to it
  // and is freed here, one cycle later.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      held[slot] = pend[slot] && !rel_grant[slot];
      pred_held[slot] = pred_valid[slot] && !(rel_valid && pred[slot] == rel_slot);
    end
    slot_ready = held & ~pred_held & payload_in;
  end

  // TAIL SEARCH
  // At most one held slot is the tail of a QP, so the hits are ORed into the
  // index and the old tail is cleared from the hit vector itself.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      same_tail[slot] = held[slot] && tail[slot] && slot_qpn[slot] == build_qpn;
    end
    build_pred = slot_index(same_tail);
    build_pred_valid = |same_tail;
  end

  // PICK
  // Round robin over the slots: the first ready slot above the last pick,
  // else the first ready slot.
  always_comb begin
    upper = slot_ready & ahead;
    upper_first = upper & ~below_any(upper);
    any_first = slot_ready & ~below_any(slot_ready);
    pick_grant = (|upper) ? upper_first : any_first;
    pick_slot = slot_index(pick_grant);
    order_valid = |slot_ready;
  end

  assign pick_valid = order_valid && int'(out_count) + int'(rel_valid) + int'(desc_valid) < OUTQ;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend       <= '0;
      tail       <= '0;
      pred_valid <= '0;
      ahead      <= '0;
      rel_grant  <= '0;
      rel_valid  <= 1'b0;
      desc_valid <= 1'b0;
    end else begin
      rel_valid  <= pick_valid;
      rel_grant  <= pick_valid ? pick_grant : '0;
      desc_valid <= rel_valid;
      if (pick_valid) begin
        ahead <= below_any(pick_grant);
      end
      pend       <= held;
      pred_valid <= pred_held;
      if (build) begin
        pend[build_slot]       <= 1'b1;
        pred_valid[build_slot] <= build_pred_valid;
        tail                   <= (tail & ~same_tail) | (SLOTS'(1) << build_slot);
      end
    end
  end

  always_ff @(posedge clk) begin
    rel_slot    <= pick_slot;
    desc_failed <= failed[rel_slot];
    if (build) begin
      slot_qpn[build_slot] <= build_qpn;
      pred[build_slot]     <= build_pred;
    end
  end

  // DESCRIPTOR READ
  jsl_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH($bits(desc_t))
  ) u_desc (
      .clk  (clk),
      .re   (rel_valid),
      .raddr(rel_slot),
      .rdata(out_rdata),
      .we   (build),
      .waddr(build_slot),
      .wdata(build_desc)
  );

  jsl_fifo #(
      .T    (out_t),
      .DEPTH(OUTQ)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(desc_valid && out_space),
      .push_ready(out_space),
      .push_data ('{desc: out_rdata, failed: desc_failed}),
      .pop_valid (out_valid),
      .pop_ready (out_pop),
      .pop_data  (out_head),
      .count     (out_count)
  );

endmodule
