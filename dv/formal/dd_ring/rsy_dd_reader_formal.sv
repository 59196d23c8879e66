module rsy_dd_reader_formal (
  input logic clk,
  input logic job_start,
  input logic run,
  input logic narrow,
  input logic [24:0] window,
  input logic stream_valid,
  input logic [3:0] stream_word,
  input logic [4:0] stream_lane,
  input logic give,
  input logic fill_valid,
  input logic [2:0] fill_slot,
  input logic ring_grant,
  input logic advance,
  input logic take,
  input logic last
);
  logic init_q = 1'b1;
  logic rst_n;

  logic slot_free;
  logic ring_read;
  logic [6:0] ring_addr;
  logic ready;
  logic [31:0] pair;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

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

  // the fetch side: slots given to bursts in order from the oldest, each filled at most
  // once by its burst
  logic [2:0] oldest_q;
  logic [3:0] owned_q;
  logic [7:0] filled_q;
  logic [3:0] streams_q;
  logic [2:0] next;

  assign next = oldest_q + owned_q[2:0];

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      oldest_q <= '0;
      owned_q <= '0;
      filled_q <= '0;
      streams_q <= '0;
    end else begin
      if (slot_free) begin
        oldest_q <= oldest_q + 3'd1;
        filled_q[oldest_q] <= 1'b0;
      end
      if (fill_valid) filled_q[fill_slot] <= 1'b1;
      owned_q <= owned_q + 4'(give) - 4'(slot_free);
      streams_q <= streams_q + 4'(stream_valid) - 4'(u_reader.load);
    end
  end

  always_comb begin
    assume (rst_n == !init_q);

    // fetch: a slot is given only while the ring has a free one, and at most eight
    // streams wait
    if (give) assume (owned_q < 4'd8);
    if (stream_valid) assume (streams_q < 4'd8);

    // return unit: a fill only of a slot given and not yet filled
    if (fill_valid) begin
      assume (3'(fill_slot - oldest_q) < owned_q[2:0] || owned_q == 4'd8);
      assume (!filled_q[fill_slot]);
    end

    // job control: nothing arrives in the start cycle, and the window holds for the job
    if (job_start) assume (!fill_valid && !stream_valid && !give);
  end

  // properties
  always_comb begin
    if (rst_n) begin
      // a slot is freed in order, only once its burst has landed
      if (slot_free) assert (owned_q != 4'd0 && filled_q[oldest_q]);

      // reads only of the oldest slot, once its burst has landed
      if (ring_read) assert (ring_addr[6:4] == oldest_q + 3'(slot_free) && filled_q[ring_addr[6:4]]);
    end
  end

  // induction helpers
  always_comb begin
    if (rst_n) begin
      assert (owned_q <= 4'd8);
      assert (u_reader.slot_q == oldest_q + 3'(slot_free));
      for (int slot = 0; slot < 8; slot++) begin
        if (slot_free && 3'(slot) == oldest_q) begin
          assert (!u_reader.filled_q[slot]);
        end else begin
          assert (u_reader.filled_q[slot] == filled_q[slot]);
        end
        if (filled_q[slot]) assert (3'(3'(slot) - oldest_q) < owned_q[2:0] || owned_q == 4'd8);
      end
      if (u_reader.arrive_q) assert (filled_q[u_reader.slot_q] && !slot_free);
      if (slot_free) assert (!u_reader.arrive_q);
      assert (4'(u_reader.queue_wr_q - u_reader.queue_rd_q) == streams_q && streams_q <= 4'd8);
    end
  end

  // reachability: a slot left and filled again on the next lap
  logic [3:0] laps_q = '0;

  always_ff @(posedge clk) begin
    if (slot_free && laps_q != 4'd15) laps_q <= laps_q + 4'd1;
  end

  always_comb begin
    if (rst_n) begin
      cover (laps_q == 4'd9 && ring_read);
    end
  end
endmodule
