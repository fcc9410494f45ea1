// Assertions on the check port, the verdict FIFO, bursts and command waits of placement.
module jsl_place_chk
  import jsl_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          jsl_cmd_if.unit      cmd,
          jsl_lookup_if.server chk,
          jsl_bcast_if.dst     verdict,
          jsl_axi_wr_if.client wr       [HOST_PORTS],
          jsl_stream_if.src    bytes,
    input logic                job_push,
    input logic                job_ready,
    input logic                cmd_wait,
    input logic                mr_read,
    input logic                mr_write,
    input logic                mr_ready,               // MR sweep finished
    input logic                mr_take,                // MR write taken at the command port
    input logic                mr_busy,
    input logic                mr_slot,                // MR write's slot at the table read stage
    input logic                mr_store,               // MR write written to the table
    input logic                mr_close                // epoch closed at the slot's verdict
);

  // CHECK PORT LATENCY
  a_chk_latency :
  assert property (@(posedge clk) disable iff (!rst_n) chk.rsp_valid == $past(
      chk.req_valid, CHK_LAT
  ));
  a_chk_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk.rsp_valid |-> chk.rsp.ok == (chk.rsp.cause == DROP_NONE));

  // ONE PORT OF THE MR TABLE
  a_mr_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(mr_read && mr_write));

  // MR WRITE AT ITS SLOT
  logic mr_mark;
  logic mr_owed;  // taken at the command port, slot not yet seen

  assign mr_mark = chk.req_valid && (chk.req.kind == CHK_MR_WRITE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mr_owed <= 1'b0;
    end else if (cmd.valid && cmd.ready && cmd.cmd.op == CMD_MR_WRITE) begin
      mr_owed <= 1'b1;
    end else if (mr_mark) begin
      mr_owed <= 1'b0;
    end
  end

  a_mr_take_swept :
  assert property (@(posedge clk) disable iff (!rst_n) mr_take |-> mr_ready);
  a_mr_mark_taken :
  assert property (@(posedge clk) disable iff (!rst_n) mr_mark |-> mr_owed);
  a_mr_slot_store :
  assert property (@(posedge clk) disable iff (!rst_n) mr_slot |-> mr_store == mr_busy && !mr_read);
  a_mr_store_slot :
  assert property (@(posedge clk) disable iff (!rst_n) mr_store |-> mr_slot);
  a_mr_close_empty :
  assert property (@(posedge clk) disable iff (!rst_n) mr_close |-> !verdict.valid);
  a_mr_done_stored :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.done |-> !mr_busy);
  c_mr_slot :
  cover property (@(posedge clk) disable iff (!rst_n) mr_read ##1 mr_slot ##1 mr_read);

  // VERDICT FIFO
  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_ready);

  // COMMANDS
  logic open_cmd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_cmd <= 1'b0;
    end else if (cmd.valid && cmd.ready) begin
      open_cmd <= 1'b1;
    end else if (cmd.done) begin
      open_cmd <= 1'b0;
    end
  end

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.done |-> open_cmd);
  a_no_accept_open :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.ready |-> !open_cmd && !cmd_wait);

  // BYTES STREAM
  a_bytes_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bytes.valid && !bytes.ready |=> bytes.valid && $stable(
      bytes.data
  ));

  // BURSTS
  for (genvar p = 0; p < HOST_PORTS; p++) begin : g_port
    logic [4:0] beats_left;
    logic [4:0] bursts_open;

    a_aw_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr[p].aw_valid && !wr[p].aw_ready |=> wr[p].aw_valid && $stable(
        wr[p].aw
    ));
    a_w_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr[p].w_valid && !wr[p].w_ready |=> wr[p].w_valid && $stable(
        wr[p].w
    ));
    a_aw_len :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr[p].aw_valid |-> wr[p].aw.len < 8'(AXI_WR_MAX_BEATS) && wr[p].aw.addr[6:0] == '0);
    a_aw_4k :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr[p].aw_valid |-> 9'(wr[p].aw.addr[11:7]) + 9'(wr[p].aw.len) < 9'd32);
    a_w_strobe :
    assert property (@(posedge clk) disable iff (!rst_n) wr[p].w_valid |-> wr[p].w.strb != '0);

    // The last beat of each burst must come exactly at the length its AW gave.
    logic [7:0] len_log[32];
    logic [4:0] aw_wp;
    logic [4:0] w_rp;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        aw_wp <= '0;
        w_rp <= '0;
        beats_left <= '0;
        bursts_open <= '0;
      end else begin
        if (wr[p].aw_valid && wr[p].aw_ready) begin
          len_log[aw_wp] <= wr[p].aw.len;
          aw_wp <= aw_wp + 5'd1;
        end
        if (wr[p].w_valid && wr[p].w_ready) begin
          if (wr[p].w.last) begin
            w_rp <= w_rp + 5'd1;
            beats_left <= '0;
          end else begin
            beats_left <= beats_left + 5'd1;
          end
        end
        bursts_open <= bursts_open + 5'(wr[p].aw_valid && wr[p].aw_ready) -
            5'(wr[p].w_valid && wr[p].w_ready && wr[p].w.last);
      end
    end

    a_w_after_aw :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr[p].w_valid && wr[p].w_ready |-> bursts_open != '0);
    a_w_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr[p].w_valid && wr[p].w_ready |-> wr[p].w.last == (8'(beats_left) == len_log[w_rp]));
  end

  // COVER POINTS
  c_mr_bounds_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk.rsp_valid && chk.rsp.cause == DROP_BOUNDS);
  c_mr_rights_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk.rsp_valid && chk.rsp.cause == DROP_ACCESS);
  c_place_write_error_port0 :
  cover property (@(posedge clk) disable iff (!rst_n) wr[0].b_valid && wr[0].b.err);
  c_place_write_error_port1 :
  cover property (@(posedge clk) disable iff (!rst_n) wr[1].b_valid && wr[1].b.err);

endmodule
