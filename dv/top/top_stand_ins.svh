// Stand-in peers for the top-level tests with sixteen endpoints

localparam int SOURCE = 0;
localparam int EP_COUNT = 16;

// Endpoints 4 to 15 exist only as control cells that the test puts on the planes toward SOURCE.
// Each answers the requests it sees with a grant and keeps its own flows synced.
localparam int FIRST_STAND_IN = TB_NUM_EP;

// Control cells already inside a plane have arrived this long after their source went quiet
localparam int SETTLE = 512;

bit stand_ins_on;
bit stand_ins_paused;

// Stand-ins as sources toward SOURCE and as destinations of its flows
int ctl_seq[RSF_NUM_EP];
longint next_due[RSF_NUM_EP];
bit request_seen[RSF_NUM_EP][RSF_NUM_CLASSES];
int request_epoch[RSF_NUM_EP][RSF_NUM_CLASSES];
int request_next[RSF_NUM_EP][RSF_NUM_CLASSES];
int own_epoch[RSF_NUM_EP][RSF_NUM_CLASSES];
bit own_synced[RSF_NUM_EP][RSF_NUM_CLASSES];
longint restart_heard[RSF_NUM_EP];
bit last_restart[RSF_NUM_EP];
longint stand_in_cells;

// Receive pins of SOURCE
int rx_beat[TB_NUM_PLANES];
bit [63:0] rx_hdr[TB_NUM_PLANES];

// Takes this clock's word on plane p into rx_hdr and returns its beat in the cell, or -1 when the
// link is idle
function automatic int rx_word(int p);
  int beat = rx_beat[p];
  if (!tb_top.h.pl_rx_valid[SOURCE][p]) begin
    rx_beat[p] = 0;
    return -1;
  end
  if (beat < RSF_HDR_BEATS)
    rx_hdr[p][32*(1-beat)+:32] = tb_top.h.pl_rx_data[SOURCE][RSF_LINK_W*p+:RSF_LINK_W];
  rx_beat[p] = beat + 1 == RSF_CELL_BEATS ? 0 : beat + 1;
  return beat;
endfunction

function automatic rsf_cell stand_in_cell(int peer, bit [RSF_CELL_BITS-1:0] payload);
  rsf_cell item = new;
  item.hdr = '0;
  item.hdr[RSF_HDR_DST_HI:RSF_HDR_DST_LO] = 4'(SOURCE);
  item.hdr[RSF_HDR_SRC_HI:RSF_HDR_SRC_LO] = 4'(peer);
  item.hdr[RSF_HDR_KIND_HI:RSF_HDR_KIND_LO] = 2'(RSF_KIND_CTRL);
  item.hdr[RSF_HDR_SEQ_HI:RSF_HDR_SEQ_LO] = 12'(ctl_seq[peer]);
  item.hdr[RSF_HDR_TS_HI:RSF_HDR_TS_LO] = 24'(tb_top.h.cycle);
  item.hdr[RSF_HDR_SOP] = 1'b1;
  item.hdr[RSF_HDR_EOP] = 1'b1;
  item.hdr[RSF_HDR_CRC_HI:RSF_HDR_CRC_LO] = rsf_crc8(item.hdr[63:8]);
  item.payload = payload;
  ctl_seq[peer] = (ctl_seq[peer] + 1) % TB_SEQ_MOD;
  return item;
endfunction

// Requests every flow of the stand-in and grants SOURCE up to the next_seq it reported
function automatic bit [RSF_CELL_BITS-1:0] basic_stand_in_payload(int peer);
  bit [RSF_CELL_BITS-1:0] payload = '0;
  for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
    int base = RSF_CTL_LANE_W * c;
    payload[base+RSF_CTL_REQ_VALID] = 1'b1;
    payload[base+RSF_CTL_REQ_SYNC] = !own_synced[peer][c];
    payload[base+RSF_CTL_REQ_EPOCH_LO+:RSF_EPOCH_W] = RSF_EPOCH_W'(own_epoch[peer][c]);
    if (request_seen[peer][c]) begin
      payload[base+RSF_CTL_GNT_VALID] = 1'b1;
      payload[base+RSF_CTL_GNT_EPOCH_LO+:RSF_EPOCH_W] = RSF_EPOCH_W'(request_epoch[peer][c]);
      payload[base+RSF_CTL_GNT_LIMIT_LO+:RSF_SEQ_W] = RSF_SEQ_W'(request_next[peer][c]);
    end
  end
  payload[RSF_CTL_RXMASK_LO+:RSF_NUM_PLANES] = '1;
  payload[RSF_CTL_TXMASK_LO+:RSF_NUM_PLANES] = '1;
  payload[RSF_CTL_UPMASK_LO+:RSF_NUM_PLANES] = '1;
  payload[RSF_CTL_CRC_HI:RSF_CTL_CRC_LO] = rsf_crc16(payload);
  return payload;
endfunction

// Each stand-in keeps to one plane, so its cells arrive in the order they were made
task automatic run_basic_stand_ins(int gap_min, int gap_max);
  for (int peer = FIRST_STAND_IN; peer < EP_COUNT; peer++) begin
    ctl_seq[peer]  = $urandom_range(TB_SEQ_MOD - 1);
    next_due[peer] = tb_top.h.cycle + $urandom_range(gap_max);
  end
  while (stand_ins_on) begin
    tb_top.h.wait_cycles(1);
    if (stand_ins_paused) continue;
    for (int peer = FIRST_STAND_IN; peer < EP_COUNT; peer++)
    if (tb_top.h.cycle >= next_due[peer]) begin
      tb_top.h.plane[peer % TB_NUM_PLANES].inject(SOURCE, stand_in_cell(peer,
          basic_stand_in_payload(peer)), tb_top.h.cycle);
      stand_in_cells++;
      next_due[peer] = tb_top.h.cycle + $urandom_range(gap_max, gap_min);
    end
  end
endtask

// Requests of SOURCE to a stand-in, and grants and resync demands for the stand-in's own flows
function automatic void follow_lanes(int peer, bit [RSF_CELL_BITS-1:0] payload);
  // SOURCE came up while the stand-ins were beyond its count, so its first cells to a stand-in
  // are announcements. The stand-in takes each as a restart, as an endpoint with the default QUIET
  // would, and drops SOURCE's normal cells for nine ticks after the first.
  if (payload[RSF_CTL_RESTART]) begin
    for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
      request_seen[peer][c] = 0;
      own_epoch[peer][c]  = (own_epoch[peer][c] + 1) % (1 << RSF_EPOCH_W);
      own_synced[peer][c] = 0;
    end
    if (!last_restart[peer]) restart_heard[peer] = tb_top.h.cycle;
    last_restart[peer] = 1;
    return;
  end
  if (last_restart[peer] && tb_top.h.cycle - restart_heard[peer] < 9 * (RSF_DEF_QUIET / 16)) return;
  last_restart[peer] = 0;

  for (int c = 0; c < RSF_NUM_CLASSES; c++) begin
    rsf_ctl_lane_t lane = rsf_decode_lane(payload, c);
    if (lane.req_valid) begin
      request_seen[peer][c]  = 1;
      request_epoch[peer][c] = lane.req_epoch;
      request_next[peer][c]  = lane.next_seq;
    end
    if (lane.gnt_valid && lane.gnt_epoch == own_epoch[peer][c]) begin
      if (lane.gnt_resync) begin
        own_epoch[peer][c]  = (own_epoch[peer][c] + 1) % (1 << RSF_EPOCH_W);
        own_synced[peer][c] = 0;
      end else own_synced[peer][c] = 1;
    end
  end
endfunction

task automatic read_counter(bit [15:0] addr, output int value);
  bit [31:0] raw;
  tb_top.h.read_reg(SOURCE, addr, raw);
  value = raw;
endtask

task automatic read_flush(output int value);
  read_counter(RSF_REG_DROP_BASE + 16'(4 * RSF_DROP_ING_FLUSH), value);
endtask

// Control toward SOURCE is held long enough that none is in flight when the counter is read
task automatic quiet_read(bit [15:0] addr, output int value);
  stand_ins_paused = 1;
  for (int e = 1; e < TB_NUM_EP; e++) tb_top.h.hold_ctrl(e, SOURCE);
  tb_top.h.wait_cycles(SETTLE);
  read_counter(addr, value);
  for (int e = 1; e < TB_NUM_EP; e++) tb_top.h.release_ctrl(e, SOURCE);
  stand_ins_paused = 0;
endtask
