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
``source * 4 + class`` on the destination side, and per-queue state crosses
between units as wide buses with entry ``i`` in bits ``[W*i+W-1:W*i]``.

VOQ status and pop
   rsf_ing shows, for every VOQ, the cells of complete packets it holds, the
   length of its head packet and whether that packet was accepted in
   scheduled mode. rsf_spr pops a VOQ in the cycle a plane slot starts and
   gets the cell back exactly three cycles later (``RSF_POP_LAT``), already
   corrected, together with its SOP, EOP and size fields. Two pops of one VOQ
   are at least four cycles apart, which is the closest two plane slots can
   be. A cell with an uncorrectable error comes back flagged. rsf_spr leaves
   its slot empty but still consumes its sequence number, so the destination
   drops the packet by its gap rule.

Eligibility and sequence numbers
   rsf_crd owns the source-side credit state. It tells rsf_spr which VOQs may
   start their head packet (the whole packet must be covered by credit) and
   gives the next sequence number of every flow. rsf_spr sprays one credit
   packet at a time, guaranteed-credit before best-effort, and reports every
   popped cell back so that rsf_crd advances ``next_seq``.

Control cells
   rsf_crd builds the payload of a control cell for one peer (requests of
   this endpoint as a source and grants as a destination, for all four
   classes) and holds it until rsf_spr takes it. rsf_spr adds the header,
   the per-peer control sequence number and the CRC-16. On receive, rsf_spr
   checks the CRC-16 and passes the payload with its source and sequence
   number to rsf_crd, which discards stale ones.

Window state
   rsf_crd owns ``limit`` and the synced flag of every window and forwards
   the source's last reported ``next_seq``. rsf_rob owns ``expected`` and
   ``freed`` and returns ``freed``, which rsf_crd needs for the reserved
   space. When rsf_crd applies a sync it tells rsf_rob, which flushes the
   window and restarts it at the new sequence number.

Received cells
   rsf_spr hands data cells to rsf_rob over a valid/ready handshake after the
   header CRC, destination and source checks. Each receive buffer entry is
   returned to the plane as a link credit when its cell leaves.

Release and reassembly
   rsf_rob releases cells in order to rsf_rsm as descriptors (window, memory
   address, SOP, EOP, size, gap marker). rsf_rsm builds packets from them,
   reads complete packets out of the resequencing memory and frees every
   cell it has delivered or dropped, which advances ``freed``.

Timing grid
   rsf_cal gives every unit the timebase, the phase within the 18-cycle slot
   and the slot number. Plane ``p`` starts its slots at phase ``4p``, so the
   four transmitters never start in the same cycle. The calendar entry of
   each plane's next slot is read one slot ahead.

Configuration and safety
   rsf_csr drives the configuration. The plane mask, endpoint count, class
   modes and D are the active copies of shadow registers, which change only at
   a superframe boundary after software commits them. Every unit reports its
   checker flags as one vector per checker class to rsf_sm, which keeps a
   sticky status per unit and class and raises ``fault``. With fail-silent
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
