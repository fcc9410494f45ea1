// Configuration, reorder time and peer address tables of the context pipeline.
module jsl_qp_ctx_cfg
  import jsl_pkg::*;
  import jsl_qp_ctx_pkg::*;
#(
    parameter int QPS   = QP_NUM,
    parameter int PEERS = PEER_NUM,
    parameter int QA_W  = 12,
    parameter int PA_W  = 10,
    parameter int SW_W  = 13
) (
    input logic clk,
    input logic rst_n,
    input logic sweeping,
    input logic [SW_W-1:0] sweep_index,
    // command taken this cycle
    input logic cmd_take,
    input cmd_op_e cmd_op,
    input logic [QA_W-1:0] cmd_addr,
    input logic cmd_in_range,
    input logic [MR_IDX_W-1:0] cmd_index,
    input ctx_cfg_t cmd_cfg,
    input logic [7:0] cmd_reorder,
    input ctx_peer_t cmd_peer,
    // reads
    input logic cfg_re,
    input logic [QA_W-1:0] cfg_raddr,
    input logic stage1_cmd,  // the read returning now belongs to that command
    output ctx_cfg_t cfg_rdata,
    output logic [7:0] reorder_rdata,
    input logic peer_re,
    output ctx_peer_t peer_rdata
);

  localparam int CFG_W = $bits(ctx_cfg_t);
  localparam int PEER_BITS = $bits(ctx_peer_t);

  logic cfg_write;
  logic cfg_we;
  logic [QA_W-1:0] cfg_waddr;
  ctx_cfg_t cfg_wdata;
  ctx_cfg_t cfg_ram;
  logic reorder_we;
  logic [7:0] reorder_wdata;
  logic peer_we;
  logic [PA_W-1:0] peer_waddr;
  ctx_peer_t peer_wdata;
  logic cmd_cfg_write;
  ctx_cfg_t cmd_cfg_q;
  logic peer_write;  // a taken PEER_WRITE, written one cycle later
  logic [PA_W-1:0] peer_write_index;
  ctx_peer_t peer_write_data;

  // WRITES
  // Commands write when they are taken, so every operation behind a command
  // reads the new entry and every one ahead of it the old.
  assign cfg_write = cmd_take && (cmd_op inside {CMD_QP_CREATE, CMD_QP_MODIFY}) && cmd_in_range;
  assign cfg_we = (sweeping && (sweep_index < SW_W'(QPS))) || cfg_write;
  assign cfg_waddr = sweeping ? sweep_index[QA_W-1:0] : cmd_addr;
  assign cfg_wdata = sweeping ? '0 : cmd_cfg;
  assign reorder_we = (sweeping && (sweep_index < SW_W'(QPS))) || cfg_write ||
                  (cmd_take && (cmd_op == CMD_QP_ATTR) && cmd_in_range);
  assign reorder_wdata = sweeping ? '0 : cmd_reorder;
  assign peer_we = (sweeping && (sweep_index < SW_W'(PEERS))) || peer_write;
  assign peer_waddr = sweeping ? sweep_index[PA_W-1:0] : peer_write_index;
  assign peer_wdata = sweeping ? '0 : peer_write_data;

  // The peer table has one port and is read in stage 1. A PEER_WRITE takes a cycle of the
  // arbiter without entering the pipeline, so stage 1 is empty in the next cycle and the write
  // goes there. Operations ahead of the command still read the old entry and those behind it
  // the new one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peer_write <= 1'b0;
    end else begin
      peer_write <= cmd_take && (cmd_op == CMD_PEER_WRITE) && (32'(cmd_index) < PEERS);
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      peer_write_index <= cmd_index[PA_W-1:0];
      peer_write_data  <= cmd_peer;
    end
  end

  // A command reads the table in the cycle it writes it, so its own verdict
  // takes the new entry from the command register.
  always_ff @(posedge clk) begin
    if (cmd_take) begin
      cmd_cfg_write <= cfg_write;
      cmd_cfg_q     <= cmd_cfg;
    end
  end

  assign cfg_rdata = (stage1_cmd && cmd_cfg_write) ? cmd_cfg_q : cfg_ram;

  // TABLES
  // The configuration and reorder tables have one port each, because they are written only by
  // the sweep, when nothing reads, and by the QP command in the cycle it is taken, whose own
  // read the write replaces. The command's configuration comes from the register above, and no
  // command uses the reorder time. A command writes the entry that its own operation reads, so
  // the address takes the write side only in the sweep, and the late grant never selects it.
  jsl_ram_1rw #(
      .DEPTH(QPS),
      .WIDTH(CFG_W)
  ) u_cfg_ram (
      .clk  (clk),
      .en   (cfg_re || cfg_we),
      .we   (cfg_we),
      .addr (sweeping ? cfg_waddr : cfg_raddr),
      .wdata(cfg_wdata),
      .rdata(cfg_ram)
  );

  jsl_ram_1rw #(
      .DEPTH(QPS),
      .WIDTH(8)
  ) u_reorder_ram (
      .clk  (clk),
      .en   (cfg_re || reorder_we),
      .we   (reorder_we),
      .addr (sweeping ? cfg_waddr : cfg_raddr),
      .wdata(reorder_wdata),
      .rdata(reorder_rdata)
  );

  jsl_ram_1rw #(
      .DEPTH(PEERS),
      .WIDTH(PEER_BITS)
  ) u_peer_ram (
      .clk  (clk),
      .en   (peer_re || peer_we),
      .we   (peer_we),
      .addr (peer_we ? peer_waddr : cfg_rdata.peer[PA_W-1:0]),
      .wdata(peer_wdata),
      .rdata(peer_rdata)
  );

endmodule
