// Ready queue of QPs with one in-queue bit per QP.
module jsl_tx_sched_rdyq
  import jsl_pkg::*;
#(
    parameter  int QPS = QP_NUM,
    localparam int QW  = $clog2(QPS)
) (
    input logic clk,
    input logic rst_n,
    input logic requeue,  // from the engine, always taken
    input logic [QW-1:0] requeue_qpn,
    input logic ack_wake,  // from ackinfo, always taken
    input logic [QW-1:0] ack_wake_qpn,
    input logic retire_wake,
    output logic retire_wake_ready,
    input logic [QW-1:0] retire_wake_qpn,
    input logic fetch_wake,
    output logic fetch_wake_ready,
    input logic [QW-1:0] fetch_wake_qpn,
    input logic db_wake,
    output logic db_wake_ready,
    input logic [QW-1:0] db_wake_qpn,
    input logic db_wake_fetching,
    input logic chunk_wake,
    output logic chunk_wake_ready,
    input logic [QW-1:0] chunk_wake_qpn,
    input logic park,  // left the engine waiting for an ACK or retirement
    input logic [QW-1:0] park_qpn,
    input logic [2:1] stage_valid,  // engine stages after the pop
    input logic [2:1][QW-1:0] stage_qpn,
    output logic pop_valid,
    input logic pop_ready,
    output logic [QW-1:0] pop_qpn
);

  logic [QPS-1:0] queued;
  logic           own_valid;
  logic [ QW-1:0] own_qpn;
  logic           wake_valid;
  logic [ QW-1:0] wake_qpn;
  logic           pick_wake;
  logic           popped;
  logic [ QW-1:0] popped_qpn;

  assign popped = pop_valid && pop_ready;
  assign popped_qpn = pop_qpn;

  // A QP popped in this cycle may be pushed again at once, because the
  // engine reads its state one cycle later and could miss the event.
  function automatic logic absent(logic [QW-1:0] qpn);
    return !queued[qpn] || (popped && popped_qpn == qpn);
  endfunction

  // An ACK or a retirement matters only to a parked QP, and to one in the
  // engine whose decision may have read the state before the event. Such a
  // QP is marked as it passes, and it is queued again rather than parked.
  logic [QPS-1:0] parked;
  logic [    2:1] missed;
  logic           missed_now;
  logic           park_push;

  // wakes that name a QP in flight
  logic           hit_popped;
  logic           hit_stage1;
  logic           hit_stage2;

  assign hit_popped = (ack_wake && ack_wake_qpn == popped_qpn) || (retire_wake && retire_wake_qpn == popped_qpn);
  assign hit_stage1 = (ack_wake && ack_wake_qpn == stage_qpn[1]) || (retire_wake && retire_wake_qpn == stage_qpn[1]);
  assign hit_stage2 = (ack_wake && ack_wake_qpn == stage_qpn[2]) || (retire_wake && retire_wake_qpn == stage_qpn[2]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      missed <= '0;
    end else begin
      missed[1] <= popped && hit_popped;
      missed[2] <= stage_valid[1] && (missed[1] || hit_stage1);
    end
  end

  assign missed_now = stage_valid[2] && (missed[2] || hit_stage2);
  assign park_push  = park && missed_now;

  // PUSH FILTER
  // One wake is pushed per cycle, so a wake that needs no push never waits.
  logic push_own;
  logic push_wake;
  logic [QW-1:0] wake_push_qpn;
  logic ack_push;
  logic retire_push;
  logic fetch_push;
  logic db_push;
  logic chunk_push;

  function automatic logic fresh(logic [QW-1:0] qpn);
    return absent(qpn) && !(push_own && requeue_qpn == qpn);
  endfunction

  always_comb begin
    push_own = (requeue || park_push) && absent(requeue_qpn);
    ack_push = ack_wake && fresh(ack_wake_qpn) && parked[ack_wake_qpn];
    retire_push = retire_wake && fresh(retire_wake_qpn) && parked[retire_wake_qpn];
    fetch_push = fetch_wake && fresh(fetch_wake_qpn);
    db_push = db_wake && fresh(db_wake_qpn) && !db_wake_fetching;
    chunk_push = chunk_wake && fresh(chunk_wake_qpn);
    retire_wake_ready = !(retire_push && ack_push);
    fetch_wake_ready = !(fetch_push && (ack_push || retire_push));
    db_wake_ready = !(db_push && (ack_push || retire_push || fetch_push));
    chunk_wake_ready = !(chunk_push && (ack_push || retire_push || fetch_push || db_push));
    push_wake = ack_push || retire_push || fetch_push || db_push || chunk_push;
    if (ack_push) begin
      wake_push_qpn = ack_wake_qpn;
    end else if (retire_push) begin
      wake_push_qpn = retire_wake_qpn;
    end else if (fetch_push) begin
      wake_push_qpn = fetch_wake_qpn;
    end else if (db_push) begin
      wake_push_qpn = db_wake_qpn;
    end else begin
      wake_push_qpn = chunk_wake_qpn;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      parked <= '0;
    end else begin
      if (popped) begin
        queued[popped_qpn] <= 1'b0;
        parked[popped_qpn] <= 1'b0;
      end
      if (park && !missed_now) begin
        parked[park_qpn] <= 1'b1;
      end
      if (push_own) begin
        queued[requeue_qpn] <= 1'b1;
      end
      if (push_wake) begin
        queued[wake_push_qpn] <= 1'b1;
      end
    end
  end

  // QUEUES
  jsl_tx_sched_qpq #(
      .QPS(QPS)
  ) u_own (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_own),
      .push_qpn  (requeue_qpn),
      .pop_valid (own_valid),
      .pop_ready (pop_ready && !pick_wake),
      .pop_qpn   (own_qpn)
  );

  jsl_tx_sched_qpq #(
      .QPS(QPS)
  ) u_wake (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_wake),
      .push_qpn  (wake_push_qpn),
      .pop_valid (wake_valid),
      .pop_ready (pop_ready && pick_wake),
      .pop_qpn   (wake_qpn)
  );

  // ROUND ROBIN
  logic wake_turn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_turn <= 1'b0;
    end else if (popped) begin
      wake_turn <= !pick_wake;
    end
  end

  // A head whose QP is still in the engine would be refused, so the other
  // queue goes instead.
  logic own_free;
  logic wake_free;

  assign own_free = own_valid && !((stage_valid[1] && stage_qpn[1] == own_qpn) ||
                                    (stage_valid[2] && stage_qpn[2] == own_qpn));
  assign wake_free = wake_valid && !((stage_valid[1] && stage_qpn[1] == wake_qpn) ||
                                     (stage_valid[2] && stage_qpn[2] == wake_qpn));
  assign pick_wake = wake_free && (wake_turn || !own_free);
  assign pop_valid = own_free || wake_free;
  assign pop_qpn = pick_wake ? wake_qpn : own_qpn;

endmodule
