// One RAM-backed FIFO against a queue, under random and under steady traffic.
module tb_ram_fifo_run #(
    parameter int DEPTH  = 1024,
    parameter int CYCLES = 20000,
    parameter int SEED   = 1
) (
    input  logic clk,
    output logic finished,
    output int   failures
);

  localparam int W = 16;
  localparam int CW = $clog2(DEPTH + 5);
  localparam int STEADY = 2000;

  logic rst_n = 1'b0;
  logic push_valid = 1'b0;
  logic [W-1:0] push_data = '0;
  logic pop_valid;
  logic pop_ready = 1'b0;
  logic [W-1:0] pop_data;
  logic [CW-1:0] count;

  logic [W-1:0] model[$];
  int pops = 0;
  int pushes = 0;

  jsl_ram_fifo #(
      .T    (logic [W-1:0]),
      .DEPTH(DEPTH)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  // CHECK EVERY POP
  always @(posedge clk) begin
    if (rst_n && int'(count) != model.size()) begin
      failures <= failures + 1;
      $error("depth %0d: count %0d, queue holds %0d", DEPTH, count, model.size());
    end
    if (rst_n && pop_valid && pop_ready) begin
      pops <= pops + 1;
      if (model.size() == 0) begin
        failures <= failures + 1;
        $error("depth %0d: pop from an empty queue", DEPTH);
      end else begin
        if (pop_data != model[0]) begin
          failures <= failures + 1;
          $error("depth %0d: popped %h, expected %h", DEPTH, pop_data, model[0]);
        end
        void'(model.pop_front());
      end
    end
    if (rst_n && push_valid) begin
      model.push_back(push_data);
      pushes <= pushes + 1;
    end
  end

  // STIMULUS
  initial begin
    int steady_pops;
    void'($urandom(SEED));
    failures = 0;
    finished = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // random phase, the push rate swept so the queue both fills and drains
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int push_pct;
      push_pct = ((cycle / 2000) % 2 == 0) ? 70 : 30;
      push_valid <= (int'(count) + 1 < DEPTH) && ($urandom() % 100 < push_pct);
      push_data  <= W'($urandom());
      pop_ready  <= $urandom() % 100 < 50;
      @(posedge clk);
    end

    // steady phase, one push and one pop in every cycle from a part-filled queue
    push_valid <= 1'b0;
    pop_ready  <= 1'b0;
    @(posedge clk);
    for (int fill = 0; fill < 9; fill++) begin
      push_valid <= 1'b1;
      push_data  <= W'(fill);
      @(posedge clk);
    end
    push_valid <= 1'b0;
    repeat (8) @(posedge clk);
    steady_pops = pops;
    for (int cycle = 0; cycle < STEADY; cycle++) begin
      push_valid <= 1'b1;
      push_data  <= W'($urandom());
      pop_ready  <= 1'b1;
      @(posedge clk);
    end
    // the bank wait may cost a pop at the start, never one in every cycle
    if (pops - steady_pops < STEADY - 2) begin
      failures <= failures + 1;
      $error("depth %0d: %0d pops in %0d cycles of steady traffic", DEPTH, pops - steady_pops,
             STEADY);
    end

    // drain
    push_valid <= 1'b0;
    pop_ready  <= 1'b1;
    repeat (DEPTH + 16) @(posedge clk);
    if (model.size() != 0 || count != '0) begin
      failures <= failures + 1;
      $error("depth %0d: %0d words left, count %0d", DEPTH, model.size(), count);
    end
    @(posedge clk);
    $display("depth %0d: %0d pushes, %0d pops", DEPTH, pushes, pops);
    finished = 1'b1;
  end

endmodule
