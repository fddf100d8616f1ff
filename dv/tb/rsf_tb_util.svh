// Header and control payload helpers

typedef struct {
  int dst;
  int src;
  int cls;
  int kind;
  int seq;
  int stamp;
  bit sop;
  bit eop;
  int size;
  bit [7:0] crc;
} rsf_hdr_t;

// CRC-8, polynomial x^8 + x^2 + x + 1, zero start, header bit 63 first
function automatic bit [7:0] rsf_crc8(bit [RSF_HDR_CRC_DATA_W-1:0] data);
  bit [7:0] crc = 8'h00;
  for (int i = RSF_HDR_CRC_DATA_W - 1; i >= 0; i--) begin
    bit feedback = crc[7] ^ data[i];
    crc = {crc[6:0], 1'b0};
    if (feedback) crc = crc ^ 8'h07;
  end
  return crc;
endfunction

function automatic rsf_hdr_t rsf_decode_hdr(bit [63:0] hdr);
  rsf_hdr_t h;
  h.dst   = hdr[RSF_HDR_DST_HI:RSF_HDR_DST_LO];
  h.src   = hdr[RSF_HDR_SRC_HI:RSF_HDR_SRC_LO];
  h.cls   = hdr[RSF_HDR_CLASS_HI:RSF_HDR_CLASS_LO];
  h.kind  = hdr[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO];
  h.seq   = hdr[RSF_HDR_SEQ_HI:RSF_HDR_SEQ_LO];
  h.stamp = hdr[RSF_HDR_TS_HI:RSF_HDR_TS_LO];
  h.sop   = hdr[RSF_HDR_SOP];
  h.eop   = hdr[RSF_HDR_EOP];
  h.size  = hdr[RSF_HDR_SIZE_HI:RSF_HDR_SIZE_LO];
  h.crc   = hdr[RSF_HDR_CRC_HI:RSF_HDR_CRC_LO];
  return h;
endfunction

// CRC-16/CCITT-FALSE over payload bytes 0 to 61
function automatic bit [15:0] rsf_crc16(bit [RSF_CELL_BITS-1:0] payload);
  bit [15:0] crc = 16'hFFFF;
  for (int k = 0; k < RSF_CTL_CRC_BYTES; k++) begin
    crc = crc ^ {payload[8*k+:8], 8'h00};
    for (int i = 0; i < 8; i++) crc = crc[15] ? {crc[14:0], 1'b0} ^ 16'h1021 : {crc[14:0], 1'b0};
  end
  return crc;
endfunction

function automatic bit rsf_hdr_crc_ok(bit [63:0] hdr);
  return rsf_crc8(hdr[63:8]) == hdr[7:0];
endfunction

function automatic int rsf_flow(int src, int dst, int cls);
  return (src * RSF_NUM_EP + dst) * RSF_NUM_CLASSES + cls;
endfunction

// Sequence distance b - a modulo 4,096
function automatic int rsf_seq_diff(int b, int a);
  return (b - a) & (TB_SEQ_MOD - 1);
endfunction

// Request and grant fields of one control payload lane
typedef struct {
  bit req_valid;
  bit req_sync;
  int req_epoch;
  int backlog;
  int next_seq;
  int pkt_end;
  bit gnt_valid;
  bit gnt_resync;
  int gnt_epoch;
  int limit;
} rsf_ctl_lane_t;

function automatic rsf_ctl_lane_t rsf_decode_lane(bit [RSF_CELL_BITS-1:0] payload, int cls);
  rsf_ctl_lane_t l;
  bit [RSF_CTL_LANE_W-1:0] w = payload[cls*RSF_CTL_LANE_W+:RSF_CTL_LANE_W];
  l.req_valid = w[RSF_CTL_REQ_VALID];
  l.req_sync = w[RSF_CTL_REQ_SYNC];
  l.req_epoch = w[RSF_CTL_REQ_EPOCH_HI:RSF_CTL_REQ_EPOCH_LO];
  l.backlog = w[RSF_CTL_REQ_BACKLOG_HI:RSF_CTL_REQ_BACKLOG_LO];
  l.next_seq = w[RSF_CTL_REQ_NEXT_HI:RSF_CTL_REQ_NEXT_LO];
  l.pkt_end = w[RSF_CTL_REQ_END_HI:RSF_CTL_REQ_END_LO];
  l.gnt_valid = w[RSF_CTL_GNT_VALID];
  l.gnt_resync = w[RSF_CTL_GNT_RESYNC];
  l.gnt_epoch = w[RSF_CTL_GNT_EPOCH_HI:RSF_CTL_GNT_EPOCH_LO];
  l.limit = w[RSF_CTL_GNT_LIMIT_HI:RSF_CTL_GNT_LIMIT_LO];
  return l;
endfunction

class rsf_cell;
  bit [63:0] hdr;
  bit [RSF_CELL_BITS-1:0] payload;
  longint ready;
  // Cycle of beat 0 at the plane input
  longint start = -1;
  bit corrupted;
  int in_plane;
  int pkt_no = -1;
  // Put on a link by a test, so the scoreboard does not model it
  bit injected;
endclass

// Settings shared by the harness and the test
class rsf_tb_config;
  longint watchdog_cycles = 400_000;
  int num_ep = TB_NUM_EP;
  int ka_timeout = RSF_DEF_KA_TIMEOUT;
  int refresh = RSF_DEF_REFRESH;
  int sched_part = RSF_DEF_SCHED_PART;
  bit [3:0] plane_mask = 4'hF;
  bit latent_fault[TB_NUM_EP];
endclass
