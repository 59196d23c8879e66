module rsy_dd_order_out_chk #(
  parameter int BANKS = 4,
  parameter int SLOT_W = 6,
  parameter int ROW_W = 4,
  parameter int POS_W = 4,
  parameter int BEAT_SHIFT = 6,
  parameter int BLOCK_SHIFT = 9,
  parameter int BLOCK_BEATS = 8,
  parameter int WR_OUTSTANDING = 64
) (
  input logic clk,
  input logic rst_n,
  input logic job_start,
  input logic job_active,
  input logic fetch_rows_idle,
  input logic [BANKS-1:0] bank_write,
  input logic [BANKS-1:0] bank_read,
  input logic [BANKS*SLOT_W-1:0] bank_addr,
  input logic read,
  input logic [ROW_W-1:0] read_row,
  input logic [POS_W-1:0] read_pos,
  input logic [ROW_W-1:0] cand_row,
  input logic release_valid,
  input logic [ROW_W-1:0] release_row,
  input logic [POS_W-1:0] release_pos,
  input logic axi_awvalid,
  input logic axi_awready,
  input logic [39:0] axi_awaddr,
  input logic [7:0] axi_awlen,
  input logic axi_wvalid,
  input logic axi_wready,
  input logic axi_wlast,
  input logic axi_bvalid,
  input logic axi_bready,
  input logic out_record_offer,
  input logic out_done
);
  localparam int SLOTS = BANKS << SLOT_W;

  // row r in bank r[1:0] ^ {r[2], 0}, at bank row r / BANKS
  function automatic int slot_of(int row, int pos);
    return (((row % BANKS) ^ ((row / BANKS) % 2 * 2)) << SLOT_W) | (row / BANKS << POS_W) | pos;
  endfunction

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [POS_W-1:0] pos;
    logic [7:0] len;
  } burst_t;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [POS_W-1:0] pos;
    logic last;
  } beat_t;

  // buffer slots that hold a beat, and those whose beat is on its way to W
  logic [SLOTS-1:0] full_q;
  logic [SLOTS-1:0] taken_q;
  beat_t reads_q[$];
  burst_t bursts_q[$];
  int burst_beat_q;
  int owed_q;
  logic record_q;
  logic aw_hold_q;
  logic rows_idle_q;

  logic w_fire;
  logic w_output;
  logic aw_output;
  logic write_busy;
  logic read_bad;
  logic release_bad;
  logic order_bad;
  logic wlast_bad;
  logic stray_w;
  logic burst_short;

  assign w_fire = axi_wvalid && axi_wready;
  assign w_output = w_fire && !record_q;
  assign aw_output = axi_awvalid && !aw_hold_q && !out_record_offer;

  // a write, a read and a release checked against the shadow state
  always_comb begin
    int slot;
    write_busy = 1'b0;
    read_bad = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      slot = (bank << SLOT_W) | int'(bank_addr[bank*SLOT_W+:SLOT_W]);
      if (bank_write[bank] && full_q[slot]) write_busy = 1'b1;
      if (bank_read[bank] && (!full_q[slot] || taken_q[slot])) read_bad = 1'b1;
    end

    release_bad = 1'b0;
    wlast_bad = 1'b0;
    stray_w = 1'b0;
    if (w_output) begin
      if (reads_q.size() == 0) begin
        stray_w = 1'b1;
      end else begin
        release_bad = !release_valid || release_row != reads_q[0].row ||
            release_pos != reads_q[0].pos;
        wlast_bad = axi_wlast != reads_q[0].last;
      end
    end else if (release_valid) begin
      release_bad = 1'b1;
    end

    // an output burst is offered only once every beat it covers is in the buffer
    burst_short = 1'b0;
    if (aw_output) begin
      for (int beat = 0; beat <= int'(axi_awlen); beat++) begin
        slot = slot_of(int'(cand_row), (int'(axi_awaddr[BEAT_SHIFT+:POS_W]) + beat) % (1 << POS_W));
        if (!full_q[slot] || taken_q[slot]) burst_short = 1'b1;
      end
    end

    order_bad = 1'b0;
    if (read) begin
      if (bursts_q.size() == 0) begin
        order_bad = 1'b1;
      end else begin
        order_bad = read_row != bursts_q[0].row ||
            read_pos != POS_W'(int'(bursts_q[0].pos) + burst_beat_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    int slot;
    if (!rst_n) begin
      full_q <= '0;
      taken_q <= '0;
      reads_q.delete();
      bursts_q.delete();
      burst_beat_q <= 0;
      owed_q <= 0;
      record_q <= 1'b0;
      aw_hold_q <= 1'b0;
      rows_idle_q <= 1'b0;
    end else begin
      aw_hold_q <= axi_awvalid && !axi_awready;
      rows_idle_q <= fetch_rows_idle;
      if (out_record_offer) begin
        record_q <= 1'b1;
      end else if (out_done) begin
        record_q <= 1'b0;
      end
      owed_q <= owed_q + int'(aw_output) - int'(axi_bvalid && axi_bready && !record_q);

      for (int bank = 0; bank < BANKS; bank++) begin
        slot = (bank << SLOT_W) | int'(bank_addr[bank*SLOT_W+:SLOT_W]);
        if (bank_write[bank]) full_q[slot] <= 1'b1;
        if (bank_read[bank]) taken_q[slot] <= 1'b1;
      end

      if (aw_output) begin
        bursts_q.push_back('{row: cand_row, pos: axi_awaddr[BEAT_SHIFT+:POS_W], len: axi_awlen});
      end
      if (read && bursts_q.size() != 0) begin
        reads_q.push_back('{row: read_row, pos: read_pos,
                            last: burst_beat_q == int'(bursts_q[0].len)});
        if (burst_beat_q == int'(bursts_q[0].len)) begin
          burst_beat_q <= 0;
          void'(bursts_q.pop_front());
        end else begin
          burst_beat_q <= burst_beat_q + 1;
        end
      end
      if (w_output && reads_q.size() != 0) begin
        slot = slot_of(int'(reads_q[0].row), int'(reads_q[0].pos));
        full_q[slot] <= 1'b0;
        taken_q[slot] <= 1'b0;
        void'(reads_q.pop_front());
      end

      // the buffer is cleared at every start
      if (job_start) begin
        full_q  <= '0;
        taken_q <= '0;
      end
    end
  end

  // 1: a slot takes a beat only once its previous beat has left on W
  a_order_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) !write_busy);

  a_order_slot_read :
  assert property (@(posedge clk) disable iff (!rst_n) !read_bad);

  // 1: each beat leaves W exactly once, in read order, and frees exactly its own slot
  a_order_release :
  assert property (@(posedge clk) disable iff (!rst_n) !release_bad && !stray_w);

  // 1: reads follow AW order, beat by beat through each burst, and WLAST ends each burst
  a_order_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !order_bad && !wlast_bad);

  a_order_burst_whole :
  assert property (@(posedge clk) disable iff (!rst_n) !burst_short);

  a_order_start_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_start |-> reads_q.size() == 0 && bursts_q.size() == 0);

  // 3: every output and record burst stays in its 512-byte block
  a_order_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> axi_awaddr[BEAT_SHIFT-1:0] == '0 && axi_awlen < 8'(BLOCK_BEATS) &&
        int'(axi_awaddr[BLOCK_SHIFT-1:BEAT_SHIFT]) + int'(axi_awlen) < BLOCK_BEATS);

  // 2: the record follows the last output B and the rows' last read, and nothing after it
  a_order_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_record_offer |-> owed_q == 0 && reads_q.size() == 0 && bursts_q.size() == 0 &&
        rows_idle_q && job_active);

  a_order_record_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_q |-> !aw_output && !read && !w_output);

  a_order_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) owed_q <= WR_OUTSTANDING);
endmodule

bind rsy_dd_out rsy_dd_order_out_chk #(
  .BANKS         (RSY_DD_OBUF_BANKS),
  .SLOT_W        (6),
  .ROW_W         (ROW_W),
  .POS_W         (POS_W),
  .BEAT_SHIFT    (RSY_DD_LOG2_BEAT_S16 + 1),
  .BLOCK_SHIFT   (RSY_DD_BLOCK_SHIFT),
  .BLOCK_BEATS   (RSY_DD_BURST_BEATS),
  .WR_OUTSTANDING(RSY_DD_WR_OUTSTANDING)
) u_order_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .job_start       (job_start),
  .job_active      (job_active),
  .fetch_rows_idle (fetch_rows_idle),
  .bank_write      ({u_buf.g_bank[3].u_bank.write, u_buf.g_bank[2].u_bank.write,
                     u_buf.g_bank[1].u_bank.write, u_buf.g_bank[0].u_bank.write}),
  .bank_read       ({u_buf.g_bank[3].u_bank.read, u_buf.g_bank[2].u_bank.read,
                     u_buf.g_bank[1].u_bank.read, u_buf.g_bank[0].u_bank.read}),
  .bank_addr       ({u_buf.g_bank[3].u_bank.addr, u_buf.g_bank[2].u_bank.addr,
                     u_buf.g_bank[1].u_bank.addr, u_buf.g_bank[0].u_bank.addr}),
  .read            (read),
  .read_row        (read_row),
  .read_pos        (read_pos),
  .cand_row        (u_sched.cand_row_q),
  .release_valid   (release_valid),
  .release_row     (release_row),
  .release_pos     (release_pos),
  .axi_awvalid     (axi_awvalid),
  .axi_awready     (axi_awready),
  .axi_awaddr      (axi_awaddr),
  .axi_awlen       (axi_awlen),
  .axi_wvalid      (axi_wvalid),
  .axi_wready      (axi_wready),
  .axi_wlast       (axi_wlast),
  .axi_bvalid      (axi_bvalid),
  .axi_bready      (axi_bready),
  .out_record_offer(out_record_offer),
  .out_done        (out_done)
);
