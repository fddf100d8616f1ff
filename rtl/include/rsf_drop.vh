// Drop reasons, one statistics counter each

// Ingress, counted per packet unless noted
localparam integer RSF_DROP_ING_RUNT = 0;
localparam integer RSF_DROP_ING_GIANT = 1;
localparam integer RSF_DROP_ING_TKEEP = 2;
localparam integer RSF_DROP_ING_DEST = 3;
localparam integer RSF_DROP_ING_SCHED_CAP = 4;
localparam integer RSF_DROP_ING_SCHED_UNLOCKED = 5;
localparam integer RSF_DROP_ING_UNCORR = 6;
localparam integer RSF_DROP_ING_FLUSH = 7;
localparam integer RSF_ING_NDROP = 8;

// Plane receivers and control, counted per cell
localparam integer RSF_DROP_RX_HDR_CRC = 8;
localparam integer RSF_DROP_RX_CTL_CRC = 9;
localparam integer RSF_DROP_RX_MISROUTE = 10;
localparam integer RSF_DROP_RX_SRC_DISABLED = 11;
localparam integer RSF_DROP_TX_SCHED_MISS = 12;
localparam integer RSF_DROP_CTL_STALE = 13;
localparam integer RSF_SPR_NDROP = 5;
localparam integer RSF_CRD_NDROP = 1;

// Resequencer, counted per cell
localparam integer RSF_DROP_ROB_UNSYNCED = 14;
localparam integer RSF_DROP_ROB_WINDOW = 15;
localparam integer RSF_DROP_ROB_DUPLICATE = 16;
localparam integer RSF_DROP_ROB_RESYNC = 17;
localparam integer RSF_DROP_SCHED_LATE = 18;
localparam integer RSF_DROP_SCHED_CLOSE = 19;
localparam integer RSF_DROP_SCHED_FAR = 20;
localparam integer RSF_DROP_SCHED_PART_FULL = 21;
localparam integer RSF_DROP_SCHED_ORDER = 22;
localparam integer RSF_DROP_SCHED_UNLOCKED = 23;
localparam integer RSF_DROP_SCHED_MISMATCH = 24;
localparam integer RSF_ROB_NDROP = 11;

// Reassembly, counted per packet unless noted
localparam integer RSF_DROP_RSM_GAP = 25;
localparam integer RSF_DROP_RSM_NO_SOP = 26;
localparam integer RSF_DROP_RSM_LENGTH = 27;
localparam integer RSF_DROP_RSM_TOO_LONG = 28;
localparam integer RSF_DROP_RSM_UNCORR = 29;
localparam integer RSF_DROP_RSM_RESYNC = 30;
localparam integer RSF_DROP_RSM_SCHED_BP = 31;
localparam integer RSF_RSM_NDROP = 7;

localparam integer RSF_NUM_DROPS = 32;

// Checker classes, one sticky fault status bit per class and unit
localparam integer RSF_CHK_PARITY = 0;
localparam integer RSF_CHK_FSM = 1;
localparam integer RSF_CHK_TVEC = 2;
localparam integer RSF_CHK_RELCMP = 3;
localparam integer RSF_CHK_ECC1 = 4;
localparam integer RSF_CHK_ECC2 = 5;
localparam integer RSF_CHK_CRC = 6;
localparam integer RSF_CHK_W = 7;

// Classes that drive the fault output. ECC2 is only raised by RAMs that hold
// pointers, sequence numbers or window state; an uncorrectable cell payload is
// a counted packet drop instead.
localparam [RSF_CHK_W-1:0] RSF_CHK_FAULT_MASK = 7'b010_1111;

// Units in fault status order
localparam integer RSF_UNIT_ING = 0;
localparam integer RSF_UNIT_SPR = 1;
localparam integer RSF_UNIT_CRD = 2;
localparam integer RSF_UNIT_CAL = 3;
localparam integer RSF_UNIT_ROB = 4;
localparam integer RSF_UNIT_RSM = 5;
localparam integer RSF_UNIT_SM = 6;
localparam integer RSF_UNIT_CSR = 7;
localparam integer RSF_NUM_UNITS = 8;
