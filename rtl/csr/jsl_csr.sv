// Control and status: APB registers, command engine, counters, interrupt.
module jsl_csr
  import jsl_pkg::*;
#(
    parameter int QPS = QP_NUM
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          psel,
    input  logic                          penable,
    input  logic                          pwrite,
    input  logic             [APB_AW-1:0] paddr,
    input  logic             [APB_DW-1:0] pwdata,
    input  logic             [       3:0] pstrb,
    output logic             [APB_DW-1:0] prdata,
    output logic                          pready,
    output logic                          pslverr,
    output logic                          irq,
    output cfg_t                          cfg,
           jsl_cmd_if.engine              cmd    [  CMD_UNITS],
           jsl_stream_if.src              sq_db,                 // sq_db_t
           jsl_stream_if.src              op_rq,                 // ctx_op_t
           jsl_stream_if.src              cq_db,                 // cq_db_t
           jsl_event_if.dst               qp_err [ERR_SOURCES],  // qp_err_t
           jsl_event_if.dst               cnt    [CNT_SOURCES],  // cnt_id_t
           jsl_bcast_if.dst               verdict,               // verdict_t
           jsl_event_if.dst               cq_irq                 // logic [CQ_W-1:0]
);
endmodule
