// Unit testbench of the RAM-backed FIFO, in two banks and on one two-port RAM.
module tb_ram_fifo;

  logic clk = 1'b0;
  logic banked_done;
  logic single_done;
  int   banked_failures;
  int   single_failures;

  always #2 clk = ~clk;

  // 512 words of 16 bits in each bank
  tb_ram_fifo_run #(
      .DEPTH(1024),
      .SEED (5)
  ) u_banked (
      .clk     (clk),
      .finished(banked_done),
      .failures(banked_failures)
  );

  // 32 words of 16 bits, too small to bank
  tb_ram_fifo_run #(
      .DEPTH(64),
      .SEED (9)
  ) u_single (
      .clk     (clk),
      .finished(single_done),
      .failures(single_failures)
  );

  initial begin
    fork
      wait (banked_done && single_done);
      begin
        repeat (200000) @(posedge clk);
        $fatal(1, "watchdog: runs did not finish");
      end
    join_any
    if (banked_failures == 0 && single_failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d and %0d mismatches", banked_failures, single_failures);
    end
  end

endmodule
