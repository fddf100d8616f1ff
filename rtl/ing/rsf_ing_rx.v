// Host side of ingress. A two-beat skid register takes the AXI4-Stream beats,
// 64-byte cells are filled in a ring of three assembly buffers, and each
// packet is checked when its last beat is taken. A full buffer waits for the
// write stage in rsf_ing, which gets the cell and, with the last one, the
// packet verdict. Credit classes stall the port when a cell has no room, and
// scheduled packets stop storing instead and are dropped at tlast. A credit
// packet for a lost peer is never stored and never stalls the port.
module rsf_ing_rx (
    clk,
    rst_n,
    lat,
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tdest,
    s_axis_tuser,
    s_axis_tvalid,
    s_axis_tready,
    port_open,
    hold,
    csr_ep_id,
    csr_ep_count,
    csr_peer_en,
    csr_class_mode,
    csr_voq_cap,
    cal_locked,
    peer_lost,
    look_head_voq,
    look_head_cells,
    look_cur_voq,
    look_cur_cells,
    free_cells,
    take,
    ent_valid,
    ent_store,
    ent_last,
    ent_good,
    ent_reason,
    ent_cells,
    ent_voq,
    ent_bytes,
    ent_sched,
    ent_data,
    err
);

  `include "rsf_params.vh"
  `include "rsf_cell.vh"
  `include "rsf_drop.vh"

  localparam integer NumBufs = 3;
  localparam integer BufW = 2;
  localparam integer BeatW = 2;
  localparam integer ReasonW = 3;
  localparam integer CellCntW = 6;
  localparam integer OccW = RSF_VOQ_CNT_W + 2;
  localparam integer KeepCntW = 5;
  localparam integer LastBeat = RSF_AXIS_BEATS_PER_CELL - 1;
  localparam integer LastBufIndex = NumBufs - 1;
  localparam [CellCntW-1:0] MaxCells = RSF_MAX_PKT_CELLS[CellCntW-1:0];
  localparam [BufW-1:0] LastBuf = LastBufIndex[BufW-1:0];
  localparam [KeepCntW-1:0] FullBeatBytes = RSF_AXIS_KEEP_W[KeepCntW-1:0];
  localparam [BeatW-1:0] LastBeatIdx = LastBeat[BeatW-1:0];
  localparam [RSF_VOQ_CNT_W-1:0] FreeMargin = 3;

  // entry fields
  localparam integer EntStore = 0;
  localparam integer EntLast = 1;
  localparam integer EntGood = 2;
  localparam integer EntReasonLo = 3;
  localparam integer EntVoqLo = EntReasonLo + ReasonW;
  localparam integer EntCellsLo = EntVoqLo + RSF_VOQ_W;
  localparam integer EntBytesLo = EntCellsLo + CellCntW;
  localparam integer EntSched = EntBytesLo + RSF_SIZE_W;
  localparam integer EntW = EntSched + 1;

  // packet state fields
  localparam integer PktActive = 0;
  localparam integer PktBeatLo = 1;
  localparam integer PktCellsLo = PktBeatLo + BeatW;
  localparam integer PktStoredLo = PktCellsLo + CellCntW;
  localparam integer PktVoqLo = PktStoredLo + CellCntW;
  localparam integer PktSched = PktVoqLo + RSF_VOQ_W;
  localparam integer PktGiant = PktSched + 1;
  localparam integer PktDiscard = PktGiant + 1;
  localparam integer PktKeepErr = PktDiscard + 1;
  localparam integer PktCellStore = PktKeepErr + 1;
  localparam integer PktFlush = PktCellStore + 1;
  localparam integer PktFillLo = PktFlush + 1;
  localparam integer PktTakeLo = PktFillLo + BufW;
  localparam integer PktW = PktTakeLo + BufW;

  input wire clk;
  input wire rst_n;
  input wire lat;

  input wire [RSF_AXIS_W-1:0] s_axis_tdata;
  input wire [RSF_AXIS_KEEP_W-1:0] s_axis_tkeep;
  input wire s_axis_tlast;
  input wire [RSF_EP_W-1:0] s_axis_tdest;
  input wire [RSF_CLASS_W-1:0] s_axis_tuser;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire port_open;
  input wire hold;

  input wire [RSF_EP_W-1:0] csr_ep_id;
  input wire [RSF_EPCNT_W-1:0] csr_ep_count;
  input wire [RSF_NUM_EP-1:0] csr_peer_en;
  input wire [RSF_NUM_CLASSES*RSF_MODE_W-1:0] csr_class_mode;
  input wire [RSF_VOQ_CNT_W-1:0] csr_voq_cap;
  input wire cal_locked;
  input wire [RSF_NUM_EP-1:0] peer_lost;

  output wire [RSF_VOQ_W-1:0] look_head_voq;
  input wire [RSF_VOQ_CNT_W-1:0] look_head_cells;
  output wire [RSF_VOQ_W-1:0] look_cur_voq;
  input wire [RSF_VOQ_CNT_W-1:0] look_cur_cells;
  input wire [RSF_VOQ_CNT_W-1:0] free_cells;
  input wire take;

  output wire ent_valid;
  output wire ent_store;
  output wire ent_last;
  output wire ent_good;
  output wire [ReasonW-1:0] ent_reason;
  output wire [CellCntW-1:0] ent_cells;
  output wire [RSF_VOQ_W-1:0] ent_voq;
  output wire [RSF_SIZE_W-1:0] ent_bytes;
  output wire ent_sched;
  output wire [RSF_CELL_BITS-1:0] ent_data;
  output wire err;

  wire [                 PktW-1:0] pkt_q;
  reg  [                 PktW-1:0] pkt_d;
  wire [              NumBufs-1:0] full_q;
  reg  [              NumBufs-1:0] full_d;
  wire [         NumBufs*EntW-1:0] ent_bus;
  reg  [                 EntW-1:0] ent_new;
  wire [              NumBufs-1:0] ent_err;
  wire                             pkt_err;
  wire                             full_err;
  wire [NumBufs*RSF_CELL_BITS-1:0] data_bus;

  wire                             active_q;
  wire [                BeatW-1:0] beat_q;
  wire [             CellCntW-1:0] cells_q;
  wire [             CellCntW-1:0] stored_q;
  wire [            RSF_VOQ_W-1:0] voq_q;
  wire [                 BufW-1:0] fill_q;
  wire [                 BufW-1:0] take_q;

  assign active_q = pkt_q[PktActive];
  assign beat_q   = pkt_q[PktBeatLo+:BeatW];
  assign cells_q  = pkt_q[PktCellsLo+:CellCntW];
  assign stored_q = pkt_q[PktStoredLo+:CellCntW];
  assign voq_q    = pkt_q[PktVoqLo+:RSF_VOQ_W];
  assign fill_q   = pkt_q[PktFillLo+:BufW];
  assign take_q   = pkt_q[PktTakeLo+:BufW];


  // Input skid register. The head beat sits in its own flops with no read
  // mux, because its destination and class select the queue lookups. The
  // class mode and the lock are taken with the beat, so they apply as of the
  // handshake cycle.
  localparam integer SkidW = RSF_AXIS_W + RSF_AXIS_KEEP_W + 1 + RSF_EP_W + RSF_CLASS_W
      + RSF_MODE_W + 2;
  localparam integer SkidHead = 0;
  localparam integer SkidSpare = 1;
  localparam integer SkidSlots = 2;
  localparam integer SkidTlast = RSF_EP_W + RSF_CLASS_W + RSF_MODE_W + 2;

  wire [                1:0] skid_valid_q;
  reg  [                1:0] skid_valid_d;
  wire                       skid_err;
  wire [          SkidW-1:0] skid_in;
  reg  [          SkidW-1:0] skid_head_q;
  reg  [          SkidW-1:0] skid_spare_q;
  wire                       push;
  wire                       beat_valid;
  wire                       fire;
  wire [     RSF_AXIS_W-1:0] beat_tdata;
  wire [RSF_AXIS_KEEP_W-1:0] beat_tkeep;
  wire                       beat_tlast;
  wire [       RSF_EP_W-1:0] beat_tdest;
  wire [    RSF_CLASS_W-1:0] beat_tuser;
  wire [     RSF_MODE_W-1:0] beat_mode;
  wire                       beat_locked;
  wire                       beat_lost;
  wire                       spare_tlast;
  wire                       port_wait;

  assign s_axis_tready = port_open & !skid_valid_q[SkidSpare] & !port_wait;
  assign push = s_axis_tvalid & s_axis_tready;
  assign skid_in = {
    s_axis_tdata,
    s_axis_tkeep,
    s_axis_tlast,
    s_axis_tdest,
    s_axis_tuser,
    csr_class_mode[s_axis_tuser*RSF_MODE_W+:RSF_MODE_W],
    cal_locked,
    peer_lost[s_axis_tdest]
  };

  always @* begin
    skid_valid_d = skid_valid_q;
    if (!skid_valid_q[SkidHead] || fire) begin
      skid_valid_d[SkidHead]  = skid_valid_q[SkidSpare] | push;
      skid_valid_d[SkidSpare] = 1'b0;
    end else if (push) begin
      skid_valid_d[SkidSpare] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!skid_valid_q[SkidHead] || fire) begin
      skid_head_q <= skid_valid_q[SkidSpare] ? skid_spare_q : skid_in;
    end
    if (push && skid_valid_q[SkidHead] && !fire) begin
      skid_spare_q <= skid_in;
    end
  end

  rsf_preg #(
      .WIDTH(SkidSlots)
  ) u_skid_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (skid_valid_d),
      .q    (skid_valid_q),
      .err  (skid_err)
  );

  assign beat_valid = skid_valid_q[SkidHead];
  assign {beat_tdata, beat_tkeep, beat_tlast, beat_tdest, beat_tuser, beat_mode, beat_locked,
          beat_lost} = skid_head_q;
  assign spare_tlast = skid_valid_q[SkidSpare] & skid_spare_q[SkidTlast];

  // Beat context
  wire                 first;
  wire [RSF_VOQ_W-1:0] voq;
  wire [ RSF_EP_W-1:0] dest;
  wire                 sched;
  wire                 cell_start;
  wire [ CellCntW-1:0] cells_before;
  wire [ CellCntW-1:0] stored_before;
  wire                 giant;
  wire                 discard_before;
  wire                 short_packet;
  wire                 want_store;
  wire                 flush;

  assign first = !active_q;
  assign voq = first ? {beat_tdest, beat_tuser} : voq_q;
  assign dest = voq[RSF_VOQ_W-1-:RSF_EP_W];
  assign sched = first ? (beat_mode == RSF_MODE_SCHED) : pkt_q[PktSched];
  assign cell_start = beat_q == {BeatW{1'b0}};
  assign cells_before = first ? {CellCntW{1'b0}} : cells_q;
  assign stored_before = first ? {CellCntW{1'b0}} : stored_q;
  assign giant = (!first & pkt_q[PktGiant]) | (cell_start & (cells_before == MaxCells));
  assign discard_before = !first & pkt_q[PktDiscard];
  assign flush = first ? (beat_lost & !sched) : pkt_q[PktFlush];
  // A packet whose last beat is in the skid register with its first one is a
  // runt, so we never store it. A refusal would keep it whole in the skid and
  // block every packet behind it. A last beat being pushed while the first one
  // waits at the head counts too. Waiting for it to reach the spare slot would
  // drop tready for a cycle on the packet behind the runt. The port tlast only
  // feeds fire here, never tready.
  assign short_packet = first & (beat_tlast | spare_tlast | (push & s_axis_tlast));
  assign want_store = cell_start & !giant & !discard_before & !flush & !short_packet;

  // Free list room. We keep one free cell back so that a stored cell can
  // always be linked to its successor.
  integer                     b;
  reg     [RSF_VOQ_CNT_W-1:0] reserved;
  reg     [RSF_VOQ_CNT_W-1:0] pending_head;
  reg     [RSF_VOQ_CNT_W-1:0] pending_cur;
  wire                        free_ok;
  wire    [    RSF_VOQ_W-1:0] head_voq;

  assign head_voq = {beat_tdest, beat_tuser};

  always @* begin
    reserved = {{(RSF_VOQ_CNT_W - 1) {1'b0}}, (beat_q != {BeatW{1'b0}}) & pkt_q[PktCellStore]};
    pending_head = {RSF_VOQ_CNT_W{1'b0}};
    pending_cur = {RSF_VOQ_CNT_W{1'b0}};
    for (b = 0; b < NumBufs; b = b + 1) begin
      if (full_q[b] && ent_bus[b*EntW+EntStore]) begin
        reserved = reserved + 1'b1;
      end
      if (full_q[b] && ent_bus[b*EntW+EntLast] && ent_bus[b*EntW+EntGood]) begin
        if (ent_bus[b*EntW+EntVoqLo+:RSF_VOQ_W] == head_voq) begin
          pending_head = pending_head
              + {{(RSF_VOQ_CNT_W - CellCntW) {1'b0}}, ent_bus[b*EntW+EntCellsLo+:CellCntW]};
        end
        if (ent_bus[b*EntW+EntVoqLo+:RSF_VOQ_W] == voq_q) begin
          pending_cur = pending_cur
              + {{(RSF_VOQ_CNT_W - CellCntW) {1'b0}}, ent_bus[b*EntW+EntCellsLo+:CellCntW]};
        end
      end
    end
  end

  assign free_ok = free_cells >= reserved + FreeMargin;

  // Queue cap, counting finished packets not yet appended. The first beat
  // and a later beat get separate adders, so the packet state only picks a
  // result at the end of the path.
  wire [RSF_VOQ_CNT_W-1:0] queued_head;
  wire [RSF_VOQ_CNT_W-1:0] queued_cur;
  wire [         OccW-1:0] occupancy_head;
  wire [         OccW-1:0] occupancy_cur;
  wire                     cap_ok;
  wire                     room;
  wire                     credit_hold;

  assign look_head_voq = head_voq;
  assign look_cur_voq = voq_q;
  assign queued_head = look_head_cells;
  assign queued_cur = look_cur_cells;
  assign occupancy_head = {2'b00, queued_head} + {2'b00, pending_head} + 1'b1;
  assign occupancy_cur = {2'b00, queued_cur} + {2'b00, pending_cur}
      + {{(OccW - CellCntW) {1'b0}}, stored_q} + 1'b1;
  assign cap_ok = first ? (occupancy_head <= {2'b00, csr_voq_cap})
                        : (occupancy_cur <= {2'b00, csr_voq_cap});
  assign room = free_ok & cap_ok;
  assign credit_hold = want_store & !room & !sched;

  assign fire = beat_valid & !hold & !full_q[fill_q] & !credit_hold;

  // Room at the port. A refused credit cell must never sit whole in the skid
  // register, where a scheduled packet behind it would wait for good. The
  // first cell of a packet is checked at the head, because at most two of its
  // beats fit in the skid and a shorter packet is a runt. Every later cell is
  // held at the port before its first beat is taken, from a flop with the
  // room of the active packet's next cell. The flop is exact one cycle late,
  // because no other cell starts at the head between the last cell start of
  // that packet and the next one at the port.
  wire next_room;
  wire next_room_q;
  wire next_room_err;
  wire port_cell_start;
  wire next_store;

  assign next_room = free_ok & (occupancy_cur <= {2'b00, csr_voq_cap});

  rsf_preg #(
      .WIDTH(1)
  ) u_next_room (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (next_room),
      .q    (next_room_q),
      .err  (next_room_err)
  );

  assign port_cell_start = active_q & (beat_valid ? (beat_q == LastBeatIdx) & !beat_tlast
                                                  : (beat_q == {BeatW{1'b0}}));
  assign next_store = !pkt_q[PktSched] & !pkt_q[PktFlush] & !pkt_q[PktDiscard]
      & (cells_q != MaxCells);
  assign port_wait = port_cell_start & next_store & !next_room_q;

  // Packet checks on the last beat
  reg     [  KeepCntW-1:0] keep_count;
  integer                  k;
  wire                     keep_full;
  wire                     keep_contig;
  wire                     keep_bad;
  wire    [RSF_SIZE_W-1:0] last_bytes;
  wire                     runt;
  wire                     tkeep_err;
  wire                     dest_bad;
  wire                     cap_drop;
  wire                     unlocked;
  wire                     good;
  reg     [   ReasonW-1:0] reason;
  wire                     store_now;
  wire                     cell_store;
  wire                     handover;
  wire    [  CellCntW-1:0] cells_seen;

  always @* begin
    keep_count = {KeepCntW{1'b0}};
    for (k = 0; k < RSF_AXIS_KEEP_W; k = k + 1) begin
      keep_count = keep_count + {{(KeepCntW - 1) {1'b0}}, beat_tkeep[k]};
    end
  end

  assign keep_full = &beat_tkeep;
  assign keep_contig = (beat_tkeep != {RSF_AXIS_KEEP_W{1'b0}})
      && ((beat_tkeep & (beat_tkeep + 1'b1)) == {RSF_AXIS_KEEP_W{1'b0}});
  assign keep_bad = beat_tlast ? !keep_contig : !keep_full;

  // 64 valid bytes wrap to 0, the header encoding of a full cell
  assign last_bytes = {beat_q, {(RSF_SIZE_W - BeatW) {1'b0}}} + {1'b0, keep_count};

  assign runt = (cells_before == {CellCntW{1'b0}} || (cells_before == 1 && !cell_start))
      && !(beat_q == LastBeatIdx && keep_count == FullBeatBytes);
  assign tkeep_err = keep_bad | (!first & pkt_q[PktKeepErr]);
  assign dest_bad = ({1'b0, dest} >= csr_ep_count) | !csr_peer_en[dest] | (dest == csr_ep_id);
  assign store_now = want_store & room;
  assign cap_drop = discard_before | (want_store & !room);
  assign unlocked = sched & !beat_locked;
  assign good = !(runt | giant | tkeep_err | dest_bad | (sched & (cap_drop | unlocked)) | flush);

  always @* begin
    if (runt) begin
      reason = RSF_DROP_ING_RUNT[ReasonW-1:0];
    end else if (giant) begin
      reason = RSF_DROP_ING_GIANT[ReasonW-1:0];
    end else if (tkeep_err) begin
      reason = RSF_DROP_ING_TKEEP[ReasonW-1:0];
    end else if (dest_bad) begin
      reason = RSF_DROP_ING_DEST[ReasonW-1:0];
    end else if (sched && cap_drop) begin
      reason = RSF_DROP_ING_SCHED_CAP[ReasonW-1:0];
    end else if (sched) begin
      reason = RSF_DROP_ING_SCHED_UNLOCKED[ReasonW-1:0];
    end else begin
      reason = RSF_DROP_ING_FLUSH[ReasonW-1:0];
    end
  end

  assign cell_store = cell_start ? store_now : pkt_q[PktCellStore];
  assign cells_seen = (cell_start && !giant) ? cells_before + 1'b1 : cells_before;
  assign handover   = fire & ((cell_store & (beat_q == LastBeatIdx)) | beat_tlast);

  always @* begin
    ent_new = {EntW{1'b0}};
    ent_new[EntStore] = cell_store;
    ent_new[EntLast] = beat_tlast;
    ent_new[EntGood] = good;
    ent_new[EntReasonLo+:ReasonW] = reason;
    ent_new[EntVoqLo+:RSF_VOQ_W] = voq;
    ent_new[EntCellsLo+:CellCntW] = flush ? cells_seen
        : stored_before + {{(CellCntW - 1) {1'b0}}, cell_start & store_now};
    ent_new[EntBytesLo+:RSF_SIZE_W] = last_bytes;
    ent_new[EntSched] = sched;
  end

  // Packet state
  always @* begin
    pkt_d = pkt_q;

    if (fire) begin
      pkt_d[PktActive] = !beat_tlast;
      pkt_d[PktBeatLo+:BeatW] = beat_tlast ? {BeatW{1'b0}} : beat_q + 1'b1;
      pkt_d[PktCellsLo+:CellCntW] = cells_seen;
      pkt_d[PktStoredLo+:CellCntW] = stored_before
          + {{(CellCntW - 1) {1'b0}}, cell_start & store_now};
      pkt_d[PktVoqLo+:RSF_VOQ_W] = voq;
      pkt_d[PktSched] = sched;
      pkt_d[PktGiant] = giant;
      pkt_d[PktDiscard] = cap_drop;
      pkt_d[PktKeepErr] = tkeep_err;
      pkt_d[PktCellStore] = cell_store;
      pkt_d[PktFlush] = flush;
    end

    if (handover) begin
      pkt_d[PktFillLo+:BufW] = (fill_q == LastBuf) ? {BufW{1'b0}} : fill_q + 1'b1;
    end

    if (take) begin
      pkt_d[PktTakeLo+:BufW] = (take_q == LastBuf) ? {BufW{1'b0}} : take_q + 1'b1;
    end
  end

  integer f;

  always @* begin
    full_d = full_q;
    for (f = 0; f < NumBufs; f = f + 1) begin
      if (take && take_q == f[BufW-1:0]) begin
        full_d[f] = 1'b0;
      end
      if (handover && fill_q == f[BufW-1:0]) begin
        full_d[f] = 1'b1;
      end
    end
  end

  rsf_preg #(
      .WIDTH(PktW)
  ) u_pkt (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (pkt_d),
      .q    (pkt_q),
      .err  (pkt_err)
  );

  rsf_preg #(
      .WIDTH(NumBufs)
  ) u_full (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (full_d),
      .q    (full_q),
      .err  (full_err)
  );

  // Assembly buffers
  wire [RSF_AXIS_W-1:0] keep_mask;
  wire [RSF_AXIS_W-1:0] beat_data;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < RSF_AXIS_KEEP_W; byte_index = byte_index + 1) begin : g_keep
      assign keep_mask[byte_index*8+:8] = {8{beat_tkeep[byte_index]}};
    end
  endgenerate

  assign beat_data = beat_tdata & keep_mask;

  // The lane is written whether or not the beat is taken or its cell is
  // stored, which keeps the packet checks off the enables of the 1,536 data
  // flops. A beat that waits writes the same lane again, and the buffer it
  // writes is never full, so a cell that is not stored only overwrites a
  // buffer that nobody reads.
  wire data_load;

  assign data_load = beat_valid & !full_q[fill_q];

  genvar buf_index;
  generate
    for (buf_index = 0; buf_index < NumBufs; buf_index = buf_index + 1) begin : g_buf
      wire                     load;
      reg  [RSF_CELL_BITS-1:0] data_q;

      assign load = handover && fill_q == buf_index;

      rsf_preg #(
          .WIDTH(EntW)
      ) u_entry (
          .clk  (clk),
          .rst_n(rst_n),
          .lat  (lat),
          .en   (load),
          .d    (ent_new),
          .q    (ent_bus[buf_index*EntW+:EntW]),
          .err  (ent_err[buf_index])
      );

      // Unused lanes of a short last cell read as zero
      always @(posedge clk) begin
        if (data_load && fill_q == buf_index) begin
          if (cell_start) begin
            data_q <= {{(RSF_CELL_BITS - RSF_AXIS_W) {1'b0}}, beat_data};
          end else begin
            data_q[beat_q*RSF_AXIS_W+:RSF_AXIS_W] <= beat_data;
          end
        end
      end

      assign data_bus[buf_index*RSF_CELL_BITS+:RSF_CELL_BITS] = data_q;
    end
  endgenerate

  // Oldest full buffer. The 512-bit data mux takes a one-hot copy of the
  // take index, which keeps its large fanout off the write-stage control path.
  reg [NumBufs-1:0] take_onehot_d;
  wire [NumBufs-1:0] take_onehot_q;
  wire take_onehot_err;
  reg [RSF_CELL_BITS-1:0] data_taken;
  integer t;
  integer u;

  always @* begin
    for (t = 0; t < NumBufs; t = t + 1) begin
      take_onehot_d[t] = pkt_d[PktTakeLo+:BufW] == t[BufW-1:0];
    end
  end

  rsf_preg #(
      .WIDTH      (NumBufs),
      .RESET_VALUE({{(NumBufs - 1) {1'b0}}, 1'b1})
  ) u_take_onehot (
      .clk  (clk),
      .rst_n(rst_n),
      .lat  (lat),
      .en   (1'b1),
      .d    (take_onehot_d),
      .q    (take_onehot_q),
      .err  (take_onehot_err)
  );

  always @* begin
    data_taken = {RSF_CELL_BITS{1'b0}};
    for (u = 0; u < NumBufs; u = u + 1) begin
      data_taken = data_taken
          | ({RSF_CELL_BITS{take_onehot_q[u]}} & data_bus[u*RSF_CELL_BITS+:RSF_CELL_BITS]);
    end
  end

  wire [EntW-1:0] ent_head;

  assign ent_head   = ent_bus[take_q*EntW+:EntW];
  assign ent_valid  = full_q[take_q];
  assign ent_store  = ent_head[EntStore];
  assign ent_last   = ent_head[EntLast];
  assign ent_good   = ent_head[EntGood];
  assign ent_reason = ent_head[EntReasonLo+:ReasonW];
  assign ent_cells  = ent_head[EntCellsLo+:CellCntW];
  assign ent_voq    = ent_head[EntVoqLo+:RSF_VOQ_W];
  assign ent_bytes  = ent_head[EntBytesLo+:RSF_SIZE_W];
  assign ent_sched  = ent_head[EntSched];
  assign ent_data   = data_taken;

  assign err        = pkt_err | full_err | skid_err | take_onehot_err | next_room_err | (|ent_err);

endmodule
