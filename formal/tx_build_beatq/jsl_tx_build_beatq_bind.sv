bind jsl_tx_build_asm jsl_tx_build_beatq_props #(
    .DEPTH(BEATQ_DEPTH)
) u_beatq_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .beat_push      (beat_push),
    .push_ready     (bq_push_ready),
    .count          (beatq_count),
    .beats_in_flight(beats_in_flight),
    .tok_valid      (tok_valid),
    .tok_drop       ({tok[2].drop, tok[1].drop}),
    .rot_valid      (rot_valid),
    .rot_drop       (rot_tok.drop),
    .out_valid      (out_valid),
    .out_drop       (out_tok.drop)
);
