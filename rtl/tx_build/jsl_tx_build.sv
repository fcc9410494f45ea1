// Egress builder: arbitration, headers, CRC-32C and the transmit stream.
module jsl_tx_build
  import jsl_pkg::*;
  import jsl_tx_build_pkg::*;
#(
    parameter int PEERS = PEER_NUM
) (
    input logic                clk,
    input logic                rst_n,
    input cfg_t                cfg,
          jsl_cmd_if.unit      cmd,
          jsl_stream_if.dst    data_pkt,    // tx_pkt_t
          jsl_stream_if.dst    ack_pkt,     // tx_pkt_t
          jsl_stream_if.dst    probe_pkt,   // tx_pkt_t
          jsl_stream_if.dst    ctl_pkt,     // tx_pkt_t
          jsl_lookup_if.client txbuf_rd,    // txbuf_req_t, txbuf_rsp_t
          jsl_event_if.src     txbuf_free,  // logic [SLOT_W-1:0]
          jsl_axis_if.src      mac_tx,
          jsl_event_if.src     cnt          // cnt_id_t
);

  localparam int PW = (PEERS > 1) ? $clog2(PEERS) : 1;
  localparam int JOB_DEPTH = 8;
  localparam int FRONT = 4;  // issue to job queue push
  localparam int JOB_CW = $clog2(JOB_DEPTH + 1);

  // PEER TABLE AND ITS SWEEP
  logic           run;
  logic           sweeping;
  logic  [PW-1:0] sweep_index;
  logic           peer_we;
  logic  [PW-1:0] peer_waddr;
  peer_t          peer_wdata;
  logic           peer_re;
  logic  [PW-1:0] peer_raddr;
  peer_t          peer_rdata;
  logic           cmd_take;
  logic           cmd_done;

  assign cmd.ready = run && !sweeping;
  assign cmd_take  = cmd.valid && cmd.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run         <= 1'b0;
      sweeping    <= 1'b1;
      sweep_index <= '0;
      cmd_done    <= 1'b0;
    end else begin
      run      <= 1'b1;
      cmd_done <= cmd_take;
      if (sweeping) begin
        sweep_index <= sweep_index + 1'b1;
        if (sweep_index == PW'(PEERS - 1)) begin
          sweeping <= 1'b0;
        end
      end
    end
  end

  assign cmd.done = cmd_done;

  always_comb begin
    if (sweeping) begin
      peer_we    = 1'b1;
      peer_waddr = sweep_index;
      peer_wdata = '0;
    end else begin
      peer_we    = cmd_take && (cmd.cmd.op == CMD_PEER_WRITE) && (32'(cmd.cmd.index) < PEERS);
      peer_waddr = PW'(cmd.cmd.index);
      peer_wdata = cmd.cmd.peer;
    end
  end

  // One port: the arbiter issues nothing while the sweep runs or a peer write is taken.
  jsl_ram_1rw #(
      .DEPTH(PEERS),
      .WIDTH($bits(peer_t))
  ) u_peers (
      .clk  (clk),
      .en   (peer_re || peer_we),
      .we   (peer_we),
      .addr (peer_we ? peer_waddr : peer_raddr),
      .wdata(peer_wdata),
      .rdata(peer_rdata)
  );

  // ARBITRATION, ONE PACKET PER CYCLE
  logic    [JOB_CW-1:0] job_count;
  logic    [       2:0] front_busy;
  logic                 front_room;
  logic                 issue;
  tx_pkt_t              chosen;

  assign front_room = (job_count + JOB_CW'(front_busy)) < JOB_CW'(JOB_DEPTH);
  // The arbiter and the frame start at the MAC are both gated by the enable,
  // so packets wait in their own units and a frame in progress is finished.
  assign issue = run && !sweeping && cfg.enable && front_room &&
      !(cmd.valid && cmd.cmd.op == CMD_PEER_WRITE) &&
      (ack_pkt.valid || probe_pkt.valid || ctl_pkt.valid || data_pkt.valid);
  assign ack_pkt.ready = issue;
  assign probe_pkt.ready = issue && !ack_pkt.valid;
  assign ctl_pkt.ready = issue && !ack_pkt.valid && !probe_pkt.valid;
  assign data_pkt.ready = issue && !ack_pkt.valid && !probe_pkt.valid && !ctl_pkt.valid;

  always_comb begin
    if (ack_pkt.valid) chosen = ack_pkt.data;
    else if (probe_pkt.valid) chosen = probe_pkt.data;
    else if (ctl_pkt.valid) chosen = ctl_pkt.data;
    else chosen = data_pkt.data;
  end

  assign peer_re = issue;
  assign peer_raddr = PW'(chosen.peer);

  // PEER READ
  logic    f1_valid;
  tx_pkt_t f1_pkt;
  logic    f1_data;  // from the scheduler, holds a TX buffer slot
  logic    f1_in_range;
  peer_t   f1_peer;
  logic    job_valid;
  job_t    job_new;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
    end else begin
      f1_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      f1_pkt      <= chosen;
      f1_data     <= data_pkt.ready;
      f1_in_range <= (32'(chosen.peer) < PEERS);
    end
  end

  always_comb begin
    f1_peer = peer_rdata;
    f1_peer.valid = peer_rdata.valid && f1_in_range;
  end

  jsl_tx_build_hdr u_hdr (
      .clk      (clk),
      .rst_n    (rst_n),
      .local_mac(cfg.local_mac),
      .local_ip4(cfg.local_ip4),
      .local_ip6(cfg.local_ip6),
      .ip_ttl   (cfg.ip_ttl),
      .udp_dport(cfg.udp_dport),
      .in_valid (f1_valid),
      .in_pkt   (f1_pkt),
      .in_data  (f1_data),
      .in_peer  (f1_peer),
      .out_valid(job_valid),
      .out_job  (job_new)
  );

  // Issued packets still in the header stages hold a place in the job queue.
  logic [FRONT-1:0] front_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_line <= '0;
    end else begin
      front_line <= {front_line[FRONT-2:0], issue};
    end
  end

  always_comb begin
    front_busy = '0;
    for (int s = 0; s < FRONT; s++) begin
      front_busy += 3'(front_line[s]);
    end
  end

  // JOB QUEUE
  logic job_push_ready;
  logic job_head_valid;
  logic job_pop;
  job_t job_head;

  jsl_fifo #(
      .T    (job_t),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_valid),
      .push_ready(job_push_ready),
      .push_data (job_new),
      .pop_valid (job_head_valid),
      .pop_ready (job_pop),
      .pop_data  (job_head),
      .count     (job_count)
  );

  // ASSEMBLY AND TRANSMIT
  jsl_tx_build_asm u_asm (
      .clk       (clk),
      .rst_n     (rst_n),
      .start_en  (cfg.enable),
      .job_valid (job_head_valid),
      .job       (job_head),
      .job_pop   (job_pop),
      .txbuf_rd  (txbuf_rd),
      .txbuf_free(txbuf_free),
      .cnt       (cnt),
      .mac_tx    (mac_tx)
  );

  // UNUSED
  // Only the address, port and TTL fields of the configuration are read, and
  // the queue room is read by the bound checker.
  logic unused;
  assign unused = ^{cfg, cmd.cmd, job_push_ready};

endmodule
