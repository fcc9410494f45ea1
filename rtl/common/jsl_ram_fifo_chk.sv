// Assertions on the RAM-backed FIFO's storage ports.
module jsl_ram_fifo_chk (
    input logic clk,
    input logic rst_n,
    input logic banked,
    input logic push_valid,
    input logic read_issue,
    input logic write_bank,
    input logic read_bank,
    input logic ram_empty
);

  // ONE ACCESS PER BANK
  a_bank_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      banked && push_valid && read_issue |-> write_bank != read_bank);

  // NO READ OF AN EMPTY RAM
  a_read_filled :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> !ram_empty);

endmodule
