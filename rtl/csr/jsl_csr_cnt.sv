// Event counters by id, every event of a cycle counted.
module jsl_csr_cnt
  import jsl_pkg::*;
#(
    parameter int EVENTS = CNT_SOURCES + 2,
    localparam int IW = $clog2(EVENTS + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic    [EVENTS-1:0] ev_valid,
    input  cnt_id_t              ev_id    [EVENTS],
    input  logic                 clear,
    input  cnt_id_t              read_id,
    output logic    [      31:0] read_data
);

  logic    [EVENTS-1:0] stage_valid;
  cnt_id_t              stage_id    [ EVENTS];
  logic    [      31:0] count       [CNT_IDS];

  // EVENT STAGE
  // Events are registered once so that the id decode and the add sit in
  // separate cycles. An event in the stage when the clear lands is dropped.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= ev_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < EVENTS; e++) begin
      stage_id[e] <= ev_id[e];
    end
  end

  // COUNTERS
  for (genvar id = 0; id < CNT_IDS; id++) begin : g_count
    logic [IW-1:0] hits;

    always_comb begin
      hits = '0;
      for (int e = 0; e < EVENTS; e++) begin
        hits = hits + IW'(stage_valid[e] && (stage_id[e] == cnt_id_t'(id)));
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        count[id] <= '0;
      end else begin
        count[id] <= count[id] + 32'(hits);
      end
    end
  end

  assign read_data = count[read_id];

endmodule
