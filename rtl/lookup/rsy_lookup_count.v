module rsy_lookup_count (
  clk,
  rst_n,
  load,
  value,
  dec,
  zero,
  one
);
  parameter WIDTH = 24;
  parameter LOW_W = 4;

  localparam HIGH_W = WIDTH - LOW_W;

  input wire clk;
  input wire rst_n;
  input wire load;
  input wire [WIDTH-1:0] value;
  input wire dec;
  output wire zero;
  output wire one;

  // the borrow into the high part is applied a cycle late, so a late
  // decrement only reaches the low bits. The high part is exact whenever the
  // low part reads 0 or 1, which is all the outputs look at.
  reg [LOW_W-1:0] low_q;
  reg [HIGH_W-1:0] high_q;
  reg borrow_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q <= {LOW_W{1'b0}};
      high_q <= {HIGH_W{1'b0}};
      borrow_q <= 1'b0;
    end else if (load) begin
      low_q <= value[LOW_W-1:0];
      high_q <= value[WIDTH-1:LOW_W];
      borrow_q <= 1'b0;
    end else begin
      if (dec) begin
        low_q <= low_q - 1'b1;
      end
      borrow_q <= dec && (low_q == {LOW_W{1'b0}});
      if (borrow_q) begin
        high_q <= high_q - 1'b1;
      end
    end
  end

  assign zero = (low_q == {LOW_W{1'b0}}) && (high_q == {HIGH_W{1'b0}});
  assign one  = (low_q == {{(LOW_W - 1) {1'b0}}, 1'b1}) && (high_q == {HIGH_W{1'b0}});

endmodule
