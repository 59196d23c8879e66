// buffer macro with free read data, for the proof only
module fakeram7_64x256 (
  rd_out,
  addr_in,
  we_in,
  wd_in,
  clk,
  ce_in
);
  output wire [255:0] rd_out;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [5:0] addr_in;
  input wire we_in;
  input wire [255:0] wd_in;
  input wire clk;
  input wire ce_in;
  /* verilator lint_on UNUSEDSIGNAL */

  // left undriven, and made a free input of every step by the proof script
  wire [255:0] data;

  assign rd_out = data;

endmodule
