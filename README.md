# Ralstonite-FAB

Ralstonite-FAB is a 4 Gb/s fabric access endpoint for a cell fabric of up to
16 endpoints and four switch planes, written in Verilog-2005 for IHP SG13G2 at
64 MHz. Host packets enter on a 128-bit AXI4-Stream port, are cut into 64-byte
cells, queued in 64 virtual output queues and sprayed over the planes that are
up. The destination restores the order per flow, reassembles the packets and
delivers them on its own AXI4-Stream port. Guaranteed-credit and best-effort
classes are lossless, because a source sends only what the destination has
granted. A class in scheduled mode is sent in calendar slots and its cells
leave the destination exactly D cycles after they were stamped.

```
             +---------+    pop     +-----------------------------+  4 x 32 bit
 s_axis ---->| rsf_ing |<-----------|           rsf_spr           |----> plane TX
             |  VOQs   |----------->| spray, slots, headers, link |<---- TX credit
             +---------+   cells    | credit, keepalive, health   |<---- plane RX
                  | VOQ updates     +-----------------------------+----> RX credit
                  v                   ^ go, control  | slot    | cells, stamps
             +---------+              |  cells       | entries v
             | rsf_crd |--------------+     +---------+  +---------+
             | tables, |<-- frees, acks ----| rsf_rob |->| rsf_rsm |--> m_axis
             | DRR     |--- window upd ---->| tables, |->| reasm,  |
             +---------+    and syncs       | release |  | cut-in  |
                            +---------+     +---------+  +---------+
                            | rsf_cal | time, slots, calendar
                            +---------+
   apb <--> rsf_csr (config, shadow copies, counters, irq)
            rsf_sm (checkers, fault, test vectors) --> fault
```

The design is described in `doc/architecture.rst`, and everything seen at the
ports and registers is specified in `doc/interface.rst`. The test plan is in
`doc/testplan.rst` and the design review table in `doc/design_review.rst`.
Software sees the block through `sw/rsf_regs.h`.

## Features

What is built and runs at the top level today:

- Host ingress with packet checks (runt, giant, `tkeep`, destination), each
  dropping the whole packet with its own counter, a 2,048-cell buffer (2,046
  cells for queued packets) and a link RAM under SECDED, and 64 VOQs whose state sits in a table served by
  one pipeline. Credit classes get backpressure. Scheduled packets never hold
  the port and are dropped at `tlast` when their VOQ is full or the endpoint
  is not locked. VOQs of a lost peer or of a destination removed by an
  endpoint-count change are flushed whole packet by packet and the cells
  counted, and a disable flushes the packet that was started or charged.
  A head whose flush has begun gets no go.
- Spraying of one credit packet at a time over the active planes,
  guaranteed-credit before best-effort, started only on a go from the credit
  unit, which charges the whole packet in the same pass. A VOQ is charged
  for the packet behind its head while the head is sent. Scheduled cells go
  in their own calendar slot and plane with their own sequence numbers.
- Four plane links with link credits, keepalives, the up/down state of every
  plane and the link restart rule. Control cells carry the sender's receive
  and transmit masks, rotate over the planes and pass over a plane whose
  transmitter has waited 64 cycles for a link credit. A peer that only such
  planes reach waits without holding the control cells of the others.
- The credit protocol for both roles on RAM tables, one pipeline per role:
  absolute requests and grants, refresh, sync epochs, restart announcements
  (also to a peer that is enabled only after the quiet period), peer loss, a resync of the flows toward a peer after it stops being
  enabled, no go toward a destination whose `PEER_EN` bit is clear,
  completion and extra grants under the 64-cell window bound and the
  36-cell completion reserve, two-tier deficit round robin in which a
  visit grants as many 4-cell units as its deficit allows, token-bucket
  pacing, and reclaim of credit held by idle flows.
- The resequencer with its window table and pipeline, the acceptance rule,
  loss decided by plane order on a send time that never steps, with close
  cells that drain a plane leaving a source's mask and the gap timeout as
  fallback, frees tagged
  with the window's epoch and a draining count for cells held across a sync,
  and reassembly with every drop rule of the credit classes.
- The scheduled class: the double-buffered calendar with its swap at the
  superframe boundary, release queues per plane with admission checks, the
  duplicated diverse release compare (timebase equality and a countdown),
  cut-through delivery of each cell's first beat in cycle stamp + D, and a
  hold at a class mode change so that a stream's packets do not interleave
  or overtake across it.
- The APB4 register block with shadow registers applied at the superframe
  boundary, drop and traffic counters, and interrupts.
- Safety mechanisms: parity registers on all control and configuration state,
  Hamming-distance-3 state codes, SECDED on the RAMs and the state tables, a
  fault within 2 cycles of an uncorrectable error in a RAM word that holds
  pointers, sequence numbers or window state, checked sequence comparators and
  timestamp adders with periodic test vectors, a latent-fault input and the
  safety monitor with fail-silent.

## Results

Every figure names the make target that measured it. Targets are those of
the requirements. The figures of `make test`, `make coverage`,
`make formal` and `make mutants` in this table, and the known issues that
speak of the earlier `.ci/run`, come from one `.ci/run` on a clean clone
of an earlier tree whose RTL is that of commit 5bcb159. Since that run, rsf_crd's own logic moved
into rsf_crd_ctl with no change of logic, the fault injection sites were
regenerated for it, and this release changed three units of rsf_crd: the
free queue of the grant scheduler, the late restart announcements and
the drain of the active lists. A new `.ci/run` on this release is given
after the known issues, and no figure of the table was taken from it. The
size and timing come from `make synth` and `make gls` on the earlier RTL.
The layout figures of seven units come from one run of `scripts/pnr.sh` on
this release's RTL, and those of the other five from earlier runs of
single units (see Layout). Not run on this release's RTL: `make synth`,
`make gls`, `make campaign` and `make faultsim`.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Delivered payload per endpoint, three planes, uniform 64 to 1,500-byte packets to the other three endpoints, over 24,000 cycles (`top_throughput`, seed 103) | 4 Gb/s | 4.69 to 4.81 Gb/s, every packet delivered. Over 1,024-cycle windows the slowest endpoint falls to 2.62 Gb/s and is below 4 Gb/s in 122 of 360 windows | `make test` |
| 3-to-1 incast (`top_incast`, seed 104) | no drop | no drop, 360 of 360 packets, 5.80 Gb/s into the sink | `make test` |
| Control cells in percent of data cells at that load (`top_throughput`) | none set (8 to 12.5% estimated) | 6.3% | `make test` |
| Scheduled cells leaving at stamp + D under full best-effort load with 48 cycles of plane skew, D = 4,096 (`top_sched_exact_4096`) | every cell exact | 1,533 cells checked, worst deviation 0 cycles | `make test` |
| The same at D = 256 (`top_sched_exact_256`) | every cell exact | 1,357 cells checked, worst deviation 0 cycles | `make test` |
| Throughput back to 4 Gb/s on three planes after a plane is killed mid-packet, every endpoint over 1,024-cycle windows held for 2,048 cycles (`top_plane_kill`, seed 113) | within 4,096 cycles (two refresh periods) | 7,679 cycles (missed). Over 2,048-cycle windows, printed for comparison, 3,711 cycles | `make test` |
| The same after one endpoint's link from a plane is killed (`top_link_kill`, seed 130) | within 4,096 cycles | 3,136 cycles | `make test` |
| The same after the only plane with a scheduled flow's slots is killed under mixed load (`top_sched_plane_loss`, seed 139) | within 4,096 cycles | 4,799 cycles (missed) | `make test` |
| Single-bit flips into protected flip-flops raising `fault` within 2 cycles, 10,000 flips on a fixed seed across all units | 99%, none later | 100% (10,000 of 10,000, all within 1 cycle), and 100 of 100 FSM state bits, on the RTL of an earlier release. Not run on this RTL | `make campaign` |
| The same with 2,000 flips (`top_fault_campaign`) | 99%, none later | 100% (2,000 of 2,000, all within 1 cycle), and 100 of 100 FSM state bits, in a run of this test alone after its injection sites were regenerated. In the `.ci/run` it failed its census, because the sites in that clone were stale | `make test` |
| Uncorrectable error in a link-RAM pointer and in a reorder-table entry, cycles from the word leaving the macro to `fault` (`top_ram_fault`) | 2 | 2 for both, and the packet with the payload error is dropped whole | `make test` |
| Stuck-at coverage of the checked comparator and adder under their test vectors | 90% | 97.5% (comparator 93.1%, adder 100%) | `make faultsim` |
| Credit protocol model with peer loss at either end and a source that stops serving its peer | no error within 5 minutes | no error, 4,566,100 states in 288 s on a loaded machine (324 s and 643 s in two runs under heavier load). The model has no planes, stamps or masks, so the loss rule of the resequencer is outside it | `make model` |
| SymbiYosys proofs of the FIFO, round-robin arbiter, parity register, SECDED code, sequence comparator and resequencer free map | every proof passes | 6 of 6 pass. Five are full proofs (abc pdr or k-induction). The resequencer free map is bounded at depth 20, because its new free count keeps k-induction from closing within 600 s | `make formal` |
| RTL line and branch coverage over the whole test list, and the test plan's cover points | 90% of lines and of branches, every cover point hit | 98.9% of lines (2,163 of 2,188), 86.3% of branches (64,291 of 74,462, missed), 20 of 23 cover points hit (missed) | `make coverage` |
| Deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy of the tree and run against its test | every row killed, at most two waived with a reason | 43 of 44 killed, M030 survives and is waived | `make mutants` |
| Flip-flops of the elaborated design outside parity registers, FSM codes and checkers, each with its written reason | every one explained | none unexplained on this release's RTL. 25,863 bits protected. Unprotected with a reason: 20,256 bits of data path, RAM output, counters, bus read and synchronizers, listed in `doc/register_audit.rst` | `make audit` |
| Gate-level reset run: control outputs known through reset, APB reads and one packet each way on the netlist | pass | pass on the netlist of `make synth` of this release's RTL before the rsf_crd_ctl move (outputs known and low through reset, `ID` and `CTRL` read, planes up after 320 cycles and one packet each way delivered after 236) | `make gls` |
| Synthesized size before fanout repair (Yosys) | every unit at most 40,000 cells, block at most 150,000 cells and 20,000 flip-flops | 280,846 cells and 58,073 flip-flops. rsf_crd 112,248, rsf_spr 44,271, rsf_rob 41,993, rsf_ing 37,965, rsf_rsm 30,250, rsf_csr 10,448, rsf_cal 3,254, rsf_sm 412. rsf_crd, rsf_spr and rsf_rob are over the unit limit, and the block misses both block limits | `make synth` |
| Worst setup slack at the slow corner, 64 MHz, after floorplan, rough placement and `repair_design` | 0 ns or better | -19.0 ns (368,097 cells after repair, total negative slack -29,092 ns), worst in rsf_rob. Per unit: rsf_rob -19.0, rsf_crd -13.9, rsf_ing -11.1, rsf_csr -9.9, rsf_rsm -6.8, rsf_sm -6.3, rsf_spr -4.0, rsf_cal +1.6 ns | `make synth` |
| Layout of each unit with the stock OpenROAD flow: every net routed, no router DRC violation, setup, hold, recovery and removal slack at the slow and fast corners at 64 MHz | every unit passes | 5 of 12 units pass (rsf_sm, rsf_crd_ctl, rsf_cal, rsf_crd_sched, rsf_csr). rsf_crd_msg misses setup by 0.074 ns, rsf_crd_dst was stopped in detailed routing, rsf_ing stops in global routing, rsf_rob and rsf_rsm miss setup, rsf_spr did not finish and rsf_crd_src was not run. Only the first seven were run with recovery and removal checked (table under Layout) | `make pnr` |

## Known issues

Each line is a missed target, a failing test or a weakness, with its reason.
Tests listed in `dv/known_failures.list` run in `make test` and are reported
there without failing it.

- The size and timing budget is missed, after two attempts that are
  described in the history of this list. `make synth` on this release's
  RTL gives 280,846 cells and 58,073 flip-flops before repair, against
  150,000 and 20,000. rsf_crd has 112,248 cells (25,611 flip-flops),
  because the source and destination tables hold one word of four flows
  per peer. Their 16-word tables fall below the RAM wrapper's size for a
  macro, so they are flip-flops, and each compute stage has four copies of
  the flow rules. The table split that "Accesses per cycle" in
  `doc/architecture.rst` names, or macros for these tables, would win most
  of that back. rsf_crd, rsf_spr (44,271) and rsf_rob (41,993) are over
  the unit limit of 40,000, then rsf_ing 37,965, rsf_rsm 30,250, rsf_csr
  10,448, rsf_cal 3,254 and rsf_sm 412. After repair the worst setup slack
  is -19.0 ns (368,097 cells, total negative slack -29,092 ns), worst at
  the address of a window state RAM in the read stage of the resequencer
  (`u_rob/u_pipe/u_read`), then the parity register of a stage of the
  destination table in rsf_crd (-13.9 ns), the update register of the VOQ
  table in rsf_ing (-11.1 ns), a drop counter of rsf_csr (-9.9 ns), a
  window state register of rsf_rsm (-6.8 ns), rsf_sm (-6.3 ns) and rsf_spr
  (-4.0 ns), while rsf_cal meets timing (+1.6 ns). rsf_rob's RTL is the
  same as in the previous run, which read -14.4 ns there.
  Earlier runs of single units with `make synth RSF_TOP=<unit>` showed
  that unit slack moves by about 3 ns between runs from placement alone.
- `make pnr` fails, because 5 of its 12 unit layouts pass (rsf_sm,
  rsf_crd_ctl, rsf_cal, rsf_crd_sched and rsf_csr, table under Layout).
  This is the first layout of the design unit by unit, and apart from the
  rsf_crd_ctl move no RTL has been changed for it yet. rsf_crd_msg misses
  setup by 0.074 ns from `spr_plane_active[2]` to `parity_err`. rsf_ing
  stops in global routing with congestion (GRT-0116), in the incremental
  route after timing repair. rsf_crd_dst stopped there too in its earlier
  run, and in the latest run it reached detailed routing with -2.18 ns
  from `csr_sched_part[0]` to its `visit_blocked` output. Its long paths start at the compute stage of the window table and
  run through the grant rules (three compares, the deficit, a minimum tree
  and the grant size) and back into the window word in one cycle, and
  splitting that decision over two stages with a bypass is the mend.
  rsf_ing reads -1.81 ns at an input of the VOQ table macro after the clock
  tree, rsf_rob -0.02 ns at its `rob_chk` output and rsf_rsm -2.75 ns after
  global routing. rsf_spr (+0.03 ns setup, +0.18 ns hold) met timing after
  global routing and was stopped in detailed routing, and rsf_crd_src has
  not been laid out. rsf_spr, rsf_rob, rsf_rsm and rsf_ing have not yet
  been laid out with recovery and removal checked. Each unit was run once,
  on a loaded machine, so these figures are one attempt each.
- Recovery of the full rate after a plane or link loss misses its target,
  after two attempts. In the earlier `.ci/run` `top_plane_kill` reads
  7,679 cycles and `top_sched_plane_loss` 4,799 against 4,096, while
  `top_link_kill` reads 3,136 (`make test` seeds, single runs). On the
  previous release's build they read 2,623, 2,239 and 5,504. The RTL of the
  previous release, built with this release's testbench, reads the same
  7,679 and 4,799 cycles, so the change follows the set of testbench
  modules and not the RTL. These figures move by thousands of cycles with
  the traffic, the seed and that set: `top_plane_kill` read 13,503 cycles
  at its seed on a build of the RTL before the give-way of a blocked
  control cell offer, and on the previous release's RTL it read 5,247 and
  10,175 cycles at seeds 1 and 2, and `top_sched_plane_loss` 6,143 and
  4,479. All three are listed in `dv/known_failures.list`. Over 1,024-cycle
  windows the slowest endpoint falls below 4 Gb/s without a kill
  (`top_throughput`, 122 of 360 windows), because reassembly delivers whole
  packets and one 1,500-byte packet is 0.75 Gb/s of such a window, so a
  late dip ends a recovery late.

  A trace of `top_link_kill` at seeds 130 and 1 on that earlier build gives
  the time. The dead link keeps plane 3 active at ep2 for `KA_TIMEOUT`, and
  the plane goes down there about 1,030 cycles after the kill. Until every
  peer has ep2's new receive mask, each packet a peer spreads over plane 3
  loses a cell there, so ep2 delivers almost nothing. Since control cells
  pass over a plane that waits for a link credit, ep2 keeps granting while
  its link is dead, and its new mask rides ordinary control cells about 144
  cycles apart. The last peer learns it 1,730 to 1,860 cycles after the
  kill, against 1,464 to 1,615 when ep2's stalled cells left as owed
  refreshes, and 22 to 28 packets are lost instead of 14 to 16. The
  specification bounds that loss by `KA_TIMEOUT`, `REFRESH` and the plane
  latency, and both RTLs stay within it. Marking every peer owed when the
  receive mask changes would shorten it, but that is a new rule and it is
  not built. The tests judge recovery over 1,024-cycle windows held for
  2,048 cycles and print the figure over 2,048-cycle windows for comparison
  (3,199 cycles for `top_plane_kill`). `top_link_kill` is listed in
  `dv/known_failures.list`.
- A calendar that gives one VOQ the same slot on several planes loses
  about half of those slots with single-cell packets, because the slot
  selector rests a VOQ for a few cycles after each pop. The skipped slots
  are not counted. A fix that takes the next plane's slot right after a pop
  was tried with a test of one VOQ in the same slot on all four planes, but
  `top_sched_pulse` failed with it at its own seed and the full test list
  did not run on it, so it is not in this release.
- A pulse that steps the timebase back can let a scheduled cell stamped
  before the step leave after the next cell of its stream stamped after it
  (`top_sched_pulse` at `+seed=2` on the previous release). The
  specification does not yet say how order is kept across a backward step.
  Credit and control cells no longer depend on the timebase, because they
  carry the send time.
- `top_sched_pulse` and `top_sched_backpressure` stopped reaching the case
  they judge with the timing of the previous release. The first now makes its
  early pulse only at a boundary where the reference model holds a cell due
  inside the step, and the second tries more often to find a held-off cell
  with a beat waiting. Their checks are unchanged.
- The stale control count (`CTL_STALE`) is checked against a range, not
  the model's count. The specification lets two control cells of a peer that
  finish less than 72 cycles apart on different planes be judged in either
  order, so the testbench finds the smallest and largest count over every
  such order, every hold-off end between 8 and 9 ticks and every end of the
  receiver's quiet period that the cells it sent allow. Under load almost
  every control cell of a peer may swap with the next one, and the range is
  wide (0 to 364 at ep0 of `top_sched_stamp_wrap`, seed 176), so the check
  catches little there. It also takes a cell to be judged less than 72
  cycles after its last beat, which the specification does not state.
- The three timebase-step tests (`rob_late_double`, `top_sched_late_count`,
  `top_sched_stamp_wrap`) lost scheduled packets because their hosts offered
  more than the calendar carries. A VOQ named in the same slot on every plane
  skips the slots within 8 cycles of its last cell (Plane selection), the VOQs
  reached their cap, and the excess was dropped at `tlast` and counted as
  `ING_SCHED_CAP`, as the specification requires. The tests now offer one
  packet per 32 cycles (per 14 cycles over two destinations in
  `top_sched_stamp_wrap`), and `rob_late_double` does not check that two
  late drops fell in one cycle.
- The reference model does not model the cap of a scheduled VOQ, because the
  specification does not give the cycle in which a cell taken by a slot
  leaves the VOQ count or frees its buffer cell. It takes a scheduled packet
  of which no cell was sent as dropped at ingress and requires
  `ING_SCHED_CAP` to read exactly that number. A design that drops and
  counts a scheduled packet below its cap would therefore pass.
- After a forward timebase step of S cycles the reference model lets a
  scheduled cell due up to 2 * ceil(S / 18) + 12 cycles later be released or
  dropped as late. The specification gives that window only as about
  S / 9 + 12 cycles, so the model takes its own bound from one cell per
  plane and slot, which can be up to two cycles wider.
- A credit cell chosen before a link restart is kept and sent in a later
  slot instead of being dropped at its load. The packets that
  `spr_credit_restart_sweep` lost had no kept cell. Peers sent some of their
  cells on the plane after its link came back and before the endpoint's new
  receive mask reached them, and those cells arrived while the plane was
  still down there, after their window had skipped them. The specification
  allows that loss, and the test now expects it. The kept payload adds 512
  flip-flops without parity, listed as data path in `doc/register_audit.rst`.
- A scheduled cell chosen for a slot whose plane restarts before the load
  is dropped and counted as `TX_SCHED_MISS`, so its packet is lost. Control
  cells and keepalives in that case go in a later slot (`spr_restart_ctrl`,
  `spr_restart_sched`, `spr_restart_keepalive`).
- The reassembly drop counters can read fewer drops than packets lost. A
  packet that lost its SOP is discarded up to the next EOP that arrives, so
  when one gap also takes its EOP and the next packet's SOP, the next packet
  goes with it under one `RSM_NO_SOP`. The cells carry no packet boundary
  that would tell the two apart. `top_link_credit_sweep` met this once at
  seed 175 (packets 46 and 47 of flow 3>2 c2), and the reference model now
  expects it.
- A link restart that only one end takes can leave the plane with one link
  credit. The endpoint clears its count when the plane goes down, and only
  the credit of the cell in flight comes back. The far end advertises its
  two credits again only after its input has been silent for `KA_TIMEOUT`,
  and the endpoint's own keepalives on the down plane keep it busy. The
  plane then comes back up at half rate, and because every cell needs a
  link credit, scheduled cells take each credit as it returns and no
  keepalive leaves. The receiver hears nothing from us for `KA_TIMEOUT` and
  the plane goes down again. `top_restart_phase_cells` sees this 9 times at
  seed 179 (75 scheduled cells 36 cycles apart on one credit, then a down).
  The specification has no rule that brings the second credit back, so this
  is a gap in Link restart, and the test stays in
  `dv/known_failures.list`. The same test now checks that every scheduled
  cell dropped at its load is counted in `TX_SCHED_MISS` (928 misses, equal
  to the slots left empty at seed 179) and that its packet is aborted or
  discarded at the destination.
- A refused scheduled or control cell is checked at its load against the
  link credit and a restart but not against the plane's up state, so a
  credit that came back within the four cycles after a restart could start
  such a cell on a down plane. This was found by reading, and no test makes
  it. While a credit cell is kept, the mode change hold it renews also holds
  the scheduled heads of the other VOQs of its class, because the hold
  counters are kept per class. `spr_ctl_ready` now depends on the link
  restart and credit of the load stage, and the port's `tlast` reaches the
  skid enable of rsf_ing_rx. Neither path has been timed.
- A scheduled beat can still wait behind a runt whose second beat reached
  the skid's spare slot while the head was held because every assembly
  buffer was full. That wait comes from the write stage, not from room, and
  no test makes it.
- `spr_credit_restart_sweep` lets each credit cell that a peer sends toward
  the victim while it still holds the plane down add one window drop and
  one reassembly drop. That allowance is an upper bound (86 allowed and 29
  seen at seed 148), and it stays open until the test's poll sees the plane
  up, up to about 60 cycles late. The reference model does not know whether
  a credit cell with a corrupted header was a SOP or an EOP, so a chain of
  discards caused by corruption would not be predicted. A scheduled packet
  stuck in its VOQ for more than two superframes is not waited for, and a
  miscount is then reported only as an `ING_SCHED_CAP` mismatch at the end.
- The source charges the packet behind a head while the head is sent, but
  only after the look-ahead walk in rsf_ing has reported that packet's
  length, which it finds only after the head's first pop. Until then a GC
  VOQ with cells behind its charged packet holds every BE go
  (`crd_voq_more`), so a GC VOQ that sends short packets alone can still
  leave a few slots empty between them. The two top tests of the tier rule
  (`top_gc_before_be`, `top_spr_gc_first`) hold both windows until they are
  full and judge every choice from the cells sent. At their seeds no BE
  packet left ahead of a GC packet whose credit the source held, but they
  judge few choices (2 to 24 a phase), because a 64-cell window covers only
  a few long packets. The case as reported, with one control cell granting
  all twelve packets of each class, cannot be built, because a window holds
  at most 64 cells and twelve packets need 108 to 384. So 8 or 9 BE packets
  still leave before the last GC packet in `top_gc_before_be`, each while
  the GC VOQ holds no credit for its next packet, which the rule allows.
- A close cell only ends a drain that has already started. One that arrives
  before the control cell removing its plane is ignored, and the gaps of that
  source wait for `GAP_TIMEOUT`, so cells are delayed but not lost.
  `top_mask_slow_plane` removes a slow plane four times while the peers send
  to one endpoint at full rate and checks every packet. Its earlier form,
  which removed the plane three times, lost 2 to 4 packets with no fault at
  `+seed=1` to `3` on the RTL of the previous release, before the close
  cells, and passed at seed 172 there.
- In `rsf_rob_write` a flush free and a scheduled refusal in the same cycle
  share the free port, so the refused cell's address would leak. This was
  found by reading, and no test makes the two meet.
- A source whose transmit link dies after it sent the close cell of a
  removed plane, while that plane stays up at the receiver, leaves the
  receiver waiting for the gap timeout.
- The source pipeline of rsf_crd keeps the four flows of a peer in one
  table word, so a control cell costs it one slot and the worst case is
  about 0.89 requests per cycle (`crd_ctl_burst`, which fails on the
  previous release's RTL). The control receive queue no longer overflows in
  `top_flush_ctl_burst` or `top_ctl_flood`. `top_flush_ctl_burst` passes at
  its seed on the final build, where an earlier build saw no cell from ep0
  reach ep3 for 2,052 cycles (limit 2,048) during the flush walk of the lost
  peer. `top_ctl_flood` still stops on the watchdog at cycle 300,000 with 244
  packets outstanding at seed 181, after the peer loss phase, and the RTL
  before the owed refresh and the destination peer word stops at the same
  point. Its cause is not traced.
- The destination pipeline of rsf_crd now keeps the four windows of a peer
  in one table word as well, so a control cell costs it one slot whatever
  the number of its request lanes (`crd_dst_burst`, which fails on the
  previous release's RTL with an overflow of the control receive queue).
  Window updates and syncs to rob can now leave a few cycles after the
  write, in order, because a control cell can change four windows at once.
- The lane-table read of `rtl/crd/rsf_crd_dst_out.v` repeats the one of
  `rtl/crd/rsf_crd_src_out.v` (about 24 lines), and the new unit test
  `crd_dst_burst` repeats the peer drivers of `crd_ctl_burst`. Both should
  become shared code, which was not done in this release.
- A control cell to a peer whose refresh is owed now goes ahead of credit
  data in the next slot of its plane, because with 16 endpoints one slot in
  eight of a plane cannot reach every peer within `REFRESH` (Plane
  selection). Under full load the owed cells of fifteen peers take about
  one slot in four (`crd_refresh_load`, `REFRESH` 320, widest gap 292
  cycles). `crd_mask_epoch` fails at its seed on this RTL with a
  best-effort grant made while a guaranteed window has been ready for 79
  cycles, over the unit's limit of 64. The RTL before the owed refresh and the destination peer word passes at
  that seed but fails the same check at seeds 2 and 5, and at seed 7 it
  offers a control cell on a plane outside the active set. Neither case is
  traced.
- The design review of the plane join handshake and the restart stamp rule
  (`doc/design_review.rst`, rows C3 to C6) found four cases. Stamps older
  than 2^22 cycles are now forgotten (row C3, `rob_stamp_age`), the stamp
  gate of a restarted source opens per plane (row C5,
  `rob_restart_plane_gate`), and the echo of the mask epoch has a valid bit
  (row C4, `crd_echo_valid`, `top_echo_before_accept`). Two cases are not
  mended and have no test yet. Late restart announcements of a source's
  previous life that arrive after the hold-off are still taken as a second
  restart, because the quiet period of twice the worst plane latency does
  not cover a plane queue of hundreds of cells toward one destination. A
  plane that is up at the receiver but
  outside its own active mask holds every gap of a source until the gap
  timeout.
- A credit flow of single-cell packets gets one packet start from its source
  every 18 cycles, which holds it to about 330 cells in 6,000 cycles
  (`top_big_backlog` at seed 155, with a backlog below 2,048 and with 3,000).
  The grant side is not the limit there. The window stays at 62 of its 64
  cells on average, the token bucket stays nearly full, and 93% of the grant
  visits find the window full. The previous release moved more than 600
  cells in the same case. The source's packet start loop is not traced yet.
  `top_big_backlog` asks for more than the 244 cells that completion grants
  alone can move (one 4-cell unit per round trip of at least 134 cycles, plus
  the window) and for at least 90% of the smaller backlog's count, so it
  cannot tell a flow held back by its source from one held back by grants.
- The two-tier check of `crd_every_cycle` reads the scheduler's visits
  through a probe in the compute stage. It counts a GC window whose state
  changed within 16 cycles as possibly blocked, so a few BE visits pass that
  the rule might not allow.
- `top_changes` reads the refused-cell count once traffic is quiet, but the
  removed endpoint keeps sending a control cell to every kept endpoint about
  once per refresh period. A cell that has left the plane model but is not
  yet counted when the counter is read would make the count one short. This
  did not happen at the test's seed.
- The mode change hold is a time bound of 4,160 cycles, not a handshake. A
  host that holds `m_axis` longer, or a credit cell that waits out the gap
  timeout, can still let a scheduled cell overtake an older credit packet of
  the same stream. While a class is scheduled, a flow that still has a credit
  packet asks for credit for every queued cell, so the destination can grant
  up to the window bound until idle reclaim takes it back.
- The counter write that `csr_map` asks for (a write loads the counter) made
  rsf_csr grow from 10,316 to 16,062 cells.
- Flip-flops of the data path (ingress skid and assembly buffers, plane
  receive and transmit buffers, output registers), RAM output registers and
  statistics counters carry no parity, each with its reason in
  `doc/register_audit.rst`. A flip there is not detected.
- The plane links have two cells of buffer and two credits instead of four,
  sized to the link's credit round trip. `doc/interface.rst` gives the rule.
- The send time, the close cell of a removed plane, the multi-unit grant
  visits and the late restart announcements change the architecture, but
  they have not had the independent design review that
  `doc/design_review.rst` records for earlier changes, and the protocol
  model does not cover them.
- The protocol model leaves out the grant scheduler's DRR, pacing and
  reserve, several windows and reassembly. It advances an idle unsynced
  flow's epoch on an announcement, which the RTL does not. It keeps no
  packets, so it cannot show that the unsync of the flows toward a peer we
  stop serving keeps packets from being lost, and it passes without that
  unsync too.
- Formal proofs cover the primitives and the resequencer's free map. The
  ingress free list and link lists, buffer ownership across rsf_rob, window
  acceptance and `rsf_tsadd_chk` are not proved, because their RAMs are fixed
  by the block's constants with no parameter to shrink them. The free map is
  checked at 128 cells and only to depth 20 since it gained a free count,
  and ownership is promised only up to the first double free (a fault).
- Coverage misses its target: 86.3% of branches against 90%, and three
  cover points are never hit (`cp_grant_resync`, `cp_restart_announced`,
  `cp_sync_request`). They read control-cell fields in the plane model, and
  an earlier run did see the sync request and the resync grant, so the cover
  code itself may be at fault. The listed tests that fail stop before they
  write coverage data, so their code is not counted.
  `coverage` is listed in `dv/known_failures.list`, so CI reports the figures
  without failing on them. The branch figure counts Verilator's branch
  points per instance as `lcov` reads them.
- `top_flush_go_race` can fail at its seed on the counters of its count
  phase. On one build of this RTL, over its disables `ING_FLUSH` grew by
  fewer cells than the packets that never left or were cut still held (35
  against 47 at seed 196), so no split of the packets at the count edges
  explained `ING_FLUSH` and `ING_DEST`. A build with a different set of
  testbench modules passed at that seed, and seeds 1 and 2 pass. This may
  be the testbench's own accounting. Not traced, and the test stays listed. Every packet given for the
  destination after its return is delivered, and each of its classes sends
  a sync request before its first credit cell.
- A disable can leave a VOQ head started for longer than the four cycles
  that `a_disable_drops_busy` allows (`ing_disable_pop_append`, listed).
  rsf_ing_voq turns a busy head into a flushing one only in a cycle with
  no pop or write of that VOQ in its pipeline. When the head's last pop
  comes in the first cycle of the disable and an append to the same VOQ,
  held off by that pop, follows in the next, the queue is written in each
  of the first three cycles. `top_flush_go_race` reached it once, at seed
  196 on a build of this RTL with an earlier version of that test. The
  likely mend is to let an append not hold the drop off, since an append
  touches neither the head nor its state. Not mended.
- A peer that is enabled only after our quiet period gets two late
  restart announcements, and our normal cells that reach it inside its
  hold-off after them are dropped there and counted in `CTL_STALE`, as
  Restart announcements in `doc/interface.rst` states. The next refresh
  repeats what they carried, so such a peer can resync up to one
  `REFRESH` period later than after a restart that it heard in our quiet
  period. A late pick also clears the peer's pending bit, so a request
  that was queued for it waits for the next refresh tick. A peer that is
  enabled, disabled and enabled again before both announcements have
  left gets only the one that is left. `crd_late_announce` checks the
  announcements at the unit level and passes.
- The new top-level tests of a restart or disable fail, and are listed in
  `dv/known_failures.list`. None of them was shown to fail on the RTL
  before its mend, because those builds did not finish on the shared
  machine. In this release's `.ci/run` (paragraph after the known issues):
  - `top_reset_peer_off` passes its phase A (reset after ep1 counted ep0
    lost): ep1 accepts a control cell 244 cycles after its `PEER_EN` bit
    is set again, against 2,218, and all 26 packets given for it arrive.
    In phase B (reset before ep1 counted ep0 lost) ep1 accepts a cell
    after 298 cycles, but 6 of the 19 packets given for it are lost with
    no fault. In phase C (restart by `CTRL.ENABLE`) the plane model sees
    flow 0>3 c1 send sequence 1,075 where it expects 1,063, and packets of
    flows 1>0 are lost. By reading we find one likely cause of phase B,
    not traced: once the bit is set, ep0 accepts ep1's control cells at
    once, while ep1 has not yet taken the late announcement, so a grant
    of ep1's old window state that echoes the epoch of ep0's new flow can
    start data that ep1 then drops when it takes the announcement. In
    the quiet period this cannot happen, because every normal cell is
    dropped there. Dropping the normal cells of a late peer until its
    hold-off after our announcement has passed would close it, and that
    is not built.
  - `top_reset_ep_count` sees ep3 and ep2 accept a control cell from ep0
    6,811 and 7,415 cycles after `EP_COUNT` grows again in phase A,
    against two `REFRESH` periods (1,852 and 2,200), while the first
    packets arrive 875 and 1,109 cycles after. The test infers acceptance
    from `CTL_STALE`, which counts stale cells from every peer, so part of
    that may come from the bench. Not traced.
  - `top_enable_gap` (43 disables of 7 to 600 cycles under full load)
    fires no checker and ends with one error: at disable 5, `ING_FLUSH`
    grew by 18 cells while the one packet it counts as started held 1 to
    11 unsent cells. The test takes one packet a VOQ as started or
    charged, and the charge of the packet behind a head may make it two,
    so this may be the test's rule. Not traced.
  The unit tests `crd_enable_gap` and `crd_late_announce` fail on the RTL
  before the mends and pass on this one.
- `top_sched_exact_256` fails at its seed in this release's `.ci/run`
  with every scheduled cell exact (1,360 cells, worst deviation 0) and
  every packet delivered, because no scheduled cell was in flight at the
  wrap of the stamp, the case the test sets out to judge. The RTL of
  commit 54c5463, before this release's mends, fails the same way at that
  seed when built with this testbench, so the miss follows the set of
  testbench modules. Listed, and not traced.
- `crd_enable_gap_lists` disables rsf_crd for 2 to 20 cycles with every
  class guaranteed. It first showed the grant scheduler's active list
  pushed while full, which the drain through the quiet period mends. It
  still reports requests without a sync on flows its model holds unsynced
  from cycle 11,643, and windows that do not sync again after some of the
  disables. Not traced to the RTL or to the bench, and listed.
- A scheduled packet leaves in its calendar slots while its destination's
  `PEER_EN` bit is clear, as the specification now says. Read in the RTL,
  not tested.
- Two tests that passed on the previous release's build fail at their
  seeds on this one, and fail the same way with the previous release's RTL
  built with this testbench (both listed, not traced).
  `top_sched_plane_down` (seed 146) sees one scheduled packet that its
  model counts as dropped at its VOQ cap taken and delivered by the RTL,
  which looks like the model's timing of the cap at the edge.
  `top_flush_ctl_burst` (seed 180) sees no cell from ep0 reach ep2 for
  2,052 cycles while packets wait, against its limit of 2,048.
- `top_mask_slow_plane` passed at its seed in the earlier `.ci/run`. On
  the previous release's build it failed there because its
  last round (32-cell packets) finds no credit cell toward ep0 inside the
  slow plane at the removal boundary, so the round cannot judge a loss.
  Every packet is delivered, the other three rounds judge 44 packets, and
  seeds 1 to 3 pass. The RTL before the give-way of a blocked control cell
  offer fails the same way with this testbench and passed at seed 172 with
  fewer test modules, so the miss follows the testbench set. Not traced.
- Every top-level figure moves when the set of testbench modules changes,
  even with the same RTL and seed. `top_plane_kill` at seed 113 read 2,623
  cycles on one build of this release's RTL and 13,503 on a build that
  differed only by one or two more test modules. The random
  initial values of `+verilator+rand+reset+2` and the tests' own random
  draws are the likely reason, not checked. The figures in this README all
  come from one build of the final tree.
- Deliberate test bugs: 44 rows are in `dv/mutants/mutants.tsv`, and CI
  runs all of them with `make mutants`. The earlier `.ci/run` killed
  43 and waived M030, with its reason in `dv/mutants/waivers.tsv`. A
  missing push of a window onto the grant scheduler's active list only
  reorders the first visits of the windows of one control cell by a cycle,
  and the grant scheduler rules of `doc/interface.rst` fix no such order.
  The waiver's earlier reason, a visit delayed in the two cycles between a
  window's pick and its visit, was wrong, because the scheduler already
  drops the push of a free in those cycles. Six rows that had left the
  table are back (M001, M007, M008, M011, M012 and M013, on the lines that
  now do the job of their first lines), and so are two faults that had
  been rewritten or redrawn away: M043 is the draw of M014 before M014 was
  redrawn so that `crd_win_update` kills it, and M044 is the rewritten
  fault of M012. The section "Deliberate test bugs" of `doc/testplan.rst`
  lists every row that changed more than its line. M014 keeps its last
  draw, although that redraw broke the rule that later draws only add
  rows, because it again sends an update on every written word as its
  first draw did. The new tests `top_tv_period`, `spr_ctl_mask` and
  `crd_win_update_lane` kill M035, M036 and M043.
- Under `latent_fault` the test vector bits of rsf_crd, rsf_rob and rsf_rsm
  in `FAULT_STATUS` are set even with `TV_PERIOD` at 0, within 18 cycles of
  the end of a reset, so they do not come from a failed test vector. The
  specification raises that class when a checked comparator or adder fails
  a vector and does not say in which class a checker reports its own
  registers, which is the likely source (not traced). `top_latent` therefore
  cannot see whether the vectors run, and M035 survived it. `top_tv_period`
  checks the pacing with the latent input low and the outputs of one
  comparator in each of the three units forced stuck. It turns the bound
  checkers off once it forces them, and rsf_rob finds its stuck comparator
  only 740 to 850 cycles after the first request, against the test's limit
  of 1,088 (a pass of 16 vectors at a period of 64, plus a 64-cycle margin
  that the test chose).
- A window update that carries a sync can repeat what rob already holds
  (`crd_random`, `crd_peer_lost` and `crd_deferred_sync`). The
  specification sends every sync with its window's update and does not say
  whether that update must change a field, so the crd unit environment's
  check against updates that change nothing skips them. The specification
  also does not say whether the resync mark of a window stays after a
  resync for `next_seq` ahead of `limit`. A request of the same epoch
  inside the limit that follows such a resync was answered with
  `gnt_resync` again, while the "Sync epochs" table records such a
  request. No correct source sends it, and no test keeps that case.
- The earlier `.ci/run` took 59 minutes, against the
  half hour that the requirements aim at once coverage, proofs and
  deliberate test bugs run (105 minutes on the previous release, when the
  top-level build of a deliberate test bug ran at two jobs). The test
  builds take most of it, because `make coverage` builds every test again
  with coverage counters.
- Some logic is repeated rather than shared: the macro tiling of the two
  ports in `rsf_ram_2p` and `rsf_ram_sp`, and three local parameters that
  `top_ctl_flood` and `top_flush_ctl_burst` both declare. The stand-in
  peers of `top_loss_go_flush` and `top_flush_ctl_burst` share their code in
  `dv/top/top_stand_ins.svh`, while `crd_dead_link` and
  `crd_dead_link_lone_plane` still repeat a short host block. The rsf_spr
  benches share their timebase in `dv/tb/unit/spr_grid.svh`. The other runs
  that the duplicates report lists are port lists, instance connections
  and test preambles of the same shape.
- RTL files still above the 600 lines after which the style splits them:
  `rsf_spr` (790), `rsf_top` (717), `rsf_ing_voq` (704), `rsf_rob_rel`
  (688), `rsf_ing` (663, about 110 of them port declarations),
  `rsf_spr_sel` (653), `rsf_rob` (622) and `rsf_ing_rx` (621).
- `lib_ram_sp_macro` and `lib_ram_2p_macro` check the macro tilings of the
  RAM wrappers against the PDK's SRAM models and need `PDK_ROOT`, so they run
  in `make test-pdk`, outside CI.

The earlier `.ci/run` took 59 minutes and failed. Lint and elab were clean, 6 of 6 proofs passed, and the whole
table of deliberate test bugs gave 43 killed and M030 waived. `make test`
ran 169 tests: 160 passed (four of them listed as known failures), four
listed ones failed, and five that were not listed failed, which also failed
`make coverage` because they wrote no coverage data. `top_fault_campaign`
failed its census because the injection sites in that clone were stale.
They were regenerated afterwards with `make inject-sites`, and the test
then passed alone (2,000 of 2,000 flips). `top_plane_kill`,
`top_sched_plane_loss`, `top_sched_plane_down` and `top_flush_ctl_burst`
fail in the same way when the previous release's RTL is built with this
testbench, and they are now listed. Coverage read 98.9% of lines (2,163
of 2,188), 86.3% of branches (64,291 of 74,462) and 20 of 23 cover points.
`.ci/run` ran once on a clean clone of this release at commit 0989498,
on the shared machine, with one layout beside it. Lint, elab and 6 of 6
proofs were clean. `make test` ran 175 tests: 163 passed (four of them
listed as known failures), 11 listed ones failed, and one that was not
listed failed, `top_sched_exact_256` (known issues), which is now listed.
`make coverage` read 98.9% of lines (2,173 of 2,198), 85.5% of branches
(69,923 of 81,791) and 20 of 23 cover points, and it failed because the
unlisted `top_sched_exact_256` wrote no coverage data. `make mutants`
killed 43 of the 44 deliberate test bugs and waived M030. The run took
about 50 minutes and failed on `make test` and `make coverage`, both only
for that test. After that run, commits changed this README,
`dv/known_failures.list` and the two unit tests `crd_enable_gap` and
`crd_enable_gap_lists`, whose shared body moved into
`dv/tb/unit/crd_enable_gap.svh` and which were run again alone with the
same results (pass and known failure).

## Running

The test command is `make ci`, which runs `lint`, `test`, `elab`,
`formal`, `coverage` and `mutants`. Lint, elab and the proofs run beside
the tests, and coverage and the deliberate faults follow them. `.ci/run`
installs what it needs and calls it.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the whole design and on every primitive, waivers in `rtl/lint.vlt` |
| `make test-pdk` | The macro tilings of the RAM wrappers against the PDK's SRAM models (`dv/tests_pdk.list`, needs `PDK_ROOT`, outside CI) |
| `make test` | All tests in `dv/tests.list`, or one with `T=<name>`, on as many jobs as the machine has cores (`JOBS`, `BUILD_JOBS`); prints `N passed, N failed` |
| `make elab` | Yosys reads the whole design and fails on any latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs in `dv/formal`, two at a time, one line per proof with result, engine and depth. Fails on anything but a pass, including a timeout or a missing solver |
| `make coverage` | Every test again with Verilator's line and branch counters, merged with `verilator_coverage` and summed by `lcov` over `rtl/`, and the test plan's cover points. Fails below 90% or on a missed cover point unless `coverage` is listed as a known failure |
| `make model` | Murphi model of the credit protocol with rumur (outside CI) |
| `make mutants` | Every deliberate one-line fault of `dv/mutants/mutants.tsv` against its test, four at a time, each in its own copy of the tree; prints the counts of killed, surviving, waived and not-run rows |
| `make faultsim` | kyupy stuck-at simulation of the checked comparator and adder under their test vectors |
| `make campaign` | Fault-injection campaign of 10,000 single-bit flips (outside CI) |
| `make audit` | Lists every flip-flop outside the parity registers, FSM codes and checkers with its reason from `syn/reg_audit_reasons.tsv`, writes `doc/register_audit.rst` and fails on any flop without a reason (outside CI) |
| `make synth` | Yosys synthesis for IHP SG13G2 with the SRAM macros, then OpenROAD timing at the slow corner after fanout repair (outside CI) |
| `make gls` | Icarus simulation of the synthesized netlist from X through reset (outside CI) |
| `make pnr` | The stock OpenROAD flow on every unit from `syn/config.mk` and `syn/constraint.sdc`, the sign-off check of each layout and `make gls` (outside CI, see Layout) |

The testbench is class-based SystemVerilog for Verilator 5.052. All top-level
tests share one build of four endpoints on a four-plane model
(`dv/top/tb_top.sv`) and are picked at run time with `+test=<name>`.

### Synthesis and timing

`make synth` maps the design with Yosys and keeps every unit as its own
module. OpenROAD then reads the netlist, makes a floorplan at 40% utilization,
places the SRAM macros in rows and the cells roughly, and runs `repair_design`,
which buffers every net above the library limit of 8 loads. Setup slack is
taken after that repair, on data pins only, because the reset tree is not
balanced before layout. The results are written to `build/synth/`:

| File | Contents |
| --- | --- |
| `<top>_units.rpt` | Cells, flip-flops, SRAM macros, worst slack and worst endpoint of each unit |
| `<top>_paths.rpt` | The worst path of each unit |
| `<top>_timing.rpt` | Worst and total negative slack, remaining design rule violations and the worst path of each path group |
| `<top>_area.rpt` | Yosys cell statistics per module |

Buffers that the repair adds are counted under the top's own row, because
OpenROAD places them outside the unit hierarchy.

`RSF_TOP` and `RSF_FILELIST` pick a smaller design, for example
`make synth RSF_TOP=rsf_cal` or `make synth RSF_TOP=rsf_crc8
RSF_FILELIST=rtl/lib.f`. Note that the timing before repair is far worse and
is printed in `build/synth/openroad.log` only.

### Layout

`make pnr` lays the design out unit by unit, because the block is far past
40,000 cells. Each unit of rsf_top goes through the stock OpenROAD flow on
its own, at full size, from the one configuration `syn/config.mk` and the
one SDC `syn/constraint.sdc`. rsf_crd (about 144,000 cells in
`make synth RSF_TOP=rsf_crd`) is laid out as its five parts, rsf_crd_src,
rsf_crd_dst, rsf_crd_sched, rsf_crd_msg and rsf_crd_ctl, and rsf_crd itself
only connects them. The only cells of rsf_top outside a unit are the two
flip-flops of the reset synchronizer, which are not laid out on their own.

The SDC clocks every unit at 64 MHz with 0.25 ns of uncertainty and gives
each of its ports a maximum delay of 30% and a minimum delay of 5% of the
period, so a path from port to port has 40% of the period. The flow times
the slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners. In a unit laid
out on its own, `rst_n` is the synchronized reset and has the same port
delays as every other input, so the flow checks recovery and removal at
every reset pin. The only false path is from `rst_n` to the two flip-flops
of the reset synchronizer, which exist in rsf_top alone. `scripts/pnr.sh`
runs three units at a time (`PNR_JOBS`, with `PNR_CORES` cores each) in
`build/pnr/<unit>`, and `PNR_UNITS` picks fewer units. After the final
report of a unit the flow sources `syn/pnr_report.tcl`, which writes the
worst setup, hold, recovery and removal slack of each corner from the
extracted parasitics, the number of reset pins the recovery and removal
figures cover and the number of unrouted nets. `scripts/pnr_check.py` then
writes `build/pnr/summary.rpt` with one row per unit and fails the target
when a unit's flow stopped, a net is unrouted, the router left a DRC
violation, a figure is missing or a slack is negative. Last, `make pnr` runs `make gls` on the netlist of
`make synth`.

Two settings differ from the flow's defaults. The SDC names its period
`clk_period`, which is the name the flow reads to give abc its delay
target. `syn/pnr_repair.tcl` raises the buffer cap of the flow's timing
repair from 20% to 45% of the cells, because hold repair in rsf_spr reached
the default cap and stopped the flow.

A full `make pnr` takes many hours. This release's figures come from one
run of seven units with this SDC, each laid out once, four at a time
(`PNR_JOBS=4 PNR_CORES=2`) on a machine shared with other jobs. The units
were rsf_sm, rsf_crd_ctl, rsf_cal, rsf_crd_sched, rsf_crd_msg, rsf_csr and
rsf_crd_dst. rsf_spr, rsf_rob, rsf_rsm, rsf_ing and rsf_crd_src were not
run again, and their rows are from the earlier runs of single units with
the old SDC, which set every path from `rst_n` false and so checked no
recovery or removal. The first six units of this run had finished with
their sign-off reports written. rsf_crd_sched was laid out once more, alone,
on the final RTL with the drain of its active lists, and its row gives that
run. rsf_crd_dst was stopped in detailed
routing after 2 hours 22 minutes, to free the machine for `.ci/run`. `make synth` and `make gls` were
not run for this release.

Slack is in ns and reads slow corner first, then fast. Wall time is from
the start to the end of one unit's flow.

| Unit | Cells after clock tree | Stage reached | Worst setup | Worst hold | Worst recovery | Worst removal | Reset pins | Router DRC | Unrouted | Wall time | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| rsf_sm | 778 | finished | +5.697, +5.871 | +0.262, +0.178 | +9.171, +10.110 | +0.536, +0.519 | 81 | 0 | 0 | 3 min | pass |
| rsf_crd_ctl | 332 | finished | +4.316, +5.334 | +0.562, +0.206 | +9.687, +10.312 | +0.690, +0.579 | 27 | 0 | 0 | 2 min | pass |
| rsf_cal | 5,029 | finished | +0.522, +6.860 | +0.277, +0.158 | +8.092, +9.706 | +0.676, +0.543 | 449 | 0 | 0 | 17 min | pass |
| rsf_crd_sched | 7,750 | finished | +1.516, +4.239 | +0.343, +0.173 | +7.288, +9.399 | +0.549, +0.491 | 1,083 | 0 | 0 | 43 min | pass |
| rsf_crd_msg | 18,004 | finished | -0.074, +3.567 | +0.361, +0.158 | +6.720, +9.190 | +1.369, +0.805 | 2,135 | 0 | 0 | 41 min | fails setup |
| rsf_csr | 20,658 | finished | +2.313, +7.393 | +0.300, +0.163 | +7.108, +9.360 | +0.969, +0.628 | 1,918 | 0 | 0 | 76 min | pass |
| rsf_crd_dst | 80,661 | detailed routing, stopped at its third optimization pass | -2.176 after global routing | +0.167 after global routing | +4.82 after global routing | +0.45 after global routing | - | 34,399 after the second pass | - | 142 min, stopped | not finished |
| rsf_spr | 80,266 | detailed routing, stopped | +0.026 after global routing | +0.179 | not checked | not checked | - | - | - | - | not finished |
| rsf_rsm | 47,780 | detailed routing, stopped | -2.748 after global routing | +0.210 | not checked | not checked | - | - | - | - | fails setup |
| rsf_rob | 67,756 | global routing after 30 overflow iterations, stopped | -0.021 at `rob_chk` after the clock tree | +0.200 | not checked | not checked | - | - | - | - | fails setup |
| rsf_ing | 62,143 | stopped in global routing with congestion (GRT-0116) | -1.807 at the VOQ table macro after the clock tree | +0.200 | not checked | not checked | - | - | - | - | fails |
| rsf_crd_src | - | not run | - | - | - | - | - | - | - | - | not run |

rsf_crd_msg misses setup at the slow corner by 0.074 ns on a path from
port to port, from the input `spr_plane_active[2]` to the output
`parity_err`. That path runs through the pick of the next control cell
into the parity of the next value of its registers, and every other check
of that unit passes. It was laid out once with this RTL, so the miss stands
as one attempt. rsf_crd_dst now gets
through global routing, where its earlier run stopped with congestion. Its
worst path after global routing is again from port to port, from
`csr_sched_part[0]` to `visit_blocked`. Its detailed routing still had
34,399 violations after the second optimization pass when it was stopped. The figures of a unit that had not finished are the flow's own
after the stage named, with estimated wires, over both corners.

`make synth` reads far worse than the layout flow on the same unit (for
example rsf_crd_msg -6.6 ns against +0.09 ns after the clock tree in an
earlier run), because it maps with no gate sizing and times after
`repair_design` only. Its figures show where the long paths are, not
whether a unit closes. rsf_spr's figures are from a second run from the
clock tree on, with the raised buffer cap, because its first run stopped
there.

### Gate-level reset run

`make gls` simulates the same netlist in Icarus with the IHP standard cell
models and the SRAM macro models, starting from X. The testbench is
`dv/gls/tb_gls_<top>.v`. For `rsf_top` it builds two endpoints joined by four
plane models (`dv/gls/rsf_gls_plane.v`), which route whole cells by their
destination and keep to the link credits. It holds reset and checks that
`s_axis_tready`, `m_axis_tvalid`, `pl_tx_valid`, `pl_rx_credit`, `pready`,
`pslverr`, `irq` and `fault` are known and low through reset and for 800
cycles after it. In that time `ID` (0x52534601) and `CTRL` (0x00000002) are
read over APB, and only those reads may raise `pready`. It then makes the endpoints 0 and 1, enables them, waits for all planes
to come up and sends one 64-byte packet each way, which must arrive intact
with the right source and class. For `rsf_cal` (`make gls RSF_TOP=rsf_cal`)
the testbench writes and reads calendar words before and after the clearing
sweep, and for the two-port RAM wrapper (`make gls RSF_TOP=rsf_ram_2p
RSF_FILELIST=rtl/lib.f`) it writes 64 words over both ports and both macros
and reads them back in pairs that cross banks.
