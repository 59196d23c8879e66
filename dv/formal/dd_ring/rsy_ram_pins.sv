// ring RAM cut at its pins: writes are seen on the pins, read data is not modelled
module rsy_ram_sp #(
  parameter int WIDTH = 256,
  parameter int DEPTH = 64,
  parameter int AW = 6
) (
  input logic clk,
  input logic en,
  input logic we,
  input logic [AW-1:0] addr,
  input logic [WIDTH-1:0] wdata,
  output logic [WIDTH-1:0] rdata
);
  assign rdata = '0;
endmodule
