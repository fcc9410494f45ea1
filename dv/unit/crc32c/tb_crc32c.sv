// Unit testbench of the CRC-32C engine against a bytewise model.
module tb_crc32c;

  localparam int BYTES = 256;
  localparam int IDX_W = $clog2(BYTES);
  localparam int FRAMES = 3000;
  localparam int WATCHDOG = 400000;

  logic               clk = 1'b0;
  logic               rst_n;
  logic               in_valid;
  logic               in_sop;
  logic               in_eop;
  logic [BYTES*8-1:0] in_data;
  logic [  IDX_W-1:0] in_first;
  logic [  IDX_W-1:0] in_last;
  logic               out_valid;
  logic [       31:0] out_crc;

  always #1 clk = ~clk;

  jsl_crc32c #(
      .BYTES(BYTES)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_sop   (in_sop),
      .in_eop   (in_eop),
      .in_data  (in_data),
      .in_first (in_first),
      .in_last  (in_last),
      .out_valid(out_valid),
      .out_crc  (out_crc)
  );

  // MODEL
  function automatic logic [31:0] crc_model(byte unsigned data[$]);
    logic [31:0] crc;
    crc = 32'hFFFFFFFF;
    foreach (data[i]) begin
      crc ^= 32'(data[i]);
      for (int n = 0; n < 8; n++) begin
        crc = (crc >> 1) ^ (crc[0] ? 32'h82F63B78 : 32'h0);
      end
    end
    return crc ^ 32'hFFFFFFFF;
  endfunction

  // SCOREBOARD
  logic [31:0] expected[$];
  int unsigned due[$];  // cycle at which the result must appear
  int unsigned cycle = 0;
  int unsigned checked = 0;
  int unsigned errors = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired");
    end
    if (rst_n && in_valid && in_eop) begin
      due.push_back(cycle + dut.LATENCY);
    end
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        $error("unexpected result %08x", out_crc);
        errors++;
      end else begin
        logic [31:0] want;
        int unsigned when;
        want = expected.pop_front();
        when = due.pop_front();
        if (out_crc !== want || cycle != when) begin
          $error("result %08x at cycle %0d, expected %08x at %0d", out_crc, cycle, want, when);
          errors++;
        end
        checked++;
      end
    end
  end

  // DRIVER
  task automatic idle_beat();
    in_valid <= 1'b0;
    in_sop   <= 1'($urandom);
    in_eop   <= 1'($urandom);
    in_first <= IDX_W'($urandom);
    in_last  <= IDX_W'($urandom);
    for (int w = 0; w < BYTES / 4; w++) begin
      in_data[w*32+:32] <= $urandom;
    end
    @(posedge clk);
  endtask

  task automatic send_frame(byte unsigned data[$], int first, int gap_pct);
    int total;
    int beats;
    int pos;
    total = first + data.size();
    beats = (total + BYTES - 1) / BYTES;
    pos   = 0;
    for (int b = 0; b < beats; b++) begin
      logic [BYTES*8-1:0] beat;
      while ($urandom_range(
          99
      ) < gap_pct) begin
        idle_beat();
      end
      for (int j = 0; j < BYTES; j++) begin
        int idx;
        idx = b * BYTES + j - first;
        beat[j*8+:8] = (idx >= 0 && idx < data.size()) ? data[idx] : 8'($urandom);
      end
      in_valid <= 1'b1;
      in_sop   <= (b == 0);
      in_eop   <= (b == beats - 1);
      in_data  <= beat;
      in_first <= (b == 0) ? IDX_W'(first) : IDX_W'($urandom);
      in_last  <= (b == beats - 1) ? IDX_W'(total - 1 - b * BYTES) : IDX_W'($urandom);
      if (b == beats - 1) begin
        expected.push_back(crc_model(data));
      end
      @(posedge clk);
    end
  endtask

  function automatic void random_frame(output byte unsigned data[$], input int max_len);
    int len;
    data = {};
    case ($urandom_range(
        3
    ))
      0: len = $urandom_range(1, 8);
      1: len = $urandom_range(1, BYTES);
      default: len = $urandom_range(1, max_len);
    endcase
    for (int i = 0; i < len; i++) begin
      data.push_back(8'($urandom));
    end
  endfunction

  task automatic drain();
    int unsigned limit;
    in_valid <= 1'b0;
    limit = cycle + 100;
    while (expected.size() != 0 && cycle < limit) begin
      @(posedge clk);
    end
    if (expected.size() != 0) begin
      $fatal(1, "%0d results missing", expected.size());
    end
  endtask

  // STIMULUS
  initial begin
    byte unsigned data[$];
    rst_n    = 1'b0;
    in_valid = 1'b0;
    repeat (4) idle_beat();
    rst_n = 1'b1;

    // check value, first cycle after reset
    data  = {8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    send_frame(data, 0, 0);
    drain();
    if (checked != 1 || errors != 0) $fatal(1, "check value not seen");

    // every start and end position in one beat
    for (int first = 0; first < BYTES; first += 5) begin
      data = {};
      for (int i = 0; i < BYTES - first; i++) data.push_back(8'($urandom));
      send_frame(data, first, 0);
      data = {};
      for (int i = 0; i < 1 + first / 2; i++) data.push_back(8'($urandom));
      send_frame(data, first, 0);
    end
    drain();

    // back to back, no gaps
    for (int n = 0; n < FRAMES; n++) begin
      random_frame(data, 5 * BYTES);
      send_frame(data, $urandom_range(BYTES - 1), 0);
    end
    drain();

    // random gaps
    for (int n = 0; n < FRAMES / 2; n++) begin
      random_frame(data, 5 * BYTES);
      send_frame(data, $urandom_range(BYTES - 1), 40);
      if ($urandom_range(3) == 0) idle_beat();
    end
    drain();

    // reset in mid-frame, then a frame in the first cycle after it
    fork
      begin
        data = {};
        for (int i = 0; i < 4 * BYTES; i++) data.push_back(8'($urandom));
        send_frame(data, 3, 0);
      end
      begin
        repeat (3) @(posedge clk);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    in_valid <= 1'b0;
    @(posedge clk);
    expected = {};
    due = {};
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    for (int n = 0; n < 200; n++) begin
      random_frame(data, 3 * BYTES);
      send_frame(data, $urandom_range(BYTES - 1), 10);
    end
    drain();

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("checked %0d results", checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
