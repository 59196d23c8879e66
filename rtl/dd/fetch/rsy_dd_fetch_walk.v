module rsy_dd_fetch_walk (
  clk,
  rst_n,
  job_start,
  job_active,
  job_invalid,
  job_stop,
  job_in_base,
  job_in_pitch,
  job_len,
  job_tout,
  job_c,
  job_s,
  job_k,
  job_narrow,
  job_table,
  gen_room,
  tab_rd_ready,
  tab_rd_data,
  tab_rd_valid,
  tab_rd_beat,
  tab_rd_half,
  tab_rd_last,
  walk_reserve,
  walk_write,
  walk_beat,
  walk_beats,
  walk_lane,
  walk_range,
  walk_range_next
);
  `include "rsy_dd_params.vh"

  localparam R = RSY_DD_R;
  localparam RW = RSY_DD_ROW_W;
  localparam CW = RSY_DD_CROW_W;
  localparam QW = CW - RSY_DD_LOG2R;
  localparam AW = RSY_DD_AXI_AW;
  localparam PW = RSY_DD_PITCH_W;
  localparam LENW = RSY_DD_LEN_W;
  localparam OW = RSY_DD_OFFSET_W;
  localparam LW = RSY_DD_LANE_W;
  localparam BEAT_SHIFT = RSY_DD_LOG2_BEAT_S16 + 1;
  localparam BA_W = AW - BEAT_SHIFT;
  localparam NB_W = LENW + 2 - BEAT_SHIFT;
  localparam BYTES_W = LENW + 1;
  localparam SLICE_W = R * OW;

  // addresses are summed in 64-byte units, the base and pitch being aligned
  localparam AL = RSY_DD_ALIGN_SHIFT;
  localparam UA_W = AW - AL;
  localparam PA_W = PW - AL;

  // the row number is split into six 2-bit digits for the pitch product
  localparam ROW_PAD_W = 12;
  localparam DIGITS = ROW_PAD_W / 2;

  // The address stays in carry-save form until stage 2, which adds only its low
  // half, because one carry chain over all of it does not fit a cycle.
  localparam LOW_W = UA_W / 2;
  localparam HIGH_W = UA_W - LOW_W;

  localparam [1:0] SL_FETCH = 2'd0;
  localparam [1:0] SL_WAIT = 2'd1;
  localparam [1:0] SL_CHECK = 2'd2;
  localparam [1:0] SL_READY = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire job_active;
  input wire job_invalid;
  input wire job_stop;
  // only the 64-byte aligned bits of the base and pitch are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AW-1:0] job_in_base;
  input wire [PW-1:0] job_in_pitch;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LENW-1:0] job_len;
  input wire [LENW-1:0] job_tout;
  input wire [3:0] job_c;
  input wire [3:0] job_s;
  input wire [RSY_DD_K_W-1:0] job_k;
  input wire job_narrow;
  input wire job_table;
  input wire [R-1:0] gen_room;
  input wire tab_rd_ready;
  input wire [SLICE_W-1:0] tab_rd_data;
  output wire tab_rd_valid;
  output wire [QW-2:0] tab_rd_beat;
  output wire tab_rd_half;
  output wire tab_rd_last;
  output wire [R-1:0] walk_reserve;
  output wire [R-1:0] walk_write;
  output wire [BA_W-1:0] walk_beat;
  output wire [NB_W-1:0] walk_beats;
  output wire [LW-1:0] walk_lane;
  output reg walk_range;
  output wire walk_range_next;

  // job constants, loaded over the two cycles after the start
  reg start_q;
  reg setup_q;
  reg [LENW-1:0] tout_q;
  reg [LENW-1:0] len_q;
  reg [RSY_DD_K_W-1:0] k_q;
  reg narrow_q;
  reg [PA_W-1:0] pitch_q;
  reg [PA_W+1:0] pitch3_q;
  reg [UA_W-1:0] base_q;
  reg [BYTES_W-1:0] bytes_m1_q;
  reg [BYTES_W-1:0] limit_q;
  reg limit_neg_q;
  reg [QW-1:0] last_q;

  // walk position
  reg run_q;
  reg [QW-1:0] group_q;
  reg [RW-1:0] row_q;
  reg [1:0] slice_state_q;
  reg [SLICE_W-1:0] slice_q;

  // address pipeline
  reg v1_q;
  reg [RW-1:0] p1_q;
  reg [CW-1:0] in_row1_q;
  reg [RW-1:0] i1_q;
  reg [CW-1:0] j1_q;
  reg v2_q;
  reg [RW-1:0] p2_q;
  reg [OW-1:0] start2_q;
  reg [UA_W-1:0] sum2_q;
  reg [UA_W-1:0] carry2_q;
  reg v3_q;
  reg [RW-1:0] p3_q;
  reg [HIGH_W-1:0] high_sum3_q;
  reg [HIGH_W-1:0] high_carry3_q;
  reg high_in3_q;
  reg [LOW_W-1:0] low3_q;
  reg [AL-1:0] byte3_q;
  reg [NB_W-1:0] beats3_q;
  reg [LW-1:0] lane3_q;
  reg v4_q;
  reg [RW-1:0] p4_q;
  reg [BA_W-1:0] beat4_q;
  reg [NB_W-1:0] beats4_q;
  reg [LW-1:0] lane4_q;

  wire [LENW:0] spread_m1;
  wire [LENW:0] window_m1;
  wire [BYTES_W:0] limit_diff;
  wire slice_go;
  wire emit;
  wire group_end;
  wire [CW-1:0] net_row;
  wire [CW-1:0] group;
  wire [CW-1:0] k_mask;
  wire [CW-1:0] s_mask;
  wire [CW-1:0] i_now;
  wire [CW-1:0] in_row;
  wire [R-1:0] too_far;
  wire range_fail;

  // the window is T_out + 2^k - 1 samples
  assign spread_m1 = ({{LENW{1'b0}}, 1'b1} << k_q) - 1'b1;
  assign window_m1 = {1'b0, tout_q} + spread_m1 - 1'b1;
  assign limit_diff = {2'b00, len_q} - {2'b00, tout_q} - {1'b0, spread_m1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q     <= 1'b0;
      setup_q     <= 1'b0;
      tout_q      <= {LENW{1'b0}};
      len_q       <= {LENW{1'b0}};
      k_q         <= {RSY_DD_K_W{1'b0}};
      narrow_q    <= 1'b0;
      pitch_q     <= {PA_W{1'b0}};
      pitch3_q    <= {(PA_W + 2) {1'b0}};
      base_q      <= {UA_W{1'b0}};
      bytes_m1_q  <= {BYTES_W{1'b0}};
      limit_q     <= {BYTES_W{1'b0}};
      limit_neg_q <= 1'b0;
      last_q      <= {QW{1'b0}};
    end else begin
      start_q <= job_start;
      setup_q <= start_q;
      if (start_q) begin
        tout_q   <= job_tout;
        len_q    <= job_len;
        k_q      <= job_k;
        narrow_q <= job_narrow;
        pitch_q  <= job_in_pitch[PW-1:AL];
        base_q   <= job_in_base[AW-1:AL];
        last_q   <= ({{(QW - 1) {1'b0}}, 1'b1} << (job_c - RSY_DD_LOG2R[3:0])) - 1'b1;
      end
      if (setup_q) begin
        pitch3_q    <= {2'b00, pitch_q} + {1'b0, pitch_q, 1'b0};
        bytes_m1_q  <= narrow_q ? window_m1 : {window_m1[LENW-1:0], 1'b1};
        limit_q     <= limit_diff[BYTES_W-1:0];
        limit_neg_q <= limit_diff[BYTES_W];
      end
    end
  end

  // table slice of the group, read once per super-group
  assign tab_rd_valid = run_q && !job_stop && (slice_state_q == SL_FETCH);
  assign tab_rd_beat = group_q[QW-1:1];
  assign tab_rd_half = group_q[0];
  assign tab_rd_last = group_q[0] || (group_q == last_q);

  genvar lane;
  generate
    for (lane = 0; lane < R; lane = lane + 1) begin : g_range
      assign too_far[lane] = limit_neg_q ||
          ({{(BYTES_W - OW) {1'b0}}, slice_q[lane*OW+:OW]} > limit_q);
    end
  endgenerate

  assign range_fail = |too_far;
  assign walk_range_next = run_q && !job_stop && (slice_state_q == SL_CHECK) && range_fail;
  assign slice_go = (slice_state_q == SL_READY);

  // one row a cycle, and a super-group only once every generator has room for it
  assign emit = run_q && !job_stop && slice_go && ((row_q != {RW{1'b0}}) || (&gen_room));
  assign group_end = emit && (row_q == R[RW-1:0] - 1'b1);
  assign walk_reserve = emit ? ({{(R - 1) {1'b0}}, 1'b1} << row_q) : {R{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      group_q <= {QW{1'b0}};
      row_q <= {RW{1'b0}};
      slice_state_q <= SL_READY;
      slice_q <= {SLICE_W{1'b0}};
      walk_range <= 1'b0;
    end else begin
      walk_range <= 1'b0;
      if (job_start) begin
        run_q <= 1'b0;
      end else if (setup_q) begin
        run_q <= job_active && !job_invalid;
        group_q <= {QW{1'b0}};
        row_q <= {RW{1'b0}};
        slice_state_q <= job_table ? SL_FETCH : SL_READY;
      end else begin
        case (slice_state_q)
          SL_FETCH: begin
            if (tab_rd_valid && tab_rd_ready) begin
              slice_state_q <= SL_WAIT;
            end
          end
          SL_WAIT: begin
            slice_q <= tab_rd_data;
            slice_state_q <= SL_CHECK;
          end
          SL_CHECK: begin
            if (walk_range_next) begin
              walk_range <= 1'b1;
              run_q <= 1'b0;
            end
            slice_state_q <= SL_READY;
          end
          default: begin
          end
        endcase
        if (emit) begin
          row_q <= row_q + 1'b1;
        end
        if (group_end) begin
          if (group_q == last_q) begin
            run_q <= 1'b0;
          end else begin
            group_q <= group_q + 1'b1;
            if (job_table) begin
              slice_state_q <= SL_FETCH;
            end
          end
        end
        if (job_stop || !job_active) begin
          run_q <= 1'b0;
        end
      end
    end
  end

  // input row of network row p: group n >> k, member n mod 2^k
  assign net_row = {group_q, row_q};
  assign k_mask = ({{(CW - 1) {1'b0}}, 1'b1} << job_k) - 1'b1;
  assign s_mask = ({{(CW - 1) {1'b0}}, 1'b1} << job_s) - 1'b1;
  assign group = net_row >> job_k;
  assign i_now = net_row & k_mask;
  assign in_row = ((group & ~s_mask) << job_k) | (i_now << job_s) | (group & s_mask);

  // pitch times 0 to 3, the job's 3x pitch being kept ready
  function [PA_W+1:0] pitch_pair;
    input [PA_W-1:0] pitch;
    input [PA_W+1:0] pitch3;
    input [1:0] bits;
    begin
      case (bits)
        2'd0: pitch_pair = {(PA_W + 2) {1'b0}};
        2'd1: pitch_pair = {2'b00, pitch};
        2'd2: pitch_pair = {1'b0, pitch, 1'b0};
        default: pitch_pair = pitch3;
      endcase
    end
  endfunction

  // carry-save add of three words, the carries moved up one place
  function [2*UA_W-1:0] save3;
    input [UA_W-1:0] a;
    input [UA_W-1:0] b;
    input [UA_W-1:0] c;
    reg [UA_W-2:0] carry;
    begin
      carry = (a[UA_W-2:0] & b[UA_W-2:0]) | (a[UA_W-2:0] & c[UA_W-2:0]) |
          (b[UA_W-2:0] & c[UA_W-2:0]);
      save3 = {carry, 1'b0, a ^ b ^ c};
    end
  endfunction

  // stage 1: start sample, and the pitch product and base as a carry-save pair
  wire [OW-1:0] ij_product;
  wire [OW-1:0] start_now;
  wire [ROW_PAD_W-1:0] row_pad;
  wire [DIGITS*UA_W-1:0] part;
  wire [2*UA_W-1:0] save_a;
  wire [2*UA_W-1:0] save_b;
  wire [2*UA_W-1:0] save_c;
  wire [2*UA_W-1:0] save_d;
  wire [2*UA_W-1:0] save_e;

  assign ij_product = {{(OW - RW) {1'b0}}, i1_q} * {{(OW - CW) {1'b0}}, j1_q};
  assign start_now = job_table ? slice_q[p1_q*OW+:OW] : ij_product;
  assign row_pad = {{(ROW_PAD_W - CW) {1'b0}}, in_row1_q};

  genvar digit;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_part
      assign part[digit*UA_W+:UA_W] =
          {{(UA_W - PA_W - 2) {1'b0}}, pitch_pair(pitch_q, pitch3_q, row_pad[2*digit+:2])} <<
          (2 * digit);
    end
  endgenerate

  assign save_a = save3(part[0+:UA_W], part[UA_W+:UA_W], part[2*UA_W+:UA_W]);
  assign save_b = save3(part[3*UA_W+:UA_W], part[4*UA_W+:UA_W], part[5*UA_W+:UA_W]);
  assign save_c = save3(save_a[0+:UA_W], save_a[UA_W+:UA_W], save_b[0+:UA_W]);
  assign save_d = save3(save_c[0+:UA_W], save_c[UA_W+:UA_W], save_b[UA_W+:UA_W]);
  assign save_e = save3(save_d[0+:UA_W], save_d[UA_W+:UA_W], base_q);

  // stage 2: byte offset, beat count, lane, and the low half of the address
  wire [OW:0] start_bytes;
  wire [BEAT_SHIFT-1:0] beat_offset;
  // the bits below the beat are dropped from the end offset and the address
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BYTES_W:0] end_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NB_W-1:0] beats_now;
  wire [LW-1:0] lane_now;
  wire [UA_W-1:0] start_units;
  wire [2*UA_W-1:0] save_f;
  wire [LOW_W:0] low_now;

  assign start_bytes = narrow_q ? {1'b0, start2_q} : {start2_q, 1'b0};
  assign beat_offset = start_bytes[BEAT_SHIFT-1:0];
  assign end_offset = {{(BYTES_W + 1 - BEAT_SHIFT) {1'b0}}, beat_offset} + {1'b0, bytes_m1_q};
  assign beats_now = end_offset[BYTES_W:BEAT_SHIFT] + 1'b1;
  assign lane_now = narrow_q ? beat_offset[LW-1:0] : {1'b0, beat_offset[BEAT_SHIFT-1:1]};
  assign start_units = {{(UA_W - OW - 1 + AL) {1'b0}}, start_bytes[OW:AL]};
  assign save_f = save3(sum2_q, carry2_q, start_units);
  assign low_now = {1'b0, save_f[0+:LOW_W]} + {1'b0, save_f[UA_W+:LOW_W]};

  // stage 3: high half, then the first beat registered before it fans out
  wire [HIGH_W-1:0] high_now;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AW-1:0] first_byte;
  /* verilator lint_on UNUSEDSIGNAL */

  assign high_now = high_sum3_q + high_carry3_q + {{(HIGH_W - 1) {1'b0}}, high_in3_q};
  assign first_byte = {high_now, low3_q, byte3_q};
  assign walk_beat = beat4_q;
  assign walk_beats = beats4_q;
  assign walk_lane = lane4_q;
  assign walk_write = v4_q ? ({{(R - 1) {1'b0}}, 1'b1} << p4_q) : {R{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_q <= 1'b0;
      v2_q <= 1'b0;
      v3_q <= 1'b0;
      v4_q <= 1'b0;
    end else if (job_start) begin
      v1_q <= 1'b0;
      v2_q <= 1'b0;
      v3_q <= 1'b0;
      v4_q <= 1'b0;
    end else begin
      v1_q <= emit;
      v2_q <= v1_q;
      v3_q <= v2_q;
      v4_q <= v3_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_q <= {RW{1'b0}};
      in_row1_q <= {CW{1'b0}};
      i1_q <= {RW{1'b0}};
      j1_q <= {CW{1'b0}};
      p2_q <= {RW{1'b0}};
      start2_q <= {OW{1'b0}};
      sum2_q <= {UA_W{1'b0}};
      carry2_q <= {UA_W{1'b0}};
      p3_q <= {RW{1'b0}};
      high_sum3_q <= {HIGH_W{1'b0}};
      high_carry3_q <= {HIGH_W{1'b0}};
      high_in3_q <= 1'b0;
      low3_q <= {LOW_W{1'b0}};
      byte3_q <= {AL{1'b0}};
      beats3_q <= {NB_W{1'b0}};
      lane3_q <= {LW{1'b0}};
      p4_q <= {RW{1'b0}};
      beat4_q <= {BA_W{1'b0}};
      beats4_q <= {NB_W{1'b0}};
      lane4_q <= {LW{1'b0}};
    end else begin
      if (emit) begin
        p1_q <= row_q;
        in_row1_q <= in_row;
        i1_q <= i_now[RW-1:0];
        j1_q <= group & s_mask;
      end
      if (v1_q) begin
        p2_q <= p1_q;
        start2_q <= start_now;
        sum2_q <= save_e[0+:UA_W];
        carry2_q <= save_e[UA_W+:UA_W];
      end
      if (v2_q) begin
        p3_q <= p2_q;
        high_sum3_q <= save_f[LOW_W+:HIGH_W];
        high_carry3_q <= save_f[UA_W+LOW_W+:HIGH_W];
        high_in3_q <= low_now[LOW_W];
        low3_q <= low_now[LOW_W-1:0];
        byte3_q <= start_bytes[AL-1:0];
        beats3_q <= beats_now;
        lane3_q <= lane_now;
      end
      if (v3_q) begin
        p4_q <= p3_q;
        beat4_q <= first_byte[AW-1:BEAT_SHIFT];
        beats4_q <= beats3_q;
        lane4_q <= lane3_q;
      end
    end
  end

endmodule
