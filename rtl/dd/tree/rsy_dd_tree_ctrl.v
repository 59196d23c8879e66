module rsy_dd_tree_ctrl (
  clk,
  rst_n,
  job_start,
  job_active,
  job_invalid,
  job_stop,
  job_c,
  job_k,
  job_tout,
  job_narrow,
  job_shift,
  rows_ready,
  net_valid,
  out_pop,
  out_stall,
  run,
  cfg_narrow,
  cfg_window,
  cfg_k,
  cfg_shift,
  advance,
  take,
  last,
  feed_valid,
  push,
  push_keep,
  tree_wait_ring,
  tree_wait_out
);
  `include "rsy_dd_params.vh"

  localparam R = RSY_DD_R;
  localparam LENW = RSY_DD_LEN_W;
  localparam KW = RSY_DD_K_W;
  localparam HW = RSY_DD_SHIFT_W;
  localparam GW = RSY_DD_C_LOG2_MAX - RSY_DD_LOG2R;

  // The step stages delay the stream by R/2 pairs in all, so the first R/2
  // pairs out of the network belong to no position and R/2 zero pairs are
  // fed after the last super-group to push its tail out.
  localparam LAG = R / 2;
  localparam LAGW = RSY_DD_LOG2R;

  // credits cover the buffer's eight entries and its head register
  localparam CREDITS = 9;
  localparam CRW = 4;

  input wire clk;
  input wire rst_n;
  input wire job_start;
  input wire job_active;
  input wire job_invalid;
  input wire job_stop;
  input wire [3:0] job_c;
  input wire [KW-1:0] job_k;
  input wire [LENW-1:0] job_tout;
  input wire job_narrow;
  input wire [HW-1:0] job_shift;
  input wire [R-1:0] rows_ready;
  input wire net_valid;
  input wire out_pop;
  input wire out_stall;
  output wire run;
  output reg cfg_narrow;
  output reg [LENW-1:0] cfg_window;
  output reg [KW-1:0] cfg_k;
  output reg [HW-1:0] cfg_shift;
  output wire advance;
  output wire take;
  output reg last;
  output reg feed_valid;
  output wire push;
  output wire push_keep;
  output reg tree_wait_ring;
  output reg tree_wait_out;

  // job setup
  reg [1:0] setup_q;
  reg ready_q;
  reg run_q;
  reg [3:0] cfg_c_q;
  reg [LENW-1:0] cfg_tout_q;
  reg [LENW-1:0] pair_last_q;
  reg [LENW-1:0] keep_pairs_q;

  // feed side
  reg feeding_q;
  reg draining_q;
  reg [LENW-1:0] pairs_left_q;
  reg [GW-1:0] groups_left_q;
  reg [LAGW-1:0] drain_left_q;
  reg [LAGW:0] prime_left_q;
  reg [CRW-1:0] credit_q;

  // push side
  reg [LAGW:0] skip_left_q;
  reg [LENW-1:0] push_pair_q;

  wire [4:0] span;
  wire [LENW-1:0] beat_samples;
  wire [LENW-1:0] pair_last;
  wire [3:0] group_bits;
  wire room;
  wire all_ready;
  wire bubble;
  wire counted;

  // the job inputs are registered before they gate the readers and the network
  assign run = run_q && !job_stop && !job_start;

  // fields are copied the cycle after job_start, and the derived lengths one cycle later
  assign span = 5'd1 << cfg_k;
  assign beat_samples = cfg_narrow ? 2 * RSY_DD_BEAT_S16 : RSY_DD_BEAT_S16;
  assign pair_last = {1'b0, cfg_tout_q[LENW-1:1]} + {{(LENW - 4) {1'b0}}, span[4:1]} -
      {{(LENW - 1) {1'b0}}, 1'b1};
  assign group_bits = (cfg_c_q > RSY_DD_LOG2R) ? (cfg_c_q - RSY_DD_LOG2R) : 4'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= 2'b00;
      ready_q <= 1'b0;
      run_q <= 1'b0;
      cfg_c_q <= 4'd0;
      cfg_tout_q <= {LENW{1'b0}};
      cfg_k <= {KW{1'b0}};
      cfg_shift <= {HW{1'b0}};
      cfg_narrow <= 1'b0;
      cfg_window <= {LENW{1'b0}};
      pair_last_q <= {LENW{1'b0}};
      keep_pairs_q <= {LENW{1'b0}};
    end else begin
      setup_q <= {setup_q[0], job_start};
      run_q <= job_active && !job_invalid && !job_stop && ready_q && !job_start;
      if (job_start) begin
        ready_q <= 1'b0;
      end else if (setup_q[1]) begin
        ready_q <= 1'b1;
      end
      if (setup_q[0]) begin
        cfg_c_q <= job_c;
        cfg_tout_q <= job_tout;
        cfg_k <= job_k;
        cfg_shift <= job_shift;
        cfg_narrow <= job_narrow;
      end
      if (setup_q[1]) begin
        cfg_window <= cfg_tout_q + {{(LENW - 5) {1'b0}}, span} + beat_samples -
            {{(LENW - 2) {1'b0}}, 2'd2};
        pair_last_q <= pair_last;
        keep_pairs_q <= {1'b0, cfg_tout_q[LENW-1:1]};
      end
    end
  end

  // lockstep advance, counted against the output buffer
  assign room = (credit_q < CREDITS[CRW-1:0]);
  assign all_ready = &rows_ready;
  assign take = run && feeding_q && room && all_ready;
  assign bubble = run && draining_q && room;
  assign advance = take || bubble;
  assign counted = advance && (prime_left_q == {(LAGW + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feeding_q <= 1'b0;
      draining_q <= 1'b0;
      pairs_left_q <= {LENW{1'b0}};
      groups_left_q <= {GW{1'b0}};
      last <= 1'b0;
      drain_left_q <= {LAGW{1'b0}};
      prime_left_q <= {(LAGW + 1) {1'b0}};
      credit_q <= {CRW{1'b0}};
      feed_valid <= 1'b0;
    end else if (job_start) begin
      feeding_q <= 1'b0;
      draining_q <= 1'b0;
      last <= 1'b0;
      prime_left_q <= LAG[LAGW:0];
      credit_q <= {CRW{1'b0}};
      feed_valid <= 1'b0;
    end else begin
      feed_valid <= advance;
      credit_q <= credit_q + {{(CRW - 1) {1'b0}}, counted} - {{(CRW - 1) {1'b0}}, out_pop};
      if (advance && (prime_left_q != {(LAGW + 1) {1'b0}})) begin
        prime_left_q <= prime_left_q - 1'b1;
      end
      if (setup_q[1]) begin
        feeding_q <= !job_invalid;
        pairs_left_q <= pair_last;
        groups_left_q <= ~({GW{1'b1}} << group_bits);
        last <= 1'b0;
      end
      if (take) begin
        if (last) begin
          pairs_left_q <= pair_last_q;
          last <= 1'b0;
          groups_left_q <= groups_left_q - 1'b1;
          if (groups_left_q == {GW{1'b0}}) begin
            feeding_q <= 1'b0;
            draining_q <= 1'b1;
            drain_left_q <= LAG[LAGW-1:0];
          end
        end else begin
          pairs_left_q <= pairs_left_q - 1'b1;
          last <= (pairs_left_q == {{(LENW - 1) {1'b0}}, 1'b1});
        end
      end
      if (bubble) begin
        drain_left_q <= drain_left_q - 1'b1;
        if (drain_left_q == {{(LAGW - 1) {1'b0}}, 1'b1}) begin
          draining_q <= 1'b0;
        end
      end
    end
  end

  // output positions, skipping the priming pairs
  assign push = net_valid && (skip_left_q == {(LAGW + 1) {1'b0}});
  assign push_keep = (push_pair_q < keep_pairs_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_left_q <= {(LAGW + 1) {1'b0}};
      push_pair_q <= {LENW{1'b0}};
    end else if (job_start) begin
      skip_left_q <= LAG[LAGW:0];
      push_pair_q <= {LENW{1'b0}};
    end else begin
      if (net_valid && (skip_left_q != {(LAGW + 1) {1'b0}})) begin
        skip_left_q <= skip_left_q - 1'b1;
      end
      if (push) begin
        push_pair_q <= (push_pair_q == pair_last_q) ? {LENW{1'b0}} : push_pair_q + 1'b1;
      end
    end
  end

  // wait events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_wait_ring <= 1'b0;
      tree_wait_out <= 1'b0;
    end else begin
      tree_wait_ring <= run && feeding_q && room && !all_ready;
      tree_wait_out <= out_stall && job_active && !job_stop;
    end
  end

endmodule
