// Cover points of the test plan, taken at the pins of the four endpoints

module rsf_tb_cover;
  import rsf_tb_pkg::*;

  localparam int NUM_EP = TB_NUM_EP;
  localparam int NUM_PLANES = TB_NUM_PLANES;
  localparam int SEQ_HIGH = TB_SEQ_MOD - 64;
  localparam int STAMP_HIGH = (1 << RSF_TS_W) - 4096;
  localparam int RECENT = 256;
  localparam int BUSY_BEATS = 16;

  wire clk = tb_top.h.clk;

  // Cell headers as they cross each link
  int tx_beat[NUM_EP][NUM_PLANES];
  int rx_beat[NUM_EP][NUM_PLANES];
  bit [31:0] tx_high[NUM_EP][NUM_PLANES];
  bit [31:0] rx_high[NUM_EP][NUM_PLANES];
  bit tx_hdr_valid[NUM_EP][NUM_PLANES];
  bit rx_hdr_valid[NUM_EP][NUM_PLANES];
  bit [63:0] tx_hdr[NUM_EP][NUM_PLANES];
  bit [63:0] rx_hdr[NUM_EP][NUM_PLANES];

  always @(posedge clk) begin
    for (int e = 0; e < NUM_EP; e++)
    for (int p = 0; p < NUM_PLANES; p++) begin
      tx_hdr_valid[e][p] <= 1'b0;
      rx_hdr_valid[e][p] <= 1'b0;
      if (tb_top.h.rst_n[e] !== 1'b1) begin
        tx_beat[e][p] <= 0;
        rx_beat[e][p] <= 0;
      end else begin
        if (tb_top.h.pl_tx_valid[e][p] === 1'b1) begin
          if (tx_beat[e][p] == 0) tx_high[e][p] <= tb_top.h.pl_tx_data[e][RSF_LINK_W*p+:RSF_LINK_W];
          if (tx_beat[e][p] == 1) begin
            tx_hdr[e][p] <= {tx_high[e][p], tb_top.h.pl_tx_data[e][RSF_LINK_W*p+:RSF_LINK_W]};
            tx_hdr_valid[e][p] <= 1'b1;
          end
          tx_beat[e][p] <= (tx_beat[e][p] == RSF_CELL_BEATS - 1) ? 0 : tx_beat[e][p] + 1;
        end
        if (tb_top.h.pl_rx_valid[e][p] === 1'b1) begin
          if (rx_beat[e][p] == 0) rx_high[e][p] <= tb_top.h.pl_rx_data[e][RSF_LINK_W*p+:RSF_LINK_W];
          if (rx_beat[e][p] == 1) begin
            rx_hdr[e][p] <= {rx_high[e][p], tb_top.h.pl_rx_data[e][RSF_LINK_W*p+:RSF_LINK_W]};
            rx_hdr_valid[e][p] <= 1'b1;
          end
          rx_beat[e][p] <= (rx_beat[e][p] == RSF_CELL_BEATS - 1) ? 0 : rx_beat[e][p] + 1;
        end
      end
    end
  end

  // Events, each held for one cycle
  bit seq_wrap;
  bit sched_on_plane[NUM_PLANES];
  bit sched_near_stamp_wrap;
  bit swap_in_flight;
  bit plane_dies_mid_packet;
  bit link_dies_mid_packet;
  bit two_planes_only;
  bit grant_resync;
  bit restart_announced;
  bit sync_request;
  bit ctrl_lost;
  bit reset_in_traffic;
  bit access_first_cycle;
  bit host_held;
  bit sink_held_sched;
  bit packet_min;
  bit packet_max;
  bit incast;
  bit fault_raised;
  bit irq_raised;

  // Per-flow and per-source history
  bit flow_high[NUM_EP][NUM_EP][RSF_NUM_CLASSES];
  longint last_sched_tx;
  bit [NUM_PLANES-1:0] open_planes[NUM_EP][NUM_EP][RSF_NUM_CLASSES];
  bit open_packet[NUM_EP][NUM_EP][RSF_NUM_CLASSES];
  bit alive_before[NUM_PLANES];
  bit link_before[NUM_PLANES][NUM_EP];
  bit pulse_before;
  bit rst_before[NUM_EP];
  longint last_traffic[NUM_EP];
  int host_wait[NUM_EP];
  int out_beats[NUM_EP];
  longint last_from[NUM_EP][NUM_EP];
  longint ctrl_drops_before;
  longint last_data_on[NUM_PLANES];

  initial last_sched_tx = -1000000;

  always @(posedge clk) begin
    longint now;
    longint ctrl_drops;
    now = tb_top.h.cycle;

    seq_wrap <= 1'b0;
    sched_near_stamp_wrap <= 1'b0;
    swap_in_flight <= 1'b0;
    plane_dies_mid_packet <= 1'b0;
    link_dies_mid_packet <= 1'b0;
    two_planes_only <= 1'b0;
    grant_resync <= 1'b0;
    restart_announced <= 1'b0;
    sync_request <= 1'b0;
    ctrl_lost <= 1'b0;
    reset_in_traffic <= 1'b0;
    access_first_cycle <= 1'b0;
    host_held <= 1'b0;
    sink_held_sched <= 1'b0;
    packet_min <= 1'b0;
    packet_max <= 1'b0;
    incast <= 1'b0;
    for (int p = 0; p < NUM_PLANES; p++) sched_on_plane[p] <= 1'b0;

    // cells leaving the sources
    for (int e = 0; e < NUM_EP; e++)
    for (int p = 0; p < NUM_PLANES; p++)
    if (tx_hdr_valid[e][p]) begin
      rsf_hdr_t hdr;
      hdr = rsf_decode_hdr(tx_hdr[e][p]);
      if (hdr.kind == RSF_KIND_SCHED) last_sched_tx = now;
      if (hdr.kind == RSF_KIND_CREDIT && hdr.dst < NUM_EP) begin
        if (hdr.sop) begin
          open_packet[e][hdr.dst][hdr.cls] = 1'b1;
          open_planes[e][hdr.dst][hdr.cls] = '0;
        end
        open_planes[e][hdr.dst][hdr.cls][p] = 1'b1;
        if (hdr.eop) open_packet[e][hdr.dst][hdr.cls] = 1'b0;
      end
    end

    // cells reaching the destinations
    for (int e = 0; e < NUM_EP; e++)
    for (int p = 0; p < NUM_PLANES; p++)
    if (rx_hdr_valid[e][p]) begin
      rsf_hdr_t hdr;
      bit [RSF_CELL_BITS-1:0] unused;
      hdr = rsf_decode_hdr(rx_hdr[e][p]);
      if (hdr.src < NUM_EP) last_from[e][hdr.src] = now;
      case (hdr.kind)
        RSF_KIND_CREDIT: begin
          int carrying;
          last_data_on[p] = now;
          carrying = 0;
          for (int q = 0; q < NUM_PLANES; q++) if (last_data_on[q] != 0 && now - last_data_on[q] < 1024) carrying++;
          if (carrying == 2 && now > 4096) two_planes_only <= 1'b1;
          if (hdr.src < NUM_EP) begin
            if (hdr.seq >= SEQ_HIGH) flow_high[e][hdr.src][hdr.cls] = 1'b1;
            if (hdr.seq < 64 && flow_high[e][hdr.src][hdr.cls]) begin
              seq_wrap <= 1'b1;
              flow_high[e][hdr.src][hdr.cls] = 1'b0;
            end
          end
        end
        RSF_KIND_SCHED: begin
          sched_on_plane[p] <= 1'b1;
          if (hdr.stamp >= STAMP_HIGH) sched_near_stamp_wrap <= 1'b1;
        end
        default: ;
      endcase
    end

    // control fields seen by the plane model as they enter it
    for (int p = 0; p < NUM_PLANES; p++) begin
      if (tb_top.h.plane[p] != null) begin
        grant_resync |= tb_top.h.plane[p].seen_grant_resync;
        restart_announced |= tb_top.h.plane[p].seen_restart;
        sync_request |= tb_top.h.plane[p].seen_sync_request;
        tb_top.h.plane[p].seen_grant_resync = 0;
        tb_top.h.plane[p].seen_restart = 0;
        tb_top.h.plane[p].seen_sync_request = 0;
      end
    end
    ctrl_drops = 0;
    for (int p = 0; p < NUM_PLANES; p++)
    if (tb_top.h.plane[p] != null) ctrl_drops += tb_top.h.plane[p].ctrl_dropped;
    if (ctrl_drops > ctrl_drops_before) ctrl_lost <= 1'b1;
    ctrl_drops_before = ctrl_drops;

    // superframe pulse with a scheduled cell between stamp and release
    if (tb_top.h.sf_pulse === 1'b1 && !pulse_before && now - last_sched_tx < RECENT)
      swap_in_flight <= 1'b1;
    pulse_before = tb_top.h.sf_pulse === 1'b1;

    // plane or link lost while a packet has cells on it and more to come
    for (int p = 0; p < NUM_PLANES; p++)
    if (tb_top.h.plane[p] != null) begin
      if (alive_before[p] && !tb_top.h.plane[p].alive)
        for (int s = 0; s < NUM_EP; s++)
        for (int d = 0; d < NUM_EP; d++)
        for (int c = 0; c < RSF_NUM_CLASSES; c++)
        if (open_packet[s][d][c] && open_planes[s][d][c][p]) plane_dies_mid_packet <= 1'b1;
      for (int e = 0; e < NUM_EP; e++) begin
        if (link_before[p][e] && !tb_top.h.plane[p].link_to_ep[e] && tb_top.h.plane[p].alive)
          for (int s = 0; s < NUM_EP; s++)
          for (int c = 0; c < RSF_NUM_CLASSES; c++)
          if (open_packet[s][e][c] && open_planes[s][e][c][p]) link_dies_mid_packet <= 1'b1;
        link_before[p][e] = tb_top.h.plane[p].link_to_ep[e];
      end
      alive_before[p] = tb_top.h.plane[p].alive;
    end

    for (int e = 0; e < NUM_EP; e++) begin
      bit in_reset;
      int sources;
      in_reset = tb_top.h.rst_n[e] !== 1'b1;

      // reset in mid traffic, and a host access in its first cycle after
      if (!in_reset && (tb_top.h.m_axis_tvalid[e] === 1'b1 || tb_top.h.s_axis_tvalid[e] === 1'b1))
        last_traffic[e] = now;
      if (in_reset && !rst_before[e] && now - last_traffic[e] < RECENT) reset_in_traffic <= 1'b1;
      if (!in_reset && rst_before[e] && tb_top.h.s_axis_tvalid[e] === 1'b1) access_first_cycle <= 1'b1;
      rst_before[e] = in_reset;

      // host ports held
      if (!in_reset && tb_top.h.s_axis_tvalid[e] === 1'b1 && tb_top.h.s_axis_tready[e] !== 1'b1)
        host_wait[e]++;
      else host_wait[e] = 0;
      if (host_wait[e] == BUSY_BEATS) host_held <= 1'b1;
      if (!in_reset && tb_top.h.model.sched_on && tb_top.h.m_axis_tvalid[e] === 1'b1 &&
          tb_top.h.m_axis_tready[e] !== 1'b1)
        sink_held_sched <= 1'b1;

      // delivered packet sizes
      if (!in_reset && tb_top.h.m_axis_tvalid[e] === 1'b1 && tb_top.h.m_axis_tready[e] === 1'b1) begin
        out_beats[e]++;
        if (tb_top.h.m_axis_tlast[e] === 1'b1) begin
          if (out_beats[e] == 4 && tb_top.h.m_axis_tuser[e] == 0) packet_min <= 1'b1;
          if (out_beats[e] == 2048 / 16 && tb_top.h.m_axis_tuser[e] == 0) packet_max <= 1'b1;
          out_beats[e] = 0;
        end
      end
      if (in_reset) out_beats[e] = 0;

      // three sources arriving at one sink within a short time
      sources = 0;
      for (int s = 0; s < NUM_EP; s++)
      if (s != e && last_from[e][s] != 0 && now - last_from[e][s] < 64) sources++;
      if (sources >= 3) incast <= 1'b1;
    end

    fault_raised <= 1'b0;
    irq_raised <= 1'b0;
    for (int e = 0; e < NUM_EP; e++) begin
      if (tb_top.h.fault[e] === 1'b1) fault_raised <= 1'b1;
      if (tb_top.h.irq[e] === 1'b1) irq_raised <= 1'b1;
    end
  end

  // Cover points, named as in the test plan
  cp_seq_wrap :
  cover property (@(posedge clk) seq_wrap);
  cp_sched_plane_0 :
  cover property (@(posedge clk) sched_on_plane[0]);
  cp_sched_plane_1 :
  cover property (@(posedge clk) sched_on_plane[1]);
  cp_sched_plane_2 :
  cover property (@(posedge clk) sched_on_plane[2]);
  cp_sched_plane_3 :
  cover property (@(posedge clk) sched_on_plane[3]);
  cp_sched_stamp_wrap :
  cover property (@(posedge clk) sched_near_stamp_wrap);
  cp_swap_in_flight :
  cover property (@(posedge clk) swap_in_flight);
  cp_plane_dies_mid_packet :
  cover property (@(posedge clk) plane_dies_mid_packet);
  cp_link_dies_mid_packet :
  cover property (@(posedge clk) link_dies_mid_packet);
  cp_two_planes :
  cover property (@(posedge clk) two_planes_only);
  cp_grant_resync :
  cover property (@(posedge clk) grant_resync);
  cp_restart_announced :
  cover property (@(posedge clk) restart_announced);
  cp_sync_request :
  cover property (@(posedge clk) sync_request);
  cp_ctrl_lost :
  cover property (@(posedge clk) ctrl_lost);
  cp_reset_in_traffic :
  cover property (@(posedge clk) reset_in_traffic);
  cp_access_first_cycle :
  cover property (@(posedge clk) access_first_cycle);
  cp_host_held :
  cover property (@(posedge clk) host_held);
  cp_sink_held_sched :
  cover property (@(posedge clk) sink_held_sched);
  cp_packet_min :
  cover property (@(posedge clk) packet_min);
  cp_packet_max :
  cover property (@(posedge clk) packet_max);
  cp_incast :
  cover property (@(posedge clk) incast);
  cp_fault :
  cover property (@(posedge clk) fault_raised);
  cp_irq :
  cover property (@(posedge clk) irq_raised);
endmodule
