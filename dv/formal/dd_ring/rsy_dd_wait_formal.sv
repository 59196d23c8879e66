module rsy_dd_wait_formal (
  input logic clk,
  input logic job_start,
  input logic narrow,
  input logic [24:0] window,
  input logic reserve,
  input logic [34:0] walk_beat,
  input logic [4:0] walk_lane,
  input logic grant,
  input logic issue,
  input logic fill_valid,
  input logic [2:0] fill_slot,
  input logic run,
  input logic ring_grant,
  input logic advance,
  input logic take,
  input logic last
);
  localparam int DEPTH = 4;
  localparam int PATH = 3;

  logic init_q = 1'b1;
  logic rst_n;

  // generator
  logic walk_write;
  logic [21:0] walk_beats;
  logic gen_room;
  logic gen_req;
  logic [3:0] gen_key;
  logic [34:0] gen_beat;
  logic [4:0] gen_len;
  logic [2:0] gen_slot;
  logic gen_first;
  logic [4:0] gen_lane;
  logic slot_free;

  // reader
  logic stream_valid;
  logic [3:0] stream_word;
  logic [4:0] stream_lane;
  logic ring_read;
  logic [6:0] ring_addr;
  logic ready;
  logic [31:0] pair;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  rsy_dd_fetch_gen u_gen (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_start   (job_start),
    .job_go      (1'b1),
    .walk_reserve(reserve),
    .walk_write  (walk_write),
    .walk_beat   (walk_beat),
    .walk_beats  (walk_beats),
    .walk_lane   (walk_lane),
    .gen_grant   (grant),
    .slot_free   (slot_free),
    .gen_room    (gen_room),
    .gen_req     (gen_req),
    .gen_key     (gen_key),
    .gen_beat    (gen_beat),
    .gen_len     (gen_len),
    .gen_slot    (gen_slot),
    .gen_first   (gen_first),
    .gen_lane    (gen_lane)
  );

  rsy_dd_tree_reader u_reader (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_start   (job_start),
    .run         (run),
    .cfg_narrow  (narrow),
    .cfg_window  (window),
    .stream_valid(stream_valid),
    .stream_word (stream_word),
    .stream_lane (stream_lane),
    .fill_valid  (fill_valid),
    .fill_slot   (fill_slot),
    .ring_grant  (ring_grant),
    .ring_data   (256'd0),
    .advance     (advance),
    .take        (take),
    .last        (last),
    .slot_free   (slot_free),
    .ring_read   (ring_read),
    .ring_addr   (ring_addr),
    .ready       (ready),
    .pair        (pair)
  );

  // walker: a reserved row is written four cycles later, with the beat count the reader
  // works out for the same window and lane
  logic [DEPTH-1:0] reserve_q;
  logic [24:0] span;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) reserve_q <= '0;
    else reserve_q <= {reserve_q[DEPTH-2:0], reserve};
  end

  assign walk_write = reserve_q[DEPTH-1];
  assign span = window + 25'(walk_lane);
  assign walk_beats = narrow ? 22'(span >> 5) : 22'(span >> 4);

  // fill arbiter and AR channel: granted bursts wait in order, at most three, and the first
  // burst of a stream is announced when it is issued
  logic [2:0] path_slot_q[PATH];
  logic path_first_q[PATH];
  logic [3:0] path_word_q[PATH];
  logic [4:0] path_lane_q[PATH];
  logic [1:0] path_count_q;
  logic [7:0] outstanding_q;

  assign stream_valid = issue && path_first_q[0];
  assign stream_word = path_word_q[0];
  assign stream_lane = path_lane_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      path_count_q <= '0;
      outstanding_q <= '0;
    end else begin
      logic [1:0] count;
      count = path_count_q;
      if (issue) begin
        outstanding_q[path_slot_q[0]] <= 1'b1;
        for (int entry = 0; entry < PATH - 1; entry++) begin
          path_slot_q[entry] <= path_slot_q[entry+1];
          path_first_q[entry] <= path_first_q[entry+1];
          path_word_q[entry] <= path_word_q[entry+1];
          path_lane_q[entry] <= path_lane_q[entry+1];
        end
        count = count - 2'd1;
      end
      if (grant) begin
        path_slot_q[count] <= gen_slot;
        path_first_q[count] <= gen_first;
        path_word_q[count] <= gen_beat[3:0];
        path_lane_q[count] <= gen_lane;
        count = count + 2'd1;
      end
      path_count_q <= count;
      if (fill_valid) outstanding_q[fill_slot] <= 1'b0;
    end
  end

  // environment
  logic [24:0] window_q;
  logic narrow_q;

  always_ff @(posedge clk) begin
    window_q <= window;
    narrow_q <= narrow;
  end

  always_comb begin
    assume (rst_n == !init_q);

    // job constants: the window holds T_out + 2^k - 1 samples and the pad of a beat
    if (!init_q) assume (window == window_q && narrow == narrow_q);
    assume (window >= (narrow ? 25'd64 : 25'd32) && window[24:12] == '0);
    if (job_start) assume (!reserve && !grant && !issue && !fill_valid && !take);

    // walker: a row only into room, with its first sample inside the beat
    if (reserve) assume (gen_room);
    if (!narrow) assume (walk_lane[4] == 1'b0);

    // fill arbiter: a grant only on a request, AR channel: the oldest burst first
    if (grant) assume (gen_req && (path_count_q < 2'(PATH) || issue));
    if (issue) assume (path_count_q != 2'd0);

    // return unit: a fill only of an issued burst
    if (fill_valid) assume (outstanding_q[fill_slot]);

    // network: a sample taken only from a ready row
    if (take) assume (ready && run);
  end

  // the lockstep wait: a row inside a stream that has no sample either reads a landed
  // slot, has a beat arriving, has the slot it reads given to a burst on its way or
  // outstanding, or its generator requests that burst
  logic in_path;

  always_comb begin
    in_path = outstanding_q[u_reader.slot_q];
    for (int entry = 0; entry < PATH; entry++) begin
      if (2'(entry) < path_count_q && path_slot_q[entry] == u_reader.slot_q) in_path = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (run && !ready && u_reader.busy_q) begin
        assert (u_reader.arrive_q || ring_read || in_path || gen_req);
      end
    end
  end

  // reachability: a row waits on a burst still to be requested, then on one outstanding
  always_comb begin
    if (rst_n) begin
      cover (run && !ready && u_reader.busy_q && gen_req && !in_path && u_reader.slot_q == 3'd2);
      cover (run && !ready && u_reader.busy_q && in_path && !gen_req && u_reader.slot_q == 3'd3);
    end
  end
endmodule
