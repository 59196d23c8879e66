module rsy_dd_regs_counter (
  clk,
  rst_n,
  inc,
  capture,
  low,
  held
);
  parameter INC_W = 1;

  input wire clk;
  input wire rst_n;
  input wire [INC_W-1:0] inc;
  input wire capture;
  output wire [31:0] low;
  output wire [31:0] held;

  reg [INC_W-1:0] inc_q;
  reg [31:0] low_q;
  reg [31:0] high_q;
  reg [31:0] high_step_q;
  reg [31:0] held_q;

  wire [32:0] low_sum;

  // The high half steps on the low half's carry to the value high_step_q holds
  // ready, so no carry runs through both halves in one cycle. high_step_q trails a
  // change of high_q by one edge, which a carry at most every 2^32 / 63 cycles never
  // meets, but a preset of high_q needs that edge before the next carry.
  assign low_sum = {1'b0, low_q} + {{(33 - INC_W) {1'b0}}, inc_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q       <= {INC_W{1'b0}};
      low_q       <= 32'd0;
      high_q      <= 32'd0;
      high_step_q <= 32'd1;
      held_q      <= 32'd0;
    end else begin
      inc_q       <= inc;
      low_q       <= low_sum[31:0];
      high_step_q <= high_q + 32'd1;
      if (low_sum[32]) begin
        high_q <= high_step_q;
      end
      if (capture) begin
        held_q <= high_q;
      end
    end
  end

  assign low  = low_q;
  assign held = held_q;

endmodule
