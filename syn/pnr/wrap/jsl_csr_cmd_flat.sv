// Command engine with its error queues, array ports packed, for layout on its own.
module jsl_csr_cmd_flat
  import jsl_pkg::*;
#(
    parameter  int QPS = QP_NUM,
    localparam int ECW = $clog2(QPS + 5)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 cmd_write,
    input  cmd_op_e                              cmd_op,
    input  logic      [   MR_IDX_W-1:0]          cmd_index,
    input  logic      [           31:0][   31:0] args,
    input  logic                                 db_old_pending,
    output logic                                 sweep_done,
    output logic                                 busy,
    output logic                                 epoch,
    output logic      [            3:0]          result,
    output logic      [      GEN_W-1:0]          result_gen,
    input  logic                                 query_valid,
    input  logic      [      QPN_W-1:0]          query_qpn,
    output qp_state_e                            info_state,
    output logic      [      GEN_W-1:0]          info_gen,
    input  logic                                 rq_req,
    input  logic      [      QPN_W-1:0]          rq_qpn,
    output logic                                 rq_grant,
    output logic      [      GEN_W-1:0]          table_gen,
    input  logic      [ERR_SOURCES-1:0]          err_valid,
    input  qp_err_t   [ERR_SOURCES-1:0]          err_data,
    output logic      [ERR_SOURCES-1:0][ECW-1:0] err_count,
    output logic                                 err_record,
    output logic      [      QPN_W-1:0]          err_qpn,
    output status_e                              err_status,
    output logic      [  CMD_UNITS-1:0]          port_valid,
    input  logic      [  CMD_UNITS-1:0]          port_ready,
    input  logic      [  CMD_UNITS-1:0]          port_done,
    output cmd_t                                 port_cmd,
    output logic      [  CMD_UNITS-1:0]          port_waiting
);

  logic    [   31:0] args_array     [         32];
  qp_err_t           err_data_array [ERR_SOURCES];
  logic    [ECW-1:0] err_count_array[ERR_SOURCES];

  for (genvar word = 0; word < 32; word++) begin : g_args
    assign args_array[word] = args[word];
  end

  for (genvar source = 0; source < ERR_SOURCES; source++) begin : g_err
    assign err_data_array[source] = err_data[source];
    assign err_count[source]      = err_count_array[source];
  end

  jsl_csr_cmd #(
      .QPS(QPS)
  ) u_cmd (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_write     (cmd_write),
      .cmd_op        (cmd_op),
      .cmd_index     (cmd_index),
      .args          (args_array),
      .db_old_pending(db_old_pending),
      .sweep_done    (sweep_done),
      .busy          (busy),
      .epoch         (epoch),
      .result        (result),
      .result_gen    (result_gen),
      .query_valid   (query_valid),
      .query_qpn     (query_qpn),
      .info_state    (info_state),
      .info_gen      (info_gen),
      .rq_req        (rq_req),
      .rq_qpn        (rq_qpn),
      .rq_grant      (rq_grant),
      .table_gen     (table_gen),
      .err_valid     (err_valid),
      .err_data      (err_data_array),
      .err_count     (err_count_array),
      .err_record    (err_record),
      .err_qpn       (err_qpn),
      .err_status    (err_status),
      .port_valid    (port_valid),
      .port_ready    (port_ready),
      .port_done     (port_done),
      .port_cmd      (port_cmd),
      .port_waiting  (port_waiting)
  );

endmodule
