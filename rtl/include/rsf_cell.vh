// Cell header, kinds, service modes and control payload layout

// Header fields, bit 63 is sent first
localparam integer RSF_HDR_DST_HI = 63;
localparam integer RSF_HDR_DST_LO = 60;
localparam integer RSF_HDR_SRC_HI = 59;
localparam integer RSF_HDR_SRC_LO = 56;
localparam integer RSF_HDR_CLASS_HI = 55;
localparam integer RSF_HDR_CLASS_LO = 54;
localparam integer RSF_HDR_KIND_HI = 53;
localparam integer RSF_HDR_KIND_LO = 52;
localparam integer RSF_HDR_SEQ_HI = 51;
localparam integer RSF_HDR_SEQ_LO = 40;
localparam integer RSF_HDR_TS_HI = 39;
localparam integer RSF_HDR_TS_LO = 16;
localparam integer RSF_HDR_SOP = 15;
localparam integer RSF_HDR_EOP = 14;
localparam integer RSF_HDR_SIZE_HI = 13;
localparam integer RSF_HDR_SIZE_LO = 8;
localparam integer RSF_HDR_CRC_HI = 7;
localparam integer RSF_HDR_CRC_LO = 0;
localparam integer RSF_HDR_CRC_DATA_W = 56;

// Cell kinds
localparam [1:0] RSF_KIND_CREDIT = 2'd0;
localparam [1:0] RSF_KIND_SCHED = 2'd1;
localparam [1:0] RSF_KIND_CTRL = 2'd2;
localparam [1:0] RSF_KIND_KEEPALIVE = 2'd3;

// Per-class service modes
localparam [1:0] RSF_MODE_BE = 2'd0;
localparam [1:0] RSF_MODE_GC = 2'd1;
localparam [1:0] RSF_MODE_SCHED = 2'd2;

// Control payload, one 64-bit lane per class at bits 64*class + field
localparam integer RSF_CTL_LANE_W = 64;
localparam integer RSF_CTL_REQ_VALID = 63;
localparam integer RSF_CTL_REQ_SYNC = 62;
localparam integer RSF_CTL_REQ_EPOCH_HI = 61;
localparam integer RSF_CTL_REQ_EPOCH_LO = 59;
localparam integer RSF_CTL_REQ_BACKLOG_HI = 47;
localparam integer RSF_CTL_REQ_BACKLOG_LO = 36;
localparam integer RSF_CTL_REQ_NEXT_HI = 35;
localparam integer RSF_CTL_REQ_NEXT_LO = 24;
localparam integer RSF_CTL_REQ_END_HI = 23;
localparam integer RSF_CTL_REQ_END_LO = 12;
localparam integer RSF_CTL_GNT_VALID = 58;
localparam integer RSF_CTL_GNT_RESYNC = 57;
localparam integer RSF_CTL_GNT_EPOCH_HI = 56;
localparam integer RSF_CTL_GNT_EPOCH_LO = 54;
localparam integer RSF_CTL_GNT_LIMIT_HI = 11;
localparam integer RSF_CTL_GNT_LIMIT_LO = 0;

// Control payload lane 4 holds the endpoint fields
localparam integer RSF_CTL_EP_LANE_LO = 256;
localparam integer RSF_CTL_RESTART = 256 + 63;
localparam integer RSF_CTL_RXMASK_HI = 256 + 62;
localparam integer RSF_CTL_RXMASK_LO = 256 + 59;
localparam integer RSF_CTL_TXMASK_HI = 256 + 58;
localparam integer RSF_CTL_TXMASK_LO = 256 + 55;
localparam integer RSF_CTL_CLOSE = 256 + 54;
localparam integer RSF_CTL_UPMASK_HI = 256 + 53;
localparam integer RSF_CTL_UPMASK_LO = 256 + 50;
localparam integer RSF_CTL_MASK_EPOCH_HI = 256 + 49;
localparam integer RSF_CTL_MASK_EPOCH_LO = 256 + 47;
localparam integer RSF_CTL_ECHO_EPOCH_HI = 256 + 46;
localparam integer RSF_CTL_ECHO_EPOCH_LO = 256 + 44;
localparam integer RSF_CTL_ECHO_VALID = 256 + 43;

// Keepalive payload
localparam integer RSF_KA_PLANE_HI = 1;
localparam integer RSF_KA_PLANE_LO = 0;
localparam integer RSF_KA_COUNT_HI = 31;
localparam integer RSF_KA_COUNT_LO = 16;

// CRC-16 covers payload bytes 0 to 61 and sits in bytes 62 and 63
localparam integer RSF_CTL_CRC_BYTES = 62;
localparam integer RSF_CTL_BODY_W = 496;
localparam integer RSF_CTL_CRC_HI = 511;
localparam integer RSF_CTL_CRC_LO = 496;
