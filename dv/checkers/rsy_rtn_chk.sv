module rsy_rtn_chk #(
  parameter int BURST_BEATS = 4,
  parameter int QW = 3
) (
  input logic clk,
  input logic rst_n,
  input logic axi_rvalid,
  input logic axi_rready,
  input logic [6:0] axi_rid,
  input logic [1:0] axi_rresp,
  input logic axi_rlast,
  input logic pref_tag_valid,
  input logic [5:0] pref_tag_id,
  input logic pref_tag_job,
  input logic rtn_tag_free_valid,
  input logic [5:0] rtn_tag_free_id,
  input logic rtn_land_valid,
  input logic rtn_wr_valid,
  input logic rtn_desc_valid,
  input logic [QW-1:0] rtn_desc_queue,
  input logic rtn_desc_last,
  input logic rtn_desc_error,
  input logic [1:0] sched_slot_kill,
  input logic [1:0] rtn_fail_set,
  input logic rtn_count_beat
);
  logic [63:0] live_q;
  logic [3:0] beats_q[64];
  logic [63:0] job_q;
  logic beat;
  logic spectrum;
  logic [5:0] tag;
  logic held_beat_q;
  logic held_spectrum_q;
  logic [5:0] held_tag_q;
  logic [1:0] held_resp_q;
  logic held_last_q;
  logic held_live_q;
  logic [QW-1:0] held_queue_q;
  logic fail_job_q;

  assign beat = axi_rvalid && axi_rready;
  assign spectrum = !axi_rid[6];
  assign tag = axi_rid[5:0];

  // shadow of the tag table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      job_q <= '0;
      for (int entry = 0; entry < 64; entry++) beats_q[entry] <= '0;
    end else begin
      if (beat && spectrum) begin
        beats_q[tag] <= beats_q[tag] + 1'b1;
        if (axi_rlast) live_q[tag] <= 1'b0;
      end
      if (pref_tag_valid) begin
        live_q[pref_tag_id] <= 1'b1;
        job_q[pref_tag_id] <= pref_tag_job;
        beats_q[pref_tag_id] <= '0;
      end
    end
  end

  // the router registers each beat before it looks the tag up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_beat_q <= 1'b0;
    end else begin
      held_beat_q <= beat;
    end
  end

  always_ff @(posedge clk) begin
    held_spectrum_q <= spectrum;
    held_tag_q <= tag;
    held_resp_q <= axi_rresp;
    held_last_q <= axi_rlast;
    held_live_q <= live_q[tag];
    held_queue_q <= axi_rid[QW-1:0];
    fail_job_q <= job_q[held_tag_q];
  end

  // ready is a plain flop: low in reset, high from the cycle after
  a_rready_reset :
  assert property (@(posedge clk) !rst_n |-> !axi_rready);

  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> axi_rready);

  // tags
  a_tag_not_live :
  assert property (@(posedge clk) disable iff (!rst_n) pref_tag_valid |-> !live_q[pref_tag_id]);

  a_beat_live_tag :
  assert property (@(posedge clk) disable iff (!rst_n) beat && spectrum |-> live_q[tag]);

  a_beat_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat && spectrum |-> beats_q[tag] < 4'(BURST_BEATS));

  // landing and release of the tag, once per burst
  a_land_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_beat_q && held_spectrum_q && held_last_q |=> rtn_land_valid && rtn_tag_free_valid &&
        rtn_tag_free_id == $past(held_tag_q));

  a_land_only_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(held_beat_q && held_spectrum_q && held_last_q) |=> !rtn_land_valid && !rtn_tag_free_valid);

  // writes
  a_write_on_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    rtn_wr_valid |-> $past(held_beat_q && held_spectrum_q && held_resp_q == 2'b00));

  a_no_write_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_beat_q && held_spectrum_q && sched_slot_kill[job_q[held_tag_q]] |=> !rtn_wr_valid);

  a_no_write_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_beat_q && held_spectrum_q && held_resp_q[1] |=> !rtn_wr_valid &&
        rtn_fail_set[fail_job_q]);

  a_write_good :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_beat_q && held_spectrum_q && held_live_q && !held_resp_q[1] &&
        !sched_slot_kill[job_q[held_tag_q]] |=> rtn_wr_valid);

  // descriptor beats
  a_desc_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_beat_q && !held_spectrum_q |=> rtn_desc_valid && rtn_desc_queue == $past(held_queue_q) &&
        rtn_desc_last == $past(held_last_q) && rtn_desc_error == $past(held_resp_q != 2'b00));

  a_desc_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(held_beat_q && !held_spectrum_q) |=> !rtn_desc_valid);

  a_count_beat :
  assert property (@(posedge clk) disable iff (!rst_n) $past(held_beat_q) == rtn_count_beat);
endmodule

bind rsy_rtn rsy_rtn_chk #(
  .BURST_BEATS(RSY_BURST_BEATS),
  .QW         (RSY_QW)
) u_chk (
  .*
);
