// Empty slot RAM, read as a black box so that its read data are free inputs.
module flm_ram_1p #(
  parameter int unsigned Depth = 128,
  parameter int unsigned Width = 72,
  parameter bit HeldInputs = 1'b0,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             en_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);
endmodule
