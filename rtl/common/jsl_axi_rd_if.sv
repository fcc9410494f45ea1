// Read client of a host port; R beats come back without backpressure.
interface jsl_axi_rd_if;
  import jsl_pkg::*;
  logic     ar_valid;
  logic     ar_ready;
  axi_req_t ar;
  logic     r_valid;
  axi_r_t   r;

  modport client(output ar_valid, output ar, input ar_ready, input r_valid, input r);
  modport port(input ar_valid, input ar, output ar_ready, output r_valid, output r);
endinterface
