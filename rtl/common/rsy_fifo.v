module rsy_fifo (
  clk,
  rst_n,
  in_valid,
  in_ready,
  in_data,
  out_valid,
  out_ready,
  out_data,
  count
);
  parameter WIDTH = 8;
  parameter DEPTH = 4;
  parameter AW = 2;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire [AW:0] count;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [AW:0] wr_ptr_q;
  reg [AW:0] rd_ptr_q;

  wire push;
  wire pop;

  assign count = wr_ptr_q - rd_ptr_q;
  assign in_ready = (count != DEPTH[AW:0]);
  assign out_valid = (count != {(AW + 1) {1'b0}});
  assign out_data = mem[rd_ptr_q[AW-1:0]];
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {(AW + 1) {1'b0}};
      rd_ptr_q <= {(AW + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  // storage
  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_q[AW-1:0]] <= in_data;
    end
  end

endmodule
