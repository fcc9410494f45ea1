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
  assign peer_we = (sweeping && (sweep_index < SW_W'(PEERS))) ||
                   (cmd_take && (cmd_op == CMD_PEER_WRITE) && (32'(cmd_index) < PEERS));
  assign peer_waddr = sweeping ? sweep_index[PA_W-1:0] : cmd_index[PA_W-1:0];
  assign peer_wdata = sweeping ? '0 : cmd_peer;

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
  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH(CFG_W)
  ) u_cfg_ram (
      .clk  (clk),
      .re   (cfg_re),
      .raddr(cfg_raddr),
      .rdata(cfg_ram),
      .we   (cfg_we),
      .waddr(cfg_waddr),
      .wdata(cfg_wdata)
  );

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH(8)
  ) u_reorder_ram (
      .clk  (clk),
      .re   (cfg_re),
      .raddr(cfg_raddr),
      .rdata(reorder_rdata),
      .we   (reorder_we),
      .waddr(cfg_waddr),
      .wdata(reorder_wdata)
  );

  jsl_ram_1r1w #(
      .DEPTH(PEERS),
      .WIDTH(PEER_BITS)
  ) u_peer_ram (
      .clk  (clk),
      .re   (peer_re),
      .raddr(cfg_rdata.peer[PA_W-1:0]),
      .rdata(peer_rdata),
      .we   (peer_we),
      .waddr(peer_waddr),
      .wdata(peer_wdata)
  );

endmodule
