module rsy_dd_tree_step (
  clk,
  rst_n,
  job_start,
  cfg_k,
  in_valid,
  in_data,
  out_valid,
  out_data
);
  `include "rsy_dd_params.vh"

  parameter LEVEL = 1;

  localparam R = RSY_DD_R;
  localparam IW = RSY_DD_SAMPLE_W + LEVEL - 1;
  localparam OW = IW + 1;
  localparam HALF = 1 << (LEVEL - 1);
  localparam BLOCK = 2 * HALF;

  // Output pair n needs input pairs n .. n + SPAN, because the last B row of
  // a block is read HALF + 1 samples ahead. Every row is held SPAN pairs, so
  // the stage delays every row alike, summed or passed through.
  localparam SPAN = (LEVEL == 1) ? 1 : HALF / 2;
  localparam PAIR_W = 2 * IW;
  localparam SET_W = R * PAIR_W;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire [RSY_DD_K_W-1:0] cfg_k;
  input wire in_valid;
  input wire [SET_W-1:0] in_data;
  output reg out_valid;
  output reg [R*2*OW-1:0] out_data;

  reg [SPAN*SET_W-1:0] window_q;
  reg merge_q;

  wire [R*2*OW-1:0] result;

  // window of past pairs, oldest at the bottom
  generate
    if (SPAN == 1) begin : g_one
      always @(posedge clk) begin
        if (in_valid) begin
          window_q <= in_data;
        end
      end
    end else begin : g_many
      always @(posedge clk) begin
        if (in_valid) begin
          window_q <= {in_data, window_q[SPAN*SET_W-1:SET_W]};
        end
      end
    end
  endgenerate

  // rows above k pass through
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_q <= 1'b0;
    end else begin
      merge_q <= (cfg_k >= LEVEL);
    end
  end

  // row d of a block: A row d/2 at t plus B row d/2 at t + ceil(d/2)
  genvar row;
  generate
    for (row = 0; row < R; row = row + 1) begin : g_row
      localparam D = row % BLOCK;
      localparam A = row - D + D / 2;
      localparam B = A + HALF;
      localparam E = (D + 1) / 2;
      localparam B0 = B * PAIR_W + (E % 2) * IW;
      localparam B1 = B * PAIR_W + ((E + 1) % 2) * IW;

      wire [IW-1:0] a_even;
      wire [IW-1:0] a_odd;
      wire [IW-1:0] b_even;
      wire [IW-1:0] b_odd;
      wire [IW-1:0] own_even;
      wire [IW-1:0] own_odd;
      wire [OW-1:0] sum_even;
      wire [OW-1:0] sum_odd;

      // the newest pair is still on the input
      if (E / 2 < SPAN) begin : g_even_held
        assign b_even = window_q[(E/2)*SET_W+B0+:IW];
      end else begin : g_even_new
        assign b_even = in_data[B0+:IW];
      end
      if ((E + 1) / 2 < SPAN) begin : g_odd_held
        assign b_odd = window_q[((E+1)/2)*SET_W+B1+:IW];
      end else begin : g_odd_new
        assign b_odd = in_data[B1+:IW];
      end

      assign a_even = window_q[A*PAIR_W+:IW];
      assign a_odd = window_q[A*PAIR_W+IW+:IW];
      assign own_even = window_q[row*PAIR_W+:IW];
      assign own_odd = window_q[row*PAIR_W+IW+:IW];
      assign sum_even = {1'b0, a_even} + {1'b0, b_even};
      assign sum_odd = {1'b0, a_odd} + {1'b0, b_odd};

      assign result[row*2*OW+:OW] = merge_q ? sum_even : {1'b0, own_even};
      assign result[row*2*OW+OW+:OW] = merge_q ? sum_odd : {1'b0, own_odd};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (job_start) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      out_data <= result;
    end
  end

endmodule
