// Handshake and queue checks for the retransmission tracker.
module jsl_retx_chk
  import jsl_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    sweep,
    input logic    cmd_valid,
    input logic    cmd_ready,
    input logic    cmd_done,
    input logic    sent_ready,
    input logic    rtq_valid,
    input logic    rtq_ready,
    input rtq_t    rtq_data,
    input logic    msgack_valid,
    input logic    msgack_ready,
    input msgack_t msgack_data,
    input logic    loss_valid,
    input logic    loss_ready,
    input loss_t   loss_data,
    input logic    ctl_valid,
    input logic    ctl_ready,
    input tx_pkt_t ctl_data,
    input logic    ack_push,
    input logic    ack_push_ready,
    input logic    resend_push,
    input logic    resend_push_ready,
    input logic    batch_push,
    input logic    batch_push_ready,
    input logic    ctl_push,
    input logic    ctl_push_ready,
    input logic    event_push,
    input logic    event_push_ready,
    input logic    link_push,
    input logic    link_push_ready,
    input logic    retire_push,
    input logic    retire_push_ready
);

  // OUTPUT STREAMS HOLD UNTIL TAKEN
  a_rtq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rtq_valid && !rtq_ready |=> rtq_valid && $stable(
      rtq_data
  ));
  a_msgack_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      msgack_valid && !msgack_ready |=> msgack_valid && $stable(
      msgack_data
  ));
  a_loss_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      loss_valid && !loss_ready |=> loss_valid && $stable(
      loss_data
  ));
  a_ctl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_valid && !ctl_ready |=> ctl_valid && $stable(
      ctl_data
  ));

  // RUN LENGTHS
  a_rtq_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rtq_valid |-> (rtq_data.count != '0) && (rtq_data.count <= 9'(WIN)));

  // NOTHING ACCEPTED DURING THE SWEEP
  a_sweep_sent :
  assert property (@(posedge clk) disable iff (!rst_n) sweep |-> !sent_ready);
  a_sweep_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) sweep |-> !cmd_ready);

  // ONE DONE PER COMMAND, TWO CYCLES AFTER ACCEPTANCE
  a_cmd_done :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready |-> ##2 cmd_done);
  a_done_cause :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |-> $past(
      cmd_valid && cmd_ready, 2
  ));

  // QUEUES NEVER REFUSE A PUSH
  a_ack_room :
  assert property (@(posedge clk) disable iff (!rst_n) ack_push |-> ack_push_ready);
  a_resend_room :
  assert property (@(posedge clk) disable iff (!rst_n) resend_push |-> resend_push_ready);
  a_batch_room :
  assert property (@(posedge clk) disable iff (!rst_n) batch_push |-> batch_push_ready);
  a_ctl_room :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_push |-> ctl_push_ready);
  a_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) event_push |-> event_push_ready);
  a_link_room :
  assert property (@(posedge clk) disable iff (!rst_n) link_push |-> link_push_ready);
  a_retire_room :
  assert property (@(posedge clk) disable iff (!rst_n) retire_push |-> retire_push_ready);

endmodule
