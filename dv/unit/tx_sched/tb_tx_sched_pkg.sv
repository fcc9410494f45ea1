// Host memory contents shared by the testbench and its memory models.
package tb_tx_sched_pkg;

  byte unsigned wqe_mem[longint unsigned];
  int min_latency = 2;
  int max_latency = 40;
  bit ready_random = 1'b1;
  bit err_beat[longint unsigned];  // 128-byte beats answered with an error

  function automatic byte unsigned mem_byte(longint unsigned addr);
    if (wqe_mem.exists(addr)) begin
      return wqe_mem[addr];
    end
    return byte'((addr * 131) ^ (addr >> 7) ^ (addr >> 17));
  endfunction

endpackage
