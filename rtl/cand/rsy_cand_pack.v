module rsy_cand_pack (
  clk,
  rst_n,
  entry_valid,
  entry_data,
  entry_pop,
  pack_enable,
  burst_room,
  sched_disp_valid,
  sched_disp_slot,
  sched_slot_queue,
  sched_slot_beam,
  sched_slot_dm,
  regs_q_cand_base,
  regs_q_cand_size,
  regs_q_cand_reset,
  pack_beat_valid,
  pack_beat_data,
  pack_burst_valid,
  pack_burst_data,
  pack_job_first
);
  `include "rsy_params.vh"

  localparam QN = RSY_QUEUES;
  localparam JS = RSY_JOB_SLOTS;
  localparam LV = RSY_LEVELS;
  localparam RPB = RSY_REC_PER_BEAT;
  localparam RPB_W = (RPB == 4) ? 2 : 1;
  localparam CW = 3;
  localparam IDX_W = (LV > 4) ? 3 : 2;
  localparam REC_W = 8 * RSY_REC_BYTES;
  localparam SLOT_W = CW + RSY_SUM_W + RSY_BIN_W;
  localparam BEAT_W = RSY_AXI_DW + RSY_AXI_SW;
  localparam integer BEAT_SHIFT = (RSY_AXI_SW == 64) ? 6 : 5;
  localparam ENTRY_W = 1 + RSY_BIN_W + LV + LV * RSY_SUM_W + 1;
  localparam BURST_W = RSY_AXI_AW + 4 + RSY_QW + 1 + 1 + 1;
  localparam [4:0] MAX_BEATS = 5'd16;
  localparam [CW-1:0] RPB_COUNT = RPB;
  localparam [CW:0] RPB_END = RPB;
  localparam ADDR_SPLIT = 20;

  input wire clk;
  input wire rst_n;
  input wire entry_valid;
  input wire [ENTRY_W-1:0] entry_data;
  output wire entry_pop;
  input wire pack_enable;
  input wire burst_room;
  input wire sched_disp_valid;
  input wire sched_disp_slot;
  input wire [JS*RSY_QW-1:0] sched_slot_queue;
  input wire [JS*RSY_BEAM_W-1:0] sched_slot_beam;
  input wire [JS*RSY_DM_W-1:0] sched_slot_dm;
  input wire [QN*RSY_AXI_AW-1:0] regs_q_cand_base;
  input wire [QN*RSY_CSIZE_W-1:0] regs_q_cand_size;
  input wire [QN-1:0] regs_q_cand_reset;
  output reg pack_beat_valid;
  output reg [BEAT_W-1:0] pack_beat_data;
  output reg pack_burst_valid;
  output reg [BURST_W-1:0] pack_burst_data;
  output wire [JS*RSY_CPTR_W-1:0] pack_job_first;

  // entry being expanded
  reg cur_valid_q;
  reg cur_slot_q;
  reg [RSY_QW-1:0] cur_queue_q;
  reg [QN-1:0] cur_select_q;
  reg [RSY_BIN_W-1:0] cur_bin_q;
  reg cur_last_q;
  reg [CW-1:0] cur_used_q;
  reg [CW-1:0] cur_left_q;
  reg [CW-1:0] cur_level_q[0:LV-1];
  reg [RSY_SUM_W-1:0] cur_sum_q[0:LV-1];

  // partial beat and ring indices
  reg part_valid_q;
  reg [RPB*SLOT_W-1:0] part_data_q;
  reg [RPB-1:0] part_fill_q;
  reg [RSY_CPTR_W-1:0] write_index_q[0:QN-1];
  reg [JS-1:0] job_started_q;
  reg [RSY_CPTR_W-1:0] job_first_q[0:JS-1];

  // compact the level mask of the buffer head into record order
  wire head_slot;
  wire [RSY_BIN_W-1:0] head_bin;
  wire [LV-1:0] head_mask;
  wire [LV*RSY_SUM_W-1:0] head_sums;
  wire head_last;
  reg [CW-1:0] head_total;
  reg [CW-1:0] head_level[0:LV-1];
  reg [RSY_SUM_W-1:0] head_sum[0:LV-1];

  assign head_slot = entry_data[0];
  assign head_bin  = entry_data[1+:RSY_BIN_W];
  assign head_mask = entry_data[1+RSY_BIN_W+:LV];
  assign head_sums = entry_data[1+RSY_BIN_W+LV+:LV*RSY_SUM_W];
  assign head_last = entry_data[ENTRY_W-1];

  integer level;
  integer record;
  always @(*) begin
    head_total = {CW{1'b0}};
    for (record = 0; record < LV; record = record + 1) begin
      head_level[record] = {CW{1'b0}};
      head_sum[record]   = {RSY_SUM_W{1'b0}};
    end
    for (level = 0; level < LV; level = level + 1) begin
      if (head_mask[level]) begin
        head_level[head_total[IDX_W-1:0]] = level[CW-1:0] + 1'b1;
        head_sum[head_total[IDX_W-1:0]] = head_sums[level*RSY_SUM_W+:RSY_SUM_W];
        head_total = head_total + 1'b1;
      end
    end
  end

  // The next entry waits compacted in flops, so that a merge into the current beat
  // starts from its record count in a flop and not from the buffer output mux.
  reg next_valid_q;
  reg next_slot_q;
  reg next_last_q;
  reg [CW-1:0] next_total_q;
  reg [RSY_BIN_W-1:0] next_bin_q;
  reg [CW-1:0] next_level_q[0:LV-1];
  reg [RSY_SUM_W-1:0] next_sum_q[0:LV-1];
  wire next_pop;
  wire [RSY_QW-1:0] next_queue;

  assign entry_pop  = entry_valid && (!next_valid_q || next_pop);
  assign next_queue = sched_slot_queue[next_slot_q*RSY_QW+:RSY_QW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_slot_q  <= 1'b0;
      next_last_q  <= 1'b0;
      next_total_q <= {CW{1'b0}};
    end else begin
      if (entry_pop) begin
        next_valid_q <= 1'b1;
        next_slot_q  <= head_slot;
        next_last_q  <= head_last;
        next_total_q <= head_total;
      end else if (next_pop) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (entry_pop) begin
      next_bin_q <= head_bin;
      for (record = 0; record < LV; record = record + 1) begin
        next_level_q[record] <= head_level[record];
        next_sum_q[record]   <= head_sum[record];
      end
    end
  end

  // placement into the current beat
  wire [RSY_QW-1:0] queue;
  wire [RSY_CPTR_W-1:0] index;
  wire [RPB_W-1:0] position;
  reg [RPB_W-1:0] position_q;
  wire [RPB_W-1:0] position_next;
  wire [RPB_W-1:0] position_after;
  wire [RPB_W-1:0] position_load;
  wire [CW-1:0] used_next;
  wire [CW-1:0] left_next;
  reg [IDX_W-1:0] pick_base_q;
  reg [CW:0] cur_end_q;
  wire [CW:0] merge_limit;
  wire [RPB_W-1:0] next_queue_position;
  wire [CW-1:0] records_left;
  wire [CW-1:0] beat_room;
  wire [CW-1:0] place;
  wire [CW-1:0] room_after;
  wire merge;
  wire merge_ready;
  wire [CW-1:0] merge_place;
  wire merge_done;
  wire [CW-1:0] total_place;
  wire beat_full;
  wire entry_done;
  wire job_end;
  wire [RSY_BEAM_W-1:0] beam;
  wire [RSY_DM_W-1:0] dm;
  wire step;
  wire emit_beat;
  wire emit_token;
  reg [RPB*SLOT_W-1:0] merged_data;
  reg [RPB-1:0] merged_fill;

  assign queue = cur_queue_q;
  assign beam = sched_slot_beam[cur_slot_q*RSY_BEAM_W+:RSY_BEAM_W];
  assign dm = sched_slot_dm[cur_slot_q*RSY_DM_W+:RSY_DM_W];
  assign index = write_index_q[queue];
  // the records left of the entry are kept in a flop of their own, so that the
  // placement does not start with a subtract
  assign records_left = cur_left_q;
  assign beat_room = RPB_COUNT - {{(CW - RPB_W) {1'b0}}, position};
  assign place = (records_left < beat_room) ? records_left : beat_room;
  assign entry_done = (cur_end_q <= RPB_END);
  assign step = cur_valid_q && pack_enable;

  // The position in the beat starts the placement, so the current queue's position
  // is kept in a flop of its own beside write_index_q.
  assign position = position_q;

  // the next entry of the same job fills the rest of the beat in the same cycle
  assign room_after = beat_room - place;
  assign merge_ready = (cur_end_q < RPB_END) && !cur_last_q && next_valid_q;
  assign merge = step && merge_ready;
  assign merge_place = !merge ? {CW{1'b0}} : (next_total_q < room_after) ? next_total_q : room_after;
  assign merge_done = merge && (next_total_q == merge_place);
  assign total_place = place + merge_place;
  assign beat_full = (total_place == beat_room);
  assign job_end = entry_done && (cur_last_q || (merge_done && next_last_q));

  // a partial beat waits for the next entry of its job and is sent only at the job end
  assign emit_beat = step && (beat_full || (job_end && (part_valid_q || (total_place != 0))));
  assign emit_token = step && job_end && !emit_beat;

  integer slot_position;
  integer record_index;
  reg [IDX_W-1:0] pick;
  reg [IDX_W-1:0] merge_pick;
  reg [CW-1:0] pick_level;
  reg [RSY_SUM_W-1:0] pick_sum;
  reg [RSY_BIN_W-1:0] pick_bin;
  wire [CW-1:0] position_wide;

  // The beat is read only after a step, so the slot selects leave the step out and
  // work from the end of the current entry, position plus records left, in cur_end_q.
  assign position_wide = {{(CW - RPB_W) {1'b0}}, position};
  assign merge_limit = cur_end_q + {1'b0, next_total_q};

  always @(*) begin
    merged_data = part_data_q;
    merged_fill = part_valid_q ? part_fill_q : {RPB{1'b0}};
    for (slot_position = 0; slot_position < RPB; slot_position = slot_position + 1) begin
      pick = pick_base_q + slot_position[IDX_W-1:0];
      merge_pick = slot_position[IDX_W-1:0] - cur_end_q[IDX_W-1:0];
      pick_level = {CW{1'b0}};
      pick_sum = {RSY_SUM_W{1'b0}};
      pick_bin = cur_bin_q;
      for (record_index = 0; record_index < LV; record_index = record_index + 1) begin
        if (slot_position[CW:0] < cur_end_q) begin
          if (pick == record_index[IDX_W-1:0]) begin
            pick_level = cur_level_q[record_index];
            pick_sum   = cur_sum_q[record_index];
          end
        end else if (merge_pick == record_index[IDX_W-1:0]) begin
          pick_level = next_level_q[record_index];
          pick_sum   = next_sum_q[record_index];
          pick_bin   = next_bin_q;
        end
      end
      if ((slot_position[CW-1:0] >= position_wide)
          && ((slot_position[CW:0] < cur_end_q) || (merge_ready && (slot_position[CW:0] < merge_limit)))) begin
        merged_data[slot_position*SLOT_W+:SLOT_W] = {pick_level, pick_sum, pick_bin};
        merged_fill[slot_position] = 1'b1;
      end
    end
  end

  assign next_pop = next_valid_q && (!cur_valid_q || (step && entry_done));

  // position of the current queue after this cycle, and of the next entry's queue
  assign position_next = position + total_place[RPB_W-1:0];
  assign position_after = regs_q_cand_reset[queue] ? {RPB_W{1'b0}}
                        : !step ? position_q
                        : beat_full ? {RPB_W{1'b0}} : position_next;
  assign next_queue_position = write_index_q[next_queue][RPB_W-1:0];

  assign position_load = !(next_pop && (next_queue != queue)) ? position_after
                       : regs_q_cand_reset[next_queue] ? {RPB_W{1'b0}} : next_queue_position;

  // The record selects of the placement and the end of the current entry are kept
  // in flops too, so their wide fan-out starts at the clock edge.
  assign used_next = next_pop ? merge_place
                   : (step && !entry_done) ? cur_used_q + place : cur_used_q;
  assign left_next = next_pop ? next_total_q - merge_place
                   : (step && !entry_done) ? cur_left_q - place : cur_left_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= {RPB_W{1'b0}};
      pick_base_q <= {IDX_W{1'b0}};
      cur_end_q <= {(CW + 1) {1'b0}};
    end else begin
      position_q <= position_load;
      pick_base_q <= used_next[IDX_W-1:0] - {{(IDX_W - RPB_W) {1'b0}}, position_load};
      cur_end_q <= {{(CW + 1 - RPB_W) {1'b0}}, position_load} + {1'b0, left_next};
    end
  end

  // expansion state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_slot_q <= 1'b0;
      cur_queue_q <= {RSY_QW{1'b0}};
      cur_select_q <= {{(QN - 1) {1'b0}}, 1'b1};
      cur_bin_q <= {RSY_BIN_W{1'b0}};
      cur_last_q <= 1'b0;
      cur_used_q <= {CW{1'b0}};
      cur_left_q <= {CW{1'b0}};
      part_valid_q <= 1'b0;
    end else begin
      if (next_pop) begin
        cur_valid_q <= !merge_done;
        cur_slot_q  <= next_slot_q;
        cur_queue_q <= next_queue;
        cur_select_q <= {{(QN - 1) {1'b0}}, 1'b1} << next_queue;
        cur_bin_q   <= next_bin_q;
        cur_last_q  <= next_last_q;
      end else if (step && entry_done) begin
        cur_valid_q <= 1'b0;
      end
      cur_used_q <= used_next;
      cur_left_q <= left_next;

      if (step) begin
        part_valid_q <= !emit_beat && (part_valid_q || (total_place != 0));
      end
    end
  end

  always @(posedge clk) begin
    if (next_pop) begin
      for (record = 0; record < LV; record = record + 1) begin
        cur_level_q[record] <= next_level_q[record];
        cur_sum_q[record]   <= next_sum_q[record];
      end
    end
    if (step) begin
      part_data_q <= merged_data;
      part_fill_q <= merged_fill;
    end
  end

  // ring write index per queue
  genvar queue_index;
  generate
    for (queue_index = 0; queue_index < QN; queue_index = queue_index + 1) begin : g_index
      reg [RSY_CPTR_W-RPB_W-1:0] next_beat_q;

      // A full beat carries into the beat count. The count after it is kept in a flop
      // of its own, so that the placement only selects it and drives no carry chain.

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_index_q[queue_index] <= {RSY_CPTR_W{1'b0}};
          next_beat_q <= {{(RSY_CPTR_W - RPB_W - 1) {1'b0}}, 1'b1};
        end else if (regs_q_cand_reset[queue_index]) begin
          write_index_q[queue_index] <= {RSY_CPTR_W{1'b0}};
          next_beat_q <= {{(RSY_CPTR_W - RPB_W - 1) {1'b0}}, 1'b1};
        end else if (step && cur_select_q[queue_index]) begin
          if (beat_full) begin
            write_index_q[queue_index] <= {next_beat_q, {RPB_W{1'b0}}};
            next_beat_q <= next_beat_q + 1'b1;
          end else begin
            write_index_q[queue_index][RPB_W-1:0] <= position_next;
          end
        end
      end
    end
  endgenerate

  // first record index of each job
  genvar slot;
  generate
    for (slot = 0; slot < JS; slot = slot + 1) begin : g_first
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          job_started_q[slot] <= 1'b0;
          job_first_q[slot]   <= {RSY_CPTR_W{1'b0}};
        end else if (sched_disp_valid && (sched_disp_slot == slot)) begin
          job_started_q[slot] <= 1'b0;
        end else if (step && (cur_slot_q == slot) && !job_started_q[slot]) begin
          job_started_q[slot] <= 1'b1;
          job_first_q[slot]   <= index;
        end
      end
      assign pack_job_first[slot*RSY_CPTR_W+:RSY_CPTR_W] = job_first_q[slot];
    end
  endgenerate

  // emit stage
  reg emit_valid_q;
  reg emit_token_q;
  reg [RPB*SLOT_W-1:0] emit_data_q;
  reg [RPB-1:0] emit_fill_q;
  reg [RSY_BEAM_W-1:0] emit_beam_q;
  reg [RSY_DM_W-1:0] emit_dm_q;
  reg [RSY_QW-1:0] emit_queue_q;
  reg emit_slot_q;
  reg [RSY_CPTR_W-1:0] emit_ring_q;
  reg [RSY_AXI_AW-1:0] emit_base_q;
  reg emit_ring_end_q;
  reg emit_flush_q;
  reg emit_job_end_q;

  wire [RSY_AXI_AW-1:0] base_of[0:QN-1];
  wire [RSY_CSIZE_W-1:0] ring_size;
  wire [RSY_CPTR_W-1:0] ring_mask;
  wire [RSY_CPTR_W-1:0] ring_index;

  genvar base_queue;
  generate
    for (base_queue = 0; base_queue < QN; base_queue = base_queue + 1) begin : g_base
      assign base_of[base_queue] = regs_q_cand_base[base_queue*RSY_AXI_AW+:RSY_AXI_AW];
    end
  endgenerate

  assign ring_size  = regs_q_cand_size[queue*RSY_CSIZE_W+:RSY_CSIZE_W];
  assign ring_mask  = ~({RSY_CPTR_W{1'b1}} << ring_size);
  assign ring_index = index & ring_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_valid_q <= 1'b0;
      emit_token_q <= 1'b0;
      emit_queue_q <= {RSY_QW{1'b0}};
      emit_slot_q <= 1'b0;
      emit_ring_q <= {RSY_CPTR_W{1'b0}};
      emit_base_q <= {RSY_AXI_AW{1'b0}};
      emit_ring_end_q <= 1'b0;
      emit_flush_q <= 1'b0;
      emit_job_end_q <= 1'b0;
    end else begin
      emit_valid_q <= emit_beat;
      emit_token_q <= emit_token;

      // The fields are read only in the cycle after an emit, so they load in every
      // cycle to keep the late emit decision off their enables.
      emit_queue_q <= queue;
      emit_slot_q <= cur_slot_q;
      emit_ring_q <= ring_index;
      emit_base_q <= base_of[queue];
      emit_ring_end_q <= ((ring_index | {{(RSY_CPTR_W - RPB_W) {1'b0}}, {RPB_W{1'b1}}}) == ring_mask);
      emit_flush_q <= !beat_full;
      emit_job_end_q <= job_end;
    end
  end

  always @(posedge clk) begin
    emit_data_q <= merged_data;
    emit_fill_q <= merged_fill;
    emit_beam_q <= beam;
    emit_dm_q   <= dm;
  end

  // Records travel compact up to here and are laid out in the AXI beat on the way to
  // the address stage, so the placement selects drive as few bits as possible.
  reg [RSY_AXI_DW-1:0] emit_beat_data;
  reg [RSY_AXI_SW-1:0] emit_beat_strb;
  reg [CW-1:0] slot_level;
  reg [RSY_SUM_W-1:0] slot_sum;
  reg [RSY_BIN_W-1:0] slot_bin;

  always @(*) begin
    emit_beat_data = {RSY_AXI_DW{1'b0}};
    emit_beat_strb = {RSY_AXI_SW{1'b0}};
    for (slot_position = 0; slot_position < RPB; slot_position = slot_position + 1) begin
      {slot_level, slot_sum, slot_bin} = emit_data_q[slot_position*SLOT_W+:SLOT_W];
      if (emit_fill_q[slot_position]) begin
        emit_beat_data[slot_position*REC_W+:REC_W] = {
          21'd0,
          slot_level,
          4'd0,
          {(4 - RSY_QW) {1'b0}},
          emit_queue_q,
          emit_dm_q,
          emit_beam_q,
          {(32 - RSY_SUM_W) {1'b0}},
          slot_sum,
          {(32 - RSY_BIN_W) {1'b0}},
          slot_bin
        };
        emit_beat_strb[slot_position*RSY_REC_BYTES+:RSY_REC_BYTES] = {RSY_REC_BYTES{1'b1}};
      end
    end
  end

  // address stage
  reg addr_valid_q;
  reg addr_token_q;
  reg [RSY_AXI_DW-1:0] addr_data_q;
  reg [RSY_AXI_SW-1:0] addr_strb_q;
  reg [RSY_AXI_AW-1:0] addr_q;
  reg [RSY_QW-1:0] addr_queue_q;
  reg addr_slot_q;
  reg addr_end_q;
  reg addr_job_end_q;

  wire [RSY_AXI_AW-1:0] ring_base;
  wire [RSY_AXI_AW-1:0] ring_offset;
  wire [ADDR_SPLIT:0] offset_low;
  wire [RSY_AXI_AW-1:ADDR_SPLIT] offset_high;
  wire [RSY_AXI_AW-1:ADDR_SPLIT] offset_high_carry;
  wire [RSY_AXI_AW-1:0] ring_addr;
  wire [RSY_AXI_AW-1:0] beat_addr;
  wire page_end;

  // the base of the queue is registered at the emit stage, and the add selects its
  // upper half on the carry out of the lower one
  assign ring_base = emit_base_q;
  assign ring_offset = {{(RSY_AXI_AW - RSY_CPTR_W) {1'b0}}, emit_ring_q} << 4;
  assign offset_low = {1'b0, ring_base[ADDR_SPLIT-1:0]} + {1'b0, ring_offset[ADDR_SPLIT-1:0]};
  assign offset_high = ring_base[RSY_AXI_AW-1:ADDR_SPLIT] + ring_offset[RSY_AXI_AW-1:ADDR_SPLIT];
  assign offset_high_carry = ring_base[RSY_AXI_AW-1:ADDR_SPLIT]
                           + ring_offset[RSY_AXI_AW-1:ADDR_SPLIT] + 1'b1;
  assign ring_addr = {
    offset_low[ADDR_SPLIT] ? offset_high_carry : offset_high, offset_low[ADDR_SPLIT-1:0]
  };
  assign beat_addr = ring_addr & ({RSY_AXI_AW{1'b1}} << BEAT_SHIFT);
  assign page_end = (beat_addr[11:BEAT_SHIFT] == {(12 - BEAT_SHIFT) {1'b1}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_valid_q <= 1'b0;
      addr_token_q <= 1'b0;
      addr_q <= {RSY_AXI_AW{1'b0}};
      addr_queue_q <= {RSY_QW{1'b0}};
      addr_slot_q <= 1'b0;
      addr_end_q <= 1'b0;
      addr_job_end_q <= 1'b0;
    end else begin
      addr_valid_q <= emit_valid_q;
      addr_token_q <= emit_token_q;
      if (emit_valid_q || emit_token_q) begin
        addr_q <= beat_addr;
        addr_queue_q <= emit_queue_q;
        addr_slot_q <= emit_slot_q;
        addr_end_q <= page_end || emit_ring_end_q || emit_flush_q || emit_job_end_q;
        addr_job_end_q <= emit_job_end_q;
      end
    end
  end

  always @(posedge clk) begin
    if (emit_valid_q) begin
      addr_data_q <= emit_beat_data;
      addr_strb_q <= emit_beat_strb;
    end
  end

  // burst former
  reg open_q;
  reg [RSY_AXI_AW-1:0] open_addr_q;
  reg [4:0] open_count_q;
  reg [RSY_QW-1:0] open_queue_q;
  reg open_slot_q;

  wire [RSY_AXI_AW-1:0] burst_addr;
  wire [4:0] burst_count;
  wire close_with_beat;
  wire close_idle;
  wire upstream_busy;
  wire push_marker;

  assign burst_addr = open_q ? open_addr_q : addr_q;
  assign burst_count = (open_q ? open_count_q : 5'd0) + 5'd1;
  assign close_with_beat = addr_valid_q && (addr_end_q || (burst_count == MAX_BEATS));
  // an open burst waits for beats while the packer still has work
  assign upstream_busy = emit_valid_q || cur_valid_q || next_valid_q || entry_valid;
  assign close_idle = !addr_valid_q && open_q && (addr_token_q || (burst_room && !upstream_busy));
  assign push_marker = addr_token_q && !open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_addr_q <= {RSY_AXI_AW{1'b0}};
      open_count_q <= 5'd0;
      open_queue_q <= {RSY_QW{1'b0}};
      open_slot_q <= 1'b0;
      pack_beat_valid <= 1'b0;
      pack_burst_valid <= 1'b0;
      pack_burst_data <= {BURST_W{1'b0}};
    end else begin
      pack_beat_valid  <= addr_valid_q;
      pack_burst_valid <= close_with_beat || close_idle || push_marker;

      if (addr_valid_q) begin
        open_q <= !close_with_beat;
        open_addr_q <= burst_addr;
        open_count_q <= burst_count;
        open_queue_q <= addr_queue_q;
        open_slot_q <= addr_slot_q;
      end else if (close_idle) begin
        open_q <= 1'b0;
      end

      // fields: marker, job end, slot, queue, length, address
      if (close_with_beat) begin
        pack_burst_data <= {
          1'b0, addr_job_end_q, addr_slot_q, addr_queue_q, burst_count[3:0] - 4'd1, burst_addr
        };
      end else if (close_idle) begin
        pack_burst_data <= {
          1'b0, addr_token_q, open_slot_q, open_queue_q, open_count_q[3:0] - 4'd1, open_addr_q
        };
      end else if (push_marker) begin
        pack_burst_data <= {1'b1, 1'b1, addr_slot_q, addr_queue_q, 4'd0, {RSY_AXI_AW{1'b0}}};
      end
    end
  end

  always @(posedge clk) begin
    if (addr_valid_q) begin
      pack_beat_data <= {addr_strb_q, addr_data_q};
    end
  end

endmodule
