bind jsl_cmpl jsl_cmpl_props #(
    .CNTS(CNTS),
    .QPS (QPS)
) u_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .cmd_valid      (cmd.valid),
    .cmd_ready      (cmd.ready),
    .cmd_data       (cmd.cmd),
    .place_done     (place_done),
    .verdict_valid  (verdict.valid),
    .verdict_data   (verdict.data),
    .msgopen_valid  (msgopen.valid),
    .msgopen_ready  (msgopen.ready),
    .msgopen_data   (msgopen.data),
    .bytes_valid    (bytes.valid),
    .bytes_ready    (bytes.ready),
    .bytes_data     (bytes.data),
    .msgack_valid   (msgack.valid),
    .msgack_ready   (msgack.ready),
    .msgack_data    (msgack.data),
    .op_retire_valid(op_retire.valid),
    .op_retire_ready(op_retire.ready),
    .op_retire_data (op_retire.data),
    .tx_retire_valid(tx_retire.valid),
    .tx_retire_ready(tx_retire.ready),
    .tx_retire_data (tx_retire.data)
);
