// Host read port model with random latency and interleaved bursts.
module tb_tx_sched_mem
  import jsl_pkg::*;
  import tb_tx_sched_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
           jsl_axi_rd_if.port       rd,
    input  int                      port_index,
    input  logic              [5:0] steer_bit,
    output int                      violations
);

  typedef struct {
    longint unsigned       addr;
    int                    beats;
    int                    sent;
    logic [AXI_USER_W-1:0] user;
    int                    ready_at;
  } burst_t;

  burst_t bursts  [$];
  int     now = 0;

  initial violations = 0;

  always @(posedge clk) begin
    now <= now + 1;
    if (!rst_n) begin
      bursts.delete();
      rd.ar_ready <= 1'b0;
      rd.r_valid  <= 1'b0;
    end else begin
      if (rd.ar_valid && rd.ar_ready) begin
        burst_t b;
        b.addr = rd.ar.addr;
        b.beats = int'(rd.ar.len) + 1;
        b.sent = 0;
        b.user = rd.ar.user;
        b.ready_at = now + int'($urandom_range(min_latency, max_latency));
        if (b.beats > AXI_RD_MAX_BEATS || (b.addr & 4095) + b.beats * AXI_BEAT_BYTES > 4096 ||
            (b.addr & 127) != 0 || int'(rd.ar.addr[steer_bit]) != port_index) begin
          violations++;
          $error("bad read burst addr %h beats %0d port %0d", b.addr, b.beats, port_index);
        end
        bursts.push_back(b);
      end
      rd.ar_ready <= ready_random ? ($urandom_range(0, 3) != 0) : 1'b1;

      // one beat of a random burst that is due
      rd.r_valid  <= 1'b0;
      begin
        int due[$];
        due.delete();
        foreach (bursts[i]) begin
          if (bursts[i].ready_at <= now) due.push_back(i);
        end
        if (due.size() != 0) begin
          int pick;
          pick = due[$urandom_range(0, due.size()-1)];
          rd.r_valid <= 1'b1;
          for (int k = 0; k < AXI_BEAT_BYTES; k++) begin
            rd.r.data[8*k+:8] <=
                mem_byte(bursts[pick].addr + 64'(bursts[pick].sent * AXI_BEAT_BYTES + k));
          end
          rd.r.user <= bursts[pick].user;
          rd.r.err  <= err_beat.exists(bursts[pick].addr + 64'(bursts[pick].sent * AXI_BEAT_BYTES));
          rd.r.last <= bursts[pick].sent + 1 == bursts[pick].beats;
          bursts[pick].sent++;
          if (bursts[pick].sent == bursts[pick].beats) begin
            bursts.delete(pick);
          end
        end
      end
    end
  end

endmodule
