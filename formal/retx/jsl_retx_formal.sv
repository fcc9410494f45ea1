// Formal harness of the retransmission tracker's resend queue and retransmit queue.
module jsl_retx_formal
  import jsl_pkg::*;
  import jsl_retx_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             watch_qpn_in,
    input logic [PSN_W-1:0] watch_psn_in,
    input logic             watch_pick,    // watch this request of the watched PSN
    input logic             push,
    input logic             push_qpn,
    input logic [PSN_W-1:0] push_base,
    input logic [      2:0] push_low,
    input logic [      2:0] push_high,
    input logic [      7:0] push_sacked,
    input logic [      1:0] push_kind,
    input logic             loss_ready     // loss port free for the runs
);

  localparam int RESEND_DEPTH = 8;
  localparam int FIRST_BOUND = 6;  // resend request to its run with no request ahead
  localparam int AHEAD_BOUND = 5;  // added for each request ahead

  // WATCHED QP AND PSN
  logic started = 1'b0;
  logic [QPN_W-1:0] watch_qpn;
  logic [PSN_W-1:0] watch_psn;
  logic watch_qpn_q;
  logic [PSN_W-1:0] watch_psn_q;
  logic loss_ready_q;

  assign watch_qpn = QPN_W'(watch_qpn_in);
  assign watch_psn = watch_psn_in;

  always_ff @(posedge clk) begin
    started      <= 1'b1;
    watch_qpn_q  <= watch_qpn_in;
    watch_psn_q  <= watch_psn_in;
    loss_ready_q <= loss_ready;
  end

  // RESEND REQUESTS
  // Requests span at most the 8-PSN window from their base. A loss request names one PSN, and
  // una is never SACKed, so a timeout request starts with a PSN to send.
  resend_t request;
  logic [$clog2(RESEND_DEPTH+1)-1:0] count;

  always_comb begin
    request = '{
        qpn: QPN_W'(push_qpn),
        gen: '0,
        base: push_base,
        sacked: WIN'(push_sacked),
        low: OFFSET_W'(push_low),
        high: OFFSET_W'(push_high),
        kind: resend_kind_e'(push_kind)
    };
  end

  // The loss port alternates between window events and lost PSNs, so the runs never wait two
  // cycles in a row while the rate hook takes every event. The window pushes a request only with
  // room, so the queue never refuses one.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (watch_qpn_in == watch_qpn_q);
      assume (watch_psn_in == watch_psn_q);
      assume (loss_ready || loss_ready_q);
    end
    if (push) begin
      assume (32'(count) < RESEND_DEPTH);
      assume (push_kind != 2'd3);
      assume (push_low <= push_high);
      assume (push_kind != 2'(RS_LOSS) || push_low == push_high);
      assume (push_kind != 2'(RS_TIMEOUT) || (push_low == '0 && !push_sacked[0]));
    end
  end

  // UNITS
  logic resend_valid;
  logic resend_ready;
  resend_t resend_head;
  logic rtq_valid;
  rtq_t rtq_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic push_ready;
  logic run_loss_valid;
  loss_t run_loss_data;
  logic add_valid;
  logic add_timeout;
  logic [COUNT_W-1:0] add_count;
  /* verilator lint_on UNUSEDSIGNAL */

  jsl_fifo #(
      .T    (resend_t),
      .DEPTH(RESEND_DEPTH)
  ) u_resend_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push),
      .push_ready(push_ready),
      .push_data (request),
      .pop_valid (resend_valid),
      .pop_ready (resend_ready),
      .pop_data  (resend_head),
      .count     (count)
  );

  // the scheduler takes every run
  jsl_retx_rtq u_rtq (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (resend_valid),
      .req_ready  (resend_ready),
      .req_data   (resend_head),
      .rtq_valid  (rtq_valid),
      .rtq_ready  (1'b1),
      .rtq_data   (rtq_data),
      .loss_valid (run_loss_valid),
      .loss_ready (loss_ready),
      .loss_data  (run_loss_data),
      .add_valid  (add_valid),
      .add_timeout(add_timeout),
      .add_count  (add_count)
  );

  // REQUEST AND RUN OF THE WATCHED PSN
  logic [PSN_W-1:0] offset;
  logic names;
  logic covers;

  assign offset = watch_psn - push_base;
  assign names = push && request.qpn == watch_qpn && offset <= PSN_W'(push_high) &&
      offset >= PSN_W'(push_low) && !push_sacked[offset[2:0]];
  assign covers = rtq_valid && rtq_data.qpn == watch_qpn &&
      (watch_psn - rtq_data.psn) < PSN_W'(rtq_data.count);

  // WAIT OF THE WATCHED PSN
  logic waiting;
  logic [7:0] age;
  logic [3:0] ahead;  // requests queued before the watched one
  logic [3:0] ahead_now;

  assign ahead_now = 4'(count) + 4'(u_rtq.busy && u_rtq.pending != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      age     <= '0;
      ahead   <= '0;
    end else if (waiting && covers) begin
      waiting <= 1'b0;
    end else if (!waiting && names && watch_pick) begin
      waiting <= 1'b1;
      age     <= '0;
      ahead   <= ahead_now;
    end else if (waiting) begin
      age <= age + 8'd1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      assert (!waiting || age < 8'(FIRST_BOUND) + 8'(AHEAD_BOUND) * 8'(ahead));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (waiting && covers && ahead == '0 && age == 8'(FIRST_BOUND - 1));
      cover (waiting && covers && age >= 8'(FIRST_BOUND));
    end
  end

endmodule
