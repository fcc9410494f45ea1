// Valid-only event of one typed item; the sink takes one every cycle.
interface jsl_event_if #(
    parameter type T = logic
);
  logic valid;
  T     data;

  modport src(output valid, output data);
  modport dst(input valid, input data);
endinterface
