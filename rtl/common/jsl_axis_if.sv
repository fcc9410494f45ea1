// 2,048-bit AXI4-Stream of the MAC side.
interface jsl_axis_if;
  import jsl_pkg::*;
  logic [MAC_DW-1:0] tdata;
  logic [MAC_KW-1:0] tkeep;
  logic              tlast;
  logic              tuser;
  logic              tvalid;
  logic              tready;

  modport src(output tdata, output tkeep, output tlast, output tuser, output tvalid, input tready);
  modport dst(input tdata, input tkeep, input tlast, input tuser, input tvalid, output tready);
endinterface
