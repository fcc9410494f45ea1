// Formal harness of the frame assembly stage around the egress beat queue.
module jsl_tx_build_beatq_formal
  import jsl_pkg::*;
  import jsl_tx_build_pkg::*;
#(
    parameter int DEPTH = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic                start_en,
    input logic                job_valid,
    input job_t                job,
    input logic                tready,
    input logic [MAC_DW-1:0]   txbuf_rsp
);

  localparam int CW = $clog2(DEPTH + 1);

  logic started = 1'b0;
  logic job_pop;

  jsl_lookup_if #(
      .REQ_T(txbuf_req_t),
      .RSP_T(txbuf_rsp_t)
  ) txbuf_rd ();
  jsl_event_if #(.T(logic [SLOT_W-1:0])) txbuf_free ();
  jsl_event_if #(.T(cnt_id_t)) cnt ();
  jsl_axis_if mac_tx ();

  assign txbuf_rd.rsp_valid = 1'b1;
  assign txbuf_rd.rsp = txbuf_rsp;
  assign mac_tx.tready = tready;

  // UNIT
  jsl_tx_build_asm #(
      .BEATQ_DEPTH(DEPTH)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .start_en  (start_en),
      .job_valid (job_valid),
      .job       (job),
      .job_pop   (job_pop),
      .txbuf_rd  (txbuf_rd),
      .txbuf_free(txbuf_free),
      .cnt       (cnt),
      .mac_tx    (mac_tx)
  );

  // INPUT CONSTRAINTS
  // Jobs, the enable and the MAC ready are left free, so the proof holds for any job stream
  // and any backpressure.
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // BEATS ON THEIR WAY TO THE QUEUE
  logic [3:0] in_pipe;

  always_comb begin
    in_pipe = '0;
    for (int s = 1; s <= TXBUF_LAT; s++) begin
      in_pipe += 4'(dut.tok_valid[s] && !dut.tok[s].drop);
    end
    in_pipe += 4'(dut.rot_valid && !dut.rot_tok.drop);
    in_pipe += 4'(dut.out_valid && !dut.out_tok.drop);
  end

  // PROPERTIES
  always_comb begin
    if (started && rst_n) begin
      assert (!(dut.beat_push && !dut.bq_push_ready));
    end
  end

  // Helper invariants that close the induction: the in-flight count matches the pipeline, the
  // credit bound holds, and the queue's output buffer holds at most two words.
  always_comb begin
    if (started && rst_n) begin
      assert (dut.beats_in_flight == in_pipe);
      assert ((CW + 1)'(dut.beatq_count) + (CW + 1)'(dut.beats_in_flight) <= (CW + 1)'(DEPTH));
      assert (dut.u_beatq.ram_count <= CW'(DEPTH));
      assert (2'(dut.u_beatq.out_count) + 2'(dut.u_beatq.read_pending) <= 2'd2);
    end
  end

  // REACHABILITY
  always_comb begin
    if (started && rst_n) begin
      cover (dut.beatq_count == CW'(DEPTH));
      cover (dut.beatq_count == CW'(DEPTH - 1) && dut.beat_push);
    end
  end

endmodule
