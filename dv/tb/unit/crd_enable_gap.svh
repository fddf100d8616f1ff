// Body of the crd_enable_gap tests: full credit traffic, frees in most cycles and a
// disable of each length in GAPS, with the accounting checked after every quiet period

  crd_env env;
  int freed_mark;

  // windows synced again, space within the pool and frees moving
  task automatic check_accounting(int gap);
    int waited = 0;
    while (env.quiet_end < 0 && waited < 3 * env.quiet_len) begin
      env.run(1);
      waited++;
    end
    if (env.quiet_end < 0) $fatal(1, "quiet period never ended after a gap of %0d cycles", gap);
    freed_mark = env.cells_freed;
    env.run(SETTLE_RUN);
    for (int w = 0; w < RSF_NUM_WIN; w++)
      if (env.peer_enabled(w / RSF_NUM_CLASSES) && w / RSF_NUM_CLASSES != env.ep_id &&
          env.class_is_credit(w % RSF_NUM_CLASSES) && !env.syn_obs[w])
        env.fail($sformatf("gap %0d: window %0d not synced again", gap, w));
    if (env.reserved_now() > env.credit_space())
      env.fail($sformatf("gap %0d: windows reserve %0d cells of %0d", gap, env.reserved_now(),
                         env.credit_space()));
    if (env.cells_freed == freed_mark) env.fail($sformatf("gap %0d: no cell freed after the enable", gap));
    $display("[%0d] gap %0d: %0d cells reserved, %0d freed since the quiet period", env.cycle, gap,
             env.reserved_now(), env.cells_freed - freed_mark);
  endtask

  initial begin
    env = new(bus, TEST_NAME);
    env.ep_id = 0;
    env.ep_count = COUNT;
    env.peer_en = PEER_EN;
    env.class_mode = CLASS_MODE;
    env.refresh = 1024;
    env.free_gap = 0;
    env.quiet_drop = 1;
    env.peer_ctl_min = 24;
    env.peer_ctl_max = 60;
    env.reset_and_enable(10);
    for (int p = 0; p < RSF_NUM_EP; p++) begin
      env.peers[p].pkt_pct = 100;
      env.peers[p].max_len = 12;
    end
    env.run(env.quiet_len + SETTLE_RUN);

    // idle cycles repeat a free, so rob offers one in most cycles
    env.fill_idle = 1;
    foreach (GAPS[k]) begin
      env.disable_unit();
      env.run(GAPS[k]);
      env.enable_unit();
      check_accounting(GAPS[k]);
    end

    env.fill_idle = 0;
    for (int p = 0; p < RSF_NUM_EP; p++) env.peers[p].pkt_pct = 0;
    env.run(4000);
    env.finish();
    $finish;
  end

  initial watchdog(150000);

