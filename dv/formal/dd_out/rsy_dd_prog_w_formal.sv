module rsy_dd_prog_w_formal (
  input logic clk,
  input logic wcmd_valid,
  input logic [2:0] wcmd_row,
  input logic [4:0] wcmd_pos,
  input logic [3:0] wcmd_last_beat,
  input logic aw_pending,
  input logic [255:0] read_data,
  input logic [4:0] read_sat,
  input logic rec_push,
  input logic [255:0] rec_data,
  input logic rec_last,
  input logic axi_wready
);
  `include "rsy_dd_params.vh"

  // the memory takes a W beat within WAIT cycles of its offer
  localparam int WAIT = 3;
  localparam int CW = 4;

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic wcmd_room;
  logic read;
  logic [2:0] read_row;
  logic [4:0] read_pos;
  logic axi_wvalid;
  logic [255:0] axi_wdata;
  logic [31:0] axi_wstrb;
  logic axi_wlast;
  logic release_valid;
  logic [2:0] release_row;
  logic [4:0] release_pos;
  logic [4:0] release_sat;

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
    .rec_data      (rec_data),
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

  logic accept;
  logic work;
  logic [CW-1:0] ready_wait_q;
  logic [CW-1:0] gap_q;
  logic [CW-1:0] offer_gap_q;
  logic [CW-1:0] stall_q;
  logic held_q;

  assign accept = axi_wvalid && axi_wready;
  assign work = u_w.cmd_valid || u_w.inflight_q || axi_wvalid;

  // wait counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_wait_q <= '0;
      gap_q <= '0;
      offer_gap_q <= '0;
      stall_q <= '0;
      held_q <= 1'b0;
    end else begin
      ready_wait_q <= (axi_wvalid && !axi_wready) ? ready_wait_q + 1'b1 : '0;
      gap_q <= (work && !accept) ? gap_q + 1'b1 : '0;
      offer_gap_q <= (work && !axi_wvalid) ? offer_gap_q + 1'b1 : '0;
      stall_q <= (u_w.cmd_valid && !read) ? stall_q + 1'b1 : '0;
      held_q <= axi_wvalid && !axi_wready;
    end
  end

  // neighbours: the scheduler, the record unit and the memory
  always_comb begin
    if (init_q) begin
      assume (!wcmd_valid && !rec_push);
    end else begin
      if (wcmd_valid) assume (u_w.cmd_in_ready);
      if (rec_push) assume (!wcmd_valid && !u_w.cmd_valid && !u_w.inflight_q && u_w.beat_in_ready);
      if (ready_wait_q >= CW'(WAIT)) assume (axi_wready);
    end
  end

  always_comb begin
    if (rst_n) begin
      // the W path offers a beat within two cycles of holding work, and holds it until taken
      assert (offer_gap_q <= CW'(2));
      if (held_q) assert (axi_wvalid);
      assert (gap_q <= ready_wait_q + CW'(2));

      // a waiting command is read unless W holds three beats or more
      if (u_w.cmd_valid && !read) assert (axi_wvalid && u_w.beat_count >= 3'd3);

      // with the memory's bound, W takes a beat at least every WAIT + 3 cycles while it has work
      assert (gap_q <= CW'(WAIT + 2));
      assert (stall_q <= CW'(WAIT + 1));

      // helper invariants
      assert (ready_wait_q <= CW'(WAIT));
      if (offer_gap_q == CW'(2)) assert (axi_wvalid || !work);
      if (offer_gap_q != '0) assert (axi_wvalid || u_w.inflight_q || !work);
      if (!axi_wvalid) assert (u_w.beat_count == '0);
      assert (u_w.beat_count <= 3'd4);
      if (u_w.inflight_q) assert (u_w.beat_count <= 3'd3);
      if (stall_q != '0 && u_w.cmd_valid && !read) assert (stall_q <= CW'(ready_wait_q));
    end
  end

endmodule
