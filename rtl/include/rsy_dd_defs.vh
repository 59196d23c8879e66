// constants shared by both builds of the dedispersion engine

// bus shapes
localparam RSY_DD_AXI_IDW = 7;
localparam RSY_DD_AXI_AW = 40;
localparam RSY_DD_APB_AW = 16;
localparam RSY_DD_APB_DW = 32;
localparam [1:0] RSY_DD_BURST_INCR = 2'b01;
localparam [1:0] RSY_DD_RESP_OKAY = 2'b00;
localparam [1:0] RSY_DD_RESP_SLVERR = 2'b10;
localparam [1:0] RSY_DD_RESP_DECERR = 2'b11;

// read and write ids
localparam [6:0] RSY_DD_DESC_ID = 7'd64;
localparam [6:0] RSY_DD_TABLE_ID = 7'd65;
localparam [6:0] RSY_DD_WRITE_ID = 7'd0;

// address blocks
localparam RSY_DD_BLOCK_BYTES = 512;
localparam RSY_DD_BLOCK_SHIFT = 9;
localparam RSY_DD_ALIGN_BYTES = 64;
localparam RSY_DD_ALIGN_SHIFT = 6;
localparam RSY_DD_TABLE_BLOCK_ENTRIES = 256;

// rings
localparam RSY_DD_RING_SLOTS = 8;
localparam RSY_DD_SLOT_W = 3;

// samples and sums
localparam RSY_DD_SAMPLE_W = 16;
localparam RSY_DD_OFFSET_W = 16;
localparam RSY_DD_LEN_W = 25;
localparam RSY_DD_PITCH_W = 32;
localparam RSY_DD_SHIFT_W = 4;
localparam RSY_DD_SHIFT_FIELD_W = 5;
localparam RSY_DD_CNT_W = 32;
localparam RSY_DD_STATUS_W = 3;

// descriptor and completion ring
localparam RSY_DD_DPTR_W = 16;
localparam RSY_DD_DSIZE_W = 4;
localparam RSY_DD_JTAG_W = 32;
localparam RSY_DD_DESC_BYTES = 64;

// completion status
localparam [2:0] RSY_DD_ST_OK = 3'd0;
localparam [2:0] RSY_DD_ST_INVALID = 3'd1;
localparam [2:0] RSY_DD_ST_RANGE = 3'd2;
localparam [2:0] RSY_DD_ST_READ_ERROR = 3'd3;
localparam [2:0] RSY_DD_ST_WRITE_ERROR = 3'd4;
localparam [2:0] RSY_DD_ST_ABORTED = 3'd5;

// descriptor words (32-bit word index within the 64-byte descriptor)
localparam RSY_DD_DW_IN_LO = 0;
localparam RSY_DD_DW_IN_HI = 1;
localparam RSY_DD_DW_OUT_LO = 2;
localparam RSY_DD_DW_OUT_HI = 3;
localparam RSY_DD_DW_TABLE_LO = 4;
localparam RSY_DD_DW_TABLE_HI = 5;
localparam RSY_DD_DW_IN_PITCH = 6;
localparam RSY_DD_DW_OUT_PITCH = 7;
localparam RSY_DD_DW_LEN = 8;
localparam RSY_DD_DW_TOUT = 9;
localparam RSY_DD_DW_SHAPE = 10;
localparam RSY_DD_DW_TAG = 11;

// shape word fields (bit positions in descriptor word 10)
localparam RSY_DD_SF_C = 0;
localparam RSY_DD_SF_S = 4;
localparam RSY_DD_SF_K = 8;
localparam RSY_DD_SF_SHIFT = 12;
localparam RSY_DD_SF_NARROW = 20;
localparam RSY_DD_SF_TABLE = 21;

// completion record words
localparam RSY_DD_CW_STATUS = 0;
localparam RSY_DD_CW_TAG = 1;
localparam RSY_DD_CW_SATURATED = 2;
localparam RSY_DD_CW_CYCLES = 3;
localparam RSY_DD_CW_SAMPLES = 4;
localparam RSY_DD_CW_DONE_BIT = 31;

// registers
localparam [15:0] RSY_DD_REG_ID = 16'h0000;
localparam [15:0] RSY_DD_REG_CONFIG = 16'h0004;
localparam [15:0] RSY_DD_REG_CTRL = 16'h0008;
localparam [15:0] RSY_DD_REG_STATUS = 16'h000c;
localparam [15:0] RSY_DD_REG_IRQ_STATUS = 16'h0010;
localparam [15:0] RSY_DD_REG_IRQ_ENABLE = 16'h0014;
localparam [15:0] RSY_DD_REG_DESC_BASE_LO = 16'h0018;
localparam [15:0] RSY_DD_REG_DESC_BASE_HI = 16'h001c;
localparam [15:0] RSY_DD_REG_DESC_SIZE = 16'h0020;
localparam [15:0] RSY_DD_REG_DESC_TAIL = 16'h0024;
localparam [15:0] RSY_DD_REG_DESC_HEAD = 16'h0028;
localparam [15:0] RSY_DD_REG_JOBS = 16'h0040;
localparam [15:0] RSY_DD_REG_READ_ERRORS = 16'h0044;
localparam [15:0] RSY_DD_REG_WRITE_ERRORS = 16'h0048;
localparam [15:0] RSY_DD_REG_OUT_SAMPLES_LO = 16'h0050;
localparam [15:0] RSY_DD_REG_OUT_SAMPLES_HI = 16'h0054;
localparam [15:0] RSY_DD_REG_SAT_SAMPLES_LO = 16'h0058;
localparam [15:0] RSY_DD_REG_SAT_SAMPLES_HI = 16'h005c;
localparam [15:0] RSY_DD_REG_BUSY_LO = 16'h0060;
localparam [15:0] RSY_DD_REG_BUSY_HI = 16'h0064;
localparam [15:0] RSY_DD_REG_WAIT_RING_LO = 16'h0068;
localparam [15:0] RSY_DD_REG_WAIT_RING_HI = 16'h006c;
localparam [15:0] RSY_DD_REG_WAIT_OUT_LO = 16'h0070;
localparam [15:0] RSY_DD_REG_WAIT_OUT_HI = 16'h0074;

// control, status and interrupt bits
localparam RSY_DD_CTRL_ENABLE = 0;
localparam RSY_DD_CTRL_ABORT = 1;
localparam RSY_DD_STS_BUSY = 0;
localparam RSY_DD_STS_IDLE = 1;
localparam RSY_DD_STS_ABORT_DONE = 2;
localparam RSY_DD_STS_HALT_DESC = 3;
localparam RSY_DD_STS_HALT_COMPLETION = 4;
localparam RSY_DD_IRQ_DONE = 0;
localparam RSY_DD_IRQ_JOB_ERROR = 1;
localparam RSY_DD_IRQ_HALT = 2;
localparam RSY_DD_IRQ_ABORT_DONE = 3;
localparam RSY_DD_IRQ_W = 4;

// reset values
localparam [31:0] RSY_DD_ID_BASE = 32'h52534400;
localparam [3:0] RSY_DD_DESC_SIZE_RESET = 4'd1;
