module rsy_dd_prog_ar_formal (
  input logic clk,
  input logic axi_arready,
  input logic job_desc_req,
  input logic [39:0] job_desc_addr_req,
  input logic tab_req_valid,
  input logic [39:0] tab_req_addr,
  input logic [4:0] tab_req_len,
  input logic row_valid,
  input logic [34:0] row_beat,
  input logic [4:0] row_len,
  input logic [2:0] row_ring,
  input logic [2:0] row_slot,
  input logic row_first,
  input logic [4:0] row_lane,
  input logic tag_avail,
  input logic [4:0] tag_id
);
  `include "rsy_dd_params.vh"

  // the memory takes an AR within WAIT cycles of its offer
  localparam int WAIT = 3;
  localparam int CW = 4;

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic axi_arvalid;
  logic [6:0] axi_arid;
  logic [39:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic tab_take;
  logic row_take;
  logic fetch_desc_ack;
  logic ar_desc_wait;
  logic fetch_tag_valid;
  logic [4:0] fetch_tag_id;
  logic [2:0] fetch_tag_ring;
  logic [2:0] fetch_tag_slot;
  logic [3:0] fetch_tag_word;
  logic [7:0] fetch_stream_valid;
  logic [8*4-1:0] fetch_stream_word;
  logic [8*5-1:0] fetch_stream_lane;

  rsy_dd_fetch_ar u_ar (
    .clk               (clk),
    .rst_n             (rst_n),
    .axi_arvalid       (axi_arvalid),
    .axi_arready       (axi_arready),
    .axi_arid          (axi_arid),
    .axi_araddr        (axi_araddr),
    .axi_arlen         (axi_arlen),
    .axi_arsize        (axi_arsize),
    .axi_arburst       (axi_arburst),
    .job_desc_req      (job_desc_req),
    .job_desc_addr_req (job_desc_addr_req),
    .tab_req_valid     (tab_req_valid),
    .tab_req_addr      (tab_req_addr),
    .tab_req_len       (tab_req_len),
    .tab_take          (tab_take),
    .row_valid         (row_valid),
    .row_beat          (row_beat),
    .row_len           (row_len),
    .row_ring          (row_ring),
    .row_slot          (row_slot),
    .row_first         (row_first),
    .row_lane          (row_lane),
    .row_take          (row_take),
    .tag_avail         (tag_avail),
    .tag_id            (tag_id),
    .fetch_desc_ack    (fetch_desc_ack),
    .ar_desc_wait      (ar_desc_wait),
    .fetch_tag_valid   (fetch_tag_valid),
    .fetch_tag_id      (fetch_tag_id),
    .fetch_tag_ring    (fetch_tag_ring),
    .fetch_tag_slot    (fetch_tag_slot),
    .fetch_tag_word    (fetch_tag_word),
    .fetch_stream_valid(fetch_stream_valid),
    .fetch_stream_word (fetch_stream_word),
    .fetch_stream_lane (fetch_stream_lane)
  );

  logic [CW-1:0] ready_wait_q;
  logic [CW-1:0] req_wait_q;
  logic [CW-1:0] own_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_wait_q <= '0;
      req_wait_q <= '0;
      own_wait_q <= '0;
    end else begin
      ready_wait_q <= (axi_arvalid && !axi_arready) ? ready_wait_q + 1'b1 : '0;
      req_wait_q <= (job_desc_req && !fetch_desc_ack) ? req_wait_q + 1'b1 : '0;
      if (!job_desc_req || fetch_desc_ack) begin
        own_wait_q <= '0;
      end else if (!(axi_arvalid && !axi_arready)) begin
        own_wait_q <= own_wait_q + 1'b1;
      end
    end
  end

  // the memory
  always_comb begin
    if (!init_q) begin
      if (ready_wait_q >= CW'(WAIT)) assume (axi_arready);
    end
  end

  always_comb begin
    if (rst_n) begin
      // a held descriptor request waits one cycle of its own, and is accepted on AR
      // within 2 * WAIT + 2 cycles
      assert (own_wait_q <= CW'(1));
      assert (req_wait_q <= CW'(2 * WAIT + 1));

      // helper invariants
      assert (ready_wait_q <= CW'(WAIT));
      if (job_desc_req && !(axi_arvalid && u_ar.desc_q)) assert (own_wait_q == '0);
      if (req_wait_q != '0 && axi_arvalid && u_ar.desc_q) assert (req_wait_q <= ready_wait_q + 1'b1 + CW'(WAIT));
      if (req_wait_q != '0 && !(axi_arvalid && u_ar.desc_q)) assert (req_wait_q <= ready_wait_q);
    end
  end

endmodule
