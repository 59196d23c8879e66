`include "rsy_dd_params.vh"

module m46_job (
  input wire clk,
  input wire rst_n,
  input wire regs_enable,
  input wire regs_abort,
  input wire regs_enable_set,
  input wire regs_enable_clear,
  input wire regs_ring_write,
  input wire regs_tail_write,
  input wire [RSY_DD_AXI_AW-1:0] regs_desc_base,
  input wire [RSY_DD_DSIZE_W-1:0] regs_desc_size,
  input wire [RSY_DD_DPTR_W-1:0] regs_desc_tail,
  input wire fetch_desc_ack,
  input wire rtn_desc_valid,
  input wire [RSY_DD_AXI_DW-1:0] rtn_desc_data,
  input wire [1:0] rtn_desc_resp,
  input wire rtn_desc_last,
  input wire fetch_range,
  input wire fetch_table_error,
  input wire fetch_rows_idle,
  input wire fetch_idle,
  input wire rtn_row_error,
  input wire out_write_error,
  input wire out_record_offer,
  input wire out_done,
  input wire [1:0] out_done_resp,
  input wire out_writes_idle
);
  wire [RSY_DD_DPTR_W-1:0] job_head;
  wire job_busy;
  wire job_abort_done;
  wire job_halt_desc;
  wire job_halt_completion;
  wire job_ev_done;
  wire job_ev_error;
  wire job_ev_halt;
  wire job_ev_abort_done;
  wire job_ev_read_error;
  wire job_ev_write_error;
  wire job_start;
  wire job_active;
  wire job_invalid;
  wire job_stop;
  wire [RSY_DD_STATUS_W-1:0] job_status;
  wire [RSY_DD_AXI_AW-1:0] job_in_base;
  wire [RSY_DD_AXI_AW-1:0] job_out_base;
  wire [RSY_DD_AXI_AW-1:0] job_table_base;
  wire [RSY_DD_PITCH_W-1:0] job_in_pitch;
  wire [RSY_DD_PITCH_W-1:0] job_out_pitch;
  wire [RSY_DD_LEN_W-1:0] job_len;
  wire [RSY_DD_LEN_W-1:0] job_tout;
  wire [3:0] job_c;
  wire [3:0] job_s;
  wire [RSY_DD_K_W-1:0] job_k;
  wire [RSY_DD_SHIFT_W-1:0] job_shift;
  wire job_narrow;
  wire job_table;
  wire [RSY_DD_JTAG_W-1:0] job_tag;
  wire [RSY_DD_AXI_AW-1:0] job_desc_addr;
  wire job_next_table;
  wire [RSY_DD_AXI_AW-1:0] job_next_table_base;
  wire [3:0] job_next_c;
  wire job_next_discard;
  wire job_next_wait;
  wire job_desc_req;
  wire [RSY_DD_AXI_AW-1:0] job_desc_addr_req;

  rsy_dd_job job (.*);

  // the check starts in reset
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;
  always @(*) if (init_q) assume (!rst_n);

  // cycles since the reset release, held at 2
  reg [1:0] since_reset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset_q <= 2'd0;
    else if (since_reset_q != 2'd2) since_reset_q <= since_reset_q + 2'd1;
  end

  // a start needs a held descriptor, and held_q is low in reset
  always @(*) begin
    if (since_reset_q == 2'd0) assert (!job.held_q);
    if (since_reset_q != 2'd2) assert (!job_start && !job_active && !job_table);
  end
endmodule
