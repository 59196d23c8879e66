module rsy_dd_tree_chk #(
  parameter int R = 16,
  parameter int AW = 6,
  parameter int BW = 3
) (
  input logic clk,
  input logic rst_n,
  input logic job_start,
  input logic job_active,
  input logic job_invalid,
  input logic job_stop,
  input logic [R-1:0] fetch_stream_valid,
  input logic rtn_fill_valid,
  input logic [$clog2(R)-1:0] rtn_fill_ring,
  input logic [2:0] rtn_fill_slot,
  input logic [R-1:0] rtn_ring_grant,
  input logic out_tree_ready,
  input logic [R-1:0] tree_slot_free,
  input logic [R-1:0] tree_ring_read,
  input logic [R*AW-1:0] tree_ring_addr,
  input logic tree_out_valid,
  input logic tree_out_keep,
  input logic [R*32-1:0] tree_out_data,
  input logic [2*R-1:0] tree_out_sat,
  input logic tree_wait_ring,
  input logic tree_wait_out,
  input logic [R-1:0] rows_ready,
  input logic take,
  input logic advance,
  input logic [3:0] credit,
  input logic push,
  input logic [3:0] obuf_count,
  input logic obuf_fetch
);

  logic [7:0] filled_q[R];
  logic [7:0] free_slot_q[R];
  logic busy_job;
  logic [2*R-1:0] full;

  assign busy_job = job_active && !job_invalid && !job_stop;

  always_comb begin
    for (int sample = 0; sample < 2 * R; sample++) full[sample] = &tree_out_data[sample*16+:16];
  end

  // shadow of the filled bits and of the slot order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ring = 0; ring < R; ring++) begin
        filled_q[ring] <= '0;
        free_slot_q[ring] <= '0;
      end
    end else if (job_start) begin
      for (int ring = 0; ring < R; ring++) begin
        filled_q[ring] <= '0;
        free_slot_q[ring] <= '0;
      end
    end else begin
      for (int ring = 0; ring < R; ring++) begin
        logic [7:0] next;
        next = filled_q[ring];
        if (tree_slot_free[ring]) begin
          free_slot_q[ring] <= free_slot_q[ring] + 1'b1;
          next[free_slot_q[ring][2:0]] = 1'b0;
        end
        if (rtn_fill_valid && int'(rtn_fill_ring) == ring) begin
          next[rtn_fill_slot] = 1'b1;
        end
        filled_q[ring] <= next;
      end
    end
  end

  generate
    for (genvar ring = 0; ring < R; ring++) begin : g_ring
      logic [2:0] read_slot;
      assign read_slot = tree_ring_addr[ring*AW+BW+:3];

      // a read only from a slot whose burst has landed
      a_read_filled :
      assert property (@(posedge clk) disable iff (!rst_n)
        tree_ring_read[ring] |-> filled_q[ring][read_slot])
      else $error("ring %0d reads slot %0d before its fill", ring, read_slot);

      // slots are left in order, each after its fill
      a_free_filled :
      assert property (@(posedge clk) disable iff (!rst_n)
        tree_slot_free[ring] |-> filled_q[ring][free_slot_q[ring][2:0]])
      else $error("ring %0d frees slot %0d that was not filled", ring, free_slot_q[ring][2:0]);

      // reads stay in the slot after the last one freed, whose pulse comes a cycle after the leave
      a_read_order :
      assert property (@(posedge clk) disable iff (!rst_n)
        tree_ring_read[ring] |-> read_slot == free_slot_q[ring][2:0] + tree_slot_free[ring])
      else $error("ring %0d reads slot %0d out of order", ring, read_slot);

      a_grant :
      assert property (@(posedge clk) disable iff (!rst_n)
        rtn_ring_grant[ring] |-> tree_ring_read[ring])
      else $error("ring %0d granted without a request", ring);
    end
  endgenerate

  // a landed slot is filled once
  a_fill_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    rtn_fill_valid && !job_start |-> !filled_q[rtn_fill_ring][rtn_fill_slot])
  else $error("ring %0d slot %0d filled twice", rtn_fill_ring, rtn_fill_slot);

  // per-job state is cleared at job_start, so nothing may arrive in that cycle
  a_start_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_start |-> !rtn_fill_valid && fetch_stream_valid == '0)
  else $error("stream start or fill notice in the job_start cycle");

  // the network offers and reads only for a running job
  a_idle_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    !busy_job |-> !tree_out_valid && tree_ring_read == '0 && !advance)
  else $error("network active outside a running job");

  // output handshake holds until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_out_valid && !out_tree_ready && !job_start |=>
      !busy_job || job_start ||
        (tree_out_valid && $stable(tree_out_data) && $stable(tree_out_keep) &&
          $stable(tree_out_sat)))
  else $error("network output changed while not taken");

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_out_valid |-> !$isunknown({tree_out_keep, tree_out_data, tree_out_sat}))
  else $error("network output holds unknown bits");

  // every advance has all rows ready and room in the output buffer
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> &rows_ready && credit < 4'd9)
  else $error("network advanced without every row");

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= 4'd9)
  else $error("output credit count %0d above nine", credit);

  a_obuf_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> obuf_count < 4'd8 || obuf_fetch)
  else $error("output buffer overflow");

  // a saturated position reads 65,535
  a_sat_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_out_valid |-> (tree_out_sat & ~full) == '0)
  else $error("saturation flag on a sample below 65,535");

  a_wait_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_wait_out |-> $past(tree_out_valid && !out_tree_ready))
  else $error("wait_out without a held output");

  a_wait_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    tree_wait_ring |-> $past(busy_job && !(&rows_ready)))
  else $error("wait_ring while every row had samples");
endmodule

bind rsy_dd_tree rsy_dd_tree_chk #(
  .R (RSY_DD_R),
  .AW(RSY_DD_RING_AW),
  .BW(RSY_DD_BURST_W)
) u_tree_chk (
  .clk               (clk),
  .rst_n             (rst_n),
  .job_start         (job_start),
  .job_active        (job_active),
  .job_invalid       (job_invalid),
  .job_stop          (job_stop),
  .fetch_stream_valid(fetch_stream_valid),
  .rtn_fill_valid    (rtn_fill_valid),
  .rtn_fill_ring     (rtn_fill_ring),
  .rtn_fill_slot     (rtn_fill_slot),
  .rtn_ring_grant    (rtn_ring_grant),
  .out_tree_ready    (out_tree_ready),
  .tree_slot_free    (tree_slot_free),
  .tree_ring_read    (tree_ring_read),
  .tree_ring_addr    (tree_ring_addr),
  .tree_out_valid    (tree_out_valid),
  .tree_out_keep     (tree_out_keep),
  .tree_out_data     (tree_out_data),
  .tree_out_sat      (tree_out_sat),
  .tree_wait_ring    (tree_wait_ring),
  .tree_wait_out     (tree_wait_out),
  .rows_ready        (rows_ready),
  .take              (take),
  .advance           (advance),
  .credit            (u_ctrl.credit_q),
  .push              (push),
  .obuf_count        (u_obuf.count),
  .obuf_fetch        (u_obuf.fetch)
);

module rsy_dd_tree_reader_chk #(
  parameter int BEATS = 2,
  parameter int CW = 2
) (
  input logic clk,
  input logic rst_n,
  input logic job_start,
  input logic stream_valid,
  input logic [3:0] queue_wr_q,
  input logic [3:0] queue_rd_q,
  input logic [CW-1:0] avail_q,
  input logic arrive_q,
  input logic ring_read,
  input logic ring_grant,
  input logic take,
  input logic ready
);
  logic [3:0] queued;

  assign queued = queue_wr_q - queue_rd_q;

  // at most eight announced streams wait
  a_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
    stream_valid && !job_start |-> queued < 4'd8)
  else $error("stream queue overflow");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) avail_q <= CW'(BEATS))
  else $error("beat buffer count %0d above %0d", avail_q, BEATS);

  // a read is asked only with a free beat place and none arriving
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_read |-> avail_q < CW'(BEATS) && !arrive_q)
  else $error("ring read without a free beat place");

  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    ready |-> avail_q != '0)
  else $error("row ready with an empty beat buffer");

  a_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> ready)
  else $error("row advanced while not ready");

  // the granted beat lands in the next cycle
  a_arrive :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_read && ring_grant && !job_start |=> arrive_q || job_start)
  else $error("granted beat did not arrive");

endmodule

bind rsy_dd_tree_reader rsy_dd_tree_reader_chk #(
  .BEATS(BEATS),
  .CW   (CW)
) u_reader_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .job_start   (job_start),
  .stream_valid(stream_valid),
  .queue_wr_q  (queue_wr_q),
  .queue_rd_q  (queue_rd_q),
  .avail_q     (avail_q),
  .arrive_q    (arrive_q),
  .ring_read   (ring_read),
  .ring_grant  (ring_grant),
  .take        (take),
  .ready       (ready)
);
