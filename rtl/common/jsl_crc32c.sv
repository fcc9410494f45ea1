// Pipelined CRC-32C over one wide beat per cycle.
module jsl_crc32c #(
    parameter  int BYTES = 256,
    localparam int IDX_W = $clog2(BYTES)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    input  logic               in_sop,
    input  logic               in_eop,
    input  logic [BYTES*8-1:0] in_data,
    input  logic [  IDX_W-1:0] in_first,
    input  logic [  IDX_W-1:0] in_last,
    output logic               out_valid,
    output logic [       31:0] out_crc
);

  // CONSTANTS
  localparam logic [31:0] POLY = 32'h82F63B78;  // 0x1EDC6F41 reflected
  localparam logic [31:0] INIT = 32'hFFFFFFFF;
  localparam logic [31:0] XOR_OUT = 32'hFFFFFFFF;
  localparam int BITS = BYTES * 8;
  localparam int GROUP_BYTES = (BYTES >= 16) ? 16 : BYTES;
  localparam int GROUPS = BYTES / GROUP_BYTES;
  localparam int GROUP_BITS = GROUP_BYTES * 8;
  localparam int PAD_PER_STAGE = 2;  // unshift bits per stage
  localparam int UNSHIFT_STAGES = (IDX_W + PAD_PER_STAGE - 1) / PAD_PER_STAGE;

  // Cycles from the eop beat at the inputs to out_valid: input register,
  // partial sums, beat sum, accumulator, then the unshift stages. Users
  // repeat this figure, so it is kept even though nothing here reads it.
  /* verilator lint_off UNUSEDPARAM */
  localparam int LATENCY = 4 + UNSHIFT_STAGES;
  /* verilator lint_on UNUSEDPARAM */

  typedef logic [31:0][31:0] mat_t;  // row o holds the inputs of output bit o

  function automatic logic [31:0] shift1(logic [31:0] state);
    return (state >> 1) ^ (state[0] ? POLY : 32'h0);
  endfunction

  function automatic logic [31:0] unshift1(logic [31:0] state);
    logic [30:0] undone;
    undone = state[30:0] ^ (state[31] ? POLY[30:0] : 31'h0);
    return {undone, state[31]};
  endfunction

  function automatic logic [31:0] apply(mat_t mat, logic [31:0] vec);
    logic [31:0] result;
    for (int o = 0; o < 32; o++) begin
      result[o] = ^(mat[o] & vec);
    end
    return result;
  endfunction

  // state advanced over a whole beat of zero bytes
  function automatic mat_t beat_mat();
    mat_t mat;
    for (int i = 0; i < 32; i++) begin
      logic [31:0] col;
      col = 32'h1 << i;
      for (int n = 0; n < BITS; n++) begin
        col = shift1(col);
      end
      for (int o = 0; o < 32; o++) begin
        mat[o][i] = col[o];
      end
    end
    return mat;
  endfunction

  // state taken back over 2**step zero bytes, for every step
  function automatic logic [IDX_W-1:0][31:0][31:0] unshift_mats();
    logic [IDX_W-1:0][31:0][31:0] mats;
    for (int i = 0; i < 32; i++) begin
      logic [31:0] col;
      col = 32'h1 << i;
      for (int step = 0; step < IDX_W; step++) begin
        for (int n = 0; n < ((step == 0) ? 8 : (4 << step)); n++) begin
          col = unshift1(col);
        end
        for (int o = 0; o < 32; o++) begin
          mats[step][o][i] = col[o];
        end
      end
    end
    return mats;
  endfunction

  // contribution of every data bit to the state at the end of its beat
  function automatic logic [31:0][BITS-1:0] data_mat();
    logic [31:0][BITS-1:0] mat;
    logic [7:0][31:0] col;
    for (int k = 0; k < 8; k++) begin
      col[k] = 32'h1 << k;
    end
    for (int j = BYTES - 1; j >= 0; j--) begin
      for (int k = 0; k < 8; k++) begin
        for (int n = 0; n < 8; n++) begin
          col[k] = shift1(col[k]);
        end
        for (int o = 0; o < 32; o++) begin
          mat[o][j*8+k] = col[k][o];
        end
      end
    end
    return mat;
  endfunction

  // The initial value is charged as a start state at the beat boundary that
  // reaches INIT just before the first covered byte, so leading bytes are
  // zeroed and need no special handling.
  function automatic logic [BYTES-1:0][31:0] sop_table();
    logic [BYTES-1:0][31:0] table_value;
    logic [31:0] state;
    state = INIT;
    for (int f = BYTES - 1; f >= 0; f--) begin
      for (int n = 0; n < 8; n++) begin
        state = shift1(state);
      end
      table_value[f] = state;
    end
    return table_value;
  endfunction

  localparam logic [31:0][BITS-1:0] DATA_MAT = data_mat();
  localparam logic [BYTES-1:0][31:0] SOP_INIT = sop_table();
  localparam mat_t BEAT_MAT = beat_mat();
  localparam logic [IDX_W-1:0][31:0][31:0] UNSHIFT_MAT = unshift_mats();

  // INPUT REGISTER
  logic             in_q_valid;
  logic             in_q_sop;
  logic             in_q_eop;
  logic [ BITS-1:0] in_q_data;
  logic [IDX_W-1:0] in_q_first;
  logic [IDX_W-1:0] in_q_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_q_valid <= 1'b0;
    end else begin
      in_q_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      in_q_sop   <= in_sop;
      in_q_eop   <= in_eop;
      in_q_data  <= in_data;
      in_q_first <= in_first;
      in_q_last  <= in_last;
    end
  end

  // BYTE MASK AND PARTIAL SUMS
  logic [  BITS-1:0]       masked;
  logic [GROUPS-1:0][31:0] part;
  logic [GROUPS-1:0][31:0] part_q;
  logic                    part_q_valid;
  logic                    part_q_sop;
  logic                    part_q_eop;
  logic [      31:0]       part_q_init;
  logic [ IDX_W-1:0]       part_q_pad;

  always_comb begin
    for (int j = 0; j < BYTES; j++) begin
      logic keep;
      keep = (!in_q_sop || IDX_W'(j) >= in_q_first) && (!in_q_eop || IDX_W'(j) <= in_q_last);
      masked[j*8+:8] = keep ? in_q_data[j*8+:8] : 8'h0;
    end
    for (int g = 0; g < GROUPS; g++) begin
      for (int o = 0; o < 32; o++) begin
        part[g][o] = ^(masked[g*GROUP_BITS+:GROUP_BITS] & DATA_MAT[o][g*GROUP_BITS+:GROUP_BITS]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_q_valid <= 1'b0;
    end else begin
      part_q_valid <= in_q_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_q_valid) begin
      part_q      <= part;
      part_q_sop  <= in_q_sop;
      part_q_eop  <= in_q_eop;
      part_q_init <= SOP_INIT[in_q_first];
      part_q_pad  <= IDX_W'(BYTES - 1) - in_q_last;
    end
  end

  // BEAT SUM
  logic [     31:0] beat_sum;
  logic             sum_q_valid;
  logic             sum_q_sop;
  logic             sum_q_eop;
  logic [     31:0] sum_q;
  logic [     31:0] sum_q_init;
  logic [IDX_W-1:0] sum_q_pad;

  always_comb begin
    beat_sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      beat_sum ^= part_q[g];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_q_valid <= 1'b0;
    end else begin
      sum_q_valid <= part_q_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (part_q_valid) begin
      sum_q      <= beat_sum;
      sum_q_sop  <= part_q_sop;
      sum_q_eop  <= part_q_eop;
      sum_q_init <= part_q_init;
      sum_q_pad  <= part_q_pad;
    end
  end

  // ACCUMULATOR
  logic [31:0] acc;
  logic [31:0] acc_next;

  assign acc_next = (sum_q_sop ? sum_q_init : apply(BEAT_MAT, acc)) ^ sum_q;

  always_ff @(posedge clk) begin
    if (sum_q_valid) begin
      acc <= acc_next;
    end
  end

  // UNSHIFT OVER THE TRAILING BYTES
  // Bytes after in_last were zeroed and still advanced the state, so the
  // result is taken back by that many zero bytes, two pad bits per stage.
  logic [  UNSHIFT_STAGES:0]            un_valid;
  logic [  UNSHIFT_STAGES:0][     31:0] un_state;
  logic [UNSHIFT_STAGES-1:0][IDX_W-1:0] un_pad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      un_valid[0] <= 1'b0;
    end else begin
      un_valid[0] <= sum_q_valid && sum_q_eop;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_q_valid && sum_q_eop) begin
      un_state[0] <= acc_next;
      un_pad[0]   <= sum_q_pad;
    end
  end

  for (genvar s = 0; s < UNSHIFT_STAGES; s++) begin : g_unshift
    logic [31:0] stage_state;

    always_comb begin
      stage_state = un_state[s];
      for (int b = s * PAD_PER_STAGE; b < (s + 1) * PAD_PER_STAGE && b < IDX_W; b++) begin
        if (un_pad[s][b]) begin
          stage_state = apply(UNSHIFT_MAT[b], stage_state);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        un_valid[s+1] <= 1'b0;
      end else begin
        un_valid[s+1] <= un_valid[s];
      end
    end

    always_ff @(posedge clk) begin
      if (un_valid[s]) begin
        un_state[s+1] <= stage_state;
      end
    end

    if (s + 1 < UNSHIFT_STAGES) begin : g_pad
      always_ff @(posedge clk) begin
        if (un_valid[s]) begin
          un_pad[s+1] <= un_pad[s];
        end
      end
    end
  end

  // OUTPUT
  assign out_valid = un_valid[UNSHIFT_STAGES];
  assign out_crc   = un_state[UNSHIFT_STAGES] ^ XOR_OUT;

endmodule
