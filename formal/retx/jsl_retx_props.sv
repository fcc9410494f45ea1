// Resend properties of the retransmission tracker, for binding into the simulator.
module jsl_retx_props
  import jsl_pkg::*;
  import jsl_retx_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          exp_valid,
    input logic          exp_ready,
    input expiry_t       exp_data,
    input window_t       rec,           // window record in the decision stage
    input board_t        board_data,
    input logic          resend_push,
    input resend_t       resend_data,
    input logic    [3:0] resend_count,
    input logic          rtq_busy,      // the retransmit queue holds runs of a request
    input logic          rtq_valid,
    input logic          rtq_ready,
    input rtq_t          rtq_data,
    input logic          loss_ready
);

  localparam int OPEN_MAX = 16;  // requests in the resend queue and the retransmit queue

  function automatic logic [WIN-1:0] span(logic [OFFSET_W-1:0] low, logic [OFFSET_W-1:0] high);
    logic [WIN-1:0] ones;
    ones = '1;
    return (ones << low) & (ones >> (OFFSET_W'(WIN - 1) - high));
  endfunction

  // EXPIRY IN THE DECISION STAGE
  // An expiry is applied two cycles after it is taken, to the window record read at the take.
  logic [1:0] exp_stage;
  expiry_t exp_q[2];
  board_t board;
  logic [PSN_W-1:0] span_now;
  logic [OFFSET_W:0] mark_low;
  logic [WIN-1:0] in_flight;
  logic [WIN-1:0] before_timer;
  logic pend_in;
  logic [WIN-1:0] refused;
  logic exp_live;
  logic [WIN-1:0] due;
  logic [WIN-1:0] named;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exp_stage <= '0;
    end else begin
      exp_stage <= {exp_stage[0], exp_valid && exp_ready};
    end
    exp_q[0] <= exp_data;
    exp_q[1] <= exp_q[0];
  end

  assign board = rec.board_valid ? board_data : '0;
  assign span_now = rec.next - rec.una;
  assign mark_low = (rec.mark == '0) ? (OFFSET_W + 1)'(1) : rec.mark;
  assign in_flight = (span_now >= PSN_W'(WIN)) ? '1 : ~({WIN{1'b1}} << span_now[OFFSET_W-1:0]);
  assign before_timer = (mark_low >= (OFFSET_W + 1)'(WIN)) ? '1 :
      ~({WIN{1'b1}} << mark_low[OFFSET_W-1:0]);
  assign pend_in = rec.pend && (rec.pend_psn - rec.una) < span_now;
  assign refused = (board.refused | (pend_in ? WIN'(1) << OFFSET_W'(rec.pend_psn - rec.una) : '0)) &
      in_flight;
  assign exp_live = exp_stage[1] && rec.state == QPS_RTS && rec.armed && rec.slot == exp_q[1].slot;

  // The expiry cases in order: refused PSNs alone, nothing at the retry limit, otherwise every PSN
  // sent before the timer started and not SACKed.
  assign due = !exp_live ? '0 : (refused != '0) ? refused : (rec.retries == 3'(RETRY_LIMIT)) ? '0 :
      in_flight & before_timer & ~board.sacked;
  assign named = span(resend_data.low, resend_data.high) & ~resend_data.sacked;

  // the bounds the formal harness assumes of the record an expiry meets
  a_record_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_stage[1] |-> span_now <= PSN_W'(WIN) && rec.mark <= (OFFSET_W + 1)'(WIN));

  a_request_names :
  assert property (@(posedge clk) disable iff (!rst_n) resend_push |-> named != '0);

  a_expiry_resends :
  assert property (@(posedge clk) disable iff (!rst_n)
      due != '0 |-> resend_push && resend_data.qpn == exp_q[1].qpn &&
      resend_data.base == rec.una && named == due);

  // OPEN RESEND REQUESTS
  // Runs leave in request order, so each run must lie in the oldest request that still has PSNs.
  logic [QPN_W-1:0] open_qpn[OPEN_MAX];
  logic [PSN_W-1:0] open_base[OPEN_MAX];
  logic [WIN-1:0] open_left[OPEN_MAX];
  int unsigned open_age[OPEN_MAX];  // cycles in which the scheduler and the rate hook take
  int unsigned open_bound[OPEN_MAX];
  int unsigned open_head;
  int unsigned open_count;
  // A request takes the retransmit queue one cycle and then one cycle per run.
  function automatic int unsigned cost(logic [WIN-1:0] psns);
    return 1 + $countones(psns & ~(psns << 1));
  endfunction

  int unsigned cost_ahead;

  always_comb begin
    cost_ahead = 0;
    for (int i = 0; i < OPEN_MAX; i++) begin
      if (i < open_count) begin
        cost_ahead += cost(open_left[(open_head+i)%OPEN_MAX]);
      end
    end
  end

  logic run_taken;
  logic [PSN_W-1:0] run_offset;
  logic [WIN-1:0] run_mask;
  logic run_in_head;
  logic head_late;

  assign run_taken = rtq_valid && rtq_ready;
  assign run_offset = rtq_data.psn - open_base[open_head];
  assign run_mask = (run_offset >= PSN_W'(WIN)) ? '0 : span(
      OFFSET_W'(run_offset), OFFSET_W'(run_offset + PSN_W'(rtq_data.count) - PSN_W'(1))
  );
  assign run_in_head = open_count != 0 && rtq_data.qpn == open_qpn[open_head] &&
      run_offset < PSN_W'(WIN) && (run_offset + PSN_W'(rtq_data.count)) <= PSN_W'(WIN) &&
      (run_mask & ~open_left[open_head]) == '0;
  assign head_late = open_count != 0 && open_age[open_head] >= open_bound[open_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_head  <= 0;
      open_count <= 0;
    end else begin
      int unsigned head;
      int unsigned count;
      head  = open_head;
      count = open_count;
      for (int i = 0; i < OPEN_MAX; i++) begin
        if (rtq_ready && loss_ready) begin
          open_age[i] <= open_age[i] + 1;
        end
      end
      if (run_taken && run_in_head) begin
        open_left[head] <= open_left[head] & ~run_mask;
        if ((open_left[head] & ~run_mask) == '0) begin
          head  = (head + 1) % OPEN_MAX;
          count = count - 1;
        end
      end
      if (resend_push && named != '0) begin
        open_qpn[(head+count)%OPEN_MAX]   <= resend_data.qpn;
        open_base[(head+count)%OPEN_MAX]  <= resend_data.base;
        open_left[(head+count)%OPEN_MAX]  <= named;
        open_age[(head+count)%OPEN_MAX]   <= 0;
        open_bound[(head+count)%OPEN_MAX] <= 1 + cost_ahead + cost(named);
        count = count + 1;
      end
      open_head  <= head;
      open_count <= count;
    end
  end

  a_run_requested :
  assert property (@(posedge clk) disable iff (!rst_n) run_taken |-> run_in_head);

  a_resend_bound :
  assert property (@(posedge clk) disable iff (!rst_n) open_count != 0 |-> !head_late);

  // TRIGGER COUNTS
  // A simulation run passes only when each antecedent above was met at least once.
  int unsigned hits_expiry = 0;
  int unsigned hits_push = 0;
  int unsigned hits_due = 0;
  int unsigned hits_run = 0;
  int unsigned hits_open = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (exp_stage[1]) hits_expiry <= hits_expiry + 1;
      if (resend_push) hits_push <= hits_push + 1;
      if (due != '0) hits_due <= hits_due + 1;
      if (run_taken) hits_run <= hits_run + 1;
      if (open_count != 0) hits_open <= hits_open + 1;
    end
  end

  final begin
    $display("PROPERTY %m.a_record_bounds triggered %0d times", hits_expiry);
    $display("PROPERTY %m.a_request_names triggered %0d times", hits_push);
    $display("PROPERTY %m.a_expiry_resends triggered %0d times", hits_due);
    $display("PROPERTY %m.a_run_requested triggered %0d times", hits_run);
    $display("PROPERTY %m.a_resend_bound triggered %0d times", hits_open);
  end

endmodule
