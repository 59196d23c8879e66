module rsy_dd_regs_chk #(
  parameter int IRQ_W = 4
) (
  input logic clk,
  input logic rst_n,
  input logic apb_psel,
  input logic apb_penable,
  input logic apb_pwrite,
  input logic [31:0] apb_prdata,
  input logic apb_pready,
  input logic apb_pslverr,
  input logic irq,
  input logic job_busy,
  input logic job_ev_done,
  input logic job_ev_error,
  input logic job_ev_halt,
  input logic job_ev_abort_done,
  input logic regs_enable,
  input logic regs_abort,
  input logic regs_enable_set,
  input logic regs_enable_clear,
  input logic regs_ring_write,
  input logic regs_tail_write,
  input logic [15:0] regs_desc_tail,
  input logic [IRQ_W-1:0] irq_status_q,
  input logic [IRQ_W-1:0] irq_enable_q
);
  logic [IRQ_W-1:0] events;
  logic write_done;

  assign events = {job_ev_abort_done, job_ev_halt, job_ev_error, job_ev_done};
  assign write_done = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr;

  // reset
  // the first clock edge is exempt: from a random start, a register whose reset net starts low
  // sees no falling edge and is cleared only by that edge
  logic first_edge_done = 1'b0;

  always @(posedge clk) first_edge_done <= 1'b1;

  a_pready_reset :
  assert property (@(posedge clk) first_edge_done && !rst_n |-> !apb_pready);

  a_irq_reset :
  assert property (@(posedge clk) first_edge_done && !rst_n |-> !irq);

  // one wait state, two for an access already open when reset is released
  a_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && apb_psel && apb_penable && $past(apb_psel && !apb_penable && rst_n) |=> apb_pready);

  a_two_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && apb_psel && apb_penable && !$past(rst_n) |=> !apb_pready ##1 apb_pready);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_pready |-> apb_psel && apb_penable && $past(apb_psel && apb_penable && !apb_pready));

  a_slverr_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  a_rdata_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_pready && (apb_pwrite || apb_pslverr) |-> apb_prdata == '0);

  // control pulses follow an accepted write
  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_abort |-> $past(write_done) && !regs_enable);

  a_enable_set_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_enable_set |-> $past(write_done) && regs_enable && !regs_abort);

  // the disabling write is flagged in its own PREADY cycle
  a_enable_clear_write :
  assert property (@(posedge clk) disable iff (!rst_n) regs_enable_clear |-> write_done);

  a_enable_clear_ends :
  assert property (@(posedge clk) disable iff (!rst_n) regs_enable_clear |=> !regs_enable);

  a_enable_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
    $fell(regs_enable) || regs_abort |-> $past(regs_enable_clear));

  a_tail_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_tail_write |-> $past(write_done) && !regs_ring_write);

  a_tail_change :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_desc_tail != $past(regs_desc_tail) |-> regs_tail_write || regs_ring_write);

  a_abort_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_abort |=> !regs_abort);

  a_ring_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_ring_write |-> $past(write_done) && regs_desc_tail == '0 && !regs_enable &&
        $past(!job_busy, 2));

  // interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q));

  a_event_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
    events != '0 |=> (irq_status_q & $past(events)) == $past(events));
endmodule

bind rsy_dd_regs rsy_dd_regs_chk #(
  .IRQ_W(RSY_DD_IRQ_W)
) u_chk (
  .*
);
