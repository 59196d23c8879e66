// the walker and the table reader cut at their ports, their outputs driven by the harness
module rsy_dd_fetch_walk (
  input logic clk,
  input logic rst_n,
  input logic job_start,
  input logic job_active,
  input logic job_invalid,
  input logic job_stop,
  input logic [39:0] job_in_base,
  input logic [31:0] job_in_pitch,
  input logic [24:0] job_len,
  input logic [24:0] job_tout,
  input logic [3:0] job_c,
  input logic [3:0] job_s,
  input logic [2:0] job_k,
  input logic job_narrow,
  input logic job_table,
  input logic [7:0] gen_room,
  input logic tab_rd_ready,
  input logic [127:0] tab_rd_data,
  output logic tab_rd_valid,
  output logic [5:0] tab_rd_beat,
  output logic tab_rd_half,
  output logic tab_rd_last,
  output logic [7:0] walk_reserve,
  output logic [7:0] walk_write,
  output logic [34:0] walk_beat,
  output logic [21:0] walk_beats,
  output logic [4:0] walk_lane,
  output logic walk_range,
  output logic walk_range_next
);
  logic [88:0] any_out;

  assign {tab_rd_valid, tab_rd_beat, tab_rd_half, tab_rd_last, walk_reserve, walk_write, walk_beat,
          walk_beats, walk_lane, walk_range, walk_range_next} = any_out;
endmodule

module rsy_dd_fetch_table (
  input logic clk,
  input logic rst_n,
  input logic job_start,
  input logic job_run,
  input logic job_go,
  input logic job_invalid,
  input logic job_table,
  input logic [39:0] job_table_base,
  input logic [3:0] job_c,
  input logic job_next_table,
  input logic [39:0] job_next_table_base,
  input logic [3:0] job_next_c,
  input logic job_next_discard,
  input logic job_next_wait,
  input logic rtn_table_valid,
  input logic [255:0] rtn_table_data,
  input logic [1:0] rtn_table_resp,
  input logic rtn_table_last,
  input logic tab_rd_valid,
  input logic [5:0] tab_rd_beat,
  input logic tab_rd_half,
  input logic tab_rd_last,
  output logic tab_rd_ready,
  output logic [127:0] tab_rd_data,
  input logic tab_take,
  output logic tab_req_valid,
  output logic [39:0] tab_req_addr,
  output logic [4:0] tab_req_len,
  output logic tab_error,
  output logic tab_error_next,
  output logic tab_run_idle,
  output logic tab_idle
);
  logic [178:0] any_out;

  assign {tab_rd_ready, tab_rd_data, tab_req_valid, tab_req_addr, tab_req_len, tab_error,
          tab_error_next, tab_run_idle, tab_idle} = any_out;
endmodule
