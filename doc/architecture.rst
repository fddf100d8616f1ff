Ralstonite-FAB design description
=================================

Ralstonite-FAB connects one host card to a cell fabric of up to 16 endpoints
and four switch planes. Host packets arrive on a 128-bit AXI4-Stream port, are
cut into 64-byte cells and queued per destination and class in 64 virtual
output queues (VOQs). Cells are sprayed over the planes that are up, each with
a per-flow sequence number, and the destination puts them back in order,
reassembles the packets and delivers them on its own 128-bit AXI4-Stream port.
Guaranteed-credit and best-effort classes are lossless: a source sends only
what the destination has granted, and the destination grants only what fits
in its resequencing memory. A class in scheduled mode is sent in calendar
slots and released at the destination exactly D cycles after the cell was
stamped.

Everything that is visible at the ports and registers is specified in
``doc/interface.rst``. This page explains how the block is built inside, for a
colleague who has to read or change the RTL.

Clock and reset
---------------

The block runs on one 64 MHz clock. The asynchronous active-low ``rst_n``
passes through ``rsf_rst_sync`` (asynchronous assert, synchronous deassert)
and resets every unit. The superframe pulse is the only other asynchronous
input. It goes through ``rsf_sync2`` inside ``rsf_cal``, and the fixed
synchronizer latency is part of the timing grid definition.

Units
-----

.. code-block:: text

                 +---------+  peek/pop  +-----------------------------+  4 x 32 bit
     s_axis ---->| rsf_ing |<-----------|           rsf_spr           |----> plane TX
                 |  VOQs   |----------->| spray, headers, link credit |<---- TX credit
                 +---------+   cells    |  keepalive, plane health    |<---- plane RX
                      | VOQ status      +-----------------------------+----> RX credit
                      v                   ^ control  | slot    | data cells
                 +---------+  elig, seq   |  cells   | entries v
                 | rsf_crd |--------------+     +---------+  +---------+  +---------+
                 | req/gnt |<---- freed --------| rsf_rob |->| rsf_rsm |-->| m_axis
                 |  DRR    |---- limits ------->| reorder |<-| reasm,  |
                 +---------+                    +---------+  | output  |
                                +---------+                  +---------+
                                | rsf_cal | time, slots, calendar
                                +---------+
       apb <--> rsf_csr (config, shadow copies, counters, irq)
                rsf_sm (checkers, fault, test vectors) --> fault

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Unit
     - Job
   * - rsf_ing
     - Host ingress port, packet checks, segmentation, the 2,048-cell buffer
       with SECDED, the link RAM with the free list, 64 VOQs
   * - rsf_spr
     - Slot selection and spraying, header build and CRC-8, control cell
       framing and CRC-16, four transmitters and receivers, link credits,
       keepalives and plane health
   * - rsf_crd
     - Per-flow credit state for both roles, control messages, sync and
       restart, the egress grant scheduler (two-tier DRR with pacing)
   * - rsf_cal
     - 48-bit timebase, superframe alignment, slot counters, the
       double-buffered calendar
   * - rsf_rob
     - The 512-cell resequencing memory, per-window reorder state, gap
       timeout, release of scheduled cells
   * - rsf_rsm
     - Reassembly, drop rules, the host egress port
   * - rsf_sm
     - Collects every checker, drives ``fault``, paces the test vectors
   * - rsf_csr
     - APB4 registers, shadow configuration, counters and interrupts

Shared definitions live in ``rtl/include``: block sizes (``rsf_params.vh``),
the cell header and control payload (``rsf_cell.vh``), drop reasons and
checker classes (``rsf_drop.vh``), the register map (``rsf_regs.vh``) and the
Hamming-distance-3 state codes (``rsf_fsm_codes.vh``). The primitives in
``rtl/lib`` are used by every unit.

Interfaces between units
------------------------

Queue indices are ``destination * 4 + class`` on the source side and
``source * 4 + class`` on the destination side. Per-window and per-VOQ state
never crosses a unit boundary as a bus of all 64 entries. It travels as an
update of one entry (index and value) or as a lookup of one entry with a
fixed latency. The only 64-bit vectors between units are summary bits, one
per VOQ or window, and they are hints: a consumer that acts on one must
confirm it with the owner. Every signal that leaves a unit leaves a flop,
except RAM read data and the ``valid`` and ``ready`` of the handshakes named
below. The latencies are localparams in ``rsf_params.vh``.

VOQ updates (rsf_ing to rsf_crd and rsf_spr)
   rsf_ing sends one update per cycle at most, whenever the state of a VOQ
   changes: ``ing_voq_upd_valid``, ``ing_voq_upd_voq``, ``ing_voq_upd_cells``
   (cells of complete packets queued, 12 bits), ``ing_voq_upd_head_len``
   (length of the head packet in cells, 0 when empty),
   ``ing_voq_upd_head_sched`` (the head packet was accepted in scheduled
   mode) and ``ing_voq_upd_head_new`` (the head packet changed with this
   update: an append to an empty VOQ, or the pop of the head packet's EOP
   cell with another packet behind it). The summary flops
   ``ing_voq_nonempty`` and ``ing_voq_sched`` (head packet is scheduled)
   hold one bit per VOQ.

Pop (rsf_spr to rsf_ing)
   Unchanged. rsf_spr pops a VOQ in the cycle a plane slot starts and gets
   the cell back ``RSF_POP_LAT`` cycles later with SOP, EOP, size and the
   uncorrectable flag. Two pops of one VOQ are at least four cycles apart.

Packet start (rsf_spr to rsf_crd)
   rsf_spr starts a credit packet only on a go from the source pipeline of
   rsf_crd. It raises ``spr_go_valid`` for one cycle with ``spr_go_voq``, and
   exactly ``RSF_GO_LAT`` cycles later rsf_crd answers with
   ``crd_go_done`` and ``crd_go_ok``, ``crd_go_seq`` (sequence number of the
   first cell) and ``crd_go_len`` (cells in the packet). A go is given only
   when the flow is synced, its head packet is fresh (``head_new`` seen since
   the last go), and ``limit - next_seq`` covers ``crd_go_len``. In the same
   pass ``next_seq`` advances by the length, so the whole packet is charged
   before its first cell leaves. rsf_spr has one request outstanding at a
   time and numbers the cells ``crd_go_seq`` upward. A cell with an
   uncorrectable error is not sent but still uses its number. The hint
   ``crd_voq_elig`` holds one bit per VOQ.

Control cells (rsf_crd and rsf_spr)
   rsf_crd builds the payload for one peer and holds it until rsf_spr takes
   it (``crd_ctl_valid``, ``crd_ctl_peer``, ``crd_ctl_plane_mask``,
   ``crd_ctl_payload``, ``spr_ctl_ready``). rsf_spr writes its receive mask
   and transmit mask into the endpoint lane, adds the header, the per-peer
   control sequence number and the CRC-16. On receive, rsf_spr checks the
   CRC-16 and passes the payload with source, plane, stamp and control
   sequence number to rsf_crd (``spr_ctl_rx_*``), which discards stale ones.
   A change of the receive or transmit mask queues a control cell to every
   enabled peer.

Peer masks (rsf_crd to rsf_spr and rsf_rob)
   For every accepted control cell rsf_crd sends ``crd_peer_upd_valid``,
   ``crd_peer_upd_peer``, ``crd_peer_upd_rx_mask`` and
   ``crd_peer_upd_tx_mask``. rsf_spr sends data to a peer only on planes in
   its receive mask. rsf_rob uses the transmit mask in the loss rule. The
   summary ``crd_peer_lost`` holds one bit per peer.

Window updates (rsf_crd to rsf_rob)
   Whenever the destination pipeline of rsf_crd writes a window whose
   ``limit``, reported ``next_seq`` or synced flag changed, it sends
   ``crd_win_upd_valid``, ``crd_win_upd_win``, ``crd_win_upd_limit``,
   ``crd_win_upd_src_next`` and ``crd_win_upd_synced``, at most one per
   cycle and without backpressure. rsf_rob keeps its own copy of these
   fields. A copy that lags is safe, because a source can only use a new
   limit after the grant has crossed the fabric.

Sync (rsf_crd and rsf_rob)
   rsf_crd sends ``crd_sync_valid`` with ``crd_sync_win``, ``crd_sync_seq``
   and ``crd_sync_epoch``. rsf_rob drops what the window holds in its
   reorder state, restarts it at ``expected = freed = crd_sync_seq`` under
   the new epoch, adds the cells of the window still in its memory (complete
   packets in the output queue included) to its draining count, and answers
   with ``rob_sync_ack_valid`` and ``rob_sync_ack_win``. Until the answer,
   rsf_crd keeps the old reservation of the window charged. At most one sync
   is outstanding.

Freed space (rsf_rob to rsf_crd)
   When a window's ``freed`` advances, rsf_rob sends ``rob_free_valid``,
   ``rob_free_win``, ``rob_free_seq`` (the new ``freed``) and
   ``rob_free_epoch``. rsf_crd applies it only if the epoch is the window's
   current one, so a free from before a sync never moves the new ``freed``.
   ``rob_drain_cells`` is the number of cells held from earlier epochs, and
   rsf_crd charges it to the credit space along with every window's
   ``limit - freed``.

Received cells (rsf_spr to rsf_rob)
   Data cells go to rsf_rob over ``spr_rx_valid`` and ``rob_rx_ready`` with
   plane, header and payload, in the order each plane delivered them. For
   every control cell passed to rsf_crd, rsf_spr also sends
   ``spr_stamp_valid``, ``spr_stamp_src``, ``spr_stamp_plane`` and
   ``spr_stamp_ts`` to rsf_rob, in its plane's order with the data cells.
   rsf_rob keeps, for each (source, plane), the newest stamp it has taken in,
   updated at the pipeline stage that makes a cell present, so a gap is
   never decided while the cell that fills it is still in flight inside the
   block. ``spr_plane_up`` gives the receive state of each plane.

Release and reassembly (rsf_rob to rsf_rsm)
   rsf_rob releases credit cells in order as descriptors (window, memory
   address, SOP, EOP, size, gap marker, flush marker and the window's
   epoch). rsf_rsm builds packets from them, reads complete packets from
   the resequencing memory and frees every cell it has delivered or dropped
   with ``rsm_free_valid``, ``rsm_free_addr``, ``rsm_free_win`` and
   ``rsm_free_epoch``.

Scheduled release (rsf_rob to rsf_rsm)
   rsf_rob reads a due scheduled cell from its memory itself and presents it
   to rsf_rsm with ``rob_sched_valid`` exactly ``RSF_SCHED_LEAD`` cycles
   before the cycle in which its first beat must be on ``m_axis``, with
   source, class, sequence number, SOP, EOP, size, the uncorrectable flag
   and the 512 payload bits. There is no ``ready``: rsf_rsm takes it or
   drops it and counts the drop. The cell has already left the memory and
   its partition space is returned by rsf_rob.

Timing grid
   rsf_cal gives every unit the timebase, the phase within the 18-cycle slot
   and the slot number. Plane ``p`` starts its slots at phase ``4p``, so the
   four transmitters never start in the same cycle. The calendar entry of
   each plane's next slot is read one slot ahead (``cal_entry``).

Configuration and safety
   rsf_csr drives the configuration. The plane mask, endpoint count, class
   modes and D are the active copies of shadow registers, which change only
   at a superframe boundary after software commits them. Every unit reports
   its checker flags as one vector per checker class to rsf_sm, which keeps
   a sticky status per unit and class and raises ``fault``. With fail-silent
   set, rsf_sm forces the plane transmitters and both host ports inactive.

Resequencer
-----------

rsf_rob keeps the state of its 64 windows (one per source and class) in
tables and serves them with one pipeline that handles one window per cycle.
A credit cell waits in the input stage while its window decides on it. An
accepted cell is written to the resequencing memory and the metadata RAM at
an address from the free map, and its address goes into the reorder table at
``window * 64 + seq mod 64``. Releases, gap skips and the end of a sync flush
leave through a short queue, where the release's metadata is read back and
checked before the descriptor goes to rsf_rsm.

Window pipeline
~~~~~~~~~~~~~~~

Every request is one pass through the pipeline of ``rsf_rob_wpipe``:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - S0
     - Pick one request: a free from rsf_rsm first (it has no backpressure),
       then a sync, then the cell in the input stage, then a skip found by
       the loss check, then a release of the window the round-robin arbiter
       over the head bits granted in the cycle before, and otherwise a gap
       scan step of the next window in turn.
       Read the window's word and its credit copy.
   * - S1
     - The raw RAM words arrive and are registered. An uncorrectable error
       is decoded here straight into the ECC2 flag flop.
   * - S2
     - Correct the words, take the newest word of the same window from the
       later stages, and work out the new word and the result.
   * - S3
     - Write the word back, update the window's head bit, and act: write the
       reorder entry of an accepted cell, read the entry of a released one,
       send ``rob_free_*``, or start the flush of a sync.

A request reads its word two cycles before it uses it, and the three writes
that land in between are kept in registers (S3, and two more behind it). In
S1 we compare the window with those stages, so the selects in S2 come from
flops. So
when a free of window 7 is in S3 and a release of window 7 is in S2, the
release works on the word the free has just computed, and the RAM word is
ignored. The credit copy is handled the same way with the last two window
updates from rsf_crd.

The window word holds the following fields. The presence bits are part of
it, because every kind of request needs the whole row (a duplicate check,
setting or clearing a bit, finding the next present cell, the flush list of
a sync), so keeping them in the word costs no extra RAM access, while 64
rows of 64 parity-protected flops came to about 16,000 cells.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Meaning
   * - ``expected``
     - 12
     - Next sequence number to release
   * - ``freed``
     - 12
     - Counts as ``expected`` less the released cells not yet freed
   * - ``epoch``
     - 3
     - Epoch of the last applied sync
   * - ``held``
     - 7
     - Present cells
   * - ``waiting``, ``since``
     - 1 + 16
     - A gap is open since this value of a local cycle counter
   * - ``bmin``
     - 1 + 6 + 24
     - Offset and stamp of the lowest present cell above the gap, if known
   * - ``bmax``
     - 24
     - Stamp of the newest present cell
   * - presence
     - 64
     - One bit per ``seq mod 64``

The credit copy (``limit`` and the reported ``next_seq``) is a second table,
written straight from ``crd_win_upd_*`` on its own write port, because these
updates come at up to one per cycle and would otherwise take pipeline slots.
The synced flags are 64 flops.

Access rates
~~~~~~~~~~~~

Per 18 cycles the pipeline sees at most 4 arrivals, 4 releases, about 4.5
frees and rarely a sync, so about 13 of 18 slots. Frees can come back to
back for up to 32 cycles when rsf_rsm drops a packet, and the other requests
wait for them. The remaining slots run the gap scan, so under full load every
window is visited about every 230 cycles and every 64 cycles when idle. The
window table has one read and one write per cycle, and the credit copy one
read and one write, which is what a two-port RAM gives. The two-port
wrapper maps only 2,048 x 32, so the tables use the first 64 words of eight
such slices, and a 64-word mapping would give most of that macro area back.

Each table word is protected by SECDED per codeword of up to 64 bits. We
chose SECDED over parity because a double-bit error in a window word must be
detected (design review row B5), and a single-bit error is then corrected
instead of stopping the block. The reorder table moves from parity to a
Hsiao (14,9) code for the same reason. A word that has not been written since
reset reads as zero, so no initialization walk is needed.

Loss by plane order
~~~~~~~~~~~~~~~~~~~

``rsf_rob_loss`` keeps the newest stamp taken in from each (source, plane),
from data cells when they pass S3 (credit and scheduled cells, accepted or
dropped) and from ``spr_stamp_*``. A control stamp can be taken in before an
earlier data cell of its plane has passed S3, but that cell then sits in the
input stage, and no window skips while a cell of its own sits there, so the
early stamp never decides a gap the cell would fill. Each source also has
the transmit mask it last announced (``crd_peer_upd_*``, all ones after
reset).

A scan step of a window with a gap asks whether every plane that carries the
source's traffic (up in ``spr_plane_up`` and set in the source's mask) has
delivered a stamp after the window's bound. The bound is the stamp in
``bmin`` if it is known, and otherwise ``bmax``. The question is asked in the
cycle after S2, from registers, and a yes comes back as a skip request for
that window and ``expected``, which the pipeline takes before releases and
scans. The skip request checks again that the gap is still there, then skips
to the next present cell. Keeping the stamp compares out of S2 shortens its
longest path. The stamps are compared modulo 2^24 with the
half-range rule through four ``rsf_tsadd_chk``. For example, with cells 100
to 111 sprayed round robin and 102 lost on plane 2, cell 103 sets ``bmin``,
and as soon as planes 0, 1, 2 and 3 have each delivered anything from that
source stamped after 103, the scan of that window skips 102.

``bmin`` is taken from an arriving cell when it is below the current one and
is dropped when that cell is released. For a second gap whose cells above it
all arrived before the first gap closed, ``bmax`` is used instead, which is
later than needed, so that gap waits until every plane has passed the newest
present cell.

The gap timeout stays as the fallback, counted from the scan step that first
saw the gap, for a gap with a later cell present or with the reported
``next_seq`` beyond ``expected``. A skip moves ``expected`` and ``freed``
together, so the space of the skipped numbers goes back to rsf_crd at once,
and a null descriptor tells rsf_rsm about the gap. No skip happens for a
window whose cell sits in the input stage, because that cell may fill the gap.

Sync and draining
~~~~~~~~~~~~~~~~~

A sync in S2 adds the window's present cells and its released cells not yet
freed (``expected - freed``) to the drain count, and restarts the window at
the sync's sequence number and epoch. The old presence row goes to the flush
engine, which reads the reorder entries one per free cycle, registers each
entry, frees its address, counts it as ``ROB_RESYNC`` and takes it off the
drain count.
After the last one a flush descriptor goes into the release queue, behind any
release of that window decided before the sync, and then the sync is acked.
Cells of that window wait in the input stage until the ack, so a new cell
never takes a reorder entry that the flush has still to read.

A free from rsf_rsm whose epoch is the window's own advances ``freed`` by one
and sends ``rob_free_*``. A free with another epoch only takes one cell off
the drain count (design review row B3).

Scheduled cells
~~~~~~~~~~~~~~~

A scheduled cell in the input stage is offered to ``rsf_rob_rel``
(``arr_*``) when the free map has an address. On ``arr_ok`` the cell and its
metadata are written, and ``enq_*`` follows in the next cycle. A refusal is
counted by its reason, and a cell that finds the memory full is counted as
``SCHED_PART_FULL``. On ``rel_valid`` (cycle T - 4) the cell memory and the
metadata RAM are read before anything else and the address is freed. The raw
words are registered in T - 3, and ``rob_sched_valid`` is high in T - 2 with
the payload and fields decoded from those registers. ``rel_drop`` frees the
address without a read and counts ``SCHED_MISMATCH`` or ``SCHED_LATE``.
``rel_mismatch`` and ``chk_relcmp`` raise the release compare flag.

Memory ports
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - RAM
     - Users, first has priority
   * - Resequencing memory
     - Scheduled read, cell write, read from rsf_rsm
   * - Metadata
     - Scheduled read, cell write, release check
   * - Reorder table
     - Entry write of an accepted cell or entry read of a release (both in
       S3), flush read

A cell write that loses the port to a scheduled read waits a cycle, and a
release whose head cell is still being written waits in S2 and is asked for
again. The release queue holds eight entries and the descriptor queue eight,
and a release or scan is only started while both have room for it, with one
place kept for a flush descriptor.

Uncorrectable errors
~~~~~~~~~~~~~~~~~~~~

A double-bit error in a word of the window table, the credit copy, the
reorder table or the metadata is decoded from the raw macro output into an
ECC2 flag flop in the cycle the word leaves the macro, so ``rob_chk`` shows
it in the next cycle. A bad reorder or metadata word is never freed, because
its address may belong to another cell, and the release goes out as a null
descriptor. An uncorrectable error in cell payload is not a fault and goes to
rsf_rsm as ``rob_rd_uncorr``, which drops the packet.

Safety mechanisms
-----------------

Every control and configuration register is an instance of ``rsf_preg``, which
stores the parity of its next value and checks the current value against it
every cycle. Every FSM uses the 9-bit Hamming-distance-3 codes, and its
default branch is an error state that holds the FSM's critical outputs
inactive until reset. RAM words carry SECDED (cell buffer, link RAM,
resequencing memory, metadata, reorder table and window tables) or parity
(calendar).
Sequence comparators and timestamp adders are ``rsf_seqcmp_chk`` and
``rsf_tsadd_chk``, which take constant test vectors through a multiplexer in
idle cycles when rsf_sm requests a test. The latent-fault input corrupts
every checksum generator, so that each checker can be seen to fire at
power-up. The scheme follows "Structural, scalable and flexible methodology
for the application of digital security mechanisms in critical functional
safety systems" (sections "Finite State Machine Failure Detection" and
"Detection of latent failures"). The duplicated release compare of scheduled
cells follows "Design Diversity for Concurrent Error Detection in Sequential
Logic Circuits".

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Unit
     - Words x bits
     - Wrapper
   * - Cell buffer
     - rsf_ing
     - 2,048 x 576
     - ``rsf_ram_sp``
   * - Link and metadata
     - rsf_ing
     - 2,048 x 32
     - ``rsf_ram_2p``
   * - Resequencing memory
     - rsf_rob
     - 512 x 576
     - ``rsf_ram_sp``
   * - Cell metadata and release lists
     - rsf_rob
     - 512 x 64
     - ``rsf_ram_sp``
   * - Reorder table
     - rsf_rob
     - 4,096 x 16
     - ``rsf_ram_sp``
   * - Window table
     - rsf_rob
     - 64 x 194 in seven 2,048 x 32 slices
     - ``rsf_ram_2p``
   * - Credit copy
     - rsf_rob
     - 64 x 32 in one 2,048 x 32 slice
     - ``rsf_ram_2p``
   * - Calendar
     - rsf_cal
     - 8,192 x 8
     - ``rsf_ram_sp``

Each wrapper has a behavioral model for simulation and, with
``RSF_SRAM_MACROS`` defined, a tiling of IHP SG13G2 SRAM macros for
synthesis.
