// Stand-in peers for the control flood cases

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

// The includer builds the payload in its own stand_in_payload
function automatic rsf_cell stand_in_cell(int peer);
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
  item.payload = stand_in_payload(peer);
  ctl_seq[peer] = (ctl_seq[peer] + 1) % TB_SEQ_MOD;
  return item;
endfunction

// Requests of SOURCE to a stand-in, and grants and resync demands for the stand-in's own flows
function automatic void follow_lanes(int peer, bit [RSF_CELL_BITS-1:0] payload);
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
