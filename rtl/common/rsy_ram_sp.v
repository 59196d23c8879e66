module rsy_ram_sp (
  clk,
  en,
  we,
  addr,
  wdata,
  rdata
);
  parameter WIDTH = 256;
  parameter DEPTH = 64;
  parameter AW = 6;

  input wire clk;
  input wire en;
  input wire we;
  input wire [AW-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  generate
    if (WIDTH == 256 && DEPTH == 64) begin : g_macro
      fakeram7_64x256 u_macro (
        .rd_out (rdata),
        .addr_in(addr),
        .we_in  (we),
        .wd_in  (wdata),
        .clk    (clk),
        .ce_in  (en)
      );
    end else if (WIDTH * DEPTH <= 4096) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_q <= mem[addr];
        end
      end

      assign rdata = rdata_q;
    end else begin : g_unsupported
      // no macro of this shape: stop elaboration
      rsy_ram_sp_shape_not_supported u_stop ();
    end
  endgenerate

endmodule
