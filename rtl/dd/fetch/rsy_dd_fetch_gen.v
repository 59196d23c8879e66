module rsy_dd_fetch_gen (
  clk,
  rst_n,
  job_start,
  job_go,
  walk_reserve,
  walk_write,
  walk_beat,
  walk_beats,
  walk_lane,
  gen_grant,
  slot_free,
  gen_room,
  gen_req,
  gen_key,
  gen_beat,
  gen_len,
  gen_slot,
  gen_first,
  gen_lane
);
  `include "rsy_dd_params.vh"

  localparam BEAT_SHIFT = RSY_DD_LOG2_BEAT_S16 + 1;
  localparam BA_W = RSY_DD_AXI_AW - BEAT_SHIFT;
  localparam NB_W = RSY_DD_LEN_W + 2 - BEAT_SHIFT;
  localparam BW = RSY_DD_BURST_W;
  localparam LW = RSY_DD_LANE_W;
  localparam SW = RSY_DD_SLOT_W;
  localparam ENTRY_W = BA_W + NB_W + LW;
  localparam DEPTH = 2;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire job_go;
  input wire walk_reserve;
  input wire walk_write;
  input wire [BA_W-1:0] walk_beat;
  input wire [NB_W-1:0] walk_beats;
  input wire [LW-1:0] walk_lane;
  input wire gen_grant;
  input wire slot_free;
  output wire gen_room;
  output wire gen_req;
  output wire [3:0] gen_key;
  output wire [BA_W-1:0] gen_beat;
  output wire [BW:0] gen_len;
  output wire [SW-1:0] gen_slot;
  output wire gen_first;
  output wire [LW-1:0] gen_lane;

  // stream queue
  reg [ENTRY_W-1:0] queue_q[0:DEPTH-1];
  reg [1:0] wr_ptr_q;
  reg [1:0] rd_ptr_q;
  reg [1:0] reserved_q;

  // stream being issued
  reg active_q;
  reg first_q;
  reg [BA_W-1:0] beat_q;
  reg [NB_W-1:0] left_q;
  reg [LW-1:0] lane_q;

  // ring slots
  reg [SW-1:0] slot_q;
  reg [3:0] free_q;

  wire queued;
  wire [ENTRY_W-1:0] head;
  wire [BW:0] to_end;
  wire last_burst;
  wire load;

  assign queued = (wr_ptr_q != rd_ptr_q);
  assign head = queue_q[rd_ptr_q[0]];
  assign gen_room = (reserved_q < DEPTH[1:0]);

  // a burst runs to the end of its 512-byte block or of its stream
  assign to_end = RSY_DD_BURST_BEATS[BW:0] - {1'b0, beat_q[BW-1:0]};
  assign last_burst = (left_q <= {{(NB_W - BW - 1) {1'b0}}, to_end});
  assign gen_len = last_burst ? left_q[BW:0] : to_end;

  assign gen_req = active_q && (free_q != 4'd0) && job_go;
  assign gen_key = RSY_DD_RING_SLOTS[3:0] - free_q;
  assign gen_beat = beat_q;
  assign gen_slot = slot_q;
  assign gen_first = first_q;
  assign gen_lane = lane_q;

  assign load = queued && (!active_q || (gen_grant && last_burst));

  // queue pointers and reservations
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q   <= 2'd0;
      rd_ptr_q   <= 2'd0;
      reserved_q <= 2'd0;
    end else if (job_start) begin
      wr_ptr_q   <= 2'd0;
      rd_ptr_q   <= 2'd0;
      reserved_q <= 2'd0;
    end else begin
      if (walk_write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (load) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (walk_reserve && !load) begin
        reserved_q <= reserved_q + 1'b1;
      end else if (load && !walk_reserve) begin
        reserved_q <= reserved_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (walk_write) begin
      queue_q[wr_ptr_q[0]] <= {walk_beat, walk_beats, walk_lane};
    end
  end

  // active stream
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      first_q  <= 1'b0;
      beat_q   <= {BA_W{1'b0}};
      left_q   <= {NB_W{1'b0}};
      lane_q   <= {LW{1'b0}};
    end else if (job_start) begin
      active_q <= 1'b0;
      first_q  <= 1'b0;
    end else if (load) begin
      active_q <= 1'b1;
      first_q  <= 1'b1;
      {beat_q, left_q, lane_q} <= head;
    end else if (gen_grant) begin
      first_q <= 1'b0;
      if (last_burst) begin
        active_q <= 1'b0;
      end else begin
        // every burst after the first starts on a block boundary
        beat_q <= {beat_q[BA_W-1:BW] + 1'b1, {BW{1'b0}}};
        left_q <= left_q - {{(NB_W - BW - 1) {1'b0}}, to_end};
      end
    end
  end

  // slots are taken in order and freed by the reader in the same order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= {SW{1'b0}};
      free_q <= RSY_DD_RING_SLOTS[3:0];
    end else if (job_start) begin
      slot_q <= {SW{1'b0}};
      free_q <= RSY_DD_RING_SLOTS[3:0];
    end else begin
      if (gen_grant) begin
        slot_q <= slot_q + 1'b1;
      end
      if (gen_grant && !slot_free) begin
        free_q <= free_q - 1'b1;
      end else if (slot_free && !gen_grant) begin
        free_q <= free_q + 1'b1;
      end
    end
  end

endmodule
