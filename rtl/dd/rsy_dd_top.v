module rsy_dd_top (
  clk,
  rst_n,
  axi_arvalid,
  axi_arready,
  axi_arid,
  axi_araddr,
  axi_arlen,
  axi_arsize,
  axi_arburst,
  axi_rvalid,
  axi_rready,
  axi_rid,
  axi_rdata,
  axi_rresp,
  axi_rlast,
  axi_awvalid,
  axi_awready,
  axi_awid,
  axi_awaddr,
  axi_awlen,
  axi_awsize,
  axi_awburst,
  axi_wvalid,
  axi_wready,
  axi_wdata,
  axi_wstrb,
  axi_wlast,
  axi_bvalid,
  axi_bready,
  axi_bid,
  axi_bresp,
  apb_psel,
  apb_penable,
  apb_pwrite,
  apb_paddr,
  apb_pwdata,
  apb_pstrb,
  apb_pprot,
  apb_prdata,
  apb_pready,
  apb_pslverr,
  irq
);
  `include "rsy_dd_params.vh"

  input wire clk;
  input wire rst_n;

  output wire axi_arvalid;
  input wire axi_arready;
  output wire [RSY_DD_AXI_IDW-1:0] axi_arid;
  output wire [RSY_DD_AXI_AW-1:0] axi_araddr;
  output wire [7:0] axi_arlen;
  output wire [2:0] axi_arsize;
  output wire [1:0] axi_arburst;
  input wire axi_rvalid;
  output wire axi_rready;
  input wire [RSY_DD_AXI_IDW-1:0] axi_rid;
  input wire [RSY_DD_AXI_DW-1:0] axi_rdata;
  input wire [1:0] axi_rresp;
  input wire axi_rlast;
  output wire axi_awvalid;
  input wire axi_awready;
  output wire [RSY_DD_AXI_IDW-1:0] axi_awid;
  output wire [RSY_DD_AXI_AW-1:0] axi_awaddr;
  output wire [7:0] axi_awlen;
  output wire [2:0] axi_awsize;
  output wire [1:0] axi_awburst;
  output wire axi_wvalid;
  input wire axi_wready;
  output wire [RSY_DD_AXI_DW-1:0] axi_wdata;
  output wire [RSY_DD_AXI_SW-1:0] axi_wstrb;
  output wire axi_wlast;
  input wire axi_bvalid;
  output wire axi_bready;
  input wire [RSY_DD_AXI_IDW-1:0] axi_bid;
  input wire [1:0] axi_bresp;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [RSY_DD_APB_AW-1:0] apb_paddr;
  input wire [RSY_DD_APB_DW-1:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  output wire [RSY_DD_APB_DW-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq;

  wire rst_sync_n;

  // registers
  wire regs_enable;
  wire regs_abort;
  wire regs_enable_set;
  wire regs_enable_clear;
  wire regs_ring_write;
  wire regs_tail_write;
  wire [RSY_DD_AXI_AW-1:0] regs_desc_base;
  wire [RSY_DD_DSIZE_W-1:0] regs_desc_size;
  wire [RSY_DD_DPTR_W-1:0] regs_desc_tail;

  // job control
  wire [RSY_DD_DPTR_W-1:0] job_head;
  wire job_busy;
  wire job_abort_done;
  wire job_halt_desc;
  wire job_halt_completion;
  wire job_ev_done;
  wire job_ev_error;
  wire job_ev_halt;
  wire job_ev_abort_done;
  wire job_ev_read_error;
  wire job_ev_write_error;
  wire job_start;
  wire job_active;
  wire job_invalid;
  wire job_stop;
  wire [RSY_DD_STATUS_W-1:0] job_status;
  wire [RSY_DD_AXI_AW-1:0] job_in_base;
  wire [RSY_DD_AXI_AW-1:0] job_out_base;
  wire [RSY_DD_AXI_AW-1:0] job_table_base;
  wire [RSY_DD_PITCH_W-1:0] job_in_pitch;
  wire [RSY_DD_PITCH_W-1:0] job_out_pitch;
  wire [RSY_DD_LEN_W-1:0] job_len;
  wire [RSY_DD_LEN_W-1:0] job_tout;
  wire [3:0] job_c;
  wire [3:0] job_s;
  wire [RSY_DD_K_W-1:0] job_k;
  wire [RSY_DD_SHIFT_W-1:0] job_shift;
  wire job_narrow;
  wire job_table;
  wire [RSY_DD_JTAG_W-1:0] job_tag;
  wire [RSY_DD_AXI_AW-1:0] job_desc_addr;
  wire job_next_table;
  wire [RSY_DD_AXI_AW-1:0] job_next_table_base;
  wire [3:0] job_next_c;
  wire job_next_discard;
  wire job_next_wait;
  wire job_desc_req;
  wire [RSY_DD_AXI_AW-1:0] job_desc_addr_req;

  // row fetch
  wire fetch_desc_ack;
  wire fetch_tag_valid;
  wire [RSY_DD_TAG_W-1:0] fetch_tag_id;
  wire [RSY_DD_ROW_W-1:0] fetch_tag_ring;
  wire [RSY_DD_SLOT_W-1:0] fetch_tag_slot;
  wire [RSY_DD_BURST_W-1:0] fetch_tag_word;
  wire [RSY_DD_R-1:0] fetch_stream_valid;
  wire [RSY_DD_R*RSY_DD_BURST_W-1:0] fetch_stream_word;
  wire [RSY_DD_R*RSY_DD_LANE_W-1:0] fetch_stream_lane;
  wire fetch_range;
  wire fetch_table_error;
  wire fetch_rows_idle;
  wire fetch_idle;

  // read return
  wire rtn_tag_free;
  wire [RSY_DD_TAG_W-1:0] rtn_tag_free_id;
  wire rtn_row_error;
  wire rtn_desc_valid;
  wire [RSY_DD_AXI_DW-1:0] rtn_desc_data;
  wire [1:0] rtn_desc_resp;
  wire rtn_desc_last;
  wire rtn_table_valid;
  wire [RSY_DD_AXI_DW-1:0] rtn_table_data;
  wire [1:0] rtn_table_resp;
  wire rtn_table_last;
  wire rtn_fill_valid;
  wire [RSY_DD_ROW_W-1:0] rtn_fill_ring;
  wire [RSY_DD_SLOT_W-1:0] rtn_fill_slot;
  wire [RSY_DD_R-1:0] rtn_ring_grant;
  wire [RSY_DD_R*RSY_DD_AXI_DW-1:0] rtn_ring_data;

  // tree network
  wire [RSY_DD_R-1:0] tree_slot_free;
  wire [RSY_DD_R-1:0] tree_ring_read;
  wire [RSY_DD_R*RSY_DD_RING_AW-1:0] tree_ring_addr;
  wire tree_out_valid;
  wire tree_out_keep;
  wire [RSY_DD_R*2*RSY_DD_SAMPLE_W-1:0] tree_out_data;
  wire [RSY_DD_R*2-1:0] tree_out_sat;
  wire tree_wait_ring;
  wire tree_wait_out;

  // output writer
  wire out_tree_ready;
  wire out_write_error;
  wire out_record_offer;
  wire out_done;
  wire [1:0] out_done_resp;
  wire out_writes_idle;
  wire out_wbeat;
  wire [RSY_DD_SAT_INC_W-1:0] out_sat_inc;

  rsy_reset_sync u_reset_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
  );

  rsy_dd_regs u_regs (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_paddr          (apb_paddr),
    .apb_pwdata         (apb_pwdata),
    .apb_pstrb          (apb_pstrb),
    .apb_pprot          (apb_pprot),
    .apb_prdata         (apb_prdata),
    .apb_pready         (apb_pready),
    .apb_pslverr        (apb_pslverr),
    .irq                (irq),
    .job_head           (job_head),
    .job_busy           (job_busy),
    .job_abort_done     (job_abort_done),
    .job_halt_desc      (job_halt_desc),
    .job_halt_completion(job_halt_completion),
    .job_ev_done        (job_ev_done),
    .job_ev_error       (job_ev_error),
    .job_ev_halt        (job_ev_halt),
    .job_ev_abort_done  (job_ev_abort_done),
    .job_ev_read_error  (job_ev_read_error),
    .job_ev_write_error (job_ev_write_error),
    .job_active         (job_active),
    .out_done           (out_done),
    .out_sat_inc        (out_sat_inc),
    .tree_wait_ring     (tree_wait_ring),
    .tree_wait_out      (tree_wait_out),
    .out_wbeat          (out_wbeat),
    .regs_enable        (regs_enable),
    .regs_abort         (regs_abort),
    .regs_enable_set    (regs_enable_set),
    .regs_enable_clear  (regs_enable_clear),
    .regs_ring_write    (regs_ring_write),
    .regs_tail_write    (regs_tail_write),
    .regs_desc_base     (regs_desc_base),
    .regs_desc_size     (regs_desc_size),
    .regs_desc_tail     (regs_desc_tail)
  );

  rsy_dd_job u_job (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .regs_enable        (regs_enable),
    .regs_abort         (regs_abort),
    .regs_enable_set    (regs_enable_set),
    .regs_enable_clear  (regs_enable_clear),
    .regs_ring_write    (regs_ring_write),
    .regs_tail_write    (regs_tail_write),
    .regs_desc_base     (regs_desc_base),
    .regs_desc_size     (regs_desc_size),
    .regs_desc_tail     (regs_desc_tail),
    .fetch_desc_ack     (fetch_desc_ack),
    .rtn_desc_valid     (rtn_desc_valid),
    .rtn_desc_data      (rtn_desc_data),
    .rtn_desc_resp      (rtn_desc_resp),
    .rtn_desc_last      (rtn_desc_last),
    .fetch_range        (fetch_range),
    .fetch_table_error  (fetch_table_error),
    .fetch_rows_idle    (fetch_rows_idle),
    .fetch_idle         (fetch_idle),
    .rtn_row_error      (rtn_row_error),
    .out_write_error    (out_write_error),
    .out_record_offer   (out_record_offer),
    .out_done           (out_done),
    .out_done_resp      (out_done_resp),
    .out_writes_idle    (out_writes_idle),
    .job_head           (job_head),
    .job_busy           (job_busy),
    .job_abort_done     (job_abort_done),
    .job_halt_desc      (job_halt_desc),
    .job_halt_completion(job_halt_completion),
    .job_ev_done        (job_ev_done),
    .job_ev_error       (job_ev_error),
    .job_ev_halt        (job_ev_halt),
    .job_ev_abort_done  (job_ev_abort_done),
    .job_ev_read_error  (job_ev_read_error),
    .job_ev_write_error (job_ev_write_error),
    .job_start          (job_start),
    .job_active         (job_active),
    .job_invalid        (job_invalid),
    .job_stop           (job_stop),
    .job_status         (job_status),
    .job_in_base        (job_in_base),
    .job_out_base       (job_out_base),
    .job_table_base     (job_table_base),
    .job_in_pitch       (job_in_pitch),
    .job_out_pitch      (job_out_pitch),
    .job_len            (job_len),
    .job_tout           (job_tout),
    .job_c              (job_c),
    .job_s              (job_s),
    .job_k              (job_k),
    .job_shift          (job_shift),
    .job_narrow         (job_narrow),
    .job_table          (job_table),
    .job_tag            (job_tag),
    .job_desc_addr      (job_desc_addr),
    .job_next_table     (job_next_table),
    .job_next_table_base(job_next_table_base),
    .job_next_c         (job_next_c),
    .job_next_discard   (job_next_discard),
    .job_next_wait      (job_next_wait),
    .job_desc_req       (job_desc_req),
    .job_desc_addr_req  (job_desc_addr_req)
  );

  rsy_dd_fetch u_fetch (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .axi_arvalid        (axi_arvalid),
    .axi_arready        (axi_arready),
    .axi_arid           (axi_arid),
    .axi_araddr         (axi_araddr),
    .axi_arlen          (axi_arlen),
    .axi_arsize         (axi_arsize),
    .axi_arburst        (axi_arburst),
    .job_start          (job_start),
    .job_active         (job_active),
    .job_invalid        (job_invalid),
    .job_stop           (job_stop),
    .job_in_base        (job_in_base),
    .job_table_base     (job_table_base),
    .job_in_pitch       (job_in_pitch),
    .job_len            (job_len),
    .job_tout           (job_tout),
    .job_c              (job_c),
    .job_s              (job_s),
    .job_k              (job_k),
    .job_narrow         (job_narrow),
    .job_table          (job_table),
    .job_next_table     (job_next_table),
    .job_next_table_base(job_next_table_base),
    .job_next_c         (job_next_c),
    .job_next_discard   (job_next_discard),
    .job_next_wait      (job_next_wait),
    .job_desc_req       (job_desc_req),
    .job_desc_addr_req  (job_desc_addr_req),
    .rtn_tag_free       (rtn_tag_free),
    .rtn_tag_free_id    (rtn_tag_free_id),
    .rtn_table_valid    (rtn_table_valid),
    .rtn_table_data     (rtn_table_data),
    .rtn_table_resp     (rtn_table_resp),
    .rtn_table_last     (rtn_table_last),
    .tree_slot_free     (tree_slot_free),
    .fetch_desc_ack     (fetch_desc_ack),
    .fetch_tag_valid    (fetch_tag_valid),
    .fetch_tag_id       (fetch_tag_id),
    .fetch_tag_ring     (fetch_tag_ring),
    .fetch_tag_slot     (fetch_tag_slot),
    .fetch_tag_word     (fetch_tag_word),
    .fetch_stream_valid (fetch_stream_valid),
    .fetch_stream_word  (fetch_stream_word),
    .fetch_stream_lane  (fetch_stream_lane),
    .fetch_range        (fetch_range),
    .fetch_table_error  (fetch_table_error),
    .fetch_rows_idle    (fetch_rows_idle),
    .fetch_idle         (fetch_idle)
  );

  rsy_dd_rtn u_rtn (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .axi_rvalid     (axi_rvalid),
    .axi_rready     (axi_rready),
    .axi_rid        (axi_rid),
    .axi_rdata      (axi_rdata),
    .axi_rresp      (axi_rresp),
    .axi_rlast      (axi_rlast),
    .job_start      (job_start),
    .job_stop       (job_stop),
    .fetch_tag_valid(fetch_tag_valid),
    .fetch_tag_id   (fetch_tag_id),
    .fetch_tag_ring (fetch_tag_ring),
    .fetch_tag_slot (fetch_tag_slot),
    .fetch_tag_word (fetch_tag_word),
    .tree_ring_read (tree_ring_read),
    .tree_ring_addr (tree_ring_addr),
    .rtn_tag_free   (rtn_tag_free),
    .rtn_tag_free_id(rtn_tag_free_id),
    .rtn_row_error  (rtn_row_error),
    .rtn_desc_valid (rtn_desc_valid),
    .rtn_desc_data  (rtn_desc_data),
    .rtn_desc_resp  (rtn_desc_resp),
    .rtn_desc_last  (rtn_desc_last),
    .rtn_table_valid(rtn_table_valid),
    .rtn_table_data (rtn_table_data),
    .rtn_table_resp (rtn_table_resp),
    .rtn_table_last (rtn_table_last),
    .rtn_fill_valid (rtn_fill_valid),
    .rtn_fill_ring  (rtn_fill_ring),
    .rtn_fill_slot  (rtn_fill_slot),
    .rtn_ring_grant (rtn_ring_grant),
    .rtn_ring_data  (rtn_ring_data)
  );

  rsy_dd_tree u_tree (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .job_start         (job_start),
    .job_active        (job_active),
    .job_invalid       (job_invalid),
    .job_stop          (job_stop),
    .job_c             (job_c),
    .job_k             (job_k),
    .job_tout          (job_tout),
    .job_narrow        (job_narrow),
    .job_shift         (job_shift),
    .fetch_stream_valid(fetch_stream_valid),
    .fetch_stream_word (fetch_stream_word),
    .fetch_stream_lane (fetch_stream_lane),
    .rtn_fill_valid    (rtn_fill_valid),
    .rtn_fill_ring     (rtn_fill_ring),
    .rtn_fill_slot     (rtn_fill_slot),
    .rtn_ring_grant    (rtn_ring_grant),
    .rtn_ring_data     (rtn_ring_data),
    .out_tree_ready    (out_tree_ready),
    .tree_slot_free    (tree_slot_free),
    .tree_ring_read    (tree_ring_read),
    .tree_ring_addr    (tree_ring_addr),
    .tree_out_valid    (tree_out_valid),
    .tree_out_keep     (tree_out_keep),
    .tree_out_data     (tree_out_data),
    .tree_out_sat      (tree_out_sat),
    .tree_wait_ring    (tree_wait_ring),
    .tree_wait_out     (tree_wait_out)
  );

  rsy_dd_out u_out (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .axi_awvalid     (axi_awvalid),
    .axi_awready     (axi_awready),
    .axi_awid        (axi_awid),
    .axi_awaddr      (axi_awaddr),
    .axi_awlen       (axi_awlen),
    .axi_awsize      (axi_awsize),
    .axi_awburst     (axi_awburst),
    .axi_wvalid      (axi_wvalid),
    .axi_wready      (axi_wready),
    .axi_wdata       (axi_wdata),
    .axi_wstrb       (axi_wstrb),
    .axi_wlast       (axi_wlast),
    .axi_bvalid      (axi_bvalid),
    .axi_bready      (axi_bready),
    .axi_bid         (axi_bid),
    .axi_bresp       (axi_bresp),
    .job_start       (job_start),
    .job_active      (job_active),
    .job_invalid     (job_invalid),
    .job_stop        (job_stop),
    .job_status      (job_status),
    .job_out_base    (job_out_base),
    .job_out_pitch   (job_out_pitch),
    .job_tout        (job_tout),
    .job_c           (job_c),
    .job_tag         (job_tag),
    .job_desc_addr   (job_desc_addr),
    .tree_out_valid  (tree_out_valid),
    .tree_out_keep   (tree_out_keep),
    .tree_out_data   (tree_out_data),
    .tree_out_sat    (tree_out_sat),
    .fetch_rows_idle (fetch_rows_idle),
    .out_tree_ready  (out_tree_ready),
    .out_write_error (out_write_error),
    .out_record_offer(out_record_offer),
    .out_done        (out_done),
    .out_done_resp   (out_done_resp),
    .out_writes_idle (out_writes_idle),
    .out_wbeat       (out_wbeat),
    .out_sat_inc     (out_sat_inc)
  );

endmodule
