// Control cell offered on a plane that its peer stops receiving on
module tb_crd_offer_mask_change;
  import crd_tb_pkg::*;

  localparam int PEER = 0;
  localparam int MOVE_CYCLES = 40;

  `include "crd_bench.svh"
  `include "unit_end.svh"

  crd_env env;
  crd_msg m;
  int waited;
  int taken;
  logic [3:0] offered;
  logic [3:0] new_mask;

  initial begin
    env = new(bus, "crd_offer_mask_change");
    env.ep_id = 1;
    env.ep_count = 2;
    env.peer_en = 16'h0003;
    env.peers[PEER].auto_ctl = 0;
    env.hold_peer[PEER] = 1;
    env.reset_and_enable(10);
    env.run(env.quiet_len + 200);

    // Nothing is taken, so the next cell to the peer stays offered
    env.ready_pct = 0;
    waited = 0;
    while (!(bus.crd_ctl_valid && bus.crd_ctl_peer == PEER && !bus.crd_quiet) &&
           waited < 2 * env.refresh) begin
      env.run(1);
      waited++;
    end
    if (!bus.crd_ctl_valid) env.fail("no control cell offered to the peer");
    offered = bus.crd_ctl_plane_mask;

    // The peer drops the offered planes from its receive mask. rsf_spr loads
    // a control cell only on a plane the peer receives on, so the offer must
    // move to the planes left.
    new_mask = 4'hF & ~offered;
    if (new_mask == 4'h0) env.fail($sformatf("control cell offered on every plane (%b)", offered));
    m = new();
    m.rx_mask = int'(new_mask);
    env.inject(PEER, 50, m.pack());
    env.run(MOVE_CYCLES);
    if (!bus.crd_ctl_valid || bus.crd_ctl_peer != PEER)
      env.fail("the offer to the peer ended without being taken");
    else if ((bus.crd_ctl_plane_mask & new_mask) == 4'h0)
      env.fail($sformatf("offer stays on planes %b %0d cycles after the peer's receive mask became %b",
                         bus.crd_ctl_plane_mask, MOVE_CYCLES, new_mask));
    else if ((bus.crd_ctl_plane_mask & ~new_mask) != 4'h0)
      env.fail($sformatf("offer on planes %b, but the peer receives only on %b", bus.crd_ctl_plane_mask,
                         new_mask));

    // Taking cells again drains the offer
    taken = env.takes;
    env.ready_pct = 60;
    env.run(2 * env.refresh);
    if (env.takes == taken) env.fail("no control cell taken after the offer moved");

    env.finish();
    $finish;
  end

  initial watchdog(40000);

endmodule
