module rsy_regs_counter (
  clk,
  rst_n,
  step,
  capture,
  low,
  held
);
  input wire clk;
  input wire rst_n;
  input wire step;
  input wire capture;
  output wire [31:0] low;
  output wire [31:0] held;

  reg [31:0] low_q;
  reg [31:0] high_q;
  reg [31:0] high_step_q;
  reg [31:0] held_q;

  // The high half steps in the cycle the low half wraps, to the value high_step_q
  // has ready, so the step drives no carry chain. high_step_q trails a change of
  // high_q by a cycle, which a counter of 2^32 events per wrap never sees.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q       <= 32'd0;
      high_q      <= 32'd0;
      high_step_q <= 32'd1;
      held_q      <= 32'd0;
    end else begin
      high_step_q <= high_q + 32'd1;
      if (step) begin
        low_q <= low_q + 32'd1;
        if (&low_q) begin
          high_q <= high_step_q;
        end
      end
      if (capture) begin
        held_q <= high_q;
      end
    end
  end

  assign low  = low_q;
  assign held = held_q;

endmodule
