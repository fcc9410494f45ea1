// Retransmit queue that cuts resend requests into runs of PSNs.
module jsl_retx_rtq
  import jsl_pkg::*;
  import jsl_retx_pkg::*;
#(
    parameter int RUN_DEPTH = 4
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  req_valid,
    output logic                  req_ready,
    input  resend_t               req_data,
    output logic                  rtq_valid,
    input  logic                  rtq_ready,
    output rtq_t                  rtq_data,
    output logic                  loss_valid,
    input  logic                  loss_ready,
    output loss_t                 loss_data,
    output logic                  add_valid,    // PSNs resent by one run, a cycle later
    output logic                  add_timeout,
    output logic    [COUNT_W-1:0] add_count
);

  typedef struct packed {
    logic [QPN_W-1:0]   qpn;
    logic [PSN_W-1:0]   psn;
    logic [COUNT_W-1:0] count;
  } run_t;

  function automatic logic [OFFSET_W-1:0] lowest(logic [WIN-1:0] vec);
    logic [OFFSET_W-1:0] idx;
    idx = '0;
    for (int i = WIN - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = OFFSET_W'(i);
      end
    end
    return idx;
  endfunction

  function automatic logic [WIN-1:0] span(logic [OFFSET_W-1:0] low, logic [OFFSET_W-1:0] high);
    logic [WIN-1:0] ones;
    ones = '1;
    return (ones << low) & (ones >> (OFFSET_W'(WIN - 1) - high));
  endfunction

  // CURRENT REQUEST
  logic                                   busy;
  logic         [              QPN_W-1:0] cur_qpn;
  logic         [              GEN_W-1:0] cur_gen;
  logic         [              PSN_W-1:0] cur_base;
  resend_kind_e                           cur_kind;
  logic         [                WIN-1:0] pending;  // offsets still to send
  logic         [           OFFSET_W-1:0] run_first;
  logic         [           OFFSET_W-1:0] run_last;
  logic         [                WIN-1:0] run_ends;
  logic         [                WIN-1:0] keep_mask;
  logic         [            COUNT_W-1:0] run_count_now;
  logic                                   out_free;
  logic                                   run_room;
  logic                                   emit;
  logic                                   run_push;
  run_t                                   run_push_data;
  logic         [$clog2(RUN_DEPTH+1)-1:0] run_count;

  // Each run ends at the lowest end bit, so both ends come from two
  // independent priority encoders.
  assign run_ends = pending & ~(pending >> 1);
  assign run_first = lowest(pending);
  assign run_last = lowest(run_ends);
  assign keep_mask = ~span('0, run_last);
  assign run_count_now = COUNT_W'(run_last) - COUNT_W'(run_first) + COUNT_W'(1);

  assign out_free = !rtq_valid || rtq_ready;
  assign run_room = (32'(run_count) < RUN_DEPTH - 1) || (cur_kind != RS_LOSS);
  assign emit = busy && (pending != '0) && out_free && run_room;
  assign req_ready = !busy || (pending == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy      <= 1'b0;
      rtq_valid <= 1'b0;
    end else begin
      if (req_valid && req_ready) begin
        busy <= 1'b1;
      end else if (busy && pending == '0) begin
        busy <= 1'b0;
      end
      if (emit) begin
        rtq_valid <= 1'b1;
      end else if (rtq_ready) begin
        rtq_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      cur_qpn  <= req_data.qpn;
      cur_gen  <= req_data.gen;
      cur_base <= req_data.base;
      cur_kind <= req_data.kind;
      pending  <= ~req_data.sacked & span(req_data.low, req_data.high);
    end else if (emit) begin
      pending <= pending & keep_mask;
    end
    if (emit) begin
      rtq_data.qpn     <= cur_qpn;
      rtq_data.gen     <= cur_gen;
      rtq_data.psn     <= cur_base + PSN_W'(run_first);
      rtq_data.count   <= run_count_now;
      rtq_data.timeout <= (cur_kind == RS_TIMEOUT);
    end
  end

  // COUNTER ADDS
  // The run length leaves through a register, because the two searches of
  // pending followed by the counter adder do not fit in one cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_valid <= 1'b0;
    end else begin
      add_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    add_timeout <= (cur_kind == RS_TIMEOUT);
    add_count   <= run_count_now;
  end

  // LOSS EVENTS, one per PSN declared lost
  assign run_push = emit && (cur_kind == RS_LOSS);
  assign run_push_data = '{
          qpn: cur_qpn,
          psn: cur_base + PSN_W'(run_first),
          count: run_count_now
      };

  // A run is cut only with room for its loss events.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               run_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               run_valid;
  logic               run_pop;
  run_t               run_head;
  logic [COUNT_W-1:0] run_done;

  jsl_fifo #(
      .T    (run_t),
      .DEPTH(RUN_DEPTH)
  ) u_runs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(run_push),
      .push_ready(run_push_ready),
      .push_data (run_push_data),
      .pop_valid (run_valid),
      .pop_ready (run_pop),
      .pop_data  (run_head),
      .count     (run_count)
  );

  assign loss_valid = run_valid;
  assign loss_data = '{
          qpn: run_head.qpn,
          psn: run_head.psn + PSN_W'(run_done),
          path: '0,
          kind: RATE_LOSS
      };
  assign run_pop = run_valid && loss_ready && (run_done + COUNT_W'(1) == run_head.count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_done <= '0;
    end else if (run_valid && loss_ready) begin
      run_done <= run_pop ? '0 : run_done + COUNT_W'(1);
    end
  end

endmodule
