// Broadcast without ready; the sink raises hold while it has room for fewer
// than VERDICT_SLACK more items, and the source stops within that many.
interface jsl_bcast_if #(
    parameter type T = logic
);
  logic valid;
  T     data;
  logic hold;

  modport src(output valid, output data, input hold);
  modport dst(input valid, input data, output hold);
endinterface
