// Simulation model of a register-file macro of the ASAP7 platform, one read and one write port.
module jsl_macro_regfile #(
    parameter  int DEPTH = 128,
    parameter  int WIDTH = 64,
    localparam int AW    = $clog2(DEPTH)
) (
    input  logic             rclk,
    input  logic             ren_in,
    input  logic [   AW-1:0] raddr_in,
    output logic [WIDTH-1:0] rdata_out,
    input  logic             wclk,
    input  logic             wen_in,
    input  logic [   AW-1:0] waddr_in,
    input  logic [WIDTH-1:0] wdata_in,
    input  logic [WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  // The read data holds while ren_in is low. A read and a write of one word on the same edge
  // read the old word, which the wrapper relies on.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // a mask bit of 1 writes its data bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

endmodule
