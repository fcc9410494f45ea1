// RAM-backed FIFO with first-word fall-through through a small flop stage.
module jsl_ram_fifo #(
    parameter type T = logic,
    parameter int DEPTH = 512,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int CW = $clog2(DEPTH + 5)
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          push_valid,
    input  T              push_data,
    output logic          pop_valid,
    input  logic          pop_ready,
    output T              pop_data,
    output logic [CW-1:0] count
);

  localparam int OUT_DEPTH = 4;
  localparam int OCW = $clog2(OUT_DEPTH + 1);

  // A large queue is kept in two single-port banks of even and odd entries. A push always
  // writes, so a read of the bank being written waits a cycle, after which the pointers sit in
  // opposite banks for as long as both move every cycle.
  localparam int BANK_MIN_BITS = 4096;
  localparam bit BANKED = (DEPTH % 2 == 0) && (DEPTH / 2 * $bits(T) > BANK_MIN_BITS);

  logic [AW-1:0] wr_ptr;
  logic [AW-1:0] rd_ptr;
  logic [CW-1:0] ram_count;
  logic read_ready;  // a word to read and room for it
  logic read_clash;  // the read's bank is the one a push writes
  logic read_issue;
  logic read_pending;
  logic [CW-1:0] count_push;
  logic [CW-1:0] count_idle;
  T ram_rdata;
  logic [OCW-1:0] out_count;
  // Only the checker reads this, because the issue credit keeps the queue from filling.
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [AW-1:0] next_ptr(logic [AW-1:0] ptr);
    return (ptr == AW'(DEPTH - 1)) ? '0 : ptr + AW'(1);
  endfunction

  assign read_ready = (ram_count != '0) && (CW'(out_count) + CW'(read_pending) < CW'(OUT_DEPTH - 1));
  assign read_clash = BANKED && (wr_ptr[0] == rd_ptr[0]);
  assign read_issue = read_ready && !(push_valid && read_clash);

  // The push comes late from some producers, so both counts are ready before it picks one.
  assign count_push = ram_count + CW'(1) - CW'(read_ready && !read_clash);
  assign count_idle = ram_count - CW'(read_ready);
  assign count = ram_count + CW'(read_pending) + CW'(out_count);

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr       <= '0;
      rd_ptr       <= '0;
      ram_count    <= '0;
      read_pending <= 1'b0;
    end else begin
      if (push_valid) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (read_issue) begin
        rd_ptr <= next_ptr(rd_ptr);
      end
      ram_count    <= push_valid ? count_push : count_idle;
      read_pending <= read_issue;
    end
  end

  // STORAGE
  if (BANKED) begin : g_banks
    T bank_rdata[2];
    logic read_bank;

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic bank_read;
      logic bank_write;

      assign bank_read  = read_issue && (rd_ptr[0] == 1'(bank));
      assign bank_write = push_valid && (wr_ptr[0] == 1'(bank));

      jsl_ram_1rw #(
          .DEPTH(DEPTH / 2),
          .WIDTH($bits(T))
      ) u_ram (
          .clk  (clk),
          .en   (bank_read || bank_write),
          .we   (bank_write),
          .addr (bank_write ? wr_ptr[AW-1:1] : rd_ptr[AW-1:1]),
          .wdata(push_data),
          .rdata(bank_rdata[bank])
      );
    end

    always_ff @(posedge clk) begin
      if (read_issue) begin
        read_bank <= rd_ptr[0];
      end
    end

    assign ram_rdata = bank_rdata[read_bank];

  end else begin : g_one_ram

    jsl_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH($bits(T))
    ) u_ram (
        .clk  (clk),
        .re   (read_issue),
        .raddr(rd_ptr),
        .rdata(ram_rdata),
        .we   (push_valid),
        .waddr(wr_ptr),
        .wdata(push_data)
    );

  end

  // OUTPUT STAGE
  jsl_fifo #(
      .T    (T),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_pending),
      .push_ready(out_push_ready),
      .push_data (ram_rdata),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (out_count)
  );

endmodule
