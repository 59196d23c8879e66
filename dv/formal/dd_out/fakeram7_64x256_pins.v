module fakeram7_64x256 (
  rd_out,
  addr_in,
  we_in,
  wd_in,
  clk,
  ce_in
);
  output wire [255:0] rd_out;
  input wire [5:0] addr_in;
  input wire we_in;
  input wire [255:0] wd_in;
  input wire clk;
  input wire ce_in;

  // read data left undriven, so the proof script makes it free in every cycle
endmodule
