module rsy_dd_out_slot_formal (
  input logic clk,
  input logic clear,
  input logic [7:0] hold_valid,
  input logic [8*5-1:0] hold_pos,
  input logic [7:0] hold_end,
  input logic wcmd_valid,
  input logic [2:0] wcmd_row,
  input logic [4:0] wcmd_pos,
  input logic [3:0] wcmd_last_beat,
  input logic aw_pending,
  input logic rec_push,
  input logic rec_last,
  input logic axi_wready,
  input logic [1:0] watch_bank,
  input logic [5:0] watch_addr
);
  `include "rsy_dd_params.vh"

  localparam int R = RSY_DD_R;
  localparam int DW = RSY_DD_AXI_DW;
  localparam int SAT_W = RSY_DD_SAT_INC_W;
  localparam int BANKS = RSY_DD_OBUF_BANKS;
  localparam int ROW_W = RSY_DD_ROW_W;
  localparam int POS_W = RSY_DD_BURST_W + 1;
  localparam int BW = RSY_DD_BURST_W;
  localparam int CMD_DEPTH = 8;
  localparam int BEAT_DEPTH = 4;

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic [R-1:0] hold_take;
  logic read;
  logic [ROW_W-1:0] read_row;
  logic [POS_W-1:0] read_pos;
  logic [DW-1:0] read_data;
  logic [SAT_W-1:0] read_sat;
  logic release_valid;
  logic [ROW_W-1:0] release_row;
  logic [POS_W-1:0] release_pos;
  logic [SAT_W-1:0] release_sat;
  logic [R*6-1:0] burst_count;
  logic wcmd_room;
  logic axi_wvalid;
  logic [DW-1:0] axi_wdata;
  logic [RSY_DD_AXI_SW-1:0] axi_wstrb;
  logic axi_wlast;

  rsy_dd_out_buf u_buf (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .hold_valid   (hold_valid),
    .hold_data    ({(R * DW) {1'b0}}),
    .hold_pos     (hold_pos),
    .hold_end     (hold_end),
    .hold_sat     ({(R * SAT_W) {1'b0}}),
    .hold_take    (hold_take),
    .read         (read),
    .read_row     (read_row),
    .read_pos     (read_pos),
    .read_data    (read_data),
    .read_sat     (read_sat),
    .release_valid(release_valid),
    .release_row  (release_row),
    .release_pos  (release_pos),
    .burst_count  (burst_count)
  );

  rsy_dd_out_w u_w (
    .clk           (clk),
    .rst_n         (rst_n),
    .wcmd_valid    (wcmd_valid),
    .wcmd_row      (wcmd_row),
    .wcmd_pos      (wcmd_pos),
    .wcmd_last_beat(wcmd_last_beat),
    .wcmd_room     (wcmd_room),
    .aw_pending    (aw_pending),
    .read          (read),
    .read_row      (read_row),
    .read_pos      (read_pos),
    .read_data     (read_data),
    .read_sat      (read_sat),
    .rec_push      (rec_push),
    .rec_data      ({DW{1'b0}}),
    .rec_last      (rec_last),
    .axi_wvalid    (axi_wvalid),
    .axi_wready    (axi_wready),
    .axi_wdata     (axi_wdata),
    .axi_wstrb     (axi_wstrb),
    .axi_wlast     (axi_wlast),
    .release_valid (release_valid),
    .release_row   (release_row),
    .release_pos   (release_pos),
    .release_sat   (release_sat)
  );

  // the watched slot: bank, then the bank word {bank row, position}, and the output row
  // kept there
  logic [1:0] watch_bank_q;
  logic [5:0] watch_addr_q;
  logic [ROW_W-1:0] watch_row;
  logic [POS_W-1:0] watch_pos;

  assign watch_row = {watch_addr[5], watch_bank ^ {watch_addr[5], 1'b0}};
  assign watch_pos = watch_addr[4:0];

  always_ff @(posedge clk) begin
    watch_bank_q <= watch_bank;
    watch_addr_q <= watch_addr;
  end

  logic [BANKS-1:0] bank_write;
  logic [BANKS-1:0] bank_read;
  logic [BANKS*6-1:0] bank_addr;
  logic [BANKS*64-1:0] bank_busy;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign bank_write[bank] = u_buf.g_bank[bank].u_bank.write;
    assign bank_read[bank] = u_buf.g_bank[bank].u_bank.read;
    assign bank_addr[bank*6+:6] = u_buf.g_bank[bank].u_bank.addr;
    assign bank_busy[bank*64+:64] = u_buf.g_bank[bank].u_bank.busy_q;
  end

  logic watch_write;
  logic watch_read;
  logic watch_release;
  logic w_fire;
  logic w_output;
  logic watch_cover;

  assign watch_write = bank_write[watch_bank] && bank_addr[watch_bank*6+:6] == watch_addr;
  assign watch_read = bank_read[watch_bank] && bank_addr[watch_bank*6+:6] == watch_addr;
  assign watch_release = release_valid && release_row == watch_row && release_pos == watch_pos;
  assign w_fire = axi_wvalid && axi_wready;
  assign watch_cover = wcmd_valid && wcmd_row == watch_row &&
      POS_W'(watch_pos - wcmd_pos) <= POS_W'(wcmd_last_beat);

  // record beats pushed and not yet sent
  logic [2:0] record_q;

  assign w_output = w_fire && record_q == '0;

  // reads and output W beats are numbered alike
  logic [5:0] read_count_q;
  logic [5:0] w_count_q;
  logic [5:0] watch_number_q;
  logic watch_full_q;
  logic watch_cmd_q;
  logic watch_taken_q;
  logic watch_leaves;
  logic [5:0] in_flight;

  assign watch_leaves = w_output && watch_taken_q && w_count_q == watch_number_q;
  assign in_flight = read_count_q - w_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_count_q <= '0;
      w_count_q <= '0;
      record_q <= '0;
      watch_full_q <= 1'b0;
      watch_cmd_q <= 1'b0;
      watch_taken_q <= 1'b0;
      watch_number_q <= '0;
    end else begin
      read_count_q <= read_count_q + 6'(read);
      w_count_q <= w_count_q + 6'(w_output);
      record_q <= record_q + 3'(rec_push) - 3'(w_fire && record_q != '0);
      // a beat written in the cycle of a clear is dropped with the rest
      if (clear || watch_leaves) begin
        watch_full_q <= 1'b0;
      end else if (watch_write) begin
        watch_full_q <= 1'b1;
      end
      if (watch_cover) begin
        watch_cmd_q <= 1'b1;
      end else if (watch_read) begin
        watch_cmd_q <= 1'b0;
      end
      if (watch_read) begin
        watch_taken_q  <= 1'b1;
        watch_number_q <= read_count_q;
      end else if (watch_leaves) begin
        watch_taken_q <= 1'b0;
      end
    end
  end

  // commands in order, followed beat by beat on the read side
  logic [ROW_W-1:0] queue_row_q[16];
  logic [POS_W-1:0] queue_pos_q[16];
  logic [BW-1:0] queue_len_q[16];
  logic [4:0] queue_wr_q;
  logic [4:0] queue_rd_q;
  logic [BW-1:0] queue_beat_q;
  logic [7:0] last_q;
  logic [4:0] queue_count;
  logic head_last;

  assign queue_count = queue_wr_q - queue_rd_q;
  assign head_last = queue_beat_q == queue_len_q[queue_rd_q[3:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_q <= '0;
      queue_rd_q <= '0;
      queue_beat_q <= '0;
    end else begin
      if (wcmd_valid) begin
        queue_wr_q <= queue_wr_q + 1'b1;
      end
      if (read) begin
        queue_beat_q <= head_last ? '0 : queue_beat_q + 1'b1;
        if (head_last) queue_rd_q <= queue_rd_q + 1'b1;
      end
    end
    if (wcmd_valid) begin
      queue_row_q[queue_wr_q[3:0]] <= wcmd_row;
      queue_pos_q[queue_wr_q[3:0]] <= wcmd_pos;
      queue_len_q[queue_wr_q[3:0]] <= wcmd_last_beat;
    end
    if (read) begin
      last_q[read_count_q[2:0]] <= head_last;
    end
  end

  // neighbours: the scheduler, the record and the job start
  always_comb begin
    if (init_q) begin
      assume (!wcmd_valid && !rec_push && !clear);
    end else begin
      assume (watch_bank == watch_bank_q && watch_addr == watch_addr_q);

      // a command only with room, and a burst only once its beats are all written
      if (wcmd_valid) begin
        assume (u_w.cmd_in_ready && record_q == '0);
        if (watch_cover) assume (watch_full_q && !watch_cmd_q && !watch_taken_q);
      end

      // the record only after every output beat, and the start only once it is sent
      if (rec_push) assume (record_q <= 3'd1 && in_flight == '0 && !u_w.cmd_valid && !wcmd_valid && u_w.beat_in_ready);
      if (clear) assume (in_flight == '0 && !u_w.cmd_valid && !wcmd_valid && record_q == '0 && !watch_cmd_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      // 1: a slot takes a beat only once its previous beat has left on W
      if (watch_write) assert (!watch_full_q);
      if (watch_read) assert (watch_full_q && watch_cmd_q && !watch_taken_q);
      assert (watch_release == watch_leaves);
      assert (bank_busy[{watch_bank, watch_addr}] == watch_full_q);

      // 1: one W beat per read, reads in command order and burst order
      if (w_output) assert (in_flight != '0);
      assert (in_flight <= 6'd5);
      if (w_output) assert (axi_wlast == last_q[w_count_q[2:0]]);
      if (read) begin
        assert (queue_count != '0);
        assert (read_row == queue_row_q[queue_rd_q[3:0]]);
        assert (read_pos == POS_W'(queue_pos_q[queue_rd_q[3:0]] + queue_beat_q));
      end
    end
  end

  // reachability of the watched slot's whole round and its reuse
  logic [1:0] rounds_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rounds_q <= '0;
    end else if (watch_leaves && rounds_q != 2'd3) begin
      rounds_q <= rounds_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (watch_leaves && watch_release);
      cover (watch_write && rounds_q == 2'd1);
      cover (rounds_q == 2'd2 && record_q != '0);
      cover (watch_read && in_flight == 6'd3);
    end
  end

  // helper invariants that carry the induction
  logic [2:0] beat_count;
  logic [2:0] beat_rd;
  logic [3:0] cmd_count;
  logic [2:0] cmd_rd;
  logic [DW+2+SAT_W+ROW_W+POS_W-1:0] beat_entry[BEAT_DEPTH];
  logic [ROW_W+POS_W+BW-1:0] cmd_entry[CMD_DEPTH];
  logic watch_pending;

  assign beat_count = u_w.beat_count;
  assign beat_rd = u_w.u_beats.rd_ptr_q;
  assign cmd_count = u_w.cmd_count;
  assign cmd_rd = u_w.u_cmd.rd_ptr_q;

  for (genvar entry = 0; entry < BEAT_DEPTH; entry++) begin : g_beat
    assign beat_entry[entry] = u_w.u_beats.mem[entry];
  end

  for (genvar entry = 0; entry < CMD_DEPTH; entry++) begin : g_cmd
    assign cmd_entry[entry] = u_w.u_cmd.mem[entry];
  end

  always_comb begin
    if (rst_n) begin
      // the command queue is the design's own, and the read side is at its beat
      assert (cmd_count <= 4'(CMD_DEPTH) && beat_count <= 3'(BEAT_DEPTH));
      assert (queue_count == 5'(cmd_count));
      assert (queue_beat_q == u_w.beat_q);
      if (queue_count != '0) assert (queue_beat_q <= queue_len_q[queue_rd_q[3:0]]);
      if (queue_count == '0) assert (queue_beat_q == '0);
      for (int i = 0; i < CMD_DEPTH; i++) begin
        if (4'(i) < cmd_count) begin
          assert (cmd_entry[3'(cmd_rd + i)] ==
                  {queue_row_q[4'(queue_rd_q + i)], queue_pos_q[4'(queue_rd_q + i)],
                   queue_len_q[4'(queue_rd_q + i)]});
        end
      end

      // beats in flight: the FIFO, then the one read last cycle
      assert (record_q <= 3'd2);
      if (record_q != '0) assert (in_flight == '0 && !u_w.inflight_q && 3'(beat_count) == record_q);
      if (record_q == '0) assert (in_flight == 6'(beat_count) + 6'(u_w.inflight_q));
      for (int i = 0; i < BEAT_DEPTH; i++) begin
        if (3'(i) < beat_count && record_q != '0) begin
          assert (beat_entry[2'(beat_rd + i)][DW+1+SAT_W+ROW_W+POS_W]);
        end
        if (3'(i) < beat_count && record_q == '0) begin
          assert (!beat_entry[2'(beat_rd + i)][DW+1+SAT_W+ROW_W+POS_W]);
          assert (beat_entry[2'(beat_rd + i)][DW+SAT_W+ROW_W+POS_W] ==
                  last_q[3'(w_count_q + i)]);
          if (!(watch_taken_q && 6'(i) == 6'(watch_number_q - w_count_q))) begin
            assert (beat_entry[2'(beat_rd + i)][DW+:POS_W+ROW_W] != {watch_row, watch_pos});
          end
        end
      end
      if (u_w.inflight_q) begin
        assert (u_w.inflight_last_q == last_q[3'(read_count_q - 1'b1)]);
        if (!(watch_taken_q && watch_number_q == 6'(read_count_q - 1'b1))) begin
          assert ({u_w.inflight_row_q, u_w.inflight_pos_q} != {watch_row, watch_pos});
        end
      end
      if (watch_taken_q) begin
        assert (6'(watch_number_q - w_count_q) < in_flight);
        if (6'(watch_number_q - w_count_q) < 6'(beat_count)) begin
          assert (beat_entry[2'(beat_rd + watch_number_q - w_count_q)][DW+:POS_W+ROW_W] ==
                  {watch_row, watch_pos});
        end else begin
          assert (u_w.inflight_q && {u_w.inflight_row_q, u_w.inflight_pos_q} ==
                  {watch_row, watch_pos});
        end
      end

      // the watched slot is full while it waits for its command, its read or its W beat
      if (watch_cmd_q || watch_taken_q) assert (watch_full_q);
      assert (!(watch_cmd_q && watch_taken_q));

      // exactly the command that covers the watched slot is still to read it
      watch_pending = 1'b0;
      for (int i = 0; i < 16; i++) begin
        if (5'(i) < queue_count && queue_row_q[4'(queue_rd_q + i)] == watch_row &&
            POS_W'(watch_pos - queue_pos_q[4'(queue_rd_q + i)]) <=
            POS_W'(queue_len_q[4'(queue_rd_q + i)]) &&
            (i != 0 || POS_W'(watch_pos - queue_pos_q[queue_rd_q[3:0]]) >= POS_W'(queue_beat_q))) begin
          assert (!watch_pending);
          watch_pending = 1'b1;
        end
      end
      assert (watch_pending == watch_cmd_q);
    end
  end

endmodule
