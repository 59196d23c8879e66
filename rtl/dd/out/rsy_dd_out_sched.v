module rsy_dd_out_sched (
  clk,
  rst_n,
  job_start,
  job_stop,
  job_out_base,
  job_out_pitch,
  job_tout,
  job_c,
  job_desc_addr,
  burst_count,
  round_push,
  round_mask,
  rounds_empty,
  round_room,
  aw_room,
  wcmd_room,
  rec_start,
  axi_awvalid,
  axi_awready,
  axi_awid,
  axi_awaddr,
  axi_awlen,
  axi_awsize,
  axi_awburst,
  setup_valid,
  setup_row,
  setup_pos,
  cfg_run,
  cfg_nbeats,
  cfg_row_step,
  issue,
  aw_pending,
  aw_busy,
  wcmd_row,
  wcmd_pos,
  wcmd_last_beat,
  all_issued
);
  `include "rsy_dd_params.vh"

  localparam R = RSY_DD_R;
  localparam ROW_W = RSY_DD_ROW_W;
  localparam LOG2R = RSY_DD_LOG2R;
  localparam AW = RSY_DD_AXI_AW;
  localparam IDW = RSY_DD_AXI_IDW;
  localparam BB = RSY_DD_BURST_BEATS;
  localparam BW = RSY_DD_BURST_W;
  localparam LEN_W = RSY_DD_BURST_W + 1;
  localparam POS_W = RSY_DD_BURST_W + 1;
  localparam BEAT_SHIFT = RSY_DD_LOG2_BEAT_S16 + 1;
  localparam BA_W = AW - BEAT_SHIFT;
  localparam PB_W = RSY_DD_PITCH_W - BEAT_SHIFT;
  localparam NB_W = RSY_DD_LEN_W - RSY_DD_LOG2_BEAT_S16;
  localparam CNT_W = 6;
  localparam ROWS_W = 16;
  localparam SETUP_LOW = BA_W / 2;
  localparam ROUND_DEPTH = 2 * RSY_DD_OBUF_ROW_BEATS;
  localparam ROUND_AW = POS_W + 1;
  localparam [ROUND_AW:0] ROUND_ALMOST = ROUND_DEPTH - 1;
  localparam [LEN_W-1:0] BLOCK_BEATS = BB;
  localparam [ROW_W-1:0] LAST_ROW = {ROW_W{1'b1}};
  localparam [7:0] RECORD_LEN = RSY_DD_DESC_BEATS - 1;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire job_stop;
  input wire [AW-1:0] job_out_base;
  input wire [RSY_DD_PITCH_W-1:0] job_out_pitch;
  input wire [RSY_DD_LEN_W-1:0] job_tout;
  input wire [3:0] job_c;
  input wire [AW-1:0] job_desc_addr;
  input wire [R*CNT_W-1:0] burst_count;
  input wire round_push;
  input wire [R-1:0] round_mask;
  output wire rounds_empty;
  output wire round_room;
  input wire aw_room;
  input wire wcmd_room;
  input wire rec_start;
  output wire axi_awvalid;
  input wire axi_awready;
  output wire [IDW-1:0] axi_awid;
  output reg [AW-1:0] axi_awaddr;
  output reg [7:0] axi_awlen;
  output wire [2:0] axi_awsize;
  output wire [1:0] axi_awburst;
  output wire setup_valid;
  output wire [ROW_W-1:0] setup_row;
  output wire [POS_W-1:0] setup_pos;
  output reg cfg_run;
  output reg [NB_W-1:0] cfg_nbeats;
  output wire [POS_W-1:0] cfg_row_step;
  output wire issue;
  output wire aw_pending;
  output wire aw_busy;
  output wire [ROW_W-1:0] wcmd_row;
  output wire [POS_W-1:0] wcmd_pos;
  output wire [BW-1:0] wcmd_last_beat;
  output wire all_issued;

  // job set-up
  reg start_q;
  reg setup_busy_q;
  reg setup_high_q;
  reg setup_last_q;
  reg [SETUP_LOW:0] setup_low_q;
  reg [ROW_W-1:0] setup_row_q;
  reg [BA_W-1:0] setup_addr_q;
  reg [PB_W-1:0] pitch_q;
  reg [BA_W-1:0] row_step_q;
  reg [ROWS_W-1:0] rows_total_q;
  reg [ROWS_W-1:0] rows_issued_q;

  // next burst of every row, and the row's start in the next super-group
  reg [R*BA_W-1:0] next_addr_q;
  reg [R*BA_W-1:0] row_next_q;
  reg [R*NB_W-1:0] rest_q;
  reg [R*LEN_W-1:0] len_q;
  reg [R-1:0] last_q;
  reg [R*CNT_W-1:0] issued_q;
  reg [R-1:0] head_q;

  // burst on the address channel, committed in its first offered cycle
  reg cand_valid_q;
  reg cand_offered_q;
  reg cand_record_q;
  reg [ROW_W-1:0] cand_row_q;
  reg [BA_W-1:0] cand_next_q;
  reg [NB_W-1:0] cand_rest_q;
  reg [BW-1:0] cand_len_q;
  reg cand_last_q;

  // row update, then the row's start one super-group on
  reg u2_valid_q;
  reg [ROW_W-1:0] u2_row_q;
  reg [BA_W-1:0] u2_next_q;
  reg u2_carry_q;
  reg u2_advance_q;
  reg [BA_W-1:0] u2_row_next_q;
  reg [NB_W-1:0] u2_left_q;
  reg u3_valid_q;
  reg [ROW_W-1:0] u3_row_q;
  reg [BA_W-1:0] u3_row_next_q;

  reg [ROW_W-1:0] pick;
  reg [ROW_W-1:0] ranked;
  reg [R-1:0] avail;

  wire round_valid;
  wire [R-1:0] round_head;
  wire [ROUND_AW:0] round_count;
  wire round_in_ready;
  wire round_pop;
  wire ready;

  wire go;
  wire commit;
  wire drop;
  wire free;
  wire [BA_W-1:0] pick_next;
  wire [NB_W-1:0] pick_rest;
  wire [LEN_W-1:0] pick_len;
  wire pick_last;
  wire [BA_W-1:0] cand_row_next;
  wire [LEN_W-1:0] u2_room;
  wire u2_fits;
  wire [LEN_W-1:0] u2_len;
  wire [NB_W-1:0] u2_rest;
  wire [BA_W-BW-1:0] u2_high;

  integer row;

  assign axi_awid = RSY_DD_WRITE_ID;
  assign axi_awsize = RSY_DD_AXI_SIZE;
  assign axi_awburst = RSY_DD_BURST_INCR;

  assign setup_valid = setup_busy_q && !setup_high_q;
  assign setup_row = setup_row_q;
  assign setup_pos = setup_addr_q[POS_W-1:0];
  assign cfg_row_step = row_step_q[POS_W-1:0];
  assign all_issued = cfg_run && (rows_issued_q == rows_total_q);

  // rows whose bursts end on the same beat, in beat order
  rsy_fifo #(
    .WIDTH(R),
    .DEPTH(ROUND_DEPTH),
    .AW   (ROUND_AW)
  ) u_rounds (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (round_push),
    .in_ready (round_in_ready),
    .in_data  (round_mask),
    .out_valid(round_valid),
    .out_ready(round_pop),
    .out_data (round_head),
    .count    (round_count)
  );

  // the head round sits in a register, so the queue's read is off the issue path
  assign round_pop = round_valid && (job_stop || (head_q == {R{1'b0}}));
  assign rounds_empty = !round_valid && (head_q == {R{1'b0}});
  assign round_room = round_in_ready && (round_count != ROUND_ALMOST);

  // The round's rows go by bank row, then by bank, which ranks row r as r with bit 1
  // inverted where bit 2 is set. In row order some output pitches put the bursts of one
  // bank back to back, and its rows' writes then stall the network.
  always @(*) begin
    pick = {ROW_W{1'b0}};
    for (row = R - 1; row >= 0; row = row - 1) begin
      ranked = row[ROW_W-1:0] ^ {{(ROW_W - 2) {1'b0}}, row[2], 1'b0};
      if (head_q[ranked]) begin
        pick = ranked;
      end
    end
  end

  // rows whose next burst is whole in the buffer and whose row state is current
  always @(*) begin
    for (row = 0; row < R; row = row + 1) begin
      avail[row] = (burst_count[row*CNT_W+:CNT_W] != issued_q[row*CNT_W+:CNT_W]) &&
          !(cand_valid_q && !cand_record_q && (cand_row_q == row[ROW_W-1:0])) &&
          !(u2_valid_q && (u2_row_q == row[ROW_W-1:0]));
    end
  end

  assign ready = cfg_run && (head_q != {R{1'b0}}) && avail[pick];

  // a stop in the first cycle withdraws the burst before it is seen
  assign axi_awvalid = cand_valid_q && (cand_offered_q || cand_record_q || !job_stop);
  assign commit = axi_awvalid && !cand_offered_q && !cand_record_q;
  assign drop = cand_valid_q && !cand_offered_q && !cand_record_q && job_stop;
  assign free = !cand_valid_q || (axi_awvalid && axi_awready) || drop;

  // a burst loaded during a stop is withdrawn in its first cycle like any other
  assign go = ready && !all_issued && aw_room && wcmd_room && free;
  assign issue = commit;
  assign aw_pending = cand_valid_q && !cand_offered_q && !cand_record_q;
  assign aw_busy = go || rec_start || !free;

  assign pick_next = next_addr_q[pick*BA_W+:BA_W];
  assign pick_rest = rest_q[pick*NB_W+:NB_W];
  assign pick_len = len_q[pick*LEN_W+:LEN_W];
  assign pick_last = last_q[pick];

  assign wcmd_row = cand_row_q;
  assign wcmd_pos = cand_next_q[POS_W-1:0];
  assign wcmd_last_beat = cand_len_q - 1'b1;

  // address channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q   <= 1'b0;
      cand_offered_q <= 1'b0;
      cand_record_q  <= 1'b0;
    end else if (go) begin
      cand_valid_q   <= 1'b1;
      cand_offered_q <= 1'b0;
      cand_record_q  <= 1'b0;
    end else if (rec_start) begin
      cand_valid_q   <= 1'b1;
      cand_offered_q <= 1'b0;
      cand_record_q  <= 1'b1;
    end else if (free) begin
      cand_valid_q <= 1'b0;
    end else if (axi_awvalid) begin
      cand_offered_q <= 1'b1;
    end
  end

  // the burst's fields load in every free cycle, so that go drives only the
  // valid flags and not the wide enables
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_awaddr <= {AW{1'b0}};
      axi_awlen  <= 8'd0;
    end else if (free) begin
      axi_awaddr <= rec_start ? job_desc_addr : {pick_next, {BEAT_SHIFT{1'b0}}};
      axi_awlen  <= rec_start ? RECORD_LEN : {{(8 - LEN_W) {1'b0}}, pick_len - 1'b1};
    end
  end

  always @(posedge clk) begin
    if (free) begin
      cand_row_q  <= pick;
      cand_next_q <= pick_next;
      cand_rest_q <= pick_rest;
      cand_len_q  <= pick_len[BW-1:0];
      cand_last_q <= pick_last;
    end
  end

  // set-up walks the R rows of super-group 0, one every two cycles, and
  // splits the address step over those cycles to keep the carry chain short
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      setup_busy_q <= 1'b0;
      setup_high_q <= 1'b0;
      setup_last_q <= 1'b0;
      setup_row_q <= {ROW_W{1'b0}};
      setup_addr_q <= {BA_W{1'b0}};
      setup_low_q <= {(SETUP_LOW + 1) {1'b0}};
      pitch_q <= {PB_W{1'b0}};
      row_step_q <= {BA_W{1'b0}};
      rows_total_q <= {ROWS_W{1'b0}};
      cfg_nbeats <= {NB_W{1'b0}};
      cfg_run <= 1'b0;
    end else begin
      start_q <= job_start;

      // a start drops what is left of the previous job's set-up, its last row included
      setup_last_q <= !job_start && setup_valid && (setup_row_q == LAST_ROW);
      if (job_start) begin
        setup_busy_q <= 1'b0;
        setup_high_q <= 1'b0;
      end else if (start_q) begin
        setup_busy_q <= 1'b1;
        setup_row_q <= {ROW_W{1'b0}};
        setup_addr_q <= job_out_base[AW-1:BEAT_SHIFT];
        pitch_q <= job_out_pitch[RSY_DD_PITCH_W-1:BEAT_SHIFT];
        row_step_q <= {
          {(BA_W - PB_W - LOG2R) {1'b0}}, job_out_pitch[RSY_DD_PITCH_W-1:BEAT_SHIFT], {LOG2R{1'b0}}
        };
        rows_total_q <= {{(ROWS_W - 1) {1'b0}}, 1'b1} << job_c;
        cfg_nbeats <= job_tout[RSY_DD_LEN_W-1:RSY_DD_LOG2_BEAT_S16];
      end else if (setup_busy_q && !setup_high_q) begin
        setup_high_q <= 1'b1;
        setup_low_q  <= {1'b0, setup_addr_q[SETUP_LOW-1:0]} + {1'b0, pitch_q[SETUP_LOW-1:0]};
        if (setup_row_q == LAST_ROW) begin
          setup_busy_q <= 1'b0;
        end
      end else if (setup_busy_q) begin
        setup_high_q <= 1'b0;
        setup_row_q <= setup_row_q + 1'b1;
        setup_addr_q <= {
          setup_addr_q[BA_W-1:SETUP_LOW] + {{(BA_W - PB_W) {1'b0}}, pitch_q[PB_W-1:SETUP_LOW]} +
              {{(BA_W - SETUP_LOW - 1) {1'b0}}, setup_low_q[SETUP_LOW]},
          setup_low_q[SETUP_LOW-1:0]
        };
      end

      if (job_start) begin
        cfg_run <= 1'b0;
      end else if (setup_last_q) begin
        cfg_run <= 1'b1;
      end else if (rec_start) begin
        cfg_run <= 1'b0;
      end
    end
  end

  // issue bookkeeping
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= {(R * CNT_W) {1'b0}};
      head_q <= {R{1'b0}};
      rows_issued_q <= {ROWS_W{1'b0}};
    end else if (job_start) begin
      issued_q <= {(R * CNT_W) {1'b0}};
      head_q <= {R{1'b0}};
      rows_issued_q <= {ROWS_W{1'b0}};
    end else begin
      if (job_stop) begin
        head_q <= {R{1'b0}};
      end else if (head_q == {R{1'b0}}) begin
        head_q <= round_valid ? round_head : {R{1'b0}};
      end else if (go) begin
        head_q[pick] <= 1'b0;
      end
      if (commit) begin
        issued_q[cand_row_q*CNT_W+:CNT_W] <= issued_q[cand_row_q*CNT_W+:CNT_W] + 1'b1;
        if (cand_last_q) begin
          rows_issued_q <= rows_issued_q + 1'b1;
        end
      end
    end
  end

  // step to the next block, or to the row R rows on at a row's end.  Every
  // burst but a row's last runs to its block end, so the step only carries
  // into the block number, and that increment waits for the next stage.
  // The row's next start is read here and not at go, because it is written
  // in the cycle after the row leaves the update stage.
  assign cand_row_next = row_next_q[cand_row_q*BA_W+:BA_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u2_valid_q <= 1'b0;
      u3_valid_q <= 1'b0;
    end else begin
      u2_valid_q <= (commit || setup_valid) && !job_start;
      u3_valid_q <= u2_valid_q && u2_advance_q && !job_start;
    end
  end

  always @(posedge clk) begin
    if (setup_valid) begin
      u2_row_q <= setup_row_q;
      u2_next_q <= setup_addr_q;
      u2_carry_q <= 1'b0;
      u2_advance_q <= 1'b1;
      u2_row_next_q <= setup_addr_q;
      u2_left_q <= cfg_nbeats;
    end else if (commit) begin
      u2_row_q <= cand_row_q;
      u2_next_q <= cand_last_q ? cand_row_next : {cand_next_q[BA_W-1:BW], {BW{1'b0}}};
      u2_carry_q <= !cand_last_q;
      u2_advance_q <= cand_last_q;
      u2_row_next_q <= cand_row_next;
      u2_left_q <= cand_last_q ? cfg_nbeats : cand_rest_q;
    end
  end

  // length of the row's next burst, cut at the block end
  assign u2_room = BLOCK_BEATS - {1'b0, u2_next_q[BW-1:0]};
  assign u2_fits = (u2_left_q <= {{(NB_W - LEN_W) {1'b0}}, u2_room});
  assign u2_len  = u2_fits ? u2_left_q[LEN_W-1:0] : u2_room;
  assign u2_rest = u2_left_q - {{(NB_W - LEN_W) {1'b0}}, u2_room};
  assign u2_high = u2_next_q[BA_W-1:BW] + {{(BA_W - BW - 1) {1'b0}}, u2_carry_q};

  always @(posedge clk) begin
    if (u2_valid_q) begin
      next_addr_q[u2_row_q*BA_W+:BA_W] <= {u2_high, u2_next_q[BW-1:0]};
      rest_q[u2_row_q*NB_W+:NB_W] <= u2_rest;
      len_q[u2_row_q*LEN_W+:LEN_W] <= u2_len;
      last_q[u2_row_q] <= u2_fits;
    end
  end

  // the super-group step is added in a stage of its own
  always @(posedge clk) begin
    u3_row_q <= u2_row_q;
    u3_row_next_q <= u2_row_next_q + row_step_q;
  end

  always @(posedge clk) begin
    if (u3_valid_q) begin
      row_next_q[u3_row_q*BA_W+:BA_W] <= u3_row_next_q;
    end
  end

endmodule
