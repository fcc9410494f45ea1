// Free list of bitmap indexes, a ring in RAM with a two-entry output buffer.
module jsl_rx_psn_free #(
    parameter  int DEPTH = 512,
    localparam int W     = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CW    = $clog2(DEPTH + 1)
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          push_valid,
    input  logic [ W-1:0] push_data,
    output logic          pop_valid,
    input  logic          pop_ready,
    output logic [ W-1:0] pop_data,
    output logic [CW-1:0] count
);

  logic [W-1:0] wr_ptr;
  logic [W-1:0] rd_ptr;
  logic [CW-1:0] ram_count;
  logic rd_pending;  // RAM word on rd_data this cycle
  logic [W-1:0] rd_data;
  logic [W-1:0] buffer[2];
  logic [1:0] buffer_count;

  logic pop;
  logic rd_issue;
  logic bypass;
  logic ram_push;
  logic [1:0] kept;
  logic [W-1:0] next_buffer[2];
  logic [1:0] next_count;
  logic [W-1:0] entry[3];
  logic [1:0] entries;

  function automatic logic [W-1:0] next_ptr(logic [W-1:0] ptr);
    return (ptr == W'(DEPTH - 1)) ? '0 : ptr + W'(1);
  endfunction

  // OUTPUT
  assign pop_valid = (buffer_count != '0) || rd_pending;
  assign pop_data = (buffer_count != '0) ? buffer[0] : rd_data;
  assign pop = pop_valid && pop_ready;
  assign count = ram_count + CW'(buffer_count) + CW'(rd_pending);

  // REFILL DECISION
  // A push goes straight into the buffer only when nothing older waits in
  // the ring, so indexes leave in the order they came. The pop of this cycle
  // is decided late in the second update cycle, so the refill does not count
  // it. The ring then reads one cycle later, and the output still never runs
  // dry while the ring holds an index.
  assign kept = buffer_count + 2'(rd_pending);
  assign rd_issue = (ram_count != '0) && (kept < 2'd2);
  assign bypass = push_valid && (ram_count == '0) && (kept < 2'd2);
  assign ram_push = push_valid && !bypass;

  always_comb begin
    entry[0] = buffer[0];
    entry[1] = buffer[1];
    entry[2] = rd_data;
    entries  = buffer_count;
    if (rd_pending) begin
      entry[buffer_count] = rd_data;
      entries = buffer_count + 2'd1;
    end
    if (pop) begin
      entry[0] = entry[1];
      entry[1] = entry[2];
      entries  = entries - 2'd1;
    end
    next_buffer[0] = entry[0];
    next_buffer[1] = entry[1];
    next_count = entries;
    if (bypass) begin
      next_buffer[entries[0]] = push_data;
      next_count = entries + 2'd1;
    end
  end

  // RING
  jsl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(W)
  ) u_ring (
      .clk  (clk),
      .re   (rd_issue),
      .raddr(rd_ptr),
      .rdata(rd_data),
      .we   (ram_push),
      .waddr(wr_ptr),
      .wdata(push_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr       <= '0;
      rd_ptr       <= '0;
      ram_count    <= '0;
      rd_pending   <= 1'b0;
      buffer_count <= '0;
    end else begin
      if (ram_push) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (rd_issue) begin
        rd_ptr <= next_ptr(rd_ptr);
      end
      ram_count    <= ram_count + CW'(ram_push) - CW'(rd_issue);
      rd_pending   <= rd_issue;
      buffer_count <= next_count;
    end
  end

  always_ff @(posedge clk) begin
    buffer[0] <= next_buffer[0];
    buffer[1] <= next_buffer[1];
  end

endmodule
