module rsy_ram_rf (
  clk,
  we,
  waddr,
  wdata,
  re,
  raddr,
  rdata
);
  parameter WIDTH = 64;
  parameter DEPTH = 64;
  parameter AW = 6;

  localparam MACRO_W = 64;
  localparam MACROS = (WIDTH + MACRO_W - 1) / MACRO_W;

  input wire clk;
  input wire we;
  input wire [AW-1:0] waddr;
  input wire [WIDTH-1:0] wdata;
  input wire re;
  input wire [AW-1:0] raddr;
  output wire [WIDTH-1:0] rdata;

  genvar column;
  generate
    if (WIDTH * DEPTH > 4096 && DEPTH == 64) begin : g_macro
      wire [MACROS*MACRO_W-1:0] wdata_pad;
      wire [MACROS*MACRO_W-1:0] rdata_pad;

      assign wdata_pad = {{(MACROS * MACRO_W - WIDTH) {1'b0}}, wdata};
      assign rdata = rdata_pad[WIDTH-1:0];

      for (column = 0; column < MACROS; column = column + 1) begin : g_column
        fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .rdata_out(rdata_pad[column*MACRO_W+:MACRO_W]),
          .wen_in   (we),
          .ren_in   (re),
          .raddr_in (raddr),
          .waddr_in (waddr),
          .wdata_in (wdata_pad[column*MACRO_W+:MACRO_W]),
          .wmask_in ({MACRO_W{1'b1}})
        );
      end
    end else if (WIDTH * DEPTH <= 4096) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (we) begin
          mem[waddr] <= wdata;
        end
        if (re) begin
          rdata_q <= mem[raddr];
        end
      end

      assign rdata = rdata_q;
    end else begin : g_unsupported
      rsy_ram_rf_shape_not_supported u_stop ();
    end
  endgenerate

endmodule
