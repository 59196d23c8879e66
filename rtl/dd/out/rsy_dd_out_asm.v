module rsy_dd_out_asm (
  clk,
  rst_n,
  job_start,
  job_stop,
  setup_valid,
  setup_row,
  setup_pos,
  cfg_run,
  cfg_nbeats,
  cfg_row_step,
  round_room,
  round_push,
  round_mask,
  tree_out_valid,
  tree_out_keep,
  tree_out_data,
  tree_out_sat,
  out_tree_ready,
  hold_take,
  hold_valid,
  hold_data,
  hold_pos,
  hold_end,
  hold_sat
);
  `include "rsy_dd_params.vh"

  localparam R = RSY_DD_R;
  localparam ROW_W = RSY_DD_ROW_W;
  localparam DW = RSY_DD_AXI_DW;
  localparam BW = RSY_DD_BURST_W;
  localparam POS_W = RSY_DD_BURST_W + 1;
  localparam PAIR_BITS = 2 * RSY_DD_SAMPLE_W;
  localparam PAIRS = RSY_DD_BEAT_S16 / 2;
  localparam PAIR_W = RSY_DD_LOG2_BEAT_S16 - 1;
  localparam FILL_W = DW - PAIR_BITS;
  localparam [PAIR_W-1:0] LAST_PAIR = {PAIR_W{1'b1}};
  localparam NB_W = RSY_DD_LEN_W - RSY_DD_LOG2_BEAT_S16;
  localparam HOLDS = (2 * RSY_DD_BURST_BEATS + RSY_DD_BEAT_S16 - 1) / RSY_DD_BEAT_S16;
  localparam SAT_W = RSY_DD_SAT_INC_W;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire job_stop;
  input wire setup_valid;
  input wire [ROW_W-1:0] setup_row;
  input wire [POS_W-1:0] setup_pos;
  input wire cfg_run;
  input wire [NB_W-1:0] cfg_nbeats;
  input wire [POS_W-1:0] cfg_row_step;
  input wire round_room;
  output wire round_push;
  output wire [R-1:0] round_mask;
  input wire tree_out_valid;
  input wire tree_out_keep;
  input wire [R*PAIR_BITS-1:0] tree_out_data;
  input wire [R*2-1:0] tree_out_sat;
  output reg out_tree_ready;
  input wire [R-1:0] hold_take;
  output reg [R-1:0] hold_valid;
  output reg [R*DW-1:0] hold_data;
  output reg [R*POS_W-1:0] hold_pos;
  output reg [R-1:0] hold_end;
  output reg [R*SAT_W-1:0] hold_sat;

  reg [PAIR_W-1:0] fill_count_q;
  reg [NB_W-1:0] beats_left_q;
  reg [R*FILL_W-1:0] fill_q;
  reg [R*POS_W-1:0] row_pos_q;
  reg [R*SAT_W-1:0] fill_sat_q;

  reg [PAIR_W-1:0] fill_count_d;

  wire [R-1:0] hold_valid_d;
  wire [R-1:0] full_d;
  wire clear;

  wire kept;
  wire complete;
  wire row_last;
  wire [POS_W-1:0] next_row_shift;

  assign kept = tree_out_valid && out_tree_ready && tree_out_keep && !job_stop;
  assign complete = kept && (fill_count_q == LAST_PAIR);
  assign row_last = (beats_left_q == {NB_W{1'b0}});

  // the next row in the same buffer row starts one row pitch times R further on
  assign next_row_shift = cfg_row_step - cfg_nbeats[POS_W-1:0] + 1'b1;

  // fill position, shared by every row
  always @(*) begin
    fill_count_d = fill_count_q;
    if (kept) begin
      fill_count_d = complete ? {PAIR_W{1'b0}} : fill_count_q + 1'b1;
    end
  end

  assign clear = job_stop || job_start;
  assign round_push = complete && (|round_mask);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_count_q <= {PAIR_W{1'b0}};
      beats_left_q <= {NB_W{1'b0}};
      hold_valid <= {R{1'b0}};
      out_tree_ready <= 1'b0;
    end else begin
      fill_count_q <= job_start ? {PAIR_W{1'b0}} : fill_count_d;
      hold_valid <= hold_valid_d;

      // a beat finishing on the next pair needs room in every row's hold registers
      out_tree_ready <= !job_start && (job_stop ||
          cfg_run && !((fill_count_d == LAST_PAIR) && ((|full_d) || !round_room)));

      if (setup_valid) begin
        beats_left_q <= cfg_nbeats - 1'b1;
      end else if (complete) begin
        beats_left_q <= row_last ? cfg_nbeats - 1'b1 : beats_left_q - 1'b1;
      end
    end
  end

  genvar row;
  genvar pair;
  generate
    for (row = 0; row < R; row = row + 1) begin : g_row
      wire [POS_W-1:0] pos;
      wire [PAIR_BITS-1:0] data;
      wire [SAT_W-1:0] sat;

      assign pos  = row_pos_q[row*POS_W+:POS_W];
      assign data = tree_out_data[row*PAIR_BITS+:PAIR_BITS];

      // saturated samples of the beat so far, this pair included
      assign sat = ((fill_count_q == {PAIR_W{1'b0}}) ? {SAT_W{1'b0}} :
          fill_sat_q[row*SAT_W+:SAT_W]) + {{(SAT_W - 1) {1'b0}}, tree_out_sat[row*2]} +
          {{(SAT_W - 1) {1'b0}}, tree_out_sat[row*2+1]};

      always @(posedge clk) begin
        if (kept) begin
          fill_sat_q[row*SAT_W+:SAT_W] <= sat;
        end
      end

      // buffer position of the beat being filled
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_pos_q[row*POS_W+:POS_W] <= {POS_W{1'b0}};
        end else if (setup_valid && (setup_row == row)) begin
          row_pos_q[row*POS_W+:POS_W] <= setup_pos;
        end else if (complete) begin
          row_pos_q[row*POS_W+:POS_W] <= row_last ? pos + next_row_shift : pos + 1'b1;
        end
      end

      for (pair = 0; pair < PAIRS - 1; pair = pair + 1) begin : g_pair
        always @(posedge clk) begin
          if (kept && (fill_count_q == pair)) begin
            fill_q[row*FILL_W+pair*PAIR_BITS+:PAIR_BITS] <= data;
          end
        end
      end

      assign round_mask[row] = row_last || (pos[BW-1:0] == {BW{1'b1}});

      // finished beats wait here for their bank, oldest first
      if (HOLDS == 1) begin : g_single
        assign hold_valid_d[row] = !clear && (complete || (hold_valid[row] && !hold_take[row]));
        assign full_d[row] = hold_valid_d[row];

        always @(posedge clk) begin
          if (complete) begin
            hold_data[row*DW+:DW] <= {data, fill_q[row*FILL_W+:FILL_W]};
            hold_pos[row*POS_W+:POS_W] <= pos;
            hold_end[row] <= round_mask[row];
            hold_sat[row*SAT_W+:SAT_W] <= sat;
          end
        end
      end else begin : g_double
        // a burst read holds the bank for longer than one beat takes to fill
        reg spare_valid_q;
        reg [POS_W-1:0] spare_pos_q;
        reg spare_end_q;
        reg [SAT_W-1:0] spare_sat_q;
        reg write_slot_q;
        reg read_slot_q;
        reg [DW-1:0] slot0_data_q;
        reg [DW-1:0] slot1_data_q;

        wire kept_head;
        wire [1:0] count;
        wire [DW-1:0] beat_data;
        wire beat_end;

        assign kept_head = hold_valid[row] && !hold_take[row];
        assign count = {1'b0, kept_head} + {1'b0, spare_valid_q} + {1'b0, complete};
        assign hold_valid_d[row] = !clear && (count != 2'd0);
        assign full_d[row] = !clear && (count == 2'd2);
        assign beat_data = {data, fill_q[row*FILL_W+:FILL_W]};
        assign beat_end = round_mask[row];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            spare_valid_q <= 1'b0;
            write_slot_q <= 1'b0;
            read_slot_q <= 1'b0;
          end else begin
            spare_valid_q <= full_d[row];
            write_slot_q <= !clear && (write_slot_q ^ complete);
            read_slot_q <= !clear && (read_slot_q ^ hold_take[row]);
          end
        end

        // beats stay in the slot they were written to and a read pointer picks the head,
        // so the bank's late take drives the pointer and the narrow fields, not the
        // enable of every beat register
        always @(posedge clk) begin
          if (complete && !write_slot_q) begin
            slot0_data_q <= beat_data;
          end
          if (complete && write_slot_q) begin
            slot1_data_q <= beat_data;
          end
        end

        always @(*) begin
          hold_data[row*DW+:DW] = read_slot_q ? slot1_data_q : slot0_data_q;
        end

        always @(posedge clk) begin
          if (!kept_head) begin
            if (spare_valid_q) begin
              hold_pos[row*POS_W+:POS_W] <= spare_pos_q;
              hold_end[row] <= spare_end_q;
              hold_sat[row*SAT_W+:SAT_W] <= spare_sat_q;
            end else if (complete) begin
              hold_pos[row*POS_W+:POS_W] <= pos;
              hold_end[row] <= beat_end;
              hold_sat[row*SAT_W+:SAT_W] <= sat;
            end
          end
          if (complete && (kept_head || spare_valid_q)) begin
            spare_pos_q <= pos;
            spare_end_q <= beat_end;
            spare_sat_q <= sat;
          end
        end
      end
    end
  endgenerate

endmodule
