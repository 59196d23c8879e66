module rsy_lookup_interp (
  clk,
  has_bin_s1,
  power_low,
  power_high,
  frac,
  term
);
  `include "rsy_params.vh"

  localparam F = RSY_LOG2H;
  localparam PW = RSY_P_W;
  localparam DIFF_W = PW + 1;
  localparam ACC_W = PW + F;
  localparam [F-1:0] HALF = 1 << (F - 1);

  input wire clk;
  input wire has_bin_s1;
  input wire [PW-1:0] power_low;
  input wire [PW-1:0] power_high;
  input wire [F-1:0] frac;
  output wire [PW-1:0] term;

  // H*P(i) + f*(P(i+1) - P(i)) is (H-f)*P(i) + f*P(i+1) with one multiply.
  // The sum lies in 0 .. H*65535, so a product kept modulo 2^ACC_W still
  // gives the exact sum.
  reg [PW-1:0] low_s1;
  reg [PW-1:0] high_s1;
  reg [F-1:0] frac_s1;
  reg signed [DIFF_W-1:0] diff_s2;
  reg [PW-1:0] low_s2;
  reg [F-1:0] frac_s2;
  reg [ACC_W-1:0] prod_s3;
  reg [PW-1:0] low_s3;
  reg [ACC_W-1:0] acc_s4;
  reg [PW-1:0] term_s5;

  wire [PW-1:0] quotient;
  wire [F-1:0] remainder;
  wire round_up;

  assign quotient  = acc_s4[ACC_W-1:F];
  assign remainder = acc_s4[F-1:0];
  assign round_up  = (remainder > HALF) || ((remainder == HALF) && quotient[0]);

  always @(posedge clk) begin
    low_s1  <= power_low;
    high_s1 <= power_high;
    frac_s1 <= frac;

    // items without a bin carry zero terms
    diff_s2 <= has_bin_s1 ? $signed({1'b0, high_s1}) - $signed({1'b0, low_s1}) : {DIFF_W{1'b0}};
    low_s2  <= has_bin_s1 ? low_s1 : {PW{1'b0}};
    frac_s2 <= has_bin_s1 ? frac_s1 : {F{1'b0}};

    prod_s3 <= diff_s2 * $signed({1'b0, frac_s2});
    low_s3  <= low_s2;

    acc_s4  <= {low_s3, {F{1'b0}}} + prod_s3;

    term_s5 <= quotient + {{(PW - 1) {1'b0}}, round_up};
  end

  assign term = term_s5;

endmodule
