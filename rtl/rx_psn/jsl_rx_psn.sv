// Receive PSN tracker with a pool of out-of-order bitmaps.
module jsl_rx_psn
  import jsl_pkg::*;
#(
    parameter  int WINDOW  = WIN,
    parameter  int BITMAPS = BMP_NUM,
    localparam int IDX_W   = (BITMAPS > 1) ? $clog2(BITMAPS) : 1,
    localparam int POS_W   = $clog2(WINDOW),
    localparam int OFF_W   = POS_W + 1
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              ready,           // free list filled
    // bitmap read, data in the next cycle
    input  logic              rd_en,
    input  logic [ IDX_W-1:0] rd_index,
    output logic [WINDOW-1:0] rd_bitmap,
    // first update cycle
    input  logic              upd_valid,
    input  logic              upd_track,       // packet with a tracked PSN
    input  logic [ PSN_W-1:0] upd_psn,
    input  logic [ PSN_W-1:0] upd_cum,
    input  logic [ PSN_W-1:0] upd_high,
    input  logic              upd_bmp_valid,
    input  logic [ IDX_W-1:0] upd_bmp,
    input  logic [WINDOW-1:0] upd_bitmap,
    input  logic              upd_nacked,      // hole at the cumulative point NACKed
    input  logic [TICK_W-1:0] upd_tick,        // tick at which that hole was first overtaken
    input  logic [       7:0] upd_reorder,     // reorder time in ticks
    input  logic [TICK_W-1:0] tick_now,
    // second update cycle
    output logic              res_new,
    output logic              res_dup,
    output logic              res_pool_empty,
    output logic [ PSN_W-1:0] res_cum,
    output logic [ PSN_W-1:0] res_high,
    output logic              res_bmp_valid,
    output logic [ IDX_W-1:0] res_bmp,
    output logic              res_nacked,
    output logic [TICK_W-1:0] res_tick,
    output logic              res_gap_nack,    // NACK the hole if the packet commits
    output logic              res_gap_due,     // NACK the hole if nothing commits
    output logic              res_gap_start,   // the hole at res_cum takes a new tick
    output logic [LEFT_W-1:0] res_gap_left,    // ticks until the hole at upd_cum is old
    output logic [LEFT_W-1:0] res_gap_span,    // ticks until a hole that starts now is old
    input  logic              res_commit,
    input  logic              res_release,
    // write-back cycle
    output logic [WINDOW-1:0] wb_bitmap,
    // one cycle after write-back
    output logic              sack_present,
    output logic [WINDOW-1:0] sack
);

  localparam int GROUP = (WINDOW >= 16) ? 16 : WINDOW;
  localparam int GROUPS = WINDOW / GROUP;
  localparam int GP_W = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam int GS_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  // FIRST UPDATE CYCLE
  logic [PSN_W-1:0] ahead;
  logic [PSN_W-1:0] behind;
  logic in_window;
  logic is_behind;
  logic [WINDOW-1:0] bitmap;
  logic [POS_W-1:0] start;
  logic [WINDOW-1:0] above;
  logic bit_set;
  logic [GROUPS-1:0] full_above;
  logic [GROUPS-1:0] full_raw;
  logic [GP_W-1:0] first_above[GROUPS];
  logic [GP_W-1:0] first_raw[GROUPS];
  logic [OFF_W-1:0] high_dist;
  logic [TICK_W-1:0] age;
  logic [8:0] age_min;
  logic [LEFT_W-1:0] left;

  function automatic logic [GP_W-1:0] first_zero(logic [GROUP-1:0] bits);
    logic [GP_W-1:0] index;
    index = '0;
    for (int i = GROUP - 1; i >= 0; i--) begin
      if (!bits[i]) begin
        index = GP_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [WINDOW-1:0] below(logic [OFF_W-1:0] pos);
    logic [WINDOW-1:0] mask;
    for (int i = 0; i < WINDOW; i++) begin
      mask[i] = (OFF_W'(i) < pos);
    end
    return mask;
  endfunction

  assign ahead = upd_psn - upd_cum;
  assign behind = upd_cum - upd_psn;
  assign in_window = (ahead < PSN_W'(WINDOW));
  assign is_behind = (behind != '0) && (behind <= PSN_W'(WINDOW));
  assign bitmap = upd_bmp_valid ? upd_bitmap : '0;
  assign bit_set = bitmap[upd_psn[POS_W-1:0]];
  assign start = upd_cum[POS_W-1:0] + POS_W'(1);
  assign above = bitmap | below({1'b0, start});
  assign high_dist = OFF_W'(upd_high - upd_cum);

  // A hole is old after R + 1 ticks, so a coarse tick never declares it early.
  assign age = tick_now - upd_tick;
  assign age_min = (upd_reorder == '0) ? 9'd2 : {1'b0, upd_reorder} + 9'd1;
  assign left = LEFT_W'(age_min - age[8:0]);

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      full_above[g]  = &above[g*GROUP+:GROUP];
      full_raw[g]    = &bitmap[g*GROUP+:GROUP];
      first_above[g] = first_zero(above[g*GROUP+:GROUP]);
      first_raw[g]   = first_zero(bitmap[g*GROUP+:GROUP]);
    end
  end

  // M2 REGISTERS
  logic m2_valid;
  logic m2_new;
  logic m2_dup;
  logic m2_at_cum;
  logic m2_need_bitmap;
  logic [PSN_W-1:0] m2_psn;
  logic [PSN_W-1:0] m2_cum;
  logic [PSN_W-1:0] m2_high;
  logic m2_bmp_valid;
  logic [IDX_W-1:0] m2_bmp;
  logic [WINDOW-1:0] m2_bitmap;
  logic m2_nacked;
  logic [TICK_W-1:0] m2_tick;
  logic [TICK_W-1:0] m2_now;
  logic m2_old;
  logic [LEFT_W-1:0] m2_left;
  logic [LEFT_W-1:0] m2_span;
  logic [OFF_W-1:0] m2_high_off;
  logic [OFF_W-1:0] m2_ahead_off;
  logic [GROUPS-1:0] m2_full_above;
  logic [GROUPS-1:0] m2_full_raw;
  logic [GP_W-1:0] m2_first_above[GROUPS];
  logic [GP_W-1:0] m2_first_raw[GROUPS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m2_valid <= 1'b0;
    end else begin
      m2_valid <= upd_valid;
    end
  end

  always_ff @(posedge clk) begin
    m2_new         <= upd_track && in_window && !bit_set;
    m2_dup         <= upd_track && (is_behind || (in_window && bit_set));
    m2_at_cum      <= upd_track && (ahead == '0);
    m2_need_bitmap <= upd_track && in_window && !bit_set && (ahead != '0) && !upd_bmp_valid;
    m2_psn         <= upd_psn;
    m2_cum         <= upd_cum;
    m2_high        <= upd_high;
    m2_bmp_valid   <= upd_bmp_valid;
    m2_bmp         <= upd_bmp;
    m2_bitmap      <= bitmap;
    m2_nacked      <= upd_nacked;
    m2_tick        <= upd_tick;
    m2_now         <= tick_now;
    m2_old         <= (TICK_W + 1)'(age) >= (TICK_W + 1)'(age_min);
    m2_left        <= ((TICK_W + 1)'(age) >= (TICK_W + 1)'(age_min)) ? '0 : left;
    m2_span        <= LEFT_W'(age_min);
    m2_high_off    <= upd_bmp_valid ? high_dist : '0;
    m2_ahead_off   <= ahead[OFF_W-1:0];
    m2_full_above  <= full_above;
    m2_full_raw    <= full_raw;
    m2_first_above <= first_above;
    m2_first_raw   <= first_raw;
  end

  // SECOND UPDATE CYCLE
  logic found_above;
  logic found_raw;
  logic [GS_W-1:0] group_above;
  logic [GS_W-1:0] group_raw;
  logic [POS_W-1:0] zero_pos;
  logic [POS_W-1:0] cum_pos;
  logic [OFF_W-1:0] step;
  logic [PSN_W-1:0] cum_adv;
  logic passed;
  logic [WINDOW-1:0] cleared;
  logic [WINDOW-1:0] bitmap_new;
  logic restart;
  logic free_valid;
  logic [IDX_W-1:0] free_index;
  logic alloc;

  always_comb begin
    found_above = 1'b0;
    found_raw   = 1'b0;
    group_above = '0;
    group_raw   = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (!m2_full_above[g]) begin
        found_above = 1'b1;
        group_above = GS_W'(g);
      end
      if (!m2_full_raw[g]) begin
        found_raw = 1'b1;
        group_raw = GS_W'(g);
      end
    end
  end

  assign cum_pos = m2_cum[POS_W-1:0];

  // The cumulative point itself is never set, so the raw search always
  // finds a zero; the fallback only guards a corrupted bitmap.
  always_comb begin
    if (found_above) begin
      zero_pos = POS_W'({group_above, m2_first_above[group_above]});
    end else if (found_raw) begin
      zero_pos = POS_W'({group_raw, m2_first_raw[group_raw]});
    end else begin
      zero_pos = cum_pos;
    end
  end

  assign step = (zero_pos == cum_pos) ? OFF_W'(WINDOW) : {1'b0, zero_pos - cum_pos};
  assign cum_adv = m2_cum + PSN_W'(step);
  assign passed = m2_bmp_valid && (step > m2_high_off);

  always_comb begin
    logic [WINDOW-1:0] from_cum;
    logic [WINDOW-1:0] to_zero;
    from_cum = ~below({1'b0, cum_pos});
    to_zero  = below({1'b0, zero_pos});
    cleared  = (cum_pos < zero_pos) ? (from_cum & to_zero) : (from_cum | to_zero);
  end

  assign alloc = m2_need_bitmap && free_valid;

  always_comb begin
    res_cum       = m2_cum;
    res_high      = m2_high;
    res_bmp_valid = m2_bmp_valid;
    res_bmp       = m2_bmp;
    bitmap_new    = m2_bitmap;
    if (m2_at_cum) begin
      res_cum       = cum_adv;
      res_bmp_valid = m2_bmp_valid && !passed;
      bitmap_new    = passed ? '0 : (m2_bitmap & ~cleared);
    end else if (m2_new) begin
      bitmap_new[m2_psn[POS_W-1:0]] = 1'b1;
      res_bmp_valid = 1'b1;
      if (!m2_bmp_valid || (m2_ahead_off > m2_high_off)) begin
        res_high = m2_psn;
      end
      if (!m2_bmp_valid) begin
        res_bmp = free_index;
      end
    end
  end

  // HOLE AGE
  // The tick restarts when a packet opens the gap and when the cumulative point
  // moves on to a further hole. A hole is then young, so only a packet ahead of
  // an old hole that it leaves in place can NACK it.
  assign restart = m2_new && (m2_at_cum ? res_bmp_valid : !m2_bmp_valid);
  assign res_tick = restart ? m2_now : m2_tick;
  assign res_gap_due = m2_bmp_valid && !m2_nacked && m2_old;
  assign res_gap_start = restart;
  assign res_gap_left = m2_left;
  assign res_gap_span = m2_span;
  assign res_gap_nack = m2_new && !m2_at_cum && res_gap_due;
  assign res_nacked = res_bmp_valid && !restart && (m2_nacked || res_gap_nack);
  assign res_new = m2_new;
  assign res_dup = m2_dup;
  assign res_pool_empty = m2_need_bitmap && !free_valid;

  // WRITE-BACK CYCLE
  logic commit;
  logic wb_valid;
  logic wb_write;
  logic [IDX_W-1:0] wb_index;
  logic wb_free;
  logic [IDX_W-1:0] wb_free_index;
  logic [POS_W-1:0] wb_cum;
  logic wb_bmp_valid;

  assign commit = m2_valid && res_commit && m2_new;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid <= 1'b0;
      wb_write <= 1'b0;
      wb_free  <= 1'b0;
    end else begin
      wb_valid <= m2_valid;
      wb_write <= commit && res_bmp_valid && !res_release;
      wb_free  <= m2_valid && m2_bmp_valid && (res_release || (commit && m2_at_cum && passed));
    end
  end

  always_ff @(posedge clk) begin
    wb_index      <= res_bmp;
    wb_free_index <= m2_bmp;
    if (res_release) begin
      wb_bitmap    <= '0;
      wb_bmp_valid <= 1'b0;
      wb_cum       <= cum_pos;
    end else if (commit) begin
      wb_bitmap    <= res_bmp_valid ? bitmap_new : '0;
      wb_bmp_valid <= res_bmp_valid;
      wb_cum       <= res_cum[POS_W-1:0];
    end else begin
      wb_bitmap    <= m2_bitmap;
      wb_bmp_valid <= m2_bmp_valid;
      wb_cum       <= cum_pos;
    end
  end

  // SACK RELATIVE TO THE CUMULATIVE POINT
  always_ff @(posedge clk) begin
    sack_present <= wb_valid && wb_bmp_valid;
    sack         <= WINDOW'({wb_bitmap, wb_bitmap} >> wb_cum);
  end

  // BITMAP POOL
  logic sweeping;
  logic [IDX_W-1:0] sweep_index;
  logic push_valid;
  logic [IDX_W-1:0] push_index;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(BITMAPS+1)-1:0] free_count;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping    <= 1'b1;
      sweep_index <= '0;
    end else if (sweeping) begin
      sweep_index <= sweep_index + IDX_W'(1);
      if (sweep_index == IDX_W'(BITMAPS - 1)) begin
        sweeping <= 1'b0;
      end
    end
  end

  assign ready = !sweeping;
  assign push_valid = sweeping || wb_free;
  assign push_index = sweeping ? sweep_index : wb_free_index;

  jsl_rx_psn_free #(
      .DEPTH(BITMAPS)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_data (push_index),
      .pop_valid (free_valid),
      .pop_ready (commit && alloc),
      .pop_data  (free_index),
      .count     (free_count)
  );

  jsl_ram_1r1w #(
      .DEPTH(BITMAPS),
      .WIDTH(WINDOW)
  ) u_bitmaps (
      .clk  (clk),
      .re   (rd_en),
      .raddr(rd_index),
      .rdata(rd_bitmap),
      .we   (wb_write),
      .waddr(wb_index),
      .wdata(wb_bitmap)
  );

endmodule
