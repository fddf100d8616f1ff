// A slow plane leaves the active plane mask while the peers send to one endpoint at full rate

module tb_top_mask_slow_plane;
  import rsf_tb_pkg::*;

  localparam int TARGET = 0;
  localparam int SLOW_PLANE = 2;
  localparam int SLOW_MIN = 190;
  localparam int SLOW_MAX = 200;
  localparam int FAST_MIN = 20;
  localparam int FAST_MAX = 30;
  localparam int QUEUE_DEPTH = 8;
  localparam int LOADED_CYCLES = 6_000;
  localparam int BURST_LEAD = 1_000;
  localparam int COMMIT_ROOM = 1_000;
  localparam int NUM_ROUNDS = 4;
  localparam bit [3:0] ALL_CLASSES = 4'hF;
  localparam bit [3:0] ALL_PLANES = 4'hF;
  localparam bit [3:0] NARROW = ALL_PLANES & ~(4'h1 << SLOW_PLANE);

  // Traffic at the removal boundary of each round
  function automatic string round_name(int round);
    case (round)
      0: return "steady load of 64 to 1,500-byte packets";
      1: return "load restarted 1,000 cycles before the boundary";
      2: return "steady load of single-cell packets";
      default: return "steady load of 32-cell packets";
    endcase
  endfunction

  localparam int ROUND_MIN_LEN[NUM_ROUNDS] = '{RSF_MIN_PKT_BYTES, RSF_MIN_PKT_BYTES, RSF_MIN_PKT_BYTES, 1985};
  localparam int ROUND_MAX_LEN[NUM_ROUNDS] = '{1500, 1500, RSF_MIN_PKT_BYTES, 2048};

  // The peers queue packets for the target while the cycle lies in [load_from, load_until). The
  // load has a process of its own, because the commits wait for every fork of their caller.
  bit load_start;
  longint load_from;
  longint load_until;
  int load_min = RSF_MIN_PKT_BYTES;
  int load_max = 1500;

  initial begin
    wait (load_start);
    forever begin
      if (tb_top.h.cycle >= load_from && tb_top.h.cycle < load_until)
        for (int e = 0; e < TB_NUM_EP; e++)
        if (e != TARGET)
          while (tb_top.h.drv[e].queue.size() < QUEUE_DEPTH)
          void'(tb_top.h.drv[e].send(TARGET, $urandom_range(RSF_NUM_CLASSES - 1),
                                     $urandom_range(load_max, load_min)));
      tb_top.h.wait_cycles(16);
    end
  end

  // Credit cells toward the target inside the slow plane, queued or on its output link
  typedef struct {
    int src;
    int cls;
    int pkt_no;
  } packet_id_t;

  packet_id_t stuck[NUM_ROUNDS][$];

  function automatic int take_stuck(int round);
    rsf_cell cells[$];
    bit seen[longint];
    longint key;
    int count = 0;
    cells = tb_top.h.plane[SLOW_PLANE].out_queue[TARGET];
    if (tb_top.h.plane[SLOW_PLANE].out_cell[TARGET] != null)
      cells.push_back(tb_top.h.plane[SLOW_PLANE].out_cell[TARGET]);
    foreach (cells[i]) begin
      rsf_hdr_t h = rsf_decode_hdr(cells[i].hdr);
      packet_id_t id;
      if (h.kind != RSF_KIND_CREDIT || cells[i].pkt_no < 0) continue;
      count++;
      id.src = h.src;
      id.cls = h.cls;
      id.pkt_no = cells[i].pkt_no;
      key = (longint'(rsf_flow(h.src, TARGET, h.cls)) << 32) | longint'(id.pkt_no);
      if (!seen.exists(key)) stuck[round].push_back(id);
      seen[key] = 1;
    end
    return count;
  endfunction

  // Pin cycle of the next pulse that leaves room for the commits
  function automatic longint next_pin();
    longint pin = tb_top.h.pulse.next_pulse;
    while (pin - tb_top.h.cycle < COMMIT_ROOM) pin += tb_top.h.pulse.period;
    return pin;
  endfunction

  task automatic round_trip(int round);
    longint pin;
    longint boundary;
    longint masked_cells;
    int cells;

    load_min = ROUND_MIN_LEN[round];
    load_max = ROUND_MAX_LEN[round];
    if (round == 1) begin
      load_until = tb_top.h.cycle;
      tb_top.h.wait_quiescent(100_000, 0);
      pin = next_pin();
      load_from  = pin - BURST_LEAD;
      load_until = 64'h7FFF_FFFF_FFFF_FFFF;
    end else tb_top.h.wait_cycles(LOADED_CYCLES);
    pin = next_pin();
    while (tb_top.h.pulse.next_pulse != pin) tb_top.h.wait_cycles(16);

    // Every endpoint takes the slow plane out at one boundary
    tb_top.h.commit_all((1 << TB_NUM_EP) - 1, RSF_REG_PLANE_MASK, NARROW, RSF_REG_ACT_PLANE_MASK,
                        boundary);
    cells = take_stuck(round);
    $display("round %0d, %s: %0d credit cells toward ep%0d inside plane %0d at the boundary, %0d packets",
             round, round_name(round), cells, TARGET, SLOW_PLANE, stuck[round].size());
    if (cells == 0)
      tb_top.h.sb.error($sformatf(
          "round %0d: no credit cell was inside plane %0d at the boundary, so no loss could be seen",
          round, SLOW_PLANE));
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.wait_planes(e, NARROW, 2_000);

    // Only keepalives and close cells may enter the plane while it is out of the mask
    masked_cells = tb_top.h.plane[SLOW_PLANE].data_in_cells;
    tb_top.h.wait_cycles(LOADED_CYCLES);
    if (tb_top.h.plane[SLOW_PLANE].data_in_cells != masked_cells)
      tb_top.h.sb.error($sformatf("round %0d: %0d credit cells entered plane %0d out of the mask",
                                  round, tb_top.h.plane[SLOW_PLANE].data_in_cells - masked_cells,
                                  SLOW_PLANE));

    tb_top.h.commit_all((1 << TB_NUM_EP) - 1, RSF_REG_PLANE_MASK, ALL_PLANES,
                        RSF_REG_ACT_PLANE_MASK, boundary);
    for (int e = 0; e < TB_NUM_EP; e++) tb_top.h.wait_planes(e, ALL_PLANES, 2_000);
  endtask

  initial if (tb_top.h.selected("top_mask_slow_plane")) begin
    int delivered;

    tb_top.h.wait_cycles(1);
    tb_top.h.cfg.watchdog_cycles = 800_000;
    for (int p = 0; p < TB_NUM_PLANES; p++) begin
      tb_top.h.plane[p].lat_min = p == SLOW_PLANE ? SLOW_MIN : FAST_MIN;
      tb_top.h.plane[p].lat_max = p == SLOW_PLANE ? SLOW_MAX : FAST_MAX;
    end
    tb_top.h.bring_up();

    load_from  = 0;
    load_until = 64'h7FFF_FFFF_FFFF_FFFF;
    load_start = 1;
    for (int round = 0; round < NUM_ROUNDS; round++) round_trip(round);

    load_until = 0;
    tb_top.h.wait_quiescent(200_000, 2 * tb_top.h.cfg.refresh + 512);

    // The packets caught in the slow plane are checked by name as well
    for (int round = 0; round < NUM_ROUNDS; round++) begin
      delivered = 0;
      foreach (stuck[round][i])
      if (tb_top.h.model.find_pending(stuck[round][i].src, TARGET, stuck[round][i].cls,
                                      stuck[round][i].pkt_no) == null)
        delivered++;
      $display("round %0d: %0d of the %0d packets inside plane %0d at the boundary were delivered",
               round, delivered, stuck[round].size(), SLOW_PLANE);
      if (delivered != stuck[round].size())
        tb_top.h.sb.error($sformatf("round %0d: %0d packets caught in plane %0d at the removal were lost",
                                    round, stuck[round].size() - delivered, SLOW_PLANE));
    end

    tb_top.h.final_checks(1, 1);
    tb_top.h.finish("top_mask_slow_plane");
  end
endmodule
