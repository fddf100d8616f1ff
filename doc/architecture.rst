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

Planes and spraying
-------------------

rsf_spr holds the four plane links. Each plane has a transmitter
(``rsf_spr_tx``), a receiver (``rsf_spr_rx``) and an up/down state machine
(``rsf_spr_health``). One selector (``rsf_spr_sel``) decides what every slot
carries, and ``rsf_spr`` itself builds the headers, frames control cells and
hands received cells on.

Every slot of plane p goes through the same short pipeline, counted from the
slot start S at phase 4p. Because the planes are 4 cycles apart, two planes
never load or start a cell in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Step
   * - S - 2
     - The slow inputs are judged for the plane: its calendar entry against
       the VOQ summaries, the plane and receive masks, the keepalive timers
   * - S - 1
     - With the link credit and the control request of this cycle, the
       selector picks a scheduled cell, a keepalive, a control cell or the
       next credit cell. A control cell goes ahead of credit data only
       after data has passed it seven times.
   * - S
     - Pop toward rsf_ing, and the scheduled sequence number is read and
       written back
   * - S + 3
     - rsf_ing returns the cell, the header is built and the cell is loaded
       into the transmitter
   * - S + 4
     - Beat 0 is on the wire, which is the cycle of the stamp
   * - S + 5
     - Beat 1 carries the stamp's low bits and the CRC-8

Credit packets
   The selector keeps the packet in progress (VOQ, next sequence number,
   cells left) and one more packet that rsf_crd has already charged. When no
   go is outstanding and no charged packet waits, it picks a VOQ that
   ``crd_voq_elig`` and ``ing_voq_nonempty`` mark, whose head is not
   scheduled, whose destination has an active plane in its receive mask, and
   that is not the packet in progress. These candidates are registered, and
   two pickers (``rsf_spr_pick``) choose among them, GC before BE. Each
   picker is a round robin over eight groups of eight VOQs (two destinations
   each) and a round robin inside every group, which keeps the carry chains
   of the arbiters short. The answer comes exactly ``RSF_GO_LAT`` cycles
   after ``spr_go_valid``, and an ok becomes the packet in progress or waits
   behind it. The hints can lag, so a refusal only costs the round trip. A
   credit cell takes the next slot of any plane that is active and in the
   destination's receive mask, and its number is ``crd_go_seq`` plus its
   index in the packet.

Scheduled cells
   The calendar entry of the plane (``cal_entry``) names the VOQ. The
   summaries ``ing_voq_sched`` and ``ing_voq_nonempty`` lag a pop by a few
   cycles and need not show the rest of a packet that has started, so we
   track three things ourselves to never pop an empty VOQ. A VOQ with a pop
   still in flight is skipped, except that the EOP flag of a cell returning
   in the decision cycle decides for its VOQ. A 64-bit vector marks
   scheduled packets in progress, set by a returned cell without EOP and
   cleared by its EOP. A VOQ whose packet has just ended rests for four more
   cycles. The scheduled sequence numbers live in a 64-word table of 12 bits
   and parity, with one written bit per word that is cleared while the
   endpoint is disabled, so every flow starts at 0. The word is read and
   written back in the pop cycle. Scheduled pops are at least four cycles
   apart, so the table needs no forwarding.

Transmitter
   The payload goes into a 544-bit shift register that shifts in every cycle,
   so it needs no hold multiplexer, and its spare bottom word covers the
   cycle of beat 1. Every beat is registered before the pins. Beat 0 therefore
   carries the stamp's high byte predicted one cycle ahead (``cal_time[23:16]``
   plus the carry out of bits 15:0), and beat 1 takes ``cal_time[15:0]`` and
   the CRC-8 in the cycle beat 0 is on the wire. The CRC-16 of a control or
   keepalive cell comes from a four-byte generator that runs over the payload
   words as they are registered and replaces the top half of the last beat,
   which keeps a 496-bit CRC out of any single cycle.

Receiver
   A burst shifts into an assembly register, and at the last beat the cell's
   flags (framing, CRC-8, CRC-16) are stored with it. As soon as the head
   register is free the cell moves there. The two registers are the two cells
   of buffer that the link credits stand for, and a sender that keeps to its
   credits cannot reach a full assembly register. The receive filter judges
   each head cell into a registered verdict, so a cell waits one cycle in the
   head before the four heads meet in a round-robin arbiter. The arbiter
   passes one cell per cycle: data cells go into the output stage toward
   rsf_rob, control cells go to rsf_crd with their stamp to rsf_rob, and
   keepalives go to the plane's state machine. A control cell waits until
   the output stage is free, so its stamp never overtakes a data cell that
   its plane delivered earlier. The output registers take the granted head
   in every cycle in which the stage is free, and only the valid flags say
   whether it counts, which keeps the arbiter off the enables of 576
   flip-flops.

Plane state
   ``rsf_spr_health`` has three states in the Hamming-distance-3 code: down
   (``RSF_FSM_S1``), up (``RSF_FSM_S2``) and an error state
   (``RSF_FSM_S3``) that keeps the plane down until reset. Down goes to up
   after four of our own keepalives with consecutive counts. Up goes to down,
   with a one-cycle link restart, when the receiver has been silent or the
   transmitter has waited for a link credit for ``KA_TIMEOUT`` cycles, or
   when the endpoint is disabled. The unit registers the up state and the
   masks (``spr_plane_up``, ``spr_plane_active``, ``spr_plane_rx_mask``)
   before they leave it.

The figures below come from Yosys on rsf_spr alone, with the flow of
``make synth`` (``RSF_TOP=rsf_spr`` and a file list of ``rtl/lib.f`` and
``rtl/spr``). Most of the flip-flops hold cells: 4,608 in the receive
buffers, 2,304 in the transmitters, 576 in the output stage and 832 in the
scheduled sequence table.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Item
     - Figure
   * - Cells after mapping to IHP SG13G2
     - 36,020
   * - Flip-flops
     - 10,234
   * - Cells of the selector, one transmitter, one receiver
     - 7,824, 2,309, 3,167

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
