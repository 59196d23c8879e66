// constants shared by both builds

// bus shapes
localparam RSY_AXI_IDW = 7;
localparam RSY_AXI_AW = 40;
localparam RSY_APB_AW = 16;
localparam RSY_APB_DW = 32;
localparam [1:0] RSY_BURST_INCR = 2'b01;
localparam [1:0] RSY_RESP_OKAY = 2'b00;
localparam [1:0] RSY_RESP_SLVERR = 2'b10;
localparam [1:0] RSY_RESP_DECERR = 2'b11;

// read tags
localparam RSY_TAGS = 64;
localparam RSY_TAG_W = 6;
localparam [6:0] RSY_DESC_ID_BASE = 7'd64;

// datapath words
localparam RSY_P_W = 16;
localparam RSY_THR_W = 24;
localparam RSY_WIN_W = 4;
localparam RSY_WIN_MAX = 8;
localparam RSY_JOB_SLOTS = 2;
localparam RSY_CREDIT_W = 7;
localparam RSY_CFIFO_DEPTH = 64;
localparam RSY_CHARGE_W = 24;

// rings and ring-pair RAMs
localparam RSY_RING_SLOTS = 8;
localparam RSY_SLOT_W = 3;
localparam RSY_SLOT_BINS = 128;
localparam RSY_SLOT_BYTES = 256;
localparam RSY_WORD_BINS = 16;
localparam RSY_RING_WORDS = 64;
localparam RSY_RING_WORD_W = 6;
localparam RSY_RAM_AW = 6;
localparam RSY_RAM_DW = 256;

// descriptor and candidate rings
localparam RSY_DPTR_W = 16;
localparam RSY_CPTR_W = 32;
localparam RSY_DSIZE_W = 4;
localparam RSY_CSIZE_W = 5;
localparam RSY_QUANTUM_W = 24;
localparam RSY_QUOTA_W = 24;
localparam RSY_DEFICIT_W = 26;
localparam RSY_BEAM_W = 16;
localparam RSY_DM_W = 16;
localparam RSY_JTAG_W = 32;
localparam RSY_DESC_BYTES = 64;
localparam RSY_REC_BYTES = 16;
localparam RSY_WR_OUTSTANDING = 16;

// completion status
localparam [2:0] RSY_ST_OK = 3'd0;
localparam [2:0] RSY_ST_INVALID = 3'd1;
localparam [2:0] RSY_ST_READ_ERROR = 3'd2;
localparam [2:0] RSY_ST_WRITE_ERROR = 3'd3;
localparam [2:0] RSY_ST_ABORTED = 3'd4;

// descriptor words (32-bit word index within the 64-byte descriptor)
localparam RSY_DW_ADDR_LO = 0;
localparam RSY_DW_ADDR_HI = 1;
localparam RSY_DW_NBINS = 2;
localparam RSY_DW_WINDOW = 3;
localparam RSY_DW_BEAM_DM = 4;
localparam RSY_DW_TAG = 5;
localparam RSY_DW_THRESH = 6;

// completion record words
localparam RSY_CW_STATUS = 0;
localparam RSY_CW_TAG = 1;
localparam RSY_CW_FIRST = 2;
localparam RSY_CW_RECORDS = 3;
localparam RSY_CW_DROP_SPECTRUM = 4;
localparam RSY_CW_DROP_INTERVAL = 5;
localparam RSY_CW_BINS = 6;
localparam RSY_CW_CHARGE = 7;
localparam RSY_CW_DONE_BIT = 31;

// candidate record words
localparam RSY_RW_BIN = 0;
localparam RSY_RW_SUM = 1;
localparam RSY_RW_BEAM_DM = 2;
localparam RSY_RW_QUEUE_LEVEL = 3;

// global registers
localparam [15:0] RSY_REG_ID = 16'h0000;
localparam [15:0] RSY_REG_CONFIG = 16'h0004;
localparam [15:0] RSY_REG_INTERVAL = 16'h0008;
localparam [15:0] RSY_REG_IRQ_SUMMARY = 16'h000c;
localparam [15:0] RSY_REG_BUSY_LO = 16'h0010;
localparam [15:0] RSY_REG_BUSY_HI = 16'h0014;
localparam [15:0] RSY_REG_STALL_LANE_LO = 16'h0018;
localparam [15:0] RSY_REG_STALL_LANE_HI = 16'h001c;
localparam [15:0] RSY_REG_STALL_CREDIT_LO = 16'h0020;
localparam [15:0] RSY_REG_STALL_CREDIT_HI = 16'h0024;
localparam [15:0] RSY_REG_READ_BURSTS_LO = 16'h0028;
localparam [15:0] RSY_REG_READ_BURSTS_HI = 16'h002c;
localparam [15:0] RSY_REG_READ_BEATS_LO = 16'h0030;
localparam [15:0] RSY_REG_READ_BEATS_HI = 16'h0034;

// queue register blocks
localparam [15:0] RSY_REG_QBASE = 16'h0100;
localparam [15:0] RSY_REG_QSTRIDE = 16'h0080;
localparam [6:0] RSY_QR_CTRL = 7'h00;
localparam [6:0] RSY_QR_STATUS = 7'h04;
localparam [6:0] RSY_QR_DESC_BASE_LO = 7'h08;
localparam [6:0] RSY_QR_DESC_BASE_HI = 7'h0c;
localparam [6:0] RSY_QR_DESC_SIZE = 7'h10;
localparam [6:0] RSY_QR_DESC_TAIL = 7'h14;
localparam [6:0] RSY_QR_DESC_HEAD = 7'h18;
localparam [6:0] RSY_QR_QUANTUM = 7'h1c;
localparam [6:0] RSY_QR_CAND_BASE_LO = 7'h20;
localparam [6:0] RSY_QR_CAND_BASE_HI = 7'h24;
localparam [6:0] RSY_QR_CAND_SIZE = 7'h28;
localparam [6:0] RSY_QR_CAND_HEAD = 7'h2c;
localparam [6:0] RSY_QR_CAND_TAIL = 7'h30;
localparam [6:0] RSY_QR_QUOTA_SPECTRUM = 7'h34;
localparam [6:0] RSY_QR_QUOTA_INTERVAL = 7'h38;
localparam [6:0] RSY_QR_IRQ_STATUS = 7'h3c;
localparam [6:0] RSY_QR_IRQ_ENABLE = 7'h40;
localparam [6:0] RSY_QR_JOBS = 7'h44;
localparam [6:0] RSY_QR_BINS_LO = 7'h48;
localparam [6:0] RSY_QR_BINS_HI = 7'h4c;
localparam [6:0] RSY_QR_RECORDS = 7'h50;
localparam [6:0] RSY_QR_DROP_SPECTRUM = 7'h54;
localparam [6:0] RSY_QR_DROP_INTERVAL = 7'h58;
localparam [6:0] RSY_QR_READ_ERRORS = 7'h5c;
localparam [6:0] RSY_QR_WRITE_ERRORS = 7'h60;

// queue control and status bits
localparam RSY_QC_ENABLE = 0;
localparam RSY_QC_DRAIN = 1;
localparam RSY_QC_ABORT = 2;
localparam RSY_QS_BUSY = 0;
localparam RSY_QS_IDLE = 1;
localparam RSY_QS_DRAINED = 2;
localparam RSY_QS_ABORT_DONE = 3;
localparam RSY_QS_HALT_DESC = 4;
localparam RSY_QS_HALT_COMPLETION = 5;
localparam RSY_QI_DONE = 0;
localparam RSY_QI_ERROR = 1;
localparam RSY_QI_DRAINED = 2;
localparam RSY_QI_ABORT_DONE = 3;

// reset values
localparam [23:0] RSY_QUANTUM_RESET = 24'd4096;
