// Retransmission timer wheel with doubly linked slot lists.
module jsl_retx_timer
  import jsl_pkg::*;
  import jsl_retx_pkg::*;
#(
    parameter int QPS = QP_NUM,
    parameter int SLOTS = TIMER_SLOTS,
    parameter int EXP_DEPTH = 4,
    localparam int QW = $clog2(QPS),
    localparam int SW = $clog2(SLOTS),
    localparam int SN = SW + 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic    [           9:0] us_cycles,
    input  logic                     sweep,
    input  logic    [          15:0] sweep_index,
    input  logic                     link_valid,
    output logic                     link_ready,
    input  relink_t                  link_data,
    output logic                     exp_valid,
    input  logic                     exp_ready,
    output expiry_t                  exp_data,
    output logic    [SLOT_NUM_W-1:0] now_slot
);

  localparam int LAG_MAX = (SLOTS < 32) ? SLOTS / 2 : 16;  // slots the walk may fall behind
  localparam int LW = QW + 1;  // link with valid bit

  typedef struct packed {
    logic          valid;
    logic [QW-1:0] qpn;
  } link_t;

  typedef struct packed {
    logic          armed;
    logic [SN-1:0] slot;
  } meta_t;

  typedef enum logic [2:0] {
    TS_IDLE,
    TS_HEAD,
    TS_WAVE1,
    TS_WAVE2,
    TS_WAVE3
  } tstate_e;

  // RAM PORTS
  logic           next_re;
  logic  [QW-1:0] next_raddr;
  link_t          next_rdata;
  logic           next_we;
  logic  [QW-1:0] next_waddr;
  link_t          next_wdata;
  logic           prev_re;
  link_t          prev_rdata;
  logic           prev_we;
  logic  [QW-1:0] prev_waddr;
  link_t          prev_wdata;
  logic           meta_re;
  logic  [QW-1:0] meta_raddr;
  meta_t          meta_rdata;
  logic           meta_we;
  logic  [QW-1:0] meta_waddr;
  meta_t          meta_wdata;
  logic           head_re;
  logic  [SW-1:0] head_raddr;
  link_t          head_rdata;
  logic           head_we;
  logic  [SW-1:0] head_waddr;
  link_t          head_wdata;

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH(LW)
  ) u_next (
      .clk  (clk),
      .re   (next_re),
      .raddr(next_raddr),
      .rdata(next_rdata),
      .we   (next_we),
      .waddr(next_waddr),
      .wdata(next_wdata)
  );

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH(LW)
  ) u_prev (
      .clk  (clk),
      .re   (prev_re),
      .raddr(link_data.qpn[QW-1:0]),
      .rdata(prev_rdata),
      .we   (prev_we),
      .waddr(prev_waddr),
      .wdata(prev_wdata)
  );

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH(1 + SN)
  ) u_meta (
      .clk  (clk),
      .re   (meta_re),
      .raddr(meta_raddr),
      .rdata(meta_rdata),
      .we   (meta_we),
      .waddr(meta_waddr),
      .wdata(meta_wdata)
  );

  jsl_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(LW)
  ) u_head (
      .clk  (clk),
      .re   (head_re),
      .raddr(head_raddr),
      .rdata(head_rdata),
      .we   (head_we),
      .waddr(head_waddr),
      .wdata(head_wdata)
  );

  // WHEEL CLOCK
  // Slots are counted with one bit more than the wheel index, so a slot and
  // the same slot a lap later stay apart in every compare.
  logic [   9:0] prescale;
  logic [   9:0] period_m1;
  logic [SN-1:0] now;
  logic [SN-1:0] walked;  // last slot whose list was taken
  logic [SN-1:0] lag;
  logic          tick;

  // The wheel clock waits while the walk is far behind, so that a new
  // deadline can never land on a slot that is still being walked.
  assign period_m1 = (us_cycles == '0) ? '0 : us_cycles - 10'd1;
  assign lag = now - walked;
  assign tick = (prescale >= period_m1) && (lag < SN'(LAG_MAX));
  assign now_slot = SLOT_NUM_W'(now);

  always_ff @(posedge clk) begin
    if (!rst_n || sweep) begin
      prescale <= '0;
      now      <= '0;
    end else if (tick) begin
      prescale <= '0;
      now      <= now + SN'(1);
    end else if (prescale < period_m1) begin
      prescale <= prescale + 10'd1;
    end
  end

  // SEQUENCER
  tstate_e state;
  relink_t req;
  logic walking;
  link_t walk_ptr;
  link_t walk_cur;
  logic [SN-1:0] walk_slot;
  logic walk_rd_q;
  logic walk_rd;
  logic start_link;
  logic start_head;
  logic [$clog2(EXP_DEPTH+1)-1:0] exp_count;
  logic exp_push;
  expiry_t exp_push_data;
  logic exp_room;

  link_t new_head;  // head of the target slot, kept for waves 2 and 3
  logic front;  // the link goes to the front of the walk

  // Relinks and the walk take turns. After a relink the walk gets the next
  // idle cycle if it has a step to make, so a steady stream of relinks
  // cannot hold the walk back and stop the wheel clock.
  logic walk_turn;
  logic walk_step;  // the walk has a read, a slot head or a list end to take
  logic link_first;

  assign walk_cur = walk_rd_q ? next_rdata : walk_ptr;
  assign exp_room = (32'(exp_count) + 32'(walk_rd_q)) < EXP_DEPTH;
  assign walk_step = walking ? (!walk_cur.valid || exp_room) : (lag != '0);
  assign link_first = link_valid && !(walk_turn && walk_step);
  assign walk_rd = (state == TS_IDLE) && !sweep && walking && walk_cur.valid && exp_room &&
      !(link_first && !walk_rd_q);
  assign start_link = (state == TS_IDLE) && !sweep && link_first && !walk_rd_q;
  assign start_head = (state == TS_IDLE) && !sweep && !link_first && !walking && !walk_rd_q &&
      (lag != '0);
  assign link_ready = start_link;

  always_ff @(posedge clk) begin
    if (!rst_n || sweep) begin
      walk_turn <= 1'b0;
    end else if (start_link) begin
      walk_turn <= 1'b1;
    end else if ((state == TS_IDLE) && !walk_rd_q) begin
      walk_turn <= 1'b0;
    end
  end

  // An entry reports the slot it was linked for, which differs from the
  // slot walked for an entry placed at the front of the walk.
  assign exp_push = walk_rd_q;
  assign exp_push_data = '{qpn: QPN_W'(walk_ptr.qpn), slot: SLOT_NUM_W'(meta_rdata.slot)};

  // wave 1 reads the RAM outputs directly
  meta_t m1;
  link_t p1;
  link_t n1;
  logic w1_head;
  logic w1_same;
  logic w1_taken;  // the slot asked for is being walked or not ahead of the walk
  logic [SN-1:0] w1_behind;

  assign m1 = meta_rdata;
  assign p1 = prev_rdata;
  assign n1 = next_rdata;
  assign w1_head = walking && m1.armed && walk_ptr.valid && (walk_ptr.qpn == req.qpn[QW-1:0]);
  assign w1_same = m1.armed && (m1.slot == SN'(req.slot));
  assign w1_behind = SN'(walked - SN'(req.slot));
  assign w1_taken = (walking && (walk_slot == SN'(req.slot))) || !w1_behind[SN-1];

  always_ff @(posedge clk) begin
    if (!rst_n || sweep) begin
      state     <= TS_IDLE;
      walking   <= 1'b0;
      walk_ptr  <= '0;
      walk_slot <= '0;
      walked    <= '0;
      walk_rd_q <= 1'b0;
    end else begin
      walk_rd_q <= walk_rd;
      if (walk_rd_q) begin
        walk_ptr <= next_rdata;
      end
      case (state)
        TS_IDLE: begin
          if (start_link) begin
            state <= TS_WAVE1;
          end else if (start_head) begin
            walk_slot <= walked + SN'(1);
            state     <= TS_HEAD;
          end else if (walking && !walk_cur.valid && !walk_rd_q) begin
            walking <= 1'b0;
            walked  <= walk_slot;
          end
        end
        TS_HEAD: begin
          walk_ptr <= head_rdata;
          walking  <= 1'b1;
          state    <= TS_IDLE;
        end
        TS_WAVE1: begin
          if (w1_same) begin
            state <= TS_IDLE;
          end else begin
            if (w1_head) begin
              walk_ptr <= n1;
            end
            state <= TS_WAVE2;
          end
        end
        TS_WAVE2: begin
          // placed at the front of the walk, which takes it next
          if (front) begin
            walk_ptr <= '{valid: 1'b1, qpn: req.qpn[QW-1:0]};
            walking  <= 1'b1;
            if (!walking) begin
              walk_slot <= walked;
            end
          end
          state <= new_head.valid ? TS_WAVE3 : TS_IDLE;
        end
        default: begin
          state <= TS_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start_link) begin
      req <= link_data;
    end
    if (state == TS_WAVE1) begin
      front <= w1_taken;
      if (!w1_taken) begin
        new_head <= head_rdata;
      end else if (walking) begin
        new_head <= w1_head ? n1 : walk_ptr;
      end else begin
        new_head <= '0;
      end
    end
  end

  // RAM CONTROL
  always_comb begin
    next_re    = 1'b0;
    next_raddr = req.qpn[QW-1:0];
    next_we    = 1'b0;
    next_waddr = '0;
    next_wdata = '0;
    prev_re    = 1'b0;
    prev_we    = 1'b0;
    prev_waddr = '0;
    prev_wdata = '0;
    meta_re    = 1'b0;
    meta_raddr = link_data.qpn[QW-1:0];
    meta_we    = 1'b0;
    meta_waddr = '0;
    meta_wdata = '0;
    head_re    = 1'b0;
    head_raddr = SW'(req.slot);
    head_we    = 1'b0;
    head_waddr = '0;
    head_wdata = '0;

    if (sweep) begin
      if (sweep_index < 16'(QPS)) begin
        meta_we    = 1'b1;
        meta_waddr = QW'(sweep_index);
      end
      if (sweep_index < 16'(SLOTS)) begin
        head_we    = 1'b1;
        head_waddr = SW'(sweep_index);
      end
    end else begin
      // reads
      if (walk_rd) begin
        next_re    = 1'b1;
        next_raddr = walk_cur.qpn;
        meta_re    = 1'b1;
        meta_raddr = walk_cur.qpn;
      end
      if (start_link) begin
        next_re    = 1'b1;
        next_raddr = link_data.qpn[QW-1:0];
        prev_re    = 1'b1;
        meta_re    = 1'b1;
        head_re    = 1'b1;
        head_raddr = SW'(link_data.slot);
      end
      if (start_head) begin
        head_re    = 1'b1;
        head_raddr = SW'(walked + SN'(1));
      end

      // expired entry leaves the wheel
      if (walk_rd_q) begin
        meta_we    = 1'b1;
        meta_waddr = walk_ptr.qpn;
        meta_wdata = '{armed: 1'b0, slot: walk_slot};
      end

      case (state)
        TS_HEAD: begin
          head_we    = 1'b1;
          head_waddr = SW'(walk_slot);
          head_wdata = '0;
        end
        TS_WAVE1: begin
          if (!w1_same) begin
            if (m1.armed) begin
              // The head of a list being walked has no slot head to update,
              // and its prev link names an entry that has already expired.
              if (!w1_head && p1.valid) begin
                next_we    = 1'b1;
                next_waddr = p1.qpn;
                next_wdata = n1;
              end else if (!w1_head) begin
                head_we    = 1'b1;
                head_waddr = SW'(m1.slot);
                head_wdata = n1;
              end
              if (n1.valid) begin
                prev_we    = 1'b1;
                prev_waddr = n1.qpn;
                prev_wdata = p1;
              end
            end
            meta_we    = 1'b1;
            meta_waddr = req.qpn[QW-1:0];
            meta_wdata = '{armed: 1'b1, slot: SN'(req.slot)};
          end
        end
        TS_WAVE2: begin
          next_we    = 1'b1;
          next_waddr = req.qpn[QW-1:0];
          next_wdata = new_head;
          prev_we    = 1'b1;
          prev_waddr = req.qpn[QW-1:0];
          prev_wdata = '0;
          head_we    = !front;
          head_waddr = SW'(req.slot);
          head_wdata = '{valid: 1'b1, qpn: req.qpn[QW-1:0]};
        end
        TS_WAVE3: begin
          prev_we    = 1'b1;
          prev_waddr = new_head.qpn;
          prev_wdata = '{valid: 1'b1, qpn: req.qpn[QW-1:0]};
        end
        default: begin
        end
      endcase
    end
  end

  // EXPIRY QUEUE
  // Walk reads are issued only with room in the queue, so a push is never
  // refused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic exp_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  jsl_fifo #(
      .T    (expiry_t),
      .DEPTH(EXP_DEPTH)
  ) u_exp (
      .clk       (clk),
      .rst_n     (rst_n && !sweep),
      .push_valid(exp_push),
      .push_ready(exp_push_ready),
      .push_data (exp_push_data),
      .pop_valid (exp_valid),
      .pop_ready (exp_ready),
      .pop_data  (exp_data),
      .count     (exp_count)
  );

endmodule
