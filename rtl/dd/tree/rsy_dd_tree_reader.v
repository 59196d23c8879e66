module rsy_dd_tree_reader (
  clk,
  rst_n,
  job_start,
  run,
  cfg_narrow,
  cfg_window,
  stream_valid,
  stream_word,
  stream_lane,
  fill_valid,
  fill_slot,
  ring_grant,
  ring_data,
  advance,
  take,
  last,
  slot_free,
  ring_read,
  ring_addr,
  ready,
  pair
);
  `include "rsy_dd_params.vh"

  localparam DW = RSY_DD_AXI_DW;
  localparam BW = RSY_DD_BURST_W;
  localparam LW = RSY_DD_LANE_W;
  localparam AW = RSY_DD_RING_AW;
  localparam SLOTS = RSY_DD_RING_SLOTS;
  localparam SW = RSY_DD_SLOT_W;
  localparam LENW = RSY_DD_LEN_W;
  localparam XW = RSY_DD_SAMPLE_W;
  localparam LAST_WORD = RSY_DD_BURST_BEATS - 1;
  localparam WIDE_LAST = RSY_DD_BEAT_S16 - 1;
  localparam NARROW_LAST = 2 * RSY_DD_BEAT_S16 - 1;
  localparam BEAT_CYCLES = RSY_DD_BEAT_S16 / 2;

  // A write burst into the ring can hold the port for a whole burst, so the
  // beats held besides the one being read must outlast it plus the two
  // cycles of a read. At least four are held because at a stream boundary
  // the old stream's last two beats and the new stream's first two can all
  // be needed within three cycles.
  localparam REFUSAL_BEATS = 1 + (RSY_DD_BURST_BEATS + 2 + BEAT_CYCLES - 1) / BEAT_CYCLES;
  localparam BEATS = (REFUSAL_BEATS > 4) ? REFUSAL_BEATS : 4;
  localparam PW = (BEATS > 4) ? 3 : 2;
  localparam CW = PW + 1;
  localparam LAST_BEAT = BEATS - 1;
  localparam QUEUE = 8;
  localparam QW = 3;
  localparam EW = BW + LW;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire run;
  input wire cfg_narrow;
  input wire [LENW-1:0] cfg_window;
  input wire stream_valid;
  input wire [BW-1:0] stream_word;
  input wire [LW-1:0] stream_lane;
  input wire fill_valid;
  input wire [SW-1:0] fill_slot;
  input wire ring_grant;
  input wire [DW-1:0] ring_data;
  input wire advance;
  input wire take;
  input wire last;
  output reg slot_free;
  output wire ring_read;
  output wire [AW-1:0] ring_addr;
  output wire ready;
  output reg [2*XW-1:0] pair;

  // stream queue
  reg [EW-1:0] queue_q[0:QUEUE-1];
  reg [QW:0] queue_wr_q;
  reg [QW:0] queue_rd_q;

  // read side
  reg busy_q;
  reg [SW-1:0] slot_q;
  reg [BW-1:0] word_q;
  reg [LENW-1:0] left_q;
  reg [LW-1:0] lane_q;
  reg [SLOTS-1:0] filled_q;
  reg arrive_q;

  // beat buffer
  reg [DW-1:0] beat_q[0:BEATS-1];
  reg [LW-1:0] beat_lane_q[0:BEATS-1];
  reg [PW-1:0] write_q;
  reg [PW-1:0] head_q;
  reg [CW-1:0] avail_q;

  // consume side
  reg start_q;
  reg [LW-1:0] pos_q;

  wire queue_empty;
  wire [EW-1:0] queue_head;
  wire [BW-1:0] head_word;
  wire [LW-1:0] head_lane;
  wire load;
  wire [LENW-1:0] span;
  wire [LENW-1:0] beats;
  wire grant;
  wire leave;
  wire [SLOTS-1:0] fill_mask;
  wire [SLOTS-1:0] leave_mask;
  wire [PW-1:0] write_next;
  wire [PW-1:0] head_next;
  wire [DW-1:0] head_beat;
  wire [23:0] next_low;
  wire [LW-1:0] pos;
  wire straddle;
  wire [LW:0] pos_step;
  wire wrap;
  wire [LW-1:0] pos_next;
  wire pop;
  wire [LW-1:0] offset;
  wire [DW+23:0] bytes;
  wire [31:0] window;
  wire [XW-1:0] sample_even;
  wire [XW-1:0] sample_odd;

  // stream queue
  assign queue_empty = (queue_wr_q == queue_rd_q);
  assign queue_head = queue_q[queue_rd_q[QW-1:0]];
  assign head_word = queue_head[EW-1:LW];
  assign head_lane = queue_head[LW-1:0];
  assign load = run && !busy_q && !queue_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q <= {(QW + 1) {1'b0}};
      queue_rd_q <= {(QW + 1) {1'b0}};
    end else if (job_start) begin
      queue_wr_q <= {(QW + 1) {1'b0}};
      queue_rd_q <= {(QW + 1) {1'b0}};
    end else begin
      if (stream_valid) begin
        queue_wr_q <= queue_wr_q + 1'b1;
      end
      if (load) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (stream_valid) begin
      queue_q[queue_wr_q[QW-1:0]] <= {stream_word, stream_lane};
    end
  end

  // beats of a stream, from its start lane to the end of its window
  assign span = cfg_window + {{(LENW - LW) {1'b0}}, head_lane};
  assign beats = cfg_narrow ? (span >> (RSY_DD_LOG2_BEAT_S16 + 1)) :
      (span >> RSY_DD_LOG2_BEAT_S16);

  // The grant is combinational in the ring, so it is only registered here
  // and the read position moves in the next cycle, when no read is asked.
  assign ring_read = run && busy_q && !arrive_q && filled_q[slot_q] &&
      (avail_q != BEATS[CW-1:0]);
  assign ring_addr = {slot_q, word_q};
  assign grant = ring_read && ring_grant;
  assign leave = arrive_q &&
      ((word_q == LAST_WORD[BW-1:0]) || (left_q == {{(LENW - 1) {1'b0}}, 1'b1}));

  assign fill_mask = fill_valid ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << fill_slot) : {SLOTS{1'b0}};
  assign leave_mask = leave ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << slot_q) : {SLOTS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      slot_q <= {SW{1'b0}};
      word_q <= {BW{1'b0}};
      left_q <= {LENW{1'b0}};
      lane_q <= {LW{1'b0}};
      filled_q <= {SLOTS{1'b0}};
      arrive_q <= 1'b0;
      slot_free <= 1'b0;
    end else if (job_start) begin
      busy_q <= 1'b0;
      slot_q <= {SW{1'b0}};
      word_q <= {BW{1'b0}};
      left_q <= {LENW{1'b0}};
      filled_q <= {SLOTS{1'b0}};
      arrive_q <= 1'b0;
      slot_free <= 1'b0;
    end else begin
      filled_q <= (filled_q & ~leave_mask) | fill_mask;
      arrive_q <= grant;
      slot_free <= leave;
      if (load) begin
        busy_q <= 1'b1;
        word_q <= head_word;
        left_q <= beats;
        lane_q <= head_lane;
      end else if (arrive_q) begin
        word_q <= word_q + 1'b1;
        left_q <= left_q - 1'b1;
        if (left_q == {{(LENW - 1) {1'b0}}, 1'b1}) begin
          busy_q <= 1'b0;
        end
      end
      if (leave) begin
        slot_q <= slot_q + 1'b1;
      end
    end
  end

  // beat buffer, written straight from the ring
  assign write_next = (write_q == LAST_BEAT[PW-1:0]) ? {PW{1'b0}} : write_q + 1'b1;
  assign head_next = (head_q == LAST_BEAT[PW-1:0]) ? {PW{1'b0}} : head_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= {PW{1'b0}};
      head_q <= {PW{1'b0}};
      avail_q <= {CW{1'b0}};
    end else if (job_start) begin
      write_q <= {PW{1'b0}};
      head_q <= {PW{1'b0}};
      avail_q <= {CW{1'b0}};
    end else begin
      if (arrive_q) begin
        write_q <= write_next;
      end
      if (pop) begin
        head_q <= head_next;
      end
      avail_q <= avail_q + {{(CW - 1) {1'b0}}, arrive_q} - {{(CW - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (arrive_q) begin
      beat_q[write_q] <= ring_data;
      beat_lane_q[write_q] <= lane_q;
    end
  end

  // consume side
  assign head_beat = beat_q[head_q];
  assign next_low = beat_q[head_next][23:0];
  assign pos = start_q ? beat_lane_q[head_q] : pos_q;
  assign straddle = cfg_narrow ? (pos == NARROW_LAST[LW-1:0]) : (pos == WIDE_LAST[LW-1:0]);

  // the last pair holds one sample and the pad, so it never needs the next beat
  assign ready = (avail_q != {CW{1'b0}}) &&
      (!straddle || last || (avail_q > {{(CW - 1) {1'b0}}, 1'b1}));

  assign pos_step = {1'b0, pos} + {{(LW - 1) {1'b0}}, 2'd2};
  assign wrap = cfg_narrow ? pos_step[LW] : pos_step[LW-1];
  assign pos_next = cfg_narrow ? pos_step[LW-1:0] : {1'b0, pos_step[LW-2:0]};
  assign pop = take && (last || wrap);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b1;
      pos_q <= {LW{1'b0}};
    end else if (job_start) begin
      start_q <= 1'b1;
      pos_q <= {LW{1'b0}};
    end else if (take) begin
      start_q <= last;
      pos_q <= pos_next;
    end
  end

  // two samples from byte offset pos (narrow) or 2 * pos (wide)
  assign offset = cfg_narrow ? pos : {pos[LW-2:0], 1'b0};
  assign bytes = {next_low, head_beat};
  assign window = bytes[{1'b0, offset, 3'b000}+:32];
  assign sample_even = cfg_narrow ? {8'h00, window[7:0]} : window[15:0];
  assign sample_odd = last ? {XW{1'b0}} : cfg_narrow ? {8'h00, window[15:8]} : window[31:16];

  // drain bubbles enter the network as zeros
  always @(posedge clk) begin
    if (advance) begin
      pair <= take ? {sample_odd, sample_even} : {2 * XW{1'b0}};
    end
  end

endmodule
