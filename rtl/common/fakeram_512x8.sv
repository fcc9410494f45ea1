// Simulation model of the 512-word, 8-bit single-port RAM macro of the ASAP7 platform.
module fakeram_512x8 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [8:0] addr_in,
    input logic [7:0] wd_in,
    output logic [7:0] rd_out
);

  jsl_macro_ram #(
      .DEPTH(512),
      .WIDTH(8)
  ) u_core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
