module rsy_dd_tree_round (
  clk,
  rst_n,
  job_start,
  cfg_shift,
  in_valid,
  in_data,
  out_valid,
  out_data,
  out_sat
);
  `include "rsy_dd_params.vh"

  localparam N = 2 * RSY_DD_R;
  localparam SUMW = RSY_DD_SUM_W;
  localparam XW = RSY_DD_SAMPLE_W;
  localparam HW = RSY_DD_SHIFT_W;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire [HW-1:0] cfg_shift;
  input wire in_valid;
  input wire [N*SUMW-1:0] in_data;
  output reg out_valid;
  output wire [N*XW-1:0] out_data;
  output wire [N-1:0] out_sat;

  reg [SUMW-1:0] below_q;
  reg [SUMW-1:0] half_q;
  reg [N*SUMW-1:0] quotient_q;
  reg [N-1:0] up_q;

  wire [N*SUMW-1:0] quotient;
  wire [N-1:0] up;

  // bits of the sum under the rounding point, and the half bit itself
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      below_q <= {SUMW{1'b0}};
      half_q <= {SUMW{1'b0}};
    end else begin
      below_q <= ~({SUMW{1'b1}} << cfg_shift);
      half_q <= (cfg_shift == {HW{1'b0}}) ? {SUMW{1'b0}} :
          ({{(SUMW - 1) {1'b0}}, 1'b1} << (cfg_shift - 1'b1));
    end
  end

  // shift and round to nearest, ties to even
  genvar sample;
  generate
    for (sample = 0; sample < N; sample = sample + 1) begin : g_sample
      wire [SUMW-1:0] sum;
      wire [SUMW-1:0] rest;
      wire [SUMW:0] rounded;

      assign sum = in_data[sample*SUMW+:SUMW];
      assign rest = sum & below_q;
      assign quotient[sample*SUMW+:SUMW] = sum >> cfg_shift;
      assign up[sample] = (rest > half_q) || ((rest == half_q) && (half_q != {SUMW{1'b0}}) &&
          quotient[sample*SUMW]);

      // saturate to the sample width
      assign rounded = {1'b0, quotient_q[sample*SUMW+:SUMW]} + {{SUMW{1'b0}}, up_q[sample]};
      assign out_sat[sample] = |rounded[SUMW:XW];
      assign out_data[sample*XW+:XW] = out_sat[sample] ? {XW{1'b1}} : rounded[XW-1:0];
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
      quotient_q <= quotient;
      up_q <= up;
    end
  end

endmodule
