// Unit testbench of the receive PSN tracker at full and formal window sizes.
module tb_rx_psn;

  logic clk = 1'b0;
  logic full_done;
  logic small_done;
  int   full_failures;
  int   small_failures;
  int   cycles = 0;

  always #2 clk = ~clk;

  tb_rx_psn_run #(
      .WINDOW (256),
      .BITMAPS(4),
      .QPS    (8),
      .CYCLES (30000),
      .SEED   (11)
  ) u_full (
      .clk     (clk),
      .finished(full_done),
      .failures(full_failures)
  );

  tb_rx_psn_run #(
      .WINDOW (8),
      .BITMAPS(2),
      .QPS    (8),
      .CYCLES (30000),
      .SEED   (23)
  ) u_small (
      .clk     (clk),
      .finished(small_done),
      .failures(small_failures)
  );

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 100000) begin
      $fatal(1, "watchdog: runs did not finish");
    end
  end

  // The done flags are read only after the first edge, because a random initial
  // state can hold them high before the runs clear them at time zero.
  initial begin
    @(posedge clk);
    wait (full_done === 1'b1 && small_done === 1'b1);
    if (full_failures == 0 && small_failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d and %0d mismatches", full_failures, small_failures);
    end
  end

endmodule
