// Formal harness of the receive PSN tracker with an 8-packet window.
module jsl_rx_psn_formal
  import jsl_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             start,        // next operation of the watched QP
    input logic [PSN_W-1:0] psn_in,
    input logic             commit_in,
    input logic             release_in,
    input logic [PSN_W-1:0] first_cum,    // first expected PSN of a generation
    input logic [PSN_W-1:0] watch_psn,
    input logic [      7:0] reorder,
    input logic [TICK_W-1:0] tick_now,
    input logic             other_valid,  // operation of another QP
    input logic             other_track,
    input logic [PSN_W-1:0] other_psn,
    input logic [PSN_W-1:0] other_cum,
    input logic [PSN_W-1:0] other_high
);

  localparam int WINDOW = 8;
  localparam int BITMAPS = 4;
  localparam int IDX_W = $clog2(BITMAPS);

  // CONTROL OF THE WATCHED QP
  // Operations of the watched QP are serialized, a new one reading the bitmap after the previous
  // write-back, because the context pipeline forwards that case itself. Other QPs own no bitmap
  // but can allocate one, so they share the pool.
  typedef enum logic [2:0] {
    PH_IDLE,
    PH_READ,
    PH_UPDATE,
    PH_RESULT,
    PH_WRITE
  } phase_e;

  phase_e phase;
  logic [PSN_W-1:0] ctx_cum;
  logic [PSN_W-1:0] ctx_high;
  logic ctx_bmp_valid;
  logic [IDX_W-1:0] ctx_bmp;
  logic ctx_nacked;
  logic [TICK_W-1:0] ctx_tick;
  logic [PSN_W-1:0] op_psn;
  logic seen;  // watched PSN accepted in this generation
  logic [7:0] reorder_q;
  logic [PSN_W-1:0] watch_q;
  logic started = 1'b0;

  // UNIT
  logic ready;
  logic rd_en;
  logic [WINDOW-1:0] rd_bitmap;
  logic upd_valid;
  logic upd_track;
  logic [PSN_W-1:0] upd_psn;
  logic [PSN_W-1:0] upd_cum;
  logic [PSN_W-1:0] upd_high;
  logic upd_bmp_valid;
  logic [IDX_W-1:0] upd_bmp;
  logic [WINDOW-1:0] upd_bitmap;
  logic upd_nacked;
  logic res_new;
  logic res_dup;
  logic res_pool_empty;
  logic [PSN_W-1:0] res_cum;
  logic [PSN_W-1:0] res_high;
  logic res_bmp_valid;
  logic [IDX_W-1:0] res_bmp;
  logic res_nacked;
  logic [TICK_W-1:0] res_tick;
  logic res_gap_nack;
  logic res_gap_due;
  logic res_commit;
  logic res_release;
  logic [WINDOW-1:0] wb_bitmap;
  logic sack_present;
  logic [WINDOW-1:0] sack;
  logic ours_update;
  logic ours_result;
  logic other_result;

  assign ours_update = (phase == PH_UPDATE);
  assign ours_result = (phase == PH_RESULT);

  assign rd_en = (phase == PH_READ);
  assign upd_valid = ours_update || other_valid;
  assign upd_track = ours_update ? 1'b1 : other_track;
  assign upd_psn = ours_update ? op_psn : other_psn;
  assign upd_cum = ours_update ? ctx_cum : other_cum;
  assign upd_high = ours_update ? ctx_high : other_high;
  assign upd_bmp_valid = ours_update && ctx_bmp_valid;
  assign upd_bmp = ctx_bmp;
  assign upd_bitmap = rd_bitmap;
  assign upd_nacked = ours_update && ctx_nacked;
  assign res_commit = commit_in && res_new && !res_pool_empty && (ours_result || other_result);
  assign res_release = ours_result && release_in && ctx_bmp_valid && !res_commit;

  jsl_rx_psn #(
      .WINDOW (WINDOW),
      .BITMAPS(BITMAPS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready         (ready),
      .rd_en         (rd_en),
      .rd_index      (ctx_bmp),
      .rd_bitmap     (rd_bitmap),
      .upd_valid     (upd_valid),
      .upd_track     (upd_track),
      .upd_psn       (upd_psn),
      .upd_cum       (upd_cum),
      .upd_high      (upd_high),
      .upd_bmp_valid (upd_bmp_valid),
      .upd_bmp       (upd_bmp),
      .upd_bitmap    (upd_bitmap),
      .upd_nacked    (upd_nacked),
      .upd_tick      (ctx_tick),
      .upd_reorder   (reorder_q),
      .tick_now      (tick_now),
      .res_new       (res_new),
      .res_dup       (res_dup),
      .res_pool_empty(res_pool_empty),
      .res_cum       (res_cum),
      .res_high      (res_high),
      .res_bmp_valid (res_bmp_valid),
      .res_bmp       (res_bmp),
      .res_nacked    (res_nacked),
      .res_tick      (res_tick),
      .res_gap_nack  (res_gap_nack),
      .res_gap_due   (res_gap_due),
      .res_commit    (res_commit),
      .res_release   (res_release),
      .wb_bitmap     (wb_bitmap),
      .sack_present  (sack_present),
      .sack          (sack)
  );

  // INPUT CONSTRAINTS
  always_ff @(posedge clk) begin
    started <= 1'b1;
    reorder_q <= reorder;
    watch_q <= watch_psn;
    other_result <= rst_n && other_valid && !ours_update;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (reorder == reorder_q);
      assume (watch_psn == watch_q);
    end
    if (!rst_n || !ready || ours_update) begin
      assume (!other_valid);
    end
  end

  // CONTEXT OF THE WATCHED QP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase         <= PH_IDLE;
      ctx_cum       <= first_cum;
      ctx_high      <= first_cum;
      ctx_bmp_valid <= 1'b0;
      ctx_bmp       <= '0;
      ctx_nacked    <= 1'b0;
      ctx_tick      <= '0;
      seen          <= 1'b0;
    end else begin
      case (phase)
        PH_IDLE: begin
          if (start && ready) begin
            phase  <= PH_READ;
            op_psn <= psn_in;
          end
        end
        PH_READ:   phase <= PH_UPDATE;
        PH_UPDATE: phase <= PH_RESULT;
        PH_RESULT: begin
          phase <= PH_WRITE;
          if (res_commit) begin
            ctx_cum       <= res_cum;
            ctx_high      <= res_high;
            ctx_bmp_valid <= res_bmp_valid;
            ctx_bmp       <= res_bmp;
            ctx_nacked    <= res_nacked;
            ctx_tick      <= res_tick;
            if (op_psn == watch_psn) begin
              seen <= 1'b1;
            end
          end else if (release_in) begin
            // a new generation starts from its own first PSN
            ctx_cum       <= first_cum;
            ctx_high      <= first_cum;
            ctx_bmp_valid <= 1'b0;
            ctx_nacked    <= 1'b0;
            seen          <= 1'b0;
          end
        end
        default:   phase <= PH_IDLE;
      endcase
    end
  end

  // PROPERTIES
  logic [PSN_W-1:0] advance;

  assign advance = res_cum - ctx_cum;

  always_comb begin
    if (rst_n && ours_result) begin
      assert (!(res_new && res_dup));
      assert (!(res_new && seen && op_psn == watch_psn));
    end
    if (rst_n && ours_result && res_commit) begin
      assert (advance <= PSN_W'(WINDOW));
    end
    if (rst_n && ours_result && !res_new) begin
      assert (res_cum == ctx_cum);
    end
    // a hole is NACKed at most once, and only while it is held
    if (rst_n && ours_result && (res_gap_nack || res_gap_due)) begin
      assert (ctx_bmp_valid && !ctx_nacked);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n && ours_result) begin
      cover (seen && op_psn == watch_psn && res_dup);
      cover (res_commit && advance > PSN_W'(1));
    end
  end

endmodule
