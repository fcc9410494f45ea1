// Counter chunk pool with waiter queues and grants held for their QP.
module jsl_cmpl_pool
  import jsl_pkg::*;
#(
    parameter int CHUNKS = CNT_NUM / MSG_WIN,
    parameter int QPS = QP_NUM,
    parameter int GRANT_US = 2000,
    localparam int KCW = $clog2(CHUNKS + 5)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               go,
    output logic               init_done,
    input  logic   [CHUNK_W:0] rx_reserve,
    input  logic   [      9:0] us_cycles,
    // receive side
    output logic               rx_valid,
    input  logic               rx_ready,
    output chunk_t             rx_data,
    output logic               rx_owned,
    output logic   [QPN_W-1:0] rx_owner,
    input  logic               rx_free_valid,
    input  chunk_t             rx_free_data,
    input  logic               rx_want_valid,
    input  logic   [QPN_W-1:0] rx_want_qpn,
    // send side
    output logic               tx_valid,
    input  logic               tx_ready,
    output chunk_t             tx_data,
    output logic               tx_owned,
    output logic   [QPN_W-1:0] tx_owner,
    input  logic               tx_free_valid,
    input  chunk_t             tx_free_data,
    input  logic               tx_want_valid,
    input  logic   [QPN_W-1:0] tx_want_qpn,
    // QP commands
    input  logic   [      1:0] cancel_valid,   // receive in bit 0, send in bit 1
    input  logic   [QPN_W-1:0] cancel_qpn,
    input  logic               cancel_end,     // the next command is taken
    input  logic               restart_fence,  // a restart is presented or runs in the tracker
    // shortage
    output logic               pool_short,
    output logic               join_event
);

  localparam int KAW = $clog2(CHUNKS);
  localparam int TW = (QPS > 1) ? $clog2(QPS) : 1;
  localparam int QCW = $clog2(QPS + 5);
  localparam int GW = $clog2(GRANT_US + 1);
  localparam int FW = ((KCW > CHUNK_W) ? KCW : CHUNK_W) + 2;

  // FREE LISTS
  logic [KAW:0] sweep;
  logic list_a_push;
  chunk_t list_a_in;
  logic list_a_valid;
  logic list_a_pop;
  chunk_t list_a_head;
  logic [KCW-1:0] list_a_count;
  logic list_b_valid;
  logic list_b_pop;
  chunk_t list_b_head;
  logic [KCW-1:0] list_b_count;

  assign init_done = (sweep == (KAW + 1)'(CHUNKS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep <= '0;
    end else if (!init_done) begin
      sweep <= sweep + 1'b1;
    end
  end

  // Receive frees and the sweep share list A, send frees go to list B, so
  // both free events can arrive in one cycle.
  assign list_a_push = !init_done || rx_free_valid;
  assign list_a_in   = init_done ? rx_free_data : chunk_t'(sweep);

  jsl_ram_fifo #(
      .T    (chunk_t),
      .DEPTH(CHUNKS)
  ) u_list_a (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(list_a_push),
      .push_data (list_a_in),
      .pop_valid (list_a_valid),
      .pop_ready (list_a_pop),
      .pop_data  (list_a_head),
      .count     (list_a_count)
  );

  jsl_ram_fifo #(
      .T    (chunk_t),
      .DEPTH(CHUNKS)
  ) u_list_b (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tx_free_valid),
      .push_data (tx_free_data),
      .pop_valid (list_b_valid),
      .pop_ready (list_b_pop),
      .pop_data  (list_b_head),
      .count     (list_b_count)
  );

  // SEND FREES BEHIND A RESTART
  // The tracker can still read the counters of a restarted QP's send chunk
  // until its own restart command is done, so send frees that arrive during a
  // restart stay at the tail of list B until then. The scheduler takes the
  // command no earlier than the tracker sees it, so its free is always fenced.
  logic [KCW-1:0] b_fenced;  // newest entries of list B
  logic           b_open;

  always_ff @(posedge clk) begin
    if (!rst_n || !restart_fence) begin
      b_fenced <= '0;
    end else if (tx_free_valid) begin
      b_fenced <= b_fenced + KCW'(1);
    end
  end

  assign b_open = list_b_valid && (list_b_count > b_fenced);

  // WAITER QUEUES
  // One pending bit per QP and direction, so a QP waits at most once in each queue. A
  // place cancelled by a command stays queued as stale and is skipped at the head, and
  // the QP joins again only after that, so the queue never holds more than QPS places.
  logic [1:0] want_valid;
  logic [1:0][TW-1:0] want_qpn;
  logic [1:0] enter;
  logic [1:0] wait_valid;
  logic [1:0] wait_pop;
  logic [1:0][TW-1:0] wait_head;
  logic [1:0][QCW-1:0] wait_count;
  logic [1:0][QPS-1:0] pending;
  logic [1:0][QPS-1:0] stale;
  logic [1:0] head_live;
  logic [1:0] live_valid;
  logic [1:0] skip;
  logic [1:0] out_valid;
  logic [1:0] out_owned;
  logic [1:0][TW-1:0] out_owner;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      want_valid <= '0;
    end else begin
      want_valid <= {
        tx_want_valid && (32'(tx_want_qpn) < QPS), rx_want_valid && (32'(rx_want_qpn) < QPS)
      };
    end
  end

  always_ff @(posedge clk) begin
    want_qpn <= {TW'(tx_want_qpn), TW'(rx_want_qpn)};
  end

  // COMMAND BAR
  // A want can still come from the old incarnation until the command is done in
  // every unit, which is before the next command is taken, so wants of the QP are
  // dropped until then.
  logic [1:0] cancel;
  logic [TW-1:0] cancel_tw;
  logic [1:0] barred;
  logic [TW-1:0] barred_qpn;
  logic [1:0] bar;
  logic [TW-1:0] bar_qpn;

  assign cancel = cancel_valid & {2{32'(cancel_qpn) < QPS}};
  assign cancel_tw = TW'(cancel_qpn);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      barred <= '0;
    end else if (cancel != '0) begin
      barred <= barred | cancel;
    end else if (cancel_end) begin
      barred <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (cancel != '0) begin
      barred_qpn <= cancel_tw;
    end
  end

  assign bar = cancel | barred;
  assign bar_qpn = (cancel != '0) ? cancel_tw : barred_qpn;

  for (genvar d = 0; d < 2; d++) begin : g_wait
    logic stale_set;

    // A want from the QP that already holds the grant is not queued again.
    assign enter[d] = want_valid[d] && !pending[d][want_qpn[d]] && go &&
        !(out_valid[d] && out_owned[d] && (out_owner[d] == want_qpn[d])) &&
        !(bar[d] && (bar_qpn == want_qpn[d]));

    assign head_live[d] = !stale[d][wait_head[d]] && !(cancel[d] && (cancel_tw == wait_head[d]));
    assign live_valid[d] = wait_valid[d] && head_live[d];
    assign skip[d] = wait_valid[d] && !head_live[d];
    assign stale_set = cancel[d] && pending[d][cancel_tw] &&
        !(wait_pop[d] && (wait_head[d] == cancel_tw));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending[d] <= '0;
        stale[d]   <= '0;
      end else begin
        if (wait_pop[d]) begin
          pending[d][wait_head[d]] <= 1'b0;
          stale[d][wait_head[d]]   <= 1'b0;
        end
        if (stale_set) begin
          stale[d][cancel_tw] <= 1'b1;
        end
        if (enter[d]) begin
          pending[d][want_qpn[d]] <= 1'b1;
        end
      end
    end

    jsl_ram_fifo #(
        .T    (logic [TW-1:0]),
        .DEPTH(QPS)
    ) u_waiters (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(enter[d]),
        .push_data (want_qpn[d]),
        .pop_valid (wait_valid[d]),
        .pop_ready (wait_pop[d]),
        .pop_data  (wait_head[d]),
        .count     (wait_count[d])
    );
  end

  // Joins are counted one per cycle, so a cycle with two leaves one for later.
  logic [QCW:0] join_backlog;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      join_backlog <= '0;
    end else begin
      join_backlog <= join_backlog + (QCW + 1)'(enter[0]) + (QCW + 1)'(enter[1]) -
          (QCW + 1)'(join_backlog != '0);
    end
  end

  assign join_event = (join_backlog != '0);

  // GRANT TIMERS
  logic [9:0] us_count;
  logic us_tick;
  logic [1:0][GW-1:0] grant_age;
  logic [1:0] expire;

  assign us_tick = (us_count + 10'd1 >= us_cycles);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      us_count <= '0;
    end else begin
      us_count <= us_tick ? '0 : us_count + 10'd1;
    end
  end

  // OUTPUT REGISTERS
  // A loaded chunk goes to the head waiter of its direction. An unowned chunk is taken over
  // by a waiter that joins later, and a grant not taken in time or cancelled by a command
  // passes to the next waiter.
  logic [1:0] out_take;
  logic [1:0] vacate;
  logic [1:0] load;
  logic [KCW:0] free_count;
  logic [1:0] from_a;
  logic [1:0] from_b;
  logic [1:0] claim;
  logic [1:0] give;
  logic [1:0] lose;
  logic [1:0] drop;
  logic steal;
  logic tx_room;
  logic tx_open;
  logic [1:0] serve;
  logic [FW-1:0] reserve;
  chunk_t [1:0] out_chunk;

  assign out_take = {tx_valid && tx_ready, rx_valid && rx_ready};
  assign free_count = (KCW + 1)'(list_a_count) + (KCW + 1)'(list_b_count - b_fenced) +
      (KCW + 1)'(out_valid[0]);
  assign reserve = FW'(rx_reserve);
  assign tx_room = FW'(free_count) > reserve;
  assign serve = {tx_open, 1'b1};

  assign vacate = {2{go}} & (~out_valid | out_take);
  assign load[0] = vacate[0];
  assign load[1] = vacate[1] && tx_room;
  assign from_a[0] = load[0] && list_a_valid;
  assign from_b[0] = load[0] && !list_a_valid && b_open;
  assign from_b[1] = load[1] && b_open && !from_b[0];
  assign from_a[1] = load[1] && !from_b[1] && list_a_valid && !from_a[0];
  assign list_a_pop = from_a[0] || from_a[1];
  assign list_b_pop = from_b[0] || from_b[1];

  // The send register may hold the last free chunk while no send QP needs it, so a
  // receive window takes it over unless it is held for a send waiter. A send
  // waiter at the head claims it in this cycle instead, because a steal would
  // pop that waiter for an empty register. A closed send register is taken over
  // in any case, grant and all, because its chunk belongs to the reserve.
  assign steal = vacate[0] && !list_a_valid && !b_open && out_valid[1] && !out_take[1] &&
      (!tx_open || (!out_owned[1] && !live_valid[1]));
  assign give = {1'b0, steal};
  assign lose = {steal, 1'b0};

  for (genvar d = 0; d < 2; d++) begin : g_out
    logic fill;
    logic grant;

    assign fill = from_a[d] || from_b[d] || give[d];
    assign grant = live_valid[d] && serve[d];
    assign expire[d] = out_valid[d] && out_owned[d] && !out_take[d] &&
        (grant_age[d] == GW'(GRANT_US));
    assign drop[d] = cancel[d] && out_valid[d] && out_owned[d] && (out_owner[d] == cancel_tw);
    assign claim[d] = out_valid[d] && !out_take[d] && (!out_owned[d] || expire[d] || drop[d]);
    assign wait_pop[d] = skip[d] || (grant && (fill || claim[d]));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_valid[d] <= 1'b0;
        out_owned[d] <= 1'b0;
        grant_age[d] <= '0;
      end else begin
        if (vacate[d]) begin
          out_valid[d] <= fill;
        end else if (lose[d]) begin
          out_valid[d] <= 1'b0;
        end
        if (fill || claim[d]) begin
          out_owned[d] <= grant;
          grant_age[d] <= '0;
        end else if (vacate[d] || lose[d]) begin
          out_owned[d] <= 1'b0;
        end else if (us_tick && out_owned[d]) begin
          grant_age[d] <= grant_age[d] + GW'(1);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (grant && (fill || claim[d])) begin
        out_owner[d] <= wait_head[d];
      end
      if (fill) begin
        out_chunk[d] <= from_a[d] ? list_a_head : (from_b[d] ? list_b_head : out_chunk[1-d]);
      end
    end
  end

  // SEND RESERVE
  // The send register is offered, and a send waiter served, only while the chunks not
  // given out, that register included, outnumber the reserve. The flag is set a cycle
  // ahead from the count less the cycle's takes to keep the compare off the handshake
  // path, so a free or a reserve write takes effect a cycle later.
  logic [FW-1:0] free_all;
  logic [   2:0] above;  // free_all exceeds the reserve by more than 0, 1 or 2

  assign free_all = FW'(free_count) + FW'(out_valid[1]);

  for (genvar k = 0; k < 3; k++) begin : g_above
    assign above[k] = free_all > reserve + FW'(k);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_open <= 1'b0;
    end else if (out_take[0] && out_take[1]) begin
      tx_open <= above[2];
    end else if (out_take[0] || out_take[1]) begin
      tx_open <= above[1];
    end else begin
      tx_open <= above[0];
    end
  end

  assign rx_valid = out_valid[0];
  assign rx_data = out_chunk[0];
  assign rx_owned = out_owned[0];
  assign rx_owner = QPN_W'(out_owner[0]);
  assign tx_valid = out_valid[1] && tx_open;
  assign tx_data = out_chunk[1];
  assign tx_owned = out_owned[1] && tx_open;
  assign tx_owner = QPN_W'(out_owner[1]);

  assign pool_short = (wait_count[0] != '0) || (wait_count[1] != '0) ||
      (out_valid[0] && out_owned[0]) || (out_valid[1] && out_owned[1]);

endmodule
