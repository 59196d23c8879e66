module rsy_cand_buffer (
  clk,
  rst_n,
  in_valid,
  in_data,
  out_valid,
  out_ready,
  out_data,
  count
);
  parameter WIDTH = 64;
  parameter AW = 6;

  localparam DEPTH = 1 << AW;
  localparam COUNT_W = AW + 2;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire [COUNT_W-1:0] count;

  reg [AW:0] wr_ptr_q;
  reg [AW:0] rd_ptr_q;
  reg read_pending_q;
  reg [WIDTH-1:0] stage_data_q[0:1];
  reg stage_wr_q;
  reg stage_rd_q;
  reg [1:0] stage_count_q;

  wire [AW:0] ram_count;
  wire [WIDTH-1:0] ram_rdata;
  wire pop;
  wire read_issue;
  wire [1:0] stage_after_pop;

  assign ram_count = wr_ptr_q - rd_ptr_q;
  assign pop = out_valid && out_ready;
  assign stage_after_pop = stage_count_q - {1'b0, pop};

  // keep at most two words between the array and the output
  assign read_issue = (ram_count != {(AW + 1) {1'b0}})
                   && ((stage_after_pop + {1'b0, read_pending_q}) < 2'd2);

  rsy_ram_rf #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .AW   (AW)
  ) u_ram (
    .clk  (clk),
    .we   (in_valid),
    .waddr(wr_ptr_q[AW-1:0]),
    .wdata(in_data),
    .re   (read_issue),
    .raddr(rd_ptr_q[AW-1:0]),
    .rdata(ram_rdata)
  );

  // pointers and output stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {(AW + 1) {1'b0}};
      rd_ptr_q <= {(AW + 1) {1'b0}};
      read_pending_q <= 1'b0;
      stage_wr_q <= 1'b0;
      stage_rd_q <= 1'b0;
      stage_count_q <= 2'd0;
    end else begin
      if (in_valid) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read_issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      read_pending_q <= read_issue;
      if (read_pending_q) begin
        stage_wr_q <= !stage_wr_q;
      end
      if (pop) begin
        stage_rd_q <= !stage_rd_q;
      end
      stage_count_q <= stage_after_pop + {1'b0, read_pending_q};
    end
  end

  always @(posedge clk) begin
    if (read_pending_q) begin
      stage_data_q[stage_wr_q] <= ram_rdata;
    end
  end

  assign out_valid = (stage_count_q != 2'd0);
  assign out_data = stage_data_q[stage_rd_q];
  assign count = {1'b0, ram_count} + {{AW{1'b0}}, stage_count_q} + {{(COUNT_W - 1) {1'b0}}, read_pending_q};

endmodule
