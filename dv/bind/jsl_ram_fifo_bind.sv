// Checker attachment for the RAM-backed FIFO.
bind jsl_ram_fifo jsl_ram_fifo_chk u_ram_chk (
    .clk(clk),
    .rst_n(rst_n),
    .banked(BANKED),
    .push_valid(push_valid),
    .read_issue(read_issue),
    .write_bank(wr_ptr[0]),
    .read_bank(rd_ptr[0]),
    .ram_empty(ram_count == '0)
);
