// rsf_rob sync while the window's released cells wait for the host (design review row B3)
module tb_rob_drain;
  import rob_tb_pkg::*;

  `include "rob_bench.svh"

  localparam int Win = 12;
  int new_frees;
  bit watch;

  always @(posedge clk)
    if (watch && bus.rob_free_valid && bus.rob_free_win == 6'(Win) && int'(bus.rob_free_epoch) == (env.gen[Win] & 7))
      new_frees++;

  initial begin
    int held_cells;
    env = new(bus, "rob_drain");
    env.send_pct = 50;
    env.reset_and_enable();
    env.open_window(Win, 100);
    env.run(500);

    // the host holds the output, so released cells stay in memory
    env.rsm_hold = 1;
    env.run(1500);
    held_cells = env.rel_q_id.size();
    if (held_cells < 30) env.fail($sformatf("only %0d cells waiting before the sync", held_cells));
    env.send_new = 0;
    env.sync(Win, 3000);
    env.run(200);
    if (int'(bus.rob_drain_cells) != env.drain)
      env.fail($sformatf("drain count %0d after the sync, expected %0d", bus.rob_drain_cells, env.drain));
    if (env.drain < held_cells) env.fail($sformatf("drain count %0d below the %0d cells held", env.drain, held_cells));

    // the old cells leave, their frees return space but never move the new freed
    watch = 1;
    env.rsm_hold = 0;
    env.run(1500);
    if (new_frees != 0) env.fail($sformatf("%0d frees of the new epoch from old cells", new_frees));
    if (env.crd_freed[Win] != 3000) env.fail($sformatf("new freed moved to %0d", env.crd_freed[Win]));
    if (bus.rob_drain_cells != 0) env.fail($sformatf("drain count %0d after the old cells left", bus.rob_drain_cells));
    watch = 0;
    env.send_new = 1;
    env.run(2000);
    env.drain_all();
    if (env.released[Win] < 100) env.fail($sformatf("only %0d cells released", env.released[Win]));
    env.finish();
    $finish;
  end

  initial watchdog(20000);

endmodule
