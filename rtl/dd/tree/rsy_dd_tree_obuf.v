module rsy_dd_tree_obuf (
  clk,
  rst_n,
  job_start,
  run,
  push,
  push_keep,
  push_data,
  push_sat,
  out_ready,
  out_valid,
  out_keep,
  out_data,
  out_sat,
  pop
);
  `include "rsy_dd_params.vh"

  localparam N = 2 * RSY_DD_R;
  localparam WIDTH = N * RSY_DD_SAMPLE_W;
  localparam DEPTH = 8;
  localparam AW = 3;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire run;
  input wire push;
  input wire push_keep;
  input wire [WIDTH-1:0] push_data;
  input wire [N-1:0] push_sat;
  input wire out_ready;
  output wire out_valid;
  output reg out_keep;
  output wire [WIDTH-1:0] out_data;
  output wire [N-1:0] out_sat;
  output wire pop;

  reg [AW:0] write_q;
  reg [AW:0] read_q;
  reg [DEPTH-1:0] keep_q;
  reg head_q;

  wire [AW:0] count;
  wire fetch;

  assign count = write_q - read_q;
  assign out_valid = run && head_q;
  assign pop = out_valid && out_ready;

  // refill the head register as it empties
  assign fetch = (count != {(AW + 1) {1'b0}}) && (!head_q || pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= {(AW + 1) {1'b0}};
      read_q <= {(AW + 1) {1'b0}};
      head_q <= 1'b0;
      out_keep <= 1'b0;
    end else if (job_start) begin
      write_q <= {(AW + 1) {1'b0}};
      read_q <= {(AW + 1) {1'b0}};
      head_q <= 1'b0;
      out_keep <= 1'b0;
    end else begin
      if (push) begin
        write_q <= write_q + 1'b1;
      end
      if (fetch) begin
        read_q <= read_q + 1'b1;
        head_q <= 1'b1;
        out_keep <= keep_q[read_q[AW-1:0]];
      end else if (pop) begin
        head_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      keep_q[write_q[AW-1:0]] <= push_keep;
    end
  end

  // A push into a full buffer meets the fetch of the same entry, and the
  // read returns the old word, so the credit count may use all DEPTH + 1 places.
  rsy_ram_rf #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .AW   (AW)
  ) u_ram (
    .clk  (clk),
    .we   (push),
    .waddr(write_q[AW-1:0]),
    .wdata(push_data),
    .re   (fetch),
    .raddr(read_q[AW-1:0]),
    .rdata(out_data)
  );

  // saturation flags beside the samples
  rsy_ram_rf #(
    .WIDTH(N),
    .DEPTH(DEPTH),
    .AW   (AW)
  ) u_sat_ram (
    .clk  (clk),
    .we   (push),
    .waddr(write_q[AW-1:0]),
    .wdata(push_sat),
    .re   (fetch),
    .raddr(read_q[AW-1:0]),
    .rdata(out_sat)
  );

endmodule
