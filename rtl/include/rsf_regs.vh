// APB register offsets, byte addresses

localparam integer RSF_APB_AW = 16;
localparam [31:0] RSF_ID_VALUE = 32'h5253_4601;

// Identification and control
localparam [15:0] RSF_REG_ID = 16'h0000;
localparam [15:0] RSF_REG_CTRL = 16'h0004;
localparam [15:0] RSF_REG_EP_ID = 16'h0008;
localparam [15:0] RSF_REG_STATUS = 16'h000C;
localparam [15:0] RSF_REG_COMMIT = 16'h0010;

// Shadowed modes, applied at the superframe boundary after a commit
localparam [15:0] RSF_REG_PLANE_MASK = 16'h0020;
localparam [15:0] RSF_REG_EP_COUNT = 16'h0024;
localparam [15:0] RSF_REG_CLASS_MODE = 16'h0028;
localparam [15:0] RSF_REG_DELAY = 16'h002C;
localparam [15:0] RSF_REG_ACT_PLANE_MASK = 16'h0030;
localparam [15:0] RSF_REG_ACT_EP_COUNT = 16'h0034;
localparam [15:0] RSF_REG_ACT_CLASS_MODE = 16'h0038;
localparam [15:0] RSF_REG_ACT_DELAY = 16'h003C;

// Direct configuration
localparam [15:0] RSF_REG_PEER_EN = 16'h0040;
localparam [15:0] RSF_REG_KA_PERIOD = 16'h0044;
localparam [15:0] RSF_REG_KA_TIMEOUT = 16'h0048;
localparam [15:0] RSF_REG_REFRESH = 16'h004C;
localparam [15:0] RSF_REG_QUIET = 16'h0050;
localparam [15:0] RSF_REG_GAP_TIMEOUT = 16'h0054;
localparam [15:0] RSF_REG_SCHED_TIMEOUT = 16'h0058;
localparam [15:0] RSF_REG_SCHED_PART = 16'h005C;
localparam [15:0] RSF_REG_QUANTUM = 16'h0060;
localparam [15:0] RSF_REG_DRAIN_RATE = 16'h0064;
localparam [15:0] RSF_REG_VOQ_CAP = 16'h0068;
localparam [15:0] RSF_REG_TV_PERIOD = 16'h006C;

// Timebase
localparam [15:0] RSF_REG_TB_LOAD_LO = 16'h0080;
localparam [15:0] RSF_REG_TB_LOAD_HI = 16'h0084;
localparam [15:0] RSF_REG_TB_CTRL = 16'h0088;
localparam [15:0] RSF_REG_TB_NOW_LO = 16'h008C;
localparam [15:0] RSF_REG_TB_NOW_HI = 16'h0090;

// Calendar control
localparam [15:0] RSF_REG_CAL_CTRL = 16'h0094;
localparam [15:0] RSF_REG_CAL_STATUS = 16'h0098;

// Interrupts and faults
localparam [15:0] RSF_REG_INT_STATUS = 16'h00A0;
localparam [15:0] RSF_REG_INT_ENABLE = 16'h00A4;
localparam [15:0] RSF_REG_FAULT_STATUS_LO = 16'h00A8;
localparam [15:0] RSF_REG_FAULT_STATUS_HI = 16'h00AC;

// Drop counters, one word per reason in rsf_drop.vh order
localparam [15:0] RSF_REG_DROP_BASE = 16'h0100;

// Traffic counters
localparam [15:0] RSF_REG_TX_CELLS_BASE = 16'h0200;
localparam [15:0] RSF_REG_RX_CELLS_BASE = 16'h0210;
localparam [15:0] RSF_REG_TX_CTRL = 16'h0220;
localparam [15:0] RSF_REG_RX_CTRL = 16'h0224;
localparam [15:0] RSF_REG_ECC_CORR = 16'h0228;
localparam [15:0] RSF_REG_RESYNC_CNT = 16'h022C;
localparam [15:0] RSF_REG_PKTS_IN = 16'h0230;
localparam [15:0] RSF_REG_PKTS_OUT = 16'h0234;

// Calendar shadow bank, word per entry, 0x4000 + (plane * 1024 + slot) * 4
localparam [15:0] RSF_REG_CAL_BASE = 16'h4000;
localparam integer RSF_CAL_ENTRY_W = 8;

// CTRL fields
localparam integer RSF_CTRL_ENABLE = 0;
localparam integer RSF_CTRL_FAIL_SILENT = 1;

// STATUS fields
localparam integer RSF_STATUS_LOCKED = 0;
localparam integer RSF_STATUS_QUIET = 1;
localparam integer RSF_STATUS_FAULT = 2;
localparam integer RSF_STATUS_COMMIT_PEND = 3;
localparam integer RSF_STATUS_PLANE_UP_LO = 4;
localparam integer RSF_STATUS_PLANE_UP_HI = 7;
localparam integer RSF_STATUS_PLANE_ACT_LO = 8;
localparam integer RSF_STATUS_PLANE_ACT_HI = 11;

// TB_CTRL and CAL_CTRL fields
localparam integer RSF_TB_CTRL_ARM = 0;
localparam integer RSF_CAL_CTRL_ARM = 0;

// Calendar entry fields
localparam integer RSF_CAL_DST_HI = 3;
localparam integer RSF_CAL_DST_LO = 0;
localparam integer RSF_CAL_CLASS_HI = 5;
localparam integer RSF_CAL_CLASS_LO = 4;
localparam integer RSF_CAL_VALID = 6;
localparam integer RSF_CAL_PARITY = 7;

// Interrupt status bits
localparam integer RSF_INT_DROP = 0;
localparam integer RSF_INT_ECC_CORR = 1;
localparam integer RSF_INT_LINK_CRC = 2;
localparam integer RSF_INT_PLANE_DOWN = 3;
localparam integer RSF_INT_PLANE_UP = 4;
localparam integer RSF_INT_PULSE_OFFGRID = 5;
localparam integer RSF_INT_PULSE_MISSING = 6;
localparam integer RSF_INT_LOCKED = 7;
localparam integer RSF_INT_CAL_SWAPPED = 8;
localparam integer RSF_INT_PEER_RESTART = 9;
localparam integer RSF_INT_FAULT = 10;
localparam integer RSF_INT_W = 11;

// Reset values
localparam [3:0] RSF_DEF_PLANE_MASK = 4'hF;
localparam [4:0] RSF_DEF_EP_COUNT = 5'd16;
localparam [7:0] RSF_DEF_CLASS_MODE = 8'b00_00_01_01;
localparam [12:0] RSF_DEF_DELAY = 13'd1024;
localparam [15:0] RSF_DEF_PEER_EN = 16'hFFFF;
localparam [15:0] RSF_DEF_KA_PERIOD = 16'd256;
localparam [15:0] RSF_DEF_KA_TIMEOUT = 16'd1024;
localparam [15:0] RSF_DEF_REFRESH = 16'd2048;
localparam [15:0] RSF_DEF_QUIET = 16'd1024;
localparam [15:0] RSF_DEF_GAP_TIMEOUT = 16'd10240;
localparam [15:0] RSF_DEF_SCHED_TIMEOUT = 16'd4096;
localparam [8:0] RSF_DEF_SCHED_PART = 9'd128;
localparam [31:0] RSF_DEF_QUANTUM = 32'h0808_1010;
localparam [15:0] RSF_DEF_DRAIN_RATE = 16'd256;
localparam [11:0] RSF_DEF_VOQ_CAP = 12'd256;
localparam [15:0] RSF_DEF_TV_PERIOD = 16'd1024;
