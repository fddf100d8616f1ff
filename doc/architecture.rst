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

Safety mechanisms
-----------------

Every control and configuration register is an instance of ``rsf_preg``, which
stores the parity of its next value and checks the current value against it
every cycle. Every FSM uses the 9-bit Hamming-distance-3 codes, and its
default branch is an error state that holds the FSM's critical outputs
inactive until reset. RAM words carry SECDED (cell buffer, link RAM,
resequencing memory and metadata) or parity (calendar, reorder table).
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
   * - Calendar
     - rsf_cal
     - 8,192 x 8
     - ``rsf_ram_sp``

Each wrapper has a behavioral model for simulation and, with
``RSF_SRAM_MACROS`` defined, a tiling of IHP SG13G2 SRAM macros for
synthesis.

Credit unit
-----------

rsf_crd keeps the state of both roles in small tables, one word per flow on
the source side and one per window on the destination side, and serves each
side with its own pipeline that handles one entry per cycle. Only a bit or
two per entry live in flops, where an arbiter or a hint output needs them for
every entry at once: the eligible hint and the fresh-head bit of each VOQ,
and for each window whether it sits in the scheduler's active list or waits
for a sync retry. The message block sits between the two pipelines and
rsf_spr. It queues the lanes of received control cells for both pipelines
and builds outgoing cells from two lane tables that the pipelines keep up to
date.

Tables
~~~~~~

Every table is an ``rsf_ram_2p`` of 64 words with a Hsiao SECDED check byte
per word. A pipeline reads on port A and writes on port B, and a lane table is
written by its pipeline on port A and read by the message block on port B.
We chose SECDED rather than parity because a word holds sequence numbers and
credit that must not be lost to a single upset, and because a parity bit
would miss the double-bit errors that have to raise ``fault``.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Table
     - Data bits
     - Fields, low bits first
   * - Flow (source)
     - 47
     - ``limit``, ``next_seq``, epoch, synced, backlog, head length, head
       scheduled
   * - Window grant (destination)
     - 48
     - ``limit``, ``freed``, applied epoch, synced, deficit (signed, 10 bits),
       rob epoch, cells granted since the last queued control cell (3 bits),
       resync, resync epoch
   * - Window request (destination)
     - 40
     - ``next_seq``, queue end, ``pkt_end``, sync parked, parked epoch
   * - Request lanes
     - 41
     - credit class, sync, epoch, backlog, ``next_seq``, ``pkt_end``
   * - Grant lanes
     - 17
     - valid, resync, epoch, ``limit``

The two window tables share one address and are read and written together,
so the destination pipeline sees one 88-bit word. The rob epoch is our own
count of the syncs sent to rob for the window. It is what ``crd_sync_epoch``
carries and what a free must match, and it is not the protocol epoch that the
source chooses.

After reset, and again when the endpoint is disabled, a scan walks all 64
entries of both pipelines. After reset it writes zero words and no word is
checked until it is done. After a disable it unsyncs every entry and keeps
the VOQ fields. The scan takes 64 cycles and VOQ updates wait for it in a
16-entry queue.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - s0
     - The arbiter's pick is registered and its index goes to the RAM read
       port.
   * - s1
     - The word leaves the RAM. SECDED decodes it straight into the flag
       flops (``crd_chk`` ECC1 and ECC2 one cycle later) and into the word
       register, corrected.
   * - s2
     - The word is replaced by the newest of the three words still in s3 or
       just written, if one has the same index, and the new word is
       computed. Credit accounting, syncs, triggers and the go answer are
       registered here.
   * - s3
     - The new word is encoded and written, its lane goes to the lane table,
       and the window update to rob leaves from these flops.

Both pipelines take their scans, the four steps of a peer unsync and the
lanes of the queued control cell from one shared block, ``rsf_crd_feed``.

A request therefore always sees the result of the request before it, even on
the same entry in the next cycle, and a go is answered exactly four cycles
after ``spr_go_valid``. The sequence comparisons of s2 and s3 go through
``rsf_seqcmp_chk``. The refresh takes only every fourth idle slot, because
the checked comparators run their test vectors in the empty ones.

.. list-table:: Requests of the source pipeline, in priority order
   :header-rows: 1
   :widths: 25 75

   * - Request
     - Work on the flow word
   * - Packet go
     - Start the head packet if the flow is synced, its head is fresh and
       ``limit - next_seq`` covers it, and advance ``next_seq`` by its length
   * - Scan after reset
     - Write a zero word
   * - VOQ update
     - Record backlog and head, set the fresh bit on ``head_new``. Takes turns
       with grant lanes, and goes first once 8 updates wait.
   * - Scan after disable
     - Unsync the flow
   * - Peer restart or loss
     - Unsync the flow and advance its epoch, four flows per peer
   * - Grant lane
     - Apply a grant or resync of the flow's epoch
   * - Refresh
     - Rewrite the word, its lane and its eligible hint, one flow in every
       fourth idle cycle

.. list-table:: Requests of the destination pipeline, in priority order
   :header-rows: 1
   :widths: 25 75

   * - Request
     - Work on the window word
   * - Scan
     - Zero the word after reset, or unsync it after a disable
   * - Free
     - Advance ``freed`` if the rob epoch matches. Takes turns with request
       lanes from a 4-entry queue, and goes first once 3 wait.
   * - Sync retry
     - Apply a parked sync, or hand an unsynced window's reservation back to
       rob, once no sync is outstanding
   * - Peer restart or loss
     - Unsync the window, four windows per peer
   * - Request lane
     - Apply the rules of the interface specification, "Sync epochs"
   * - Reclaim scan
     - Resync idle windows, one per cycle over all 64
   * - Scheduler visit
     - Make at most one grant
   * - Refresh
     - Rewrite the word and its lane, and put a window with demand back in
       the active list, one window in every fourth idle cycle

Accesses per cycle
~~~~~~~~~~~~~~~~~~

The planes bring at most four cells per 18 cycles into the endpoint, control
and data together. A control cell asks each pipeline for up to four lanes
and a data cell causes at most one free later on, so the destination table is
asked for at most 16 requests per 18 cycles, and scheduler visits, retries
and scans use the cycles that are left. The source table also serves VOQ
updates (at most two per packet, so about one per 4 cycles at the host rate
with one-cell packets) and goes (at most one per 5 cycles). Its worst case is
therefore above one request per cycle, about 1.3, when the planes carry
nothing but control cells while the host sends one-cell packets. The queues
ride out bursts of that, and the bound checker flags any overflow. If that
load has to be met for long, the source table should be split into the
credit fields (limit, ``next_seq``, epoch, synced) and the VOQ fields, which
VOQ updates could then write without a read.

Grant scheduler
~~~~~~~~~~~~~~~

Windows with demand wait in one of two FIFOs of window indices, GC before BE,
and a flag per window keeps each window in at most one of them. A window is
put in when a request lane changes its demand, when a sync or a free leaves
it with demand, and by the refresh scan. A visit that leaves demand puts the
window back at the tail, so a window that is blocked by its window bound or
by credit space goes round and round. After such a blocked GC visit one BE
window is visited, so a stuck GC window cannot stop the BE tier, while a GC
window short of tokens or deficit keeps its place ahead of BE. The grant decision itself
is ``rsf_crd_grant``, with the rules of the interface specification.

The reserved space is one register, changed only in s2: a grant adds to it,
and a free, a sync or a drop takes the window's ``limit - freed`` out. A sync
moves the old reservation into a hold register that stays charged until rob
answers, and ``rob_drain_cells`` takes over from there. The space left for a
grant is ``512 - SCHED_PART`` less the reserved space, the hold and the
draining cells.

Message block
~~~~~~~~~~~~~

A received control cell is checked against the newest control sequence of
its peer, and an accepted one is reported as a peer mask update and put in a
4-cell lane queue. A cell leaves the queue when both pipelines have taken its
valid lanes, at one lane per cycle each. Outgoing cells are one pending bit
per peer, picked round robin once 32 cycles have passed since that peer's
last cell. The picked peer's four lanes are read from both lane tables in
four cycles, and the cell is offered to rsf_spr until it takes it.

The per-peer state is a small set of flops: the newest control sequence, the
known and restarting bits, the receive mask, a 3-bit silence count, a 4-bit
hold-off count and a 6-bit spacing count. The silence and hold-off counts
advance on shared ticks (every ``REFRESH - 63`` cycles and every sixteenth of
``QUIET``), so there is one wide timer for all peers instead of one per peer.
A peer is lost after six silent refresh ticks. After a change between normal
cells and announcements from a peer, cells of the other kind are dropped
until nine hold-off ticks have passed, which is at least half and at most
9/16 of ``QUIET``.

Size
~~~~

``make synth`` with ``RSF_TOP=rsf_crd`` and a file list of the library and
the credit unit gives the figures below, with the tables on nine 64x32
two-port macros.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Part
     - Cells
     - Flip-flops
   * - rsf_crd
     - 26,258
     - 4,747
   * - rsf_crd_msg
     - 8,545
     - 1,932
   * - rsf_crd_dst with rsf_crd_grant and rsf_crd_feed (5 macros)
     - 7,575
     - 888
   * - rsf_crd_src with rsf_crd_feed (4 macros)
     - 5,720
     - 983
   * - rsf_crd_sched
     - 4,172
     - 917

The timing report of that netlist is not yet meaningful. Its worst paths
start at the endpoint state register and cross nets with a few hundred loads
(one in the message block drives 238 and takes 18 ns alone), which Yosys
leaves unbuffered, so they wait for the buffering of the layout flow.
