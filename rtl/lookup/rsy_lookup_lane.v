module rsy_lookup_lane (
  clk,
  rst_n,
  job_start,
  job_nbins,
  job_end,
  entry_pop,
  ring_alloc,
  ring_landed,
  ring_first,
  ring_rdptr,
  ring_release,
  rd_valid,
  rd_word,
  rd_grant,
  rd_dvalid,
  rd_data,
  entry_data,
  entry_count,
  lane_ready
);
  `include "rsy_params.vh"

  parameter HARMONIC = 1;
  parameter DEPTH = 8;
  parameter DEPTH_W = 3;

  localparam F = RSY_LOG2H;
  localparam PW = RSY_P_W;
  localparam ENTRY_W = 2 * PW + F;
  localparam WORD_NUM_W = RSY_NBINS_W - 4;
  localparam [F:0] STEP = HARMONIC[F:0];
  // only lane H walks one bin per output bin, so only it reaches the last bin
  localparam TOP_LANE = (HARMONIC == RSY_H);

  localparam [1:0] ST_DRAIN = 2'd0;
  localparam [1:0] ST_READY = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire [RSY_NBINS_W-1:0] job_nbins;
  input wire job_end;
  input wire entry_pop;
  input wire [RSY_RING_SLOTS-1:0] ring_alloc;
  input wire [RSY_RING_SLOTS-1:0] ring_landed;
  input wire [RSY_RING_SLOTS-1:0] ring_first;
  input wire [RSY_SLOT_W-1:0] ring_rdptr;
  output wire ring_release;
  output wire rd_valid;
  output wire [RSY_RING_WORD_W-1:0] rd_word;
  input wire rd_grant;
  input wire rd_dvalid;
  input wire [RSY_RAM_DW-1:0] rd_data;
  output wire [ENTRY_W-1:0] entry_data;
  output wire [DEPTH_W:0] entry_count;
  output wire lane_ready;

  reg [1:0] state_q;
  reg own_q;
  reg release_q;
  reg release_d_q;
  reg [1:0] release_pending_q;

  // walker, with the bin index kept modulo one ring slot
  reg [6:0] index_q;
  reg [F-1:0] frac_q;

  // fetch
  reg [2:0] fetch_word_q;
  reg [RSY_SLOT_W-1:0] fetch_slot_q;
  reg fetch_in_first_q;
  reg slot_ready_q;
  reg [1:0] ahead_q;
  reg rd_valid_q;
  reg [RSY_RING_WORD_W-1:0] rd_word_q;
  reg inflight_q;
  reg inflight_parity_q;

  // two-word window, held by word parity so that bin i sits at i mod 32
  reg [1:0] win_valid_q;
  reg [RSY_RAM_DW-1:0] win_even_q;
  reg [RSY_RAM_DW-1:0] win_odd_q;

  // oldest slot of the ring
  wire [RSY_SLOT_W-1:0] head_slot;
  wire head_alloc;
  wire head_landed;
  wire head_first;

  assign head_slot   = ring_rdptr;
  assign head_alloc  = ring_alloc[head_slot];
  assign head_landed = ring_landed[head_slot];
  assign head_first  = ring_first[head_slot];

  wire running;
  wire starting;
  wire holdoff;
  wire bins_done;
  wire bins_final;
  wire fetch_done;
  wire [3:0] in_word;
  wire clamp;
  wire need_next;
  wire words_ok;
  wire fifo_ready;
  wire push;
  wire [F:0] frac_sum;
  wire carry;
  wire slide;
  wire slot_cross;

  assign running = (state_q == ST_RUN);
  assign starting = (state_q == ST_READY) && job_start;
  assign holdoff = release_q || release_d_q;
  assign in_word = index_q[3:0];

  // the bin after the spectrum end is never waited for
  assign clamp = TOP_LANE && bins_final && (in_word == 4'hf);
  assign need_next = (in_word == 4'hf) && !clamp;
  assign words_ok = win_valid_q[index_q[4]] && (!need_next || win_valid_q[!index_q[4]]);
  assign push = running && !bins_done && words_ok && fifo_ready;

  assign frac_sum = {1'b0, frac_q} + STEP;
  assign carry = frac_sum[F];
  // the walk never steps past its final bin, whose slot the drain releases
  assign slide = push && carry && (in_word == 4'hf) && !bins_final;
  assign slot_cross = slide && (index_q[6:4] == 3'h7);

  rsy_lookup_count #(
    .WIDTH(RSY_NBINS_W)
  ) u_bins_left (
    .clk  (clk),
    .rst_n(rst_n),
    .load (starting),
    .value(job_nbins),
    .dec  (push),
    .zero (bins_done),
    .one  (bins_final)
  );

  // bracketing bins
  wire [4:0] next_pos;
  wire [RSY_RAM_DW-1:0] word_low;
  wire [RSY_RAM_DW-1:0] word_high;
  wire [PW-1:0] power_low;
  wire [PW-1:0] power_high;

  assign next_pos   = index_q[4:0] + 5'd1;
  assign word_low   = index_q[4] ? win_odd_q : win_even_q;
  assign word_high  = next_pos[4] ? win_odd_q : win_even_q;
  assign power_low  = word_low[in_word*PW+:PW];
  assign power_high = clamp ? power_low : word_high[next_pos[3:0]*PW+:PW];

  // walker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= 7'd0;
      frac_q  <= {F{1'b0}};
    end else if (starting) begin
      index_q <= 7'd0;
      frac_q  <= {F{1'b0}};
    end else if (push) begin
      index_q <= index_q + {6'd0, carry};
      frac_q  <= frac_sum[F-1:0];
    end
  end

  // fetch
  // a word is asked for only while no request is pending, which keeps the
  // grant off the counters (one word in two cycles is far above need).
  // A slot whose first flag disagrees with its place in the job belongs to
  // the next job. Only this lane releases the slot it reads from, so the
  // registered slot state cannot go stale.
  wire slot_ok;
  wire can_fetch;
  wire fetch;
  wire slot_advance;

  assign slot_ok = ring_alloc[fetch_slot_q] && ring_landed[fetch_slot_q] &&
      (ring_first[fetch_slot_q] == fetch_in_first_q);
  assign can_fetch = running && !job_end && !fetch_done && (ahead_q != 2'd2) && slot_ready_q;
  assign fetch = !rd_valid_q && can_fetch;
  assign slot_advance = fetch && (fetch_word_q == 3'h7);

  // verilator lint_off PINCONNECTEMPTY
  // only the zero state of the fetch count is used
  rsy_lookup_count #(
    .WIDTH(WORD_NUM_W)
  ) u_fetch_left (
    .clk  (clk),
    .rst_n(rst_n),
    .load (starting),
    .value(job_nbins[RSY_NBINS_W-1:4]),
    .dec  (fetch),
    .zero (fetch_done),
    .one  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_word_q <= 3'd0;
      fetch_slot_q <= {RSY_SLOT_W{1'b0}};
      fetch_in_first_q <= 1'b0;
      slot_ready_q <= 1'b0;
      ahead_q <= 2'd0;
      rd_valid_q <= 1'b0;
      rd_word_q <= {RSY_RING_WORD_W{1'b0}};
      inflight_q <= 1'b0;
      inflight_parity_q <= 1'b0;
    end else begin
      inflight_q <= running && !job_end && rd_valid_q && rd_grant;
      inflight_parity_q <= rd_word_q[0];
      slot_ready_q <= running && !job_end && !slot_advance && slot_ok;

      if (starting) begin
        fetch_word_q <= 3'd0;
        fetch_slot_q <= head_slot;
        fetch_in_first_q <= 1'b1;
        ahead_q <= 2'd0;
        rd_valid_q <= 1'b0;
      end else if (!running || job_end) begin
        rd_valid_q <= 1'b0;
      end else begin
        if (fetch) begin
          rd_valid_q <= 1'b1;
          rd_word_q <= {fetch_slot_q, fetch_word_q};
          fetch_word_q <= fetch_word_q + 1'b1;
          if (slot_advance) begin
            fetch_slot_q <= fetch_slot_q + 1'b1;
            fetch_in_first_q <= 1'b0;
          end
        end else if (rd_grant) begin
          rd_valid_q <= 1'b0;
        end
        ahead_q <= ahead_q + {1'b0, fetch} - {1'b0, slide};
      end
    end
  end

  // window
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_q <= 2'b00;
    end else if (!running || job_end) begin
      win_valid_q <= 2'b00;
    end else begin
      if (slide) begin
        win_valid_q[index_q[4]] <= 1'b0;
      end
      if (inflight_q && rd_dvalid) begin
        win_valid_q[inflight_parity_q] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (inflight_q && rd_dvalid && !inflight_parity_q) begin
      win_even_q <= rd_data;
    end
    if (inflight_q && rd_dvalid && inflight_parity_q) begin
      win_odd_q <= rd_data;
    end
  end

  // job boundaries and slot release
  // two quiet cycles follow every release, so that each decision sees the
  // read pointer that the previous release produced
  wire drain_release;
  wire run_release;

  assign drain_release = (state_q == ST_DRAIN) && !holdoff && head_alloc && head_landed &&
      (own_q || !head_first);
  assign run_release = running && !job_end && !holdoff && (release_pending_q != 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_DRAIN;
      own_q <= 1'b0;
      release_q <= 1'b0;
      release_d_q <= 1'b0;
      release_pending_q <= 2'd0;
    end else begin
      release_q   <= drain_release || run_release;
      release_d_q <= release_q;

      case (state_q)
        ST_DRAIN: begin
          if (drain_release) begin
            own_q <= 1'b0;
          end else if (!holdoff && head_alloc && head_first && !own_q) begin
            state_q <= ST_READY;
          end
        end
        ST_READY: begin
          if (job_start) begin
            state_q <= ST_RUN;
            release_pending_q <= 2'd0;
          end
        end
        default: begin
          if (job_end) begin
            state_q <= ST_DRAIN;
            own_q <= 1'b1;
            release_pending_q <= 2'd0;
          end else begin
            release_pending_q <= release_pending_q + {1'b0, slot_cross} - {1'b0, run_release};
          end
        end
      endcase
    end
  end

  // entries, flushed by popping once the job has ended
  wire fifo_pop;
  wire entry_valid;

  assign fifo_pop = entry_pop || !running;

  rsy_fifo #(
    .WIDTH(ENTRY_W),
    .DEPTH(DEPTH),
    .AW   (DEPTH_W)
  ) u_entries (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (push),
    .in_ready (fifo_ready),
    .in_data  ({power_high, power_low, frac_q}),
    .out_valid(entry_valid),
    .out_ready(fifo_pop),
    .out_data (entry_data),
    .count    (entry_count)
  );

  assign ring_release = release_q;
  assign rd_valid = rd_valid_q;
  assign rd_word = rd_word_q;
  assign lane_ready = (state_q == ST_READY) && !entry_valid;

endmodule
