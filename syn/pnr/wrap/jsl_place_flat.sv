// Payload placement with its interfaces brought out as plain ports, for layout on its own.
module jsl_place_flat
  import jsl_pkg::*;
#(
    parameter int MRS = MR_NUM
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  cfg_t                        cfg,
    // commands
    input  logic                        cmd_valid,
    input  cmd_t                        cmd_cmd,
    output logic                        cmd_ready,
    output logic                        cmd_done,
    // protection checks
    input  logic                        chk_req_valid,
    input  chk_req_t                    chk_req,
    output logic                        chk_rsp_valid,
    output chk_rsp_t                    chk_rsp,
    // verdicts
    input  logic                        verdict_valid,
    input  verdict_t                    verdict_data,
    output logic                        verdict_hold,
    // receive buffer
    output logic                        rxbuf_rd_req_valid,
    output rxbuf_req_t                  rxbuf_rd_req,
    input  logic                        rxbuf_rd_rsp_valid,
    input  rxbuf_rsp_t                  rxbuf_rd_rsp,
    output logic                        rxbuf_release_valid,
    output logic       [     ROW_W-1:0] rxbuf_release_data,
    // payload writes, one per host port
    output logic       [HOST_PORTS-1:0] wr_aw_valid,
    output axi_req_t   [HOST_PORTS-1:0] wr_aw,
    input  logic       [HOST_PORTS-1:0] wr_aw_ready,
    output logic       [HOST_PORTS-1:0] wr_w_valid,
    output axi_w_t     [HOST_PORTS-1:0] wr_w,
    input  logic       [HOST_PORTS-1:0] wr_w_ready,
    input  logic       [HOST_PORTS-1:0] wr_b_valid,
    input  axi_b_t     [HOST_PORTS-1:0] wr_b,
    // placed bytes and read table
    output logic                        bytes_valid,
    output bytes_t                      bytes_data,
    input  logic                        bytes_ready,
    input  logic                        rdtab_wr_valid,
    input  rdtab_t                      rdtab_wr_data,
    input  logic                        rdtab_clr_valid,
    input  logic       [ CNT_IDX_W-1:0] rdtab_clr_data
);

  jsl_cmd_if cmd ();
  jsl_lookup_if #(
      .REQ_T(chk_req_t),
      .RSP_T(chk_rsp_t)
  ) chk ();
  jsl_bcast_if #(.T(verdict_t)) verdict ();
  jsl_lookup_if #(
      .REQ_T(rxbuf_req_t),
      .RSP_T(rxbuf_rsp_t)
  ) rxbuf_rd ();
  jsl_event_if #(.T(logic [ROW_W-1:0])) rxbuf_release ();
  jsl_axi_wr_if wr[HOST_PORTS] ();
  jsl_stream_if #(.T(bytes_t)) bytes ();
  jsl_event_if #(.T(rdtab_t)) rdtab_wr ();
  jsl_event_if #(.T(logic [CNT_IDX_W-1:0])) rdtab_clr ();

  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_port
    assign wr_aw_valid[port] = wr[port].aw_valid;
    assign wr_aw[port]       = wr[port].aw;
    assign wr[port].aw_ready = wr_aw_ready[port];
    assign wr_w_valid[port]  = wr[port].w_valid;
    assign wr_w[port]        = wr[port].w;
    assign wr[port].w_ready  = wr_w_ready[port];
    assign wr[port].b_valid  = wr_b_valid[port];
    assign wr[port].b        = wr_b[port];
  end

  assign cmd.valid           = cmd_valid;
  assign cmd.cmd             = cmd_cmd;
  assign cmd_ready           = cmd.ready;
  assign cmd_done            = cmd.done;
  assign chk.req_valid       = chk_req_valid;
  assign chk.req             = chk_req;
  assign chk_rsp_valid       = chk.rsp_valid;
  assign chk_rsp             = chk.rsp;
  assign verdict.valid       = verdict_valid;
  assign verdict.data        = verdict_data;
  assign verdict_hold        = verdict.hold;
  assign rxbuf_rd_req_valid  = rxbuf_rd.req_valid;
  assign rxbuf_rd_req        = rxbuf_rd.req;
  assign rxbuf_rd.rsp_valid  = rxbuf_rd_rsp_valid;
  assign rxbuf_rd.rsp        = rxbuf_rd_rsp;
  assign rxbuf_release_valid = rxbuf_release.valid;
  assign rxbuf_release_data  = rxbuf_release.data;
  assign bytes_valid         = bytes.valid;
  assign bytes_data          = bytes.data;
  assign bytes.ready         = bytes_ready;
  assign rdtab_wr.valid      = rdtab_wr_valid;
  assign rdtab_wr.data       = rdtab_wr_data;
  assign rdtab_clr.valid     = rdtab_clr_valid;
  assign rdtab_clr.data      = rdtab_clr_data;

  jsl_place #(
      .MRS(MRS)
  ) u_place (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .cmd          (cmd),
      .chk          (chk),
      .verdict      (verdict),
      .rxbuf_rd     (rxbuf_rd),
      .rxbuf_release(rxbuf_release),
      .wr           (wr),
      .bytes        (bytes),
      .rdtab_wr     (rdtab_wr),
      .rdtab_clr    (rdtab_clr)
  );

endmodule
