// Fixed-latency lookup; the response follows the request by the latency
// that the package gives for the port, and the server takes one every cycle.
interface jsl_lookup_if #(
    parameter type REQ_T = logic,
    parameter type RSP_T = logic
);
  logic req_valid;
  REQ_T req;
  logic rsp_valid;
  RSP_T rsp;

  modport client(output req_valid, output req, input rsp_valid, input rsp);
  modport server(input req_valid, input req, output rsp_valid, output rsp);
endinterface
