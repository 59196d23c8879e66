module rsy_dd_out_bank (
  clk,
  rst_n,
  clear,
  hold_valid,
  hold_data,
  hold_pos,
  hold_sat,
  hold_take,
  read,
  read_row,
  read_pos,
  read_data,
  read_sat,
  release_valid,
  release_row,
  release_pos
);
  `include "rsy_dd_params.vh"

  localparam ROWS = RSY_DD_R / RSY_DD_OBUF_BANKS;
  localparam SUB_W = RSY_DD_ROW_W - 2;
  localparam DW = RSY_DD_AXI_DW;
  localparam POS_W = RSY_DD_BURST_W + 1;
  localparam ROW_BEATS = RSY_DD_OBUF_ROW_BEATS;
  localparam MACRO_W = 256;
  localparam MACRO_DEPTH = 64;
  localparam MACRO_AW = 6;
  localparam COLUMNS = DW / MACRO_W;
  localparam SAT_W = RSY_DD_SAT_INC_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [ROWS-1:0] hold_valid;
  input wire [ROWS*DW-1:0] hold_data;
  input wire [ROWS*POS_W-1:0] hold_pos;
  input wire [ROWS*SAT_W-1:0] hold_sat;
  output reg [ROWS-1:0] hold_take;
  input wire read;
  input wire [SUB_W-1:0] read_row;
  input wire [POS_W-1:0] read_pos;
  output wire [DW-1:0] read_data;
  output wire [SAT_W-1:0] read_sat;
  input wire release_valid;
  input wire [SUB_W-1:0] release_row;
  input wire [POS_W-1:0] release_pos;

  reg [ROWS*ROW_BEATS-1:0] busy_q;

  wire [ROWS-1:0] request;
  reg [SUB_W-1:0] winner;
  reg write;

  wire enable;
  wire [MACRO_AW-1:0] addr;
  wire [DW-1:0] write_data;
  wire [POS_W-1:0] write_pos;
  wire [SAT_W-1:0] write_sat;

  integer sub;

  // the W read wins the port, then the lowest row
  always @(*) begin
    winner = {SUB_W{1'b0}};
    write  = 1'b0;
    for (sub = ROWS - 1; sub >= 0; sub = sub - 1) begin
      if (request[sub]) begin
        winner = sub[SUB_W-1:0];
        write  = !read;
      end
    end
    hold_take = {ROWS{1'b0}};
    hold_take[winner] = write;
  end

  assign write_pos = hold_pos[winner*POS_W+:POS_W];
  assign write_data = hold_data[winner*DW+:DW];
  assign write_sat = hold_sat[winner*SAT_W+:SAT_W];
  assign enable = read || write;
  assign addr = read ? {read_row, read_pos} : {winner, write_pos};

  // slot occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {(ROWS * ROW_BEATS) {1'b0}};
    end else if (clear) begin
      busy_q <= {(ROWS * ROW_BEATS) {1'b0}};
    end else begin
      if (write) begin
        busy_q[winner*ROW_BEATS+write_pos] <= 1'b1;
      end
      if (release_valid) begin
        busy_q[release_row*ROW_BEATS+release_pos] <= 1'b0;
      end
    end
  end

  genvar column;
  genvar row;
  generate
    // a beat may go in only once the slot's previous beat has left on W
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [ROW_BEATS-1:0] busy;

      assign busy = busy_q[row*ROW_BEATS+:ROW_BEATS];
      assign request[row] = hold_valid[row] && !busy[hold_pos[row*POS_W+:POS_W]];
    end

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
  endgenerate

  // saturated samples of each beat, addressed like the beat
  rsy_ram_sp #(
    .WIDTH(SAT_W),
    .DEPTH(MACRO_DEPTH),
    .AW   (MACRO_AW)
  ) u_sat_ram (
    .clk  (clk),
    .en   (enable),
    .we   (write),
    .addr (addr),
    .wdata(write_sat),
    .rdata(read_sat)
  );

endmodule
