module rsy_dd_ring_chk #(
  parameter int R = 16,
  parameter int RW = 4,
  parameter int AW = 6,
  parameter int BW = 3
) (
  input logic clk,
  input logic rst_n,
  input logic job_start,
  input logic job_active,
  input logic job_stop,
  input logic [R-1:0] gen_grant,
  input logic [R*3-1:0] gen_slot,
  input logic [R-1:0] gen_req,
  input logic [R-1:0] write_q,
  input logic [AW-1:0] write_addr_q,
  input logic rtn_fill_valid,
  input logic [RW-1:0] rtn_fill_ring,
  input logic [2:0] rtn_fill_slot,
  input logic [R-1:0] tree_slot_free,
  input logic [R-1:0] tree_ring_read,
  input logic [R-1:0] rows_ready,
  input logic run
);
  // per ring: slots given to a burst and not yet freed by the network, and slots given
  // whose burst has not yet landed
  logic [7:0] owned_q[R];
  logic [7:0] pending_q[R];
  logic [2:0] oldest_q[R];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ring = 0; ring < R; ring++) begin
        owned_q[ring] <= '0;
        pending_q[ring] <= '0;
        oldest_q[ring] <= '0;
      end
    end else if (job_start) begin
      for (int ring = 0; ring < R; ring++) begin
        owned_q[ring] <= '0;
        pending_q[ring] <= '0;
        oldest_q[ring] <= '0;
      end
    end else begin
      for (int ring = 0; ring < R; ring++) begin
        logic [7:0] owned;
        logic [7:0] pending;
        owned = owned_q[ring];
        pending = pending_q[ring];
        if (tree_slot_free[ring]) begin
          owned[oldest_q[ring]] = 1'b0;
          oldest_q[ring] <= oldest_q[ring] + 3'd1;
        end
        if (rtn_fill_valid && 32'(rtn_fill_ring) == ring) pending[rtn_fill_slot] = 1'b0;
        if (gen_grant[ring]) begin
          owned[gen_slot[ring*3+:3]] = 1'b1;
          pending[gen_slot[ring*3+:3]] = 1'b1;
        end
        owned_q[ring] <= owned;
        pending_q[ring] <= pending;
      end
    end
  end

  for (genvar ring = 0; ring < R; ring++) begin : g_ring
    logic [2:0] write_slot;
    logic [2:0] read_slot;
    logic waiting;
    logic fed;

    assign write_slot = write_addr_q[AW-1:BW];
    assign read_slot = u_tree.g_reader[ring].u_reader.slot_q;
    assign waiting = job_active && !job_stop && run && !rows_ready[ring] &&
        u_tree.g_reader[ring].u_reader.busy_q;
    assign fed = u_tree.g_reader[ring].u_reader.arrive_q || tree_ring_read[ring] ||
        pending_q[ring][read_slot] || gen_req[ring];

    // a slot is given only while free, and written only while given and not yet landed
    a_ring_grant_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      gen_grant[ring] && !job_start |-> !owned_q[ring][gen_slot[ring*3+:3]])
    else $error("ring %0d slot %0d given while still owned", ring, gen_slot[ring*3+:3]);

    a_ring_write_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
      write_q[ring] && !job_stop |-> owned_q[ring][write_slot] && pending_q[ring][write_slot])
    else $error("ring %0d slot %0d written outside its burst", ring, write_slot);

    // a row inside a stream that has no sample is fed by a beat arriving, a read of a
    // landed slot, a burst given its slot and not yet landed, or a request of its generator
    a_ring_wait_fed :
    assert property (@(posedge clk) disable iff (!rst_n) waiting |-> fed)
    else $error("ring %0d waits on slot %0d with no burst to fill it", ring, read_slot);
  end
endmodule

bind rsy_dd_top rsy_dd_ring_chk #(
  .R (RSY_DD_R),
  .RW(RSY_DD_ROW_W),
  .AW(RSY_DD_RING_AW),
  .BW(RSY_DD_BURST_W)
) u_ring_chk (
  .clk           (clk),
  .rst_n         (rst_sync_n),
  .job_start     (job_start),
  .job_active    (job_active),
  .job_stop      (job_stop),
  .gen_grant     (u_fetch.gen_grant),
  .gen_slot      (u_fetch.gen_slot),
  .gen_req       (u_fetch.gen_req),
  .write_q       (u_rtn.write_q),
  .write_addr_q  (u_rtn.write_addr_q),
  .rtn_fill_valid(rtn_fill_valid),
  .rtn_fill_ring (rtn_fill_ring),
  .rtn_fill_slot (rtn_fill_slot),
  .tree_slot_free(tree_slot_free),
  .tree_ring_read(tree_ring_read),
  .rows_ready    (u_tree.rows_ready),
  .run           (u_tree.run)
);
