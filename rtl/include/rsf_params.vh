// Block sizes and widths

// Fabric
localparam integer RSF_NUM_EP = 16;
localparam integer RSF_EP_W = 4;
localparam integer RSF_EPCNT_W = 5;
localparam integer RSF_NUM_PLANES = 4;
localparam integer RSF_PLANE_W = 2;
localparam integer RSF_NUM_CLASSES = 4;
localparam integer RSF_CLASS_W = 2;
localparam integer RSF_MODE_W = 2;

// Queues and windows, index = endpoint * 4 + class
localparam integer RSF_NUM_VOQ = 64;
localparam integer RSF_VOQ_W = 6;
localparam integer RSF_NUM_WIN = 64;
localparam integer RSF_WIN_W = 6;

// Cells
localparam integer RSF_CELL_BYTES = 64;
localparam integer RSF_CELL_BITS = 512;
localparam integer RSF_ECC_LANES = 8;
localparam integer RSF_CELL_ECC_BITS = 576;
localparam integer RSF_HDR_BITS = 64;
localparam integer RSF_LINK_W = 32;
localparam integer RSF_CELL_BEATS = 18;
localparam integer RSF_HDR_BEATS = 2;
localparam integer RSF_SIZE_W = 6;
localparam integer RSF_MAX_PKT_CELLS = 32;
localparam integer RSF_MIN_PKT_BYTES = 64;
localparam integer RSF_MAX_PKT_BYTES = 2048;

// Host ports
localparam integer RSF_AXIS_W = 128;
localparam integer RSF_AXIS_KEEP_W = 16;
localparam integer RSF_AXIS_BEATS_PER_CELL = 4;

// Memories
localparam integer RSF_CBUF_CELLS = 2048;
localparam integer RSF_CBUF_AW = 11;
localparam integer RSF_ROB_CELLS = 512;
localparam integer RSF_ROB_AW = 9;
localparam integer RSF_REORDER_ENTRIES = 4096;
localparam integer RSF_REORDER_AW = 12;
localparam integer RSF_CAL_WORDS = 8192;
localparam integer RSF_CAL_AW = 13;

// Sequence numbers, time and credit
localparam integer RSF_SEQ_W = 12;
localparam integer RSF_SEQ_HALF = 2048;
localparam integer RSF_TS_W = 24;
localparam integer RSF_TIME_W = 48;
localparam integer RSF_WINDOW = 64;
localparam integer RSF_GRANT_UNIT = 4;
localparam integer RSF_COMPL_RESERVE = 36;
localparam integer RSF_EPOCH_W = 3;
localparam integer RSF_BACKLOG_W = 12;
localparam integer RSF_VOQ_CNT_W = 12;
localparam integer RSF_RX_BUF_CELLS = 2;
localparam integer RSF_LINK_CRD_W = 3;

// Timing grid
localparam integer RSF_SLOTS = 1024;
localparam integer RSF_SLOT_W = 10;
localparam integer RSF_SLOT_CYCLES = 18;
localparam integer RSF_PHASE_W = 5;
localparam integer RSF_PLANE_OFFSET = 4;
localparam integer RSF_SF_CYCLES = 18432;
localparam integer RSF_D_W = 13;
localparam integer RSF_D_MIN = 256;
localparam integer RSF_D_MAX = 4096;

// Unit handshake latencies
localparam integer RSF_POP_LAT = 3;
localparam integer RSF_GO_LAT = 4;
localparam integer RSF_SCHED_LEAD = 2;
localparam integer RSF_STAMP_LAT = 1;
localparam integer RSF_HELD_W = 10;

// CSR widths
localparam integer RSF_TMO_W = 16;
localparam integer RSF_QUANTUM_W = 8;
localparam integer RSF_PART_W = 9;
localparam integer RSF_PART_MAX = 384;
