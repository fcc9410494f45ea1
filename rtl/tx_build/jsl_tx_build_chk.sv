// Assertions on the builder's arbitration, queues and transmit stream.
module jsl_tx_build_chk
  import jsl_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              ack_valid,
    input logic              ack_ready,
    input logic              probe_valid,
    input logic              probe_ready,
    input logic              ctl_valid,
    input logic              ctl_ready,
    input logic              data_ready,
    input logic              job_valid,
    input logic              job_push_ready,
    input logic              beat_push,
    input logic              beat_push_ready,
    input logic              crc_valid,
    input logic              crc_push_ready,
    input logic              cmd_valid,
    input logic              cmd_ready,
    input logic              cmd_done,
    input logic              peer_read,
    input logic              peer_write,
    input logic              tvalid,
    input logic              tready,
    input logic              tlast,
    input logic [MAC_KW-1:0] tkeep,
    input logic [MAC_DW-1:0] tdata
);

  // ONE PORT OF THE PEER TABLE
  a_peer_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(peer_read && peer_write));

  // ARBITRATION
  a_ack_first :
  assert property (@(posedge clk) disable iff (!rst_n) ack_valid |-> !probe_ready && !ctl_ready &&
      !data_ready);
  a_probe_second :
  assert property (@(posedge clk) disable iff (!rst_n) probe_valid |-> !ctl_ready && !data_ready);
  a_ctl_third :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_valid |-> !data_ready);
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) ack_ready && ack_valid |-> !probe_ready);

  // QUEUES
  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_push_ready);
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_push_ready);
  a_crc_room :
  assert property (@(posedge clk) disable iff (!rst_n) crc_valid |-> crc_push_ready);

  // COMMANDS
  a_cmd_done :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done == $past(cmd_valid && cmd_ready));

  // TRANSMIT STREAM
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tlast
  ));
  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && tready && !tlast |=> tvalid);
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast |-> &tkeep);
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      tvalid |-> tkeep[0] && ((tkeep & (tkeep + 1'b1)) == '0));
  a_valid_reset :
  assert property (@(posedge clk) !rst_n |=> !tvalid);

endmodule
