// rsf_rob_rel against its own reference model: admission, exact release cycle and drops, and
// with +test=rob_rel_stamp_wrap the release across the wrap of the 24-bit stamp
module tb_rob_rel;

  localparam int SF_CYCLES = 18432;
  localparam int SLOT_CYCLES = 18;
  localparam int PLANE_OFFSET = 4;
  localparam int LEAD = 2;
  localparam int MIN_AHEAD = 8;
  localparam int FAR_MARGIN = 64;
  localparam int CELLS = 512;

  // arr_drop bits
  localparam int DROP_LATE = 0;
  localparam int DROP_CLOSE = 1;
  localparam int DROP_FAR = 2;
  localparam int DROP_PART_FULL = 3;
  localparam int DROP_ORDER = 4;
  localparam int DROP_UNLOCKED = 5;

  typedef enum int {
    EXPECT_RELEASE,
    EXPECT_STEPPED,
    EXPECT_MISMATCH,
    EXPECT_EITHER,
    EXPECT_UNCHECKED
  } expect_e;

  typedef struct {
    int        addr;
    bit [23:0] rel;
    expect_e   outcome;
  } cell_t;

  typedef struct {
    longint    arrive;
    bit [23:0] ts;
  } flight_t;

  typedef struct {
    longint    cycle;
    int        plane;
    int        addr;
    bit [23:0] rel;
  } enq_t;

  typedef struct {
    bit [23:0] start;
    int        delay;
  } superframe_t;

  // an arrival between its stages, and its decision
  typedef struct {
    int        plane;
    bit [23:0] stamp;
    bit [23:0] rel;
    bit        overlap;
  } asked_t;

  typedef struct {
    bit [5:0]  drop;
    bit [23:0] rel;
  } decided_t;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        csr_enable;
  logic [12:0] csr_delay;
  logic [ 8:0] csr_sched_part;
  logic [47:0] cal_time;
  logic        cal_locked;
  logic        cal_sf_start;
  logic        arr_valid;
  logic [ 1:0] arr_plane;
  logic [23:0] arr_ts;
  logic        arr_ok;
  logic [ 5:0] arr_drop;
  logic [23:0] arr_rel;
  logic        enq_valid;
  logic [ 1:0] enq_plane;
  logic [ 8:0] enq_addr;
  logic [23:0] enq_rel;
  logic        rel_valid;
  logic [ 8:0] rel_addr;
  logic [ 1:0] rel_plane;
  logic        rel_drop;
  logic        rel_mismatch;
  logic        rel_stepped;
  logic [ 9:0] sched_cells;
  logic        chk_parity;
  logic        chk_relcmp;
  logic        chk_tvec;
  logic        sm_latent;
  logic        sm_tv_req;

  always #5 clk = ~clk;

  rsf_rob_rel dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_enable    (csr_enable),
      .csr_delay     (csr_delay),
      .csr_sched_part(csr_sched_part),
      .cal_time      (cal_time),
      .cal_locked    (cal_locked),
      .cal_sf_start  (cal_sf_start),
      .arr_valid     (arr_valid),
      .arr_plane     (arr_plane),
      .arr_ts        (arr_ts),
      .arr_ok        (arr_ok),
      .arr_drop      (arr_drop),
      .arr_rel       (arr_rel),
      .enq_valid     (enq_valid),
      .enq_plane     (enq_plane),
      .enq_addr      (enq_addr),
      .enq_rel       (enq_rel),
      .rel_valid     (rel_valid),
      .rel_addr      (rel_addr),
      .rel_plane     (rel_plane),
      .rel_drop      (rel_drop),
      .rel_mismatch  (rel_mismatch),
      .rel_stepped   (rel_stepped),
      .sched_cells   (sched_cells),
      .chk_parity    (chk_parity),
      .chk_relcmp    (chk_relcmp),
      .chk_tvec      (chk_tvec),
      .sm_latent     (sm_latent),
      .sm_tv_req     (sm_tv_req)
  );

  // testbench state
  int                 errors = 0;
  longint             cycle = 0;
  bit          [47:0] tb_time;
  bit          [23:0] boundary;
  longint             next_boundary_cycle;
  int                 pending_delay = -1;
  int                 step_at = -1;
  int                 step_size = 0;
  int                 send_percent = 100;
  bit                 sending = 0;
  int                 enq_delay_prev = 0;
  bit                 next_enable = 1;
  bit                 next_locked = 0;
  int                 next_part = 384;

  // reference model state
  cell_t              queue                [4] [$];
  flight_t            flight               [4] [$];
  flight_t            directed             [$];
  int                 directed_plane       [$];
  enq_t               enq_list             [$];
  asked_t             asked                [$];
  decided_t           decided              [$];
  superframe_t        history              [$];
  int                 free_addr            [$];
  int                 part_count = 0;
  int                 held                 [4];
  bit          [23:0] last_rel             [4];
  longint             exact_cycle          [$];
  bit          [23:0] exact_rel            [$];

  // results
  int                 released = 0;
  int                 released_plane       [4];
  int                 drops_seen           [6];
  int                 stepped_seen = 0;
  int                 mismatch_seen = 0;
  int                 relcmp_seen = 0;
  int                 force_eq_at = -1;
  int                 force_cd_at = -1;
  bit                 expect_relcmp = 0;
  int                 lead_tests = 0;
  bit                 latent_on_append = 0;
  bit                 enq_append = 0;
  longint             latent_at = -1;
  int                 link_bad_seen = 0;

  // the lead adder must get its test vectors
  always @(posedge clk) if (dut.add_done_unused[5]) lead_tests++;

  function automatic int signed24(bit [23:0] value);
    return int'($signed({{8{value[23]}}, value}));
  endfunction

  task automatic fail(string what);
    $display("%%Error: %s at cycle %0d", what, cycle);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // D in force at the superframe that holds a stamp
  function automatic int delay_for(bit [23:0] stamp);
    for (int index = history.size() - 1; index >= 0; index--) begin
      if (signed24(stamp - history[index].start) >= 0) return history[index].delay;
    end
    return history[0].delay;
  endfunction

  // A stamp of the current superframe whose release is not after the last one the D before allows
  function automatic bit overlaps(bit [23:0] stamp, bit [23:0] rel);
    int last = history.size() - 1;
    if (last < 1 || signed24(stamp - history[last].start) < 0) return 0;
    return signed24(rel - history[last].start) < history[last-1].delay;
  endfunction

  // The D and the overlap are taken in the arrival cycle, and the distance
  // and the plane's order in the next one.
  function automatic void predict(asked_t item, output bit [5:0] drop);
    int delay = signed24(item.rel - item.stamp);
    int ahead = signed24(item.rel - tb_time[23:0]);
    drop = '0;
    if (!cal_locked || !csr_enable) drop[DROP_UNLOCKED] = 1;
    else if (ahead <= 0) drop[DROP_LATE] = 1;
    else if (ahead < MIN_AHEAD) drop[DROP_CLOSE] = 1;
    else if (ahead > delay + FAR_MARGIN) drop[DROP_FAR] = 1;
    else if ((held[item.plane] > 0 && signed24(
            item.rel - last_rel[item.plane]
        ) <= 0) || item.overlap)
      drop[DROP_ORDER] = 1;
    else if (part_count >= csr_sched_part) drop[DROP_PART_FULL] = 1;
  endfunction

  // release events, in each plane's admission order
  task automatic check_event();
    cell_t item;
    int plane;
    if (!rel_valid) return;
    plane = rel_plane;
    if (queue[plane].size() == 0) begin
      fail($sformatf("event on plane %0d with no item admitted", plane));
      return;
    end
    item = queue[plane].pop_front();
    if (rel_addr != item.addr)
      fail($sformatf("plane %0d released address %0d, expected %0d", plane, rel_addr, item.addr));
    if (rel_mismatch && !rel_drop) fail("mismatch without drop");
    if (rel_stepped && !rel_drop) fail("stepped without drop");
    if (rel_mismatch && rel_stepped) fail("mismatch and stepped together");
    case (item.outcome)
      EXPECT_RELEASE:
      if (rel_drop)
        fail($sformatf("plane %0d item rel %h dropped (mismatch %0d)", plane, item.rel, rel_mismatch
             ));
      EXPECT_STEPPED:
      if (!rel_drop || !rel_stepped)
        fail($sformatf("plane %0d item rel %h not dropped as stepped", plane, item.rel));
      EXPECT_MISMATCH:
      if (!rel_drop || !rel_mismatch)
        fail($sformatf("plane %0d item rel %h not dropped as mismatch", plane, item.rel));
      EXPECT_EITHER:
      if (rel_drop && !rel_stepped)
        fail($sformatf("plane %0d item rel %h dropped but not as stepped", plane, item.rel));
      default: ;
    endcase
    if (!rel_drop) begin
      released++;
      released_plane[plane]++;
      if (item.outcome != EXPECT_UNCHECKED) begin
        exact_cycle.push_back(cycle + LEAD + 2);
        exact_rel.push_back(item.rel);
      end
    end
    if (rel_stepped) stepped_seen++;
    if (rel_mismatch) mismatch_seen++;
    held[plane]--;
    part_count--;
    free_addr.push_back(item.addr);
  endtask

  // exact cycle T of every release, cal_time == release time
  task automatic check_exact();
    while (exact_cycle.size() > 0 && exact_cycle[0] == cycle) begin
      if (tb_time[23:0] != exact_rel[0])
        fail($sformatf("release time %h met at time %h", exact_rel[0], tb_time[23:0]));
      void'(exact_cycle.pop_front());
      void'(exact_rel.pop_front());
    end
  endtask

  // plane senders on the slot grid, delivered after 20 to 200 cycles in plane order
  task automatic send_cells();
    int grid = signed24(tb_time[23:0] - boundary);
    if (!sending || grid < 0) return;
    for (int plane = 0; plane < 4; plane++) begin
      if (grid % SLOT_CYCLES == PLANE_OFFSET * plane && $urandom_range(99) < send_percent) begin
        flight_t item;
        item.ts = tb_time[23:0];
        item.arrive = cycle + $urandom_range(20, 200);
        if (flight[plane].size() > 0 && item.arrive <= flight[plane][$].arrive)
          item.arrive = flight[plane][$].arrive + 1;
        flight[plane].push_back(item);
      end
    end
  endtask

  // at most one arrival per cycle, directed cells first
  task automatic present_arrival();
    int plane = -1;
    asked_t item;
    flight_t arriving;
    arr_valid = 1'b0;
    if (directed.size() > 0) begin
      plane = directed_plane.pop_front();
      arriving = directed.pop_front();
    end else begin
      for (int index = 0; index < 4; index++) begin
        if (plane < 0 && flight[index].size() > 0 && flight[index][0].arrive <= cycle) begin
          plane = index;
          arriving = flight[index].pop_front();
        end
      end
    end
    if (plane < 0 || free_addr.size() == 0) return;
    arr_valid = 1'b1;
    arr_plane = 2'(plane);
    arr_ts = arriving.ts;
    item.plane = plane;
    item.stamp = arriving.ts;
    item.rel = arriving.ts + 24'(delay_for(arriving.ts));
    item.overlap = overlaps(item.stamp, item.rel);
    asked.push_back(item);
  endtask

  // the arrival of the cycle before is decided
  task automatic decide_arrival();
    asked_t   item;
    decided_t result;
    if (asked.size() == 0) return;
    item = asked.pop_front();
    predict(item, result.drop);
    result.rel = item.rel;
    decided.push_back(result);
    for (int bit_index = 0; bit_index < 6; bit_index++)
      if (result.drop[bit_index]) drops_seen[bit_index]++;
    if (result.drop == 0) begin
      enq_t  entry;
      cell_t held_cell;
      int    pick = $urandom_range(free_addr.size() - 1);
      int    delay = (enq_delay_prev == 1) ? 1 : $urandom_range(0, 1);
      held_cell.addr = free_addr[pick];
      held_cell.rel = item.rel;
      held_cell.outcome = EXPECT_RELEASE;
      free_addr.delete(pick);
      queue[item.plane].push_back(held_cell);
      held[item.plane]++;
      part_count++;
      last_rel[item.plane] = item.rel;
      entry.cycle = cycle + 1 + delay;
      entry.plane = item.plane;
      entry.addr = held_cell.addr;
      entry.rel = item.rel;
      enq_list.push_back(entry);
      enq_delay_prev = delay;
    end else begin
      enq_delay_prev = 0;
    end
  endtask

  // the decision leaves a flop two cycles after the arrival
  task automatic check_decision();
    decided_t result;
    if (decided.size() == 0) begin
      if (arr_ok !== 1'b0 || arr_drop !== '0) fail("decision without an arrival");
      return;
    end
    result = decided.pop_front();
    if (arr_drop !== result.drop || arr_ok !== (result.drop == 0))
      fail($sformatf(
           "rel %h: ok %b drop %b, expected drop %b", result.rel, arr_ok, arr_drop, result.drop));
    else if (arr_ok && arr_rel !== result.rel)
      fail($sformatf("release time %h, expected %h", arr_rel, result.rel));
  endtask

  // An enqueue with two cells still ahead of it in its plane is an append
  // even if one of them leaves in this cycle.
  task automatic present_enqueue();
    enq_valid  = 1'b0;
    enq_append = 1'b0;
    if (enq_list.size() > 0 && enq_list[0].cycle == cycle) begin
      enq_t entry = enq_list.pop_front();
      foreach (queue[entry.plane][index])
      if (queue[entry.plane][index].addr == entry.addr) enq_append = index >= 2;
      enq_valid = 1'b1;
      enq_plane = 2'(entry.plane);
      enq_addr  = 9'(entry.addr);
      enq_rel   = entry.rel;
    end
  endtask

  // A forward step of the timebase drops what it steps over. Cells a few
  // cycles past the new time may still be dropped while the stepped ones
  // drain, and releases already in flight cannot meet the new time.
  task automatic mark_step(bit [23:0] old_time, bit [23:0] new_time, int size);
    int tolerance = 2 * (size / SLOT_CYCLES + 2) + 8;
    for (int plane = 0; plane < 4; plane++) begin
      foreach (queue[plane][index]) begin
        int to_new = signed24(queue[plane][index].rel - new_time);
        int to_old = signed24(queue[plane][index].rel - old_time);
        if (to_old <= LEAD + 4) queue[plane][index].outcome = EXPECT_UNCHECKED;
        else if (to_new < LEAD + 3) queue[plane][index].outcome = EXPECT_STEPPED;
        else if (to_new < LEAD + 3 + tolerance) queue[plane][index].outcome = EXPECT_EITHER;
      end
    end
    exact_cycle.delete();
    exact_rel.delete();
  endtask

  // timebase with its superframe grid and an optional off-grid step
  task automatic advance_time();
    bit [23:0] old_time = tb_time[23:0];
    cal_sf_start = 1'b0;
    tb_time = tb_time + 1;
    if (step_at >= 0 && cycle == step_at) begin
      tb_time = tb_time + 48'(step_size - 1);
      mark_step(old_time, tb_time[23:0], step_size);
      next_boundary_cycle = cycle;
      step_at = -1;
    end
    if (cycle == next_boundary_cycle) begin
      cal_sf_start = 1'b1;
      if (history.size() > 0) history[$].delay = csr_delay;
      history.push_back('{tb_time[23:0], csr_delay});
      boundary = tb_time[23:0];
      next_boundary_cycle = cycle + SF_CYCLES;
    end else if (pending_delay >= 0 && cal_sf_start == 1'b0 && signed24(
            tb_time[23:0] - boundary
        ) == 1) begin
      csr_delay = 13'(pending_delay);
      pending_delay = -1;
    end
    if (history.size() > 0) history[$].delay = csr_delay;
    cal_time = tb_time;
  endtask

  // forced compare faults on one item's decision cycle
  task automatic apply_forces();
    if (force_eq_at >= 0 && cycle == force_eq_at) force dut.cmp_eq_hit = 4'b0000;
    else if (force_cd_at >= 0 && cycle == force_cd_at) force dut.cmp_cd_hit = 4'b0000;
    else begin
      release dut.cmp_eq_hit;
      release dut.cmp_cd_hit;
    end
  endtask

  // pick the arriving item of plane 0 due far enough ahead and schedule a force on it
  task automatic pick_forced(bit equality);
    for (int index = 0; index < queue[0].size(); index++) begin
      int to_go = signed24(queue[0][index].rel - tb_time[23:0]);
      if (queue[0][index].outcome == EXPECT_RELEASE && to_go > 40) begin
        int at = int'(cycle) + to_go - (LEAD + 3);
        queue[0][index].outcome = EXPECT_MISMATCH;
        if (equality) force_eq_at = at;
        else force_cd_at = at;
        expect_relcmp = 1;
        return;
      end
    end
    fail("no item to force a compare fault on");
  endtask

  task automatic one_cycle();
    @(negedge clk);
    cycle++;
    csr_enable = next_enable;
    cal_locked = next_locked;
    csr_sched_part = 9'(next_part);
    advance_time();
    sm_tv_req = (cycle % 997 == 0);
    apply_forces();
    #0;
    check_event();
    check_exact();
    if (rel_valid && rel_mismatch) relcmp_seen++;
    if (chk_relcmp !== (rel_valid & rel_mismatch))
      fail("chk_relcmp differs from the mismatch event");
    if (chk_relcmp && !expect_relcmp) fail("chk_relcmp without a forced fault");
    if (chk_parity !== 1'b0 && latent_at < 0) fail("parity checker fired");
    if (dut.link_bad_q) link_bad_seen++;
    if (chk_tvec !== 1'b0 && latent_at < 0) fail("test-vector checker fired");
    if (sched_cells !== 10'(part_count))
      fail($sformatf("sched_cells %0d, model %0d", sched_cells, part_count));
    check_decision();
    decide_arrival();
    send_cells();
    present_enqueue();
    #0;
    sm_latent = 1'b0;
    if (latent_on_append && enq_append) begin
      sm_latent = 1'b1;
      latent_on_append = 0;
      latent_at = cycle;
    end
    present_arrival();
  endtask

  task automatic run(int cycles);
    repeat (cycles) one_cycle();
  endtask

  task automatic drain();
    sending = 0;
    run(6000);
    for (int plane = 0; plane < 4; plane++) begin
      if (queue[plane].size() != 0 || flight[plane].size() != 0)
        fail($sformatf("plane %0d holds %0d cells after drain", plane, queue[plane].size()));
    end
  endtask

  task automatic add_directed(int plane, bit [23:0] stamp);
    flight_t item;
    item.ts = stamp;
    item.arrive = cycle;
    directed.push_back(item);
    directed_plane.push_back(plane);
  endtask

  task automatic report_phase(string name);
    $display(
        "%-28s cycle %8d released %6d late %0d close %0d far %0d part %0d order %0d unlocked %0d stepped %0d mismatch %0d",
        name, cycle, released, drops_seen[DROP_LATE], drops_seen[DROP_CLOSE], drops_seen[DROP_FAR],
        drops_seen[DROP_PART_FULL], drops_seen[DROP_ORDER], drops_seen[DROP_UNLOCKED],
        stepped_seen, mismatch_seen);
  endtask

  bit wrap_test;

  // admission, exact release cycle and drops
  task automatic main_sequence();
    int drops_before[6];

    // unlocked, every arrival dropped, and locked at the first boundary
    sending = 1;
    run(280);
    if (drops_seen[DROP_UNLOCKED] == 0) fail("no arrival while unlocked");
    next_locked = 1;
    report_phase("unlocked");

    // D = 256, every slot on all four planes
    run(3 * SF_CYCLES);
    report_phase("D 256 full rate");

    // D = 4096 from the arriving boundary, a third of the slots
    send_percent  = 30;
    pending_delay = 4096;
    run(4 * SF_CYCLES);
    report_phase("D 4096");
    if (drops_seen[DROP_PART_FULL] != 0) fail("partition full at the admissible rate");

    // shorter D across a boundary, the overlap is dropped by the order rule
    drops_before  = drops_seen;
    pending_delay = 2296;
    run(2 * SF_CYCLES);
    report_phase("D 4096 to 2296");
    if (drops_seen[DROP_ORDER] == drops_before[DROP_ORDER]) fail("no order drop at the D change");

    // small partition at full rate
    drops_before = drops_seen;
    send_percent = 100;
    next_part = 40;
    run(SF_CYCLES);
    report_phase("partition 40");
    if (drops_seen[DROP_PART_FULL] == drops_before[DROP_PART_FULL]) fail("partition never full");
    drain();
    next_part = 384;

    // directed admission drops with the senders quiet
    drops_before = drops_seen;
    pending_delay = 256;
    run(SF_CYCLES);
    add_directed(1, tb_time[23:0] - 24'd256 - 24'd3);  // late
    run(3);
    add_directed(1, tb_time[23:0] - 24'd256 + 24'd4);  // close
    run(3);
    add_directed(2, tb_time[23:0] + 24'd100);  // far
    run(3);
    add_directed(2, tb_time[23:0] - 24'd100);  // admitted
    run(3);
    add_directed(2, tb_time[23:0] - 24'd120);  // order
    run(3);
    next_enable = 0;
    add_directed(3, tb_time[23:0] - 24'd50);  // disabled, decided a cycle later
    run(2);
    next_enable = 1;
    run(400);
    report_phase("directed drops");
    for (int bit_index = 0; bit_index < 6; bit_index++)
    if (bit_index != DROP_PART_FULL && drops_seen[bit_index] == drops_before[bit_index])
      fail($sformatf("no directed drop of kind %0d", bit_index));

    // off-grid pulse stepping the timebase forward under traffic
    sending = 1;
    run(SF_CYCLES / 2);
    step_at   = int'(cycle) + 5000;
    step_size = 40;
    run(10000);
    report_phase("realignment");
    if (stepped_seen == 0) fail("nothing stepped over by the realignment");

    // one forced fault in each compare
    pick_forced(1'b1);
    run(400);
    pick_forced(1'b0);
    run(400);
    report_phase("forced compare faults");
    if (relcmp_seen != 2) fail($sformatf("%0d compare mismatches, expected 2", relcmp_seen));
    drain();

    if (lead_tests < 50) fail($sformatf("lead adder tested only %0d times", lead_tests));
    for (int plane = 0; plane < 4; plane++) begin
      if (released_plane[plane] < 1000)
        fail($sformatf("plane %0d released only %0d cells", plane, released_plane[plane]));
    end

    // a link word written under the latent input fails its check when fetched
    sending = 1;
    run(500);
    latent_on_append = 1;
    run(1000);
    report_phase("link parity");
    if (latent_at < 0) fail("no append to corrupt");
    if (link_bad_seen != 1)
      fail($sformatf("link parity fired %0d times, expected once", link_bad_seen));
    drain();

    // latent input corrupts the parity generator
    @(negedge clk);
    sm_latent = 1'b1;
    @(negedge clk);
    #1;
    if (chk_parity !== 1'b1) fail("latent input did not fire the parity checker");
    sm_latent = 1'b0;

  endtask

  // release times on both sides of the wrap of the 24-bit stamp
  task automatic stamp_wrap_sequence();
    bit [23:0] wrap_due[$];
    int released_before;
    // lock at the first boundary, then every slot on all four planes
    run(280);
    next_locked = 1;
    sending = 1;
    run(5000);
    report_phase("full rate before the wrap");

    // quiet senders, then one cell due in every cycle from 8 before the
    // wrap to 8 after it, spread over the planes in release order
    sending = 0;
    while (tb_time[23:0] != 24'hFF_FFFF - 24'd150) run(1);
    released_before = released;
    for (int offset = -8; offset <= 8; offset++) begin
      add_directed((offset + 8) % 4, 24'(offset) - 24'(csr_delay));
      wrap_due.push_back(24'(offset));
    end
    run(600);
    report_phase("across the wrap");
    if (released - released_before != wrap_due.size())
      fail($sformatf(
           "%0d cells released across the wrap, expected %0d",
           released - released_before,
           wrap_due.size()
           ));

    // full rate again after the wrap
    sending = 1;
    run(2 * SF_CYCLES);
    report_phase("full rate after the wrap");
    drain();
    for (int plane = 0; plane < 4; plane++) begin
      if (released_plane[plane] < 1000)
        fail($sformatf("plane %0d released only %0d cells", plane, released_plane[plane]));
    end

  endtask

  initial begin
    wrap_test = $test$plusargs("test=rob_rel_stamp_wrap");
    rst_n = 1'b0;
    csr_enable = 1'b1;
    csr_delay = 13'd256;
    csr_sched_part = 9'd384;
    tb_time = wrap_test ? 48'h0000_00FF_F000 - 48'd3000 : 48'h0000_00FF_0000;
    cal_time = tb_time;
    cal_locked = 1'b0;
    cal_sf_start = 1'b0;
    arr_valid = 1'b0;
    arr_plane = '0;
    arr_ts = '0;
    enq_valid = 1'b0;
    enq_plane = '0;
    enq_addr = '0;
    enq_rel = '0;
    sm_latent = 1'b0;
    sm_tv_req = 1'b0;
    for (int addr = 0; addr < CELLS; addr++) free_addr.push_back(addr);
    for (int plane = 0; plane < 4; plane++) held[plane] = 0;
    boundary = tb_time[23:0];
    history.push_back('{tb_time[23:0], 256});
    next_boundary_cycle = 281;
    repeat (3) @(posedge clk);
    rst_n   = 1'b1;

    if (wrap_test) stamp_wrap_sequence();
    else main_sequence();

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * 600000);
    $fatal(1, "watchdog timeout");
  end

endmodule
