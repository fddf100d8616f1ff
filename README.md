# Ralstonite-FAB

Ralstonite-FAB is a 4 Gb/s fabric access endpoint for a cell fabric of up to
16 endpoints and four switch planes, written in Verilog-2005 for IHP SG13G2 at
64 MHz. Host packets enter on a 128-bit AXI4-Stream port, are cut into 64-byte
cells, queued in 64 virtual output queues and sprayed over the planes that are
up. The destination restores the order per flow, reassembles the packets and
delivers them on its own AXI4-Stream port. Guaranteed-credit and best-effort
classes are lossless, because a source sends only what the destination has
granted.

```
             +---------+  peek/pop  +-----------------------------+  4 x 32 bit
 s_axis ---->| rsf_ing |<-----------|           rsf_spr           |----> plane TX
             |  VOQs   |----------->| spray, headers, link credit |<---- TX credit
             +---------+   cells    |  keepalive, plane health    |<---- plane RX
                  | VOQ status      +-----------------------------+----> RX credit
                  v                   ^ control  | slot    | data cells
             +---------+  elig, seq   |  cells   | entries v
             | rsf_crd |--------------+     +---------+  +---------+
             | req/gnt |<---- freed --------| rsf_rob |->| rsf_rsm |--> m_axis
             |  DRR    |---- limits ------->| reorder |<-| reasm,  |
             +---------+                    +---------+  | output  |
                            +---------+                  +---------+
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
  dropping the whole packet with its own counter, a 2,048-cell buffer and a
  link RAM under SECDED, 64 VOQs and credit-class backpressure.
- Spraying of one credit packet at a time over the active planes,
  guaranteed-credit before best-effort, with per-flow sequence numbers, header
  CRC-8, control cells with CRC-16 and per-peer control sequence numbers.
- Four plane links with link credits, keepalives, the up/down state of every
  plane and the link restart rule. Data goes only on planes that work at both
  ends, from the receive masks carried in control cells.
- The credit protocol for both roles: absolute requests and grants, refresh,
  sync epochs, restart announcements, completion and extra grants under the
  64-cell window bound and the 36-cell completion reserve, two-tier deficit
  round robin with token-bucket pacing, and reclaim of credit held by idle
  flows.
- The resequencer with its 512-cell memory, reorder table, presence bitmaps,
  acceptance rule, gap timeout and freed-cell accounting, and reassembly with
  the drop rules of the credit classes.
- The 48-bit timebase with superframe alignment and the double-buffered
  calendar RAM (the scheduled class that uses it is not built yet).
- The APB4 register block with shadow registers applied at the superframe
  boundary, drop and traffic counters, and interrupts.
- Safety mechanisms: parity registers on all control and configuration state,
  Hamming-distance-3 state codes, SECDED on the RAMs, checked sequence
  comparators and timestamp adders with periodic test vectors, a latent-fault
  input and the safety monitor with fail-silent.

## Results

Every figure names the make target that measured it. Targets are those of
the requirements.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Delivered payload per endpoint, three planes, uniform 64 to 1,500-byte packets to the other three endpoints (`top_throughput`, seed 103) | 4 Gb/s | 4.52 to 4.64 Gb/s, 2,400 of 2,400 packets delivered | `make test` |
| 3-to-1 incast (`top_incast`, seed 104) | no drop | no drop, 360 of 360 packets | `make test` |
| Control cells in percent of data cells at that load (`top_throughput`) | none set (8 to 12.5% estimated) | 13.5% | `make test` |
| Single-bit flips into protected flip-flops raising `fault` within 2 cycles (`top_fault_campaign`, 2,000 flips) | 99% | 100% | `make test` |
| The same campaign with 10,000 flips | 99% | 100% (10,000 of 10,000, all within 1 cycle) | `make campaign` |
| Checker classes seen in the fault status with the latent-fault input held (`top_latent`) | every class | parity, test vector, SECDED, CRC (FSM and release compare have no checksum generator) | `make test` |
| Stuck-at coverage of the checked comparator and adder under their test vectors | 90% | 97.5% (comparator 93.1%, adder 100%) | `make faultsim` |
| Credit protocol model | no error within 5 minutes | no error, 2,467,310 states in 199 s | `make model` |
| Worst setup slack at the slow corner, 64 MHz, after fanout repair on a rough placement | 0 ns or better | not measured yet on the whole design | `make synth` |
| Synthesized size | none set | 356,161 cells, 45,315 flip-flops, 25 SRAM macros | `make synth` |
| Scheduled cells leaving at stamp + D | exact, every cell | not measured (scheduled class not built) | none |
| Throughput back on three planes after a plane is killed | within two refresh periods | not measured | none |

## Known issues

Each line is a missed target, a failing test or a feature not built yet, with
its reason. Tests listed in `dv/known_failures.list` run in `make test` and
are reported there without failing it.

- Timing is not met. Without fanout repair, synthesis gave -584.9 ns of worst
  setup slack at the slow corner. Most of it comes from unbuffered nets with
  thousands of loads (`restart_peer` in rsf_crd, the window scan in rsf_rob,
  the receive buffer read in rsf_spr), and the path from the rsf_crd sync
  pulse through rsf_rob to the rsf_spr output stage crosses three units in one
  cycle. The fixes are register stages and replicated selects in those units.
  `make synth` now times the netlist after fanout repair, but it has not been
  run on the whole design yet. The last whole-design synthesis of these units
  stopped in ABC on rsf_crd.
- The synthesized design has 356,161 cells, far above the 40,000 cells that
  the layout flow takes whole, and rsf_crd and rsf_rob are much larger than
  their jobs need. `make pnr` has not been run.
- The scheduled class is not built: no calendar slots in rsf_spr, no release
  at stamp + D in rsf_rob and rsf_rsm, and no diverse release compare.
  Scheduled cells are dropped and counted at the destination. The
  exact-timing target is therefore not measured, and the mode-change hold
  from a credit class to the scheduled class is not built either.
- Peer loss is not built, so one dead destination still blocks the host input
  port (`top_dead_peer` fails).
- The flush of the VOQs of a destination removed by an endpoint-count change
  is not built (`ING_FLUSH` stays zero).
- The gap timeout now resets to 10,240 cycles, above the worst in-flight time
  of a credit cell, because 512 cycles skipped cells that were only queued in
  the planes. A real loss therefore holds its window for about 10,000 cycles,
  and the recovery target after a plane is killed (two refresh periods) is
  not measured and is likely missed.
- `make gls` has been run on rsf_cal and on the two-port RAM wrapper only. The
  two-endpoint testbench passes on the RTL in Verilator, but in Icarus the RTL
  raises an unknown `fault` a few cycles after reset, because the
  received-cell parity register of rsf_crd_msg loads unknown source and
  payload bits in every cycle. The whole-design gate-level run is expected to
  fail the same way until that register loads only valid cells.
- Flip-flops of the data path (ingress skid and assembly buffers, plane
  receive and transmit buffers, output registers) carry no parity, so a flip
  there is not detected. The fault campaign covers the parity registers and
  state registers only.
- An uncorrectable error in a next pointer of the ingress link RAM loses the
  rest of that list. It raises the uncorrectable-error status only.
- Control cells take 13.5% of data cells at full load, above the 8 to 12.5%
  that the architecture estimated, and most of them travel on plane 0.
- The protocol model leaves out destination peer loss, where it found an open
  case (a stale grant after a peer-loss resync), and also the grant scheduler's
  DRR, pacing and reserve, several windows and reassembly.
- Only the primitive library and rsf_rob have their share of deliberate test
  bugs drawn (8 of the 30 rows). The other units follow when their own tests
  pass.
- Two `always` blocks in rsf_spr_sel share one integer loop variable. `make
  elab` reports it as a multiply driven net (32 warnings on `u_spr.u_sel.v`)
  and fails until the variable is split.

The last full run of `make test` gave 34 passed and 1 failed, the failure
being `top_dead_peer`, which is listed in `dv/known_failures.list`. The last
run of `make mutants` on the shares of the primitive library, rsf_rob and
rsf_crd killed all 12 rows.

## Running

The test command is `make ci`, which runs `lint`, `test`, `elab` and
`mutants-ci`. Lint and elab run beside the tests, and the deliberate faults
follow them. `.ci/run` installs what it needs and calls it.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the whole design and on every primitive, waivers in `rtl/lint.vlt` |
| `make test` | All tests in `dv/tests.list`, or one with `T=<name>`, on as many jobs as the machine has cores (`JOBS`, `BUILD_JOBS`); prints `N passed, N failed` |
| `make elab` | Yosys reads the whole design and fails on any latch, combinational loop, undriven or multiply driven net |
| `make model` | Murphi model of the credit protocol with rumur (outside CI) |
| `make mutants` | Deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its test, in parallel |
| `make faultsim` | kyupy stuck-at simulation of the checked comparator and adder under their test vectors |
| `make campaign` | Fault-injection campaign of 10,000 single-bit flips (outside CI) |
| `make synth` | Yosys synthesis for IHP SG13G2 with the SRAM macros, then OpenROAD timing at the slow corner after fanout repair (outside CI) |
| `make gls` | Icarus simulation of the synthesized netlist from X through reset (outside CI) |
| `make pnr` | The stock OpenROAD flow on `syn/config.mk` (outside CI, not run yet) |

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
