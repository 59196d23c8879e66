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
  reg [31:0] held_q;

  wire [32:0] low_sum;
  wire [31:0] high_step;

  // The high half is stepped by carry select: its increment runs beside the low
  // add, so the stage is one 32-bit add deep. A step value held a cycle ahead, as
  // the harmonic engine's counter keeps, would go stale for a cycle after a
  // testbench preset of high_q.
  assign low_sum   = {1'b0, low_q} + {{(33 - INC_W) {1'b0}}, inc_q};
  assign high_step = high_q + 32'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q  <= {INC_W{1'b0}};
      low_q  <= 32'd0;
      high_q <= 32'd0;
      held_q <= 32'd0;
    end else begin
      inc_q <= inc;
      low_q <= low_sum[31:0];
      if (low_sum[32]) begin
        high_q <= high_step;
      end
      if (capture) begin
        held_q <= high_q;
      end
    end
  end

  assign low  = low_q;
  assign held = held_q;

endmodule
