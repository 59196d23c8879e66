module rsy_dd_rtn_ring (
  clk,
  write,
  write_addr,
  write_data,
  read,
  read_addr,
  grant,
  read_data
);
  `include "rsy_dd_params.vh"

  localparam DW = RSY_DD_AXI_DW;
  localparam AW = RSY_DD_RING_AW;
  localparam MACRO_W = 256;
  localparam MACRO_DEPTH = 64;
  localparam MACRO_AW = 6;
  localparam COLUMNS = DW / MACRO_W;

  input wire clk;
  input wire write;
  input wire [AW-1:0] write_addr;
  input wire [DW-1:0] write_data;
  input wire read;
  input wire [AW-1:0] read_addr;
  output wire grant;
  output wire [DW-1:0] read_data;

  genvar column;
  genvar bank;
  generate
    if (RSY_DD_RING_WORDS == MACRO_DEPTH) begin : g_wide
      wire enable;
      wire [MACRO_AW-1:0] addr;

      // macros side by side share one port
      assign grant  = read && !write;
      assign enable = write || read;
      assign addr   = write ? write_addr : read_addr;

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        rsy_ram_sp #(
          .WIDTH(MACRO_W),
          .DEPTH(MACRO_DEPTH),
          .AW   (MACRO_AW)
        ) u_ram (
          .clk  (clk),
          .en   (enable),
          .we   (write),
          .addr (addr),
          .wdata(write_data[column*MACRO_W+:MACRO_W]),
          .rdata(read_data[column*MACRO_W+:MACRO_W])
        );
      end
    end else begin : g_deep
      wire write_upper;
      wire read_upper;
      wire [DW-1:0] bank_data[0:1];
      reg upper_q;

      // macros in depth, so a read beside a write to the other macro is taken
      assign write_upper = write_addr[AW-1];
      assign read_upper  = read_addr[AW-1];
      assign grant       = read && !(write && (write_upper == read_upper));

      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        wire bank_write;
        wire bank_read;
        wire [MACRO_AW-1:0] addr;

        assign bank_write = write && (write_upper == bank);
        assign bank_read  = grant && (read_upper == bank);
        assign addr = bank_write ? write_addr[MACRO_AW-1:0] : read_addr[MACRO_AW-1:0];

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          rsy_ram_sp #(
            .WIDTH(MACRO_W),
            .DEPTH(MACRO_DEPTH),
            .AW   (MACRO_AW)
          ) u_ram (
            .clk  (clk),
            .en   (bank_write || bank_read),
            .we   (bank_write),
            .addr (addr),
            .wdata(write_data[column*MACRO_W+:MACRO_W]),
            .rdata(bank_data[bank][column*MACRO_W+:MACRO_W])
          );
        end
      end

      // data select of the last granted read, which is data, not control
      always @(posedge clk) begin
        if (grant) begin
          upper_q <= read_upper;
        end
      end

      assign read_data = upper_q ? bank_data[1] : bank_data[0];
    end
  endgenerate

endmodule
