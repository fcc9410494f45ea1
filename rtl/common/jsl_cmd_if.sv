// Command from the command engine to one unit; done pulses once per command
// when the unit has finished every effect of it.
interface jsl_cmd_if;
  import jsl_pkg::*;
  logic valid;
  logic ready;
  cmd_t cmd;
  logic done;

  modport engine(output valid, output cmd, input ready, input done);
  modport unit(input valid, input cmd, output ready, output done);
endinterface
