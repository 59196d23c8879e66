module rsy_dd_out_buf (
  clk,
  rst_n,
  clear,
  hold_valid,
  hold_data,
  hold_pos,
  hold_end,
  hold_sat,
  hold_take,
  read,
  read_row,
  read_pos,
  read_data,
  read_sat,
  release_valid,
  release_row,
  release_pos,
  burst_count
);
  `include "rsy_dd_params.vh"

  localparam R = RSY_DD_R;
  localparam ROW_W = RSY_DD_ROW_W;
  localparam BANKS = RSY_DD_OBUF_BANKS;
  localparam ROWS = R / BANKS;
  localparam DW = RSY_DD_AXI_DW;
  localparam POS_W = RSY_DD_BURST_W + 1;
  localparam CNT_W = 6;
  localparam SAT_W = RSY_DD_SAT_INC_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [R-1:0] hold_valid;
  input wire [R*DW-1:0] hold_data;
  input wire [R*POS_W-1:0] hold_pos;
  input wire [R-1:0] hold_end;
  input wire [R*SAT_W-1:0] hold_sat;
  output wire [R-1:0] hold_take;
  input wire read;
  input wire [ROW_W-1:0] read_row;
  input wire [POS_W-1:0] read_pos;
  output wire [DW-1:0] read_data;
  output wire [SAT_W-1:0] read_sat;
  input wire release_valid;
  input wire [ROW_W-1:0] release_row;
  input wire [POS_W-1:0] release_pos;
  output reg [R*CNT_W-1:0] burst_count;

  reg [1:0] read_bank_q;

  wire [1:0] read_bank;
  wire [1:0] release_bank;
  wire [BANKS*DW-1:0] bank_data;
  wire [BANKS*SAT_W-1:0] bank_sat;

  // Rows four apart share a round at some output pitches, so row r is kept in bank
  // r[1:0] ^ {r[2], 0}, at bank row r[ROW_W-1:2].
  assign read_bank = read_row[1:0] ^ {read_row[2], 1'b0};
  assign release_bank = release_row[1:0] ^ {release_row[2], 1'b0};

  genvar bank;
  genvar sub;
  genvar row;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [ROWS-1:0] valid;
      wire [ROWS*DW-1:0] data;
      wire [ROWS*POS_W-1:0] pos;
      wire [ROWS*SAT_W-1:0] sat;
      wire [ROWS-1:0] take;

      // bank row sub holds output row {sub, bank ^ {sub[0], 0}}
      for (sub = 0; sub < ROWS; sub = sub + 1) begin : g_sub
        localparam integer HELD = sub * BANKS + (bank ^ ((sub % 2) * 2));

        assign valid[sub] = hold_valid[HELD];
        assign data[sub*DW+:DW] = hold_data[HELD*DW+:DW];
        assign pos[sub*POS_W+:POS_W] = hold_pos[HELD*POS_W+:POS_W];
        assign sat[sub*SAT_W+:SAT_W] = hold_sat[HELD*SAT_W+:SAT_W];
        assign hold_take[HELD] = take[sub];
      end

      rsy_dd_out_bank u_bank (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (clear),
        .hold_valid   (valid),
        .hold_data    (data),
        .hold_pos     (pos),
        .hold_sat     (sat),
        .hold_take    (take),
        .read         (read && (read_bank == bank)),
        .read_row     (read_row[ROW_W-1:2]),
        .read_pos     (read_pos),
        .read_data    (bank_data[bank*DW+:DW]),
        .read_sat     (bank_sat[bank*SAT_W+:SAT_W]),
        .release_valid(release_valid && (release_bank == bank)),
        .release_row  (release_row[ROW_W-1:2]),
        .release_pos  (release_pos)
      );
    end

    // finished bursts per row, compared with the issued count by the scheduler
    for (row = 0; row < R; row = row + 1) begin : g_count
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          burst_count[row*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (clear) begin
          burst_count[row*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
        end else if (hold_take[row] && hold_end[row]) begin
          burst_count[row*CNT_W+:CNT_W] <= burst_count[row*CNT_W+:CNT_W] + 1'b1;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank_q <= 2'd0;
    end else if (read) begin
      read_bank_q <= read_bank;
    end
  end

  assign read_data = bank_data[read_bank_q*DW+:DW];
  assign read_sat  = bank_sat[read_bank_q*SAT_W+:SAT_W];

endmodule
