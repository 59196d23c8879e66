module rsy_dd_job_check (
  clk,
  rst_n,
  check_start,
  check_kill,
  desc_in_base_low,
  desc_out_base_low,
  desc_table_base_low,
  desc_in_pitch,
  desc_out_pitch,
  desc_len,
  desc_tout,
  desc_c,
  desc_s,
  desc_k,
  desc_shift,
  desc_narrow,
  desc_table,
  check_busy,
  check_done,
  check_valid
);
  `include "rsy_dd_params.vh"

  localparam AS = RSY_DD_ALIGN_SHIFT;
  localparam LW = RSY_DD_LEN_W;
  localparam PW = RSY_DD_PITCH_W;
  localparam KW = RSY_DD_K_W;
  localparam SPAN_W = (1 << KW) - 1 + 15;
  localparam SUM_W = LW + 1;
  localparam NEED_W = LW + 2;
  localparam [LW-1:0] LEN_MAX = 1 << RSY_DD_LEN_LOG2_MAX;
  localparam [3:0] C_MIN = RSY_DD_C_LOG2_MIN;
  localparam [3:0] C_MAX = RSY_DD_C_LOG2_MAX;
  localparam [KW-1:0] K_MAX = RSY_DD_LOG2R;

  input wire clk;
  input wire rst_n;
  input wire check_start;
  input wire check_kill;
  input wire [AS-1:0] desc_in_base_low;
  input wire [AS-1:0] desc_out_base_low;
  input wire [AS-1:0] desc_table_base_low;
  input wire [PW-1:0] desc_in_pitch;
  input wire [PW-1:0] desc_out_pitch;
  input wire [LW-1:0] desc_len;
  input wire [LW-1:0] desc_tout;
  input wire [3:0] desc_c;
  input wire [3:0] desc_s;
  input wire [KW-1:0] desc_k;
  input wire [RSY_DD_SHIFT_FIELD_W-1:0] desc_shift;
  input wire desc_narrow;
  input wire desc_table;
  output wire check_busy;
  output reg check_done;
  output reg check_valid;

  reg s1_q;
  reg s2_q;
  reg s3_q;
  reg fields_ok_s2;
  reg [SPAN_W-1:0] span_s2;
  reg [NEED_W-1:0] need_s2;
  reg fields_ok_s3;
  reg pitch_ok_s3;
  reg [SUM_W-1:0] end_s3;

  wire align_ok;
  wire c_ok;
  wire k_ok;
  wire depth_ok;
  wire shift_ok;
  wire table_ok;
  wire tout_ok;
  wire len_ok;
  wire [SPAN_W-1:0] span;
  wire [LW:0] row_bytes;
  wire [NEED_W-1:0] row_need;
  wire [4:0] depth;

  assign check_busy = s1_q || s2_q || s3_q || check_done;

  // rules 1 to 9 on the raw fields
  assign align_ok = (desc_in_base_low == {AS{1'b0}})
      && (desc_out_base_low == {AS{1'b0}})
      && (!desc_table || (desc_table_base_low == {AS{1'b0}}))
      && (desc_in_pitch[AS-1:0] == {AS{1'b0}})
      && (desc_out_pitch[AS-1:0] == {AS{1'b0}});
  assign c_ok = (desc_c >= C_MIN) && (desc_c <= C_MAX);
  assign k_ok = (desc_k != {KW{1'b0}}) && (desc_k <= K_MAX);
  assign depth = {1'b0, desc_s} + {{(5 - KW) {1'b0}}, desc_k};
  assign depth_ok = (depth <= {1'b0, desc_c});
  assign shift_ok = !desc_shift[RSY_DD_SHIFT_FIELD_W-1];
  assign table_ok = !desc_table || (desc_s == 4'd0);
  assign tout_ok = (desc_tout != {LW{1'b0}})
      && (desc_tout[RSY_DD_LOG2_BEAT_S16-1:0] == {RSY_DD_LOG2_BEAT_S16{1'b0}});
  assign len_ok = (desc_len != {LW{1'b0}}) && (desc_len <= LEN_MAX);

  // window span (2^k - 1) * 2^s and the input row rounded up to 64 bytes
  assign span = ~({SPAN_W{1'b1}} << desc_k) << desc_s;
  assign row_bytes = desc_narrow ? {1'b0, desc_len} : {desc_len, 1'b0};
  assign row_need = {
    {1'b0, row_bytes[LW:AS]} + {{(LW + 1 - AS) {1'b0}}, (row_bytes[AS-1:0] != {AS{1'b0}})},
    {AS{1'b0}}
  };

  // the descriptor registers hold still until the check ends, so the
  // later stages read the lengths and pitches straight from them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= 1'b0;
      s2_q <= 1'b0;
      s3_q <= 1'b0;
      check_done <= 1'b0;
      check_valid <= 1'b0;
      fields_ok_s2 <= 1'b0;
      span_s2 <= {SPAN_W{1'b0}};
      need_s2 <= {NEED_W{1'b0}};
      fields_ok_s3 <= 1'b0;
      pitch_ok_s3 <= 1'b0;
      end_s3 <= {SUM_W{1'b0}};
    end else begin
      s1_q <= check_start && !check_kill;
      s2_q <= s1_q && !check_kill;
      s3_q <= s2_q && !check_kill;
      check_done <= s3_q && !check_kill;

      fields_ok_s2 <= align_ok && c_ok && k_ok && depth_ok && shift_ok && table_ok
          && tout_ok && len_ok;
      span_s2 <= span;
      need_s2 <= row_need;

      fields_ok_s3 <= fields_ok_s2;
      pitch_ok_s3 <= ({{(PW - NEED_W) {1'b0}}, need_s2} <= desc_in_pitch)
          && ({{(PW - LW - 1) {1'b0}}, desc_tout, 1'b0} <= desc_out_pitch);
      end_s3 <= {1'b0, desc_tout} + {{(SUM_W - SPAN_W) {1'b0}}, span_s2};

      check_valid <= fields_ok_s3 && pitch_ok_s3 && (end_s3 <= {1'b0, desc_len});
    end
  end

endmodule
