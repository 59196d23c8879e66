module rsy_dd_out_rec (
  clk,
  rst_n,
  job_start,
  job_active,
  job_invalid,
  job_stop,
  job_status,
  job_tag,
  fetch_rows_idle,
  all_issued,
  rounds_empty,
  issue,
  aw_pending,
  aw_busy,
  wbeat,
  wbeat_sat,
  axi_bvalid,
  axi_bready,
  axi_bresp,
  aw_room,
  rec_start,
  rec_push,
  rec_data,
  rec_last,
  out_write_error,
  out_record_offer,
  out_done,
  out_done_resp,
  out_writes_idle,
  out_wbeat,
  out_sat_inc
);
  `include "rsy_dd_params.vh"

  localparam DW = RSY_DD_AXI_DW;
  localparam CW = RSY_DD_WR_CNT_W;
  localparam WORD_W = 32;
  localparam WORDS = DW / WORD_W;
  localparam [CW-1:0] OUTSTANDING = RSY_DD_WR_OUTSTANDING;
  localparam [1:0] RECORD_BEATS = RSY_DD_DESC_BEATS;
  localparam [WORD_W-1:0] BEAT_SAMPLES = RSY_DD_BEAT_S16;
  localparam SAT_W = RSY_DD_SAT_INC_W;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire job_active;
  input wire job_invalid;
  input wire job_stop;
  input wire [RSY_DD_STATUS_W-1:0] job_status;
  input wire [RSY_DD_JTAG_W-1:0] job_tag;
  input wire fetch_rows_idle;
  input wire all_issued;
  input wire rounds_empty;
  input wire issue;
  input wire aw_pending;
  input wire aw_busy;
  input wire wbeat;
  input wire [SAT_W-1:0] wbeat_sat;
  input wire axi_bvalid;
  output reg axi_bready;
  input wire [1:0] axi_bresp;
  output wire aw_room;
  output wire rec_start;
  output wire rec_push;
  output wire [DW-1:0] rec_data;
  output wire rec_last;
  output reg out_write_error;
  output reg out_record_offer;
  output reg out_done;
  output reg [1:0] out_done_resp;
  output reg out_writes_idle;
  output reg out_wbeat;
  output reg [SAT_W-1:0] out_sat_inc;

  reg [CW-1:0] outstanding_q;
  reg record_started_q;
  reg record_busy_q;
  reg [1:0] push_left_q;
  reg [WORD_W-1:0] cycles_q;
  reg [WORD_W-1:0] samples_q;
  reg [WORD_W-1:0] saturated_q;
  reg [WORD_W-1:0] word_status_q;
  reg [WORD_W-1:0] word_tag_q;
  reg [WORD_W-1:0] word_saturated_q;
  reg [WORD_W-1:0] word_cycles_q;
  reg [WORD_W-1:0] word_samples_q;

  reg [CW-1:0] outstanding_d;
  reg record_busy_d;

  wire b_fire;
  wire b_output;
  wire [DW-1:0] record;

  assign b_fire = axi_bvalid && axi_bready;
  assign b_output = b_fire && !record_busy_q;
  // room for a burst loaded now, behind one loaded earlier that may commit in this cycle
  assign aw_room = aw_pending ? (outstanding_q < OUTSTANDING - 1'b1) :
      (outstanding_q < OUTSTANDING);

  // every offered output burst answered, and the job has nothing more to write
  assign rec_start = job_active && !job_start && !record_started_q && fetch_rows_idle &&
      rounds_empty && (outstanding_q == {CW{1'b0}}) && (job_invalid || all_issued || job_stop);

  always @(*) begin
    outstanding_d = outstanding_q;
    if (issue && !b_output) begin
      outstanding_d = outstanding_q + 1'b1;
    end else if (!issue && b_output) begin
      outstanding_d = outstanding_q - 1'b1;
    end
    record_busy_d = record_busy_q;
    if (rec_start) begin
      record_busy_d = 1'b1;
    end else if (b_fire) begin
      record_busy_d = 1'b0;
    end
  end

  // write channel state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_bready <= 1'b0;
      outstanding_q <= {CW{1'b0}};
      record_busy_q <= 1'b0;
      out_write_error <= 1'b0;
      out_done <= 1'b0;
      out_done_resp <= 2'b00;
      out_writes_idle <= 1'b1;
      out_wbeat <= 1'b0;
      out_sat_inc <= {SAT_W{1'b0}};
    end else begin
      axi_bready <= 1'b1;
      outstanding_q <= outstanding_d;
      record_busy_q <= record_busy_d;
      out_write_error <= b_output && axi_bresp[1];
      out_done <= b_fire && record_busy_q;
      if (b_fire && record_busy_q) begin
        out_done_resp <= axi_bresp;
      end
      out_writes_idle <= (outstanding_d == {CW{1'b0}}) && !record_busy_d && !aw_busy;
      out_wbeat <= wbeat;
      out_sat_inc <= wbeat ? wbeat_sat : {SAT_W{1'b0}};
    end
  end

  // per-job figures
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_started_q <= 1'b0;
      out_record_offer <= 1'b0;
      push_left_q <= 2'd0;
      cycles_q <= {WORD_W{1'b0}};
      samples_q <= {WORD_W{1'b0}};
      saturated_q <= {WORD_W{1'b0}};
    end else begin
      out_record_offer <= rec_start;
      if (job_start) begin
        record_started_q <= 1'b0;
        cycles_q <= {{(WORD_W - 1) {1'b0}}, 1'b1};
        samples_q <= {WORD_W{1'b0}};
        saturated_q <= {WORD_W{1'b0}};
      end else begin
        if (rec_start) begin
          record_started_q <= 1'b1;
        end
        cycles_q <= cycles_q + 1'b1;
        if (wbeat) begin
          samples_q <= samples_q + BEAT_SAMPLES;
        end
        saturated_q <= saturated_q + {{(WORD_W - SAT_W) {1'b0}}, out_sat_inc};
      end
      if (out_record_offer) begin
        push_left_q <= RECORD_BEATS;
      end else if (push_left_q != 2'd0) begin
        push_left_q <= push_left_q - 1'b1;
      end
    end
  end

  // record words, sampled in the first cycle its AW is offered
  always @(posedge clk) begin
    if (out_record_offer) begin
      word_status_q <= {1'b1, {(WORD_W - 1 - RSY_DD_STATUS_W) {1'b0}}, job_status};
      word_tag_q <= job_tag;
      word_saturated_q <= saturated_q;
      word_cycles_q <= cycles_q;
      word_samples_q <= samples_q;
    end
  end

  assign record = {
    {((WORDS - 5) * WORD_W) {1'b0}},
    word_samples_q,
    word_cycles_q,
    word_saturated_q,
    word_tag_q,
    word_status_q
  };

  assign rec_push = (push_left_q != 2'd0);
  assign rec_last = (push_left_q == 2'd1);
  assign rec_data = (push_left_q == RECORD_BEATS) ? record : {DW{1'b0}};

endmodule
