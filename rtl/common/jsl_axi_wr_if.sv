// Write client of a host port: one request, then its W beats, then one B.
interface jsl_axi_wr_if;
  import jsl_pkg::*;
  logic     aw_valid;
  logic     aw_ready;
  axi_req_t aw;
  logic     w_valid;
  logic     w_ready;
  axi_w_t   w;
  logic     b_valid;
  axi_b_t   b;

  modport client(
      output aw_valid,
      output aw,
      input aw_ready,
      output w_valid,
      output w,
      input w_ready,
      input b_valid,
      input b
  );
  modport port(
      input aw_valid,
      input aw,
      output aw_ready,
      input w_valid,
      input w,
      output w_ready,
      output b_valid,
      output b
  );
endinterface
