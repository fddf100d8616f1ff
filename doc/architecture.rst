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
   update: an append to an empty VOQ, or the pop or flush of the head
   packet's EOP cell with another packet behind it). A head packet that is
   being flushed shows as no head: length 0, and its cells left out of
   ``ing_voq_upd_cells``. ``ing_voq_upd_next_len`` is the length of the
   credit packet behind the head once rsf_ing knows it, and 0 otherwise.
   ``ing_voq_upd_flush_sop`` marks the update of a flush step that took the
   first cell of a head packet. rsf_ing also watches the packet go below, so
   that a flush never takes a packet that has started, and rsf_crd answers
   with ``crd_voq_flush_wait`` (one bit per VOQ, `Flushes`_).
   The summary flops
   ``ing_voq_nonempty`` and ``ing_voq_sched`` (head packet is scheduled)
   hold one bit per VOQ. rsf_ing makes flush steps only while rsf_crd shows
   ``crd_upd_ready`` (`Accesses per cycle`_), and pops and appends never wait
   for it.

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
   when the flow is synced, ``limit - next_seq`` covers ``crd_go_len`` and
   there is a packet to charge: the head packet when it is fresh
   (``head_new`` seen since the last go), or, while the head is busy, the
   packet behind it once its length is known and only once. In the same
   pass ``next_seq`` advances by the length, so the whole packet is charged
   before its first cell leaves. rsf_spr has one request outstanding at a
   time and numbers the cells ``crd_go_seq`` upward. A cell with an
   uncorrectable error is not sent but still uses its number. The hint
   ``crd_voq_elig`` holds one bit per VOQ, and ``crd_voq_more`` marks each
   VOQ whose charged packet has not ended while cells are queued behind it,
   unless the packet behind is known and its credit falls short.

Control cells (rsf_crd and rsf_spr)
   rsf_crd builds the payload for one peer and holds it until rsf_spr takes
   it (``crd_ctl_valid``, ``crd_ctl_peer``, ``crd_ctl_plane_mask``,
   ``crd_ctl_refresh``, ``crd_ctl_payload``, ``spr_ctl_ready``). rsf_spr takes it in the cycle
   the cell is loaded into a transmitter, not when it is chosen. A cell is
   chosen only on a plane of ``crd_ctl_plane_mask`` and loaded four cycles
   later. When every plane the peer may use waits for a link credit, rsf_crd
   withdraws the offer by clearing its plane mask and dropping
   ``crd_ctl_valid`` eight cycles later, which leaves rsf_spr no cell in
   flight for it. rsf_spr also
   flags each plane whose transmitter has waited 64 cycles for a link credit
   (``spr_tx_credit_wait``), and rsf_crd keeps control cells off those
   planes while another plane can take them. It writes
   its receive, transmit and up masks into the endpoint lane, adds the
   header, the per-peer control sequence number and the CRC-16. Close cells are built
   in rsf_spr alone. On receive, rsf_spr checks the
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
   cycle, without backpressure and in the order of the writes. A control
   cell that changes several windows sends their updates in consecutive
   cycles (`Accesses per cycle`_). rsf_rob keeps its own copy of these
   fields. A copy that lags is safe, because a source can only use a new
   limit after the grant has crossed the fabric. A request that is answered
   with ``gnt_resync`` (window not synced, or ``next_seq`` ahead of
   ``limit``) leaves the window's reported ``next_seq`` as it was and sends
   no update, so rob never sees a ``next_seq`` past the limit.

Sync (rsf_crd and rsf_rob)
   rsf_crd sends ``crd_sync_valid`` with ``crd_sync_win``, ``crd_sync_seq``
   and ``crd_sync_epoch``. rsf_rob drops what the window holds in its
   reorder state, restarts it at ``expected = freed = crd_sync_seq`` under
   the new epoch, adds the cells of the window still in its memory (complete
   packets in the output queue included) to its draining count, and answers
   with ``rob_sync_ack_valid`` and ``rob_sync_ack_win`` once it has read the
   window's old reorder entries. The answer does not wait for rsf_rsm or the
   host, and the flush descriptor of the sync may reach rsf_rsm after it.
   Until the answer, rsf_crd keeps the old reservation of the window
   charged. At most one sync is outstanding, and the answer comes within 200
   cycles of ``crd_sync_valid``.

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
   plane, header and payload, in the order each plane delivered them.
   ``rob_rx_ready`` comes from flops and is high only while the input stage
   of rsf_rob is empty, so rsf_rob takes a cell at most every second cycle.
   For every control cell passed to rsf_crd, and for every close cell,
   rsf_spr also sends ``spr_stamp_valid``, ``spr_stamp_src``,
   ``spr_stamp_plane``, ``spr_stamp_ts``, ``spr_stamp_close`` and
   ``spr_stamp_up_mask`` to rsf_rob, in its plane's order with the data
   cells. A close cell goes nowhere else.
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
   each plane's next slot is read one slot ahead (``cal_entry``). The
   counters run from reset. ``cal_realign`` is high for exactly the five
   cycles before a pulse restarts the counters or loads or steps the
   timebase, and rsf_spr decides no slot while it is high.

Configuration and safety
   rsf_csr drives the configuration. The plane mask, endpoint count, class
   modes and D are the active copies of shadow registers, which change only
   at a superframe boundary after software commits them. Every unit reports
   its checker flags as one vector per checker class to rsf_sm, which keeps
   a sticky status per unit and class and raises ``fault``. With fail-silent
   set, rsf_sm forces the plane transmitters and both host ports inactive.

Ingress
-------

rsf_ing takes host packets on ``s_axis``, cuts them into cells and keeps them
in the 2,048-cell buffer until rsf_spr pops them. ``rsf_ing_rx`` holds a
two-beat skid register and three cell assembly buffers and checks each packet
at ``tlast``. The write stage in ``rsf_ing`` stores each cell at a spare
address taken from the free list, chains the cells of a packet as they come
and, at the last cell, appends the whole chain to its VOQ or returns it to the
free list. ``rsf_ing_link`` holds the free list and the link RAM, which has
one word per cell: the next pointer and, in the last cell of a packet, the
descriptor (length, bytes in the last cell, scheduled flag) of the packet that
follows. The length is stored whole rather than less one, because it goes
from the decoder straight into the VOQ table. A pop reads the cell buffer and
the link word of the VOQ head in the cycle it arrives, and ``rsf_ing_pop``
returns the cell ``RSF_POP_LAT`` (3) cycles later after SECDED correction.

A credit cell that has no room must wait at the port, never whole in the
skid register, because a scheduled packet behind it would then wait too. We
check the first cell of a packet at the head of the skid register, since its
first beat selects the VOQ. At most two of its beats are taken by then, and a
packet whose last beat is among them is a runt, which is never stored. A first
beat that waits at the head for room leaves it in the cycle the runt's last
beat is pushed. If we waited for the last beat to reach the spare slot, the
full slot would drop ``tready`` for a cycle on the packet behind the runt.
Every later cell is checked before its first beat is taken, from a flop that holds
the room for the next cell of the active packet (free cells and ``VOQ_CAP``,
as at the head) one cycle ahead. The flop needs no margin, because no other
cell can start at the head between the last cell start of that packet and the
next one at the port. For example, a 96-byte credit packet that finds room
for one cell gets its first cell stored and ``tready`` low at its fifth beat.

The scheduled flag is the mode of the packet's class in the cycle of its
first beat, so a packet never mixes modes, and packets already queued keep
their mode when the class changes. Each packet is then served by its own
kind. rsf_crd gives a go to a credit packet at the head of its VOQ whatever
the class's mode is now, and the flow keeps sending requests and taking
grants while a credit packet is at its head or in progress. The destination
pipeline serves such a request even when the class is scheduled there. rsf_spr
takes a VOQ into a calendar slot only when its head packet is scheduled, so
the calendar must keep the class's slots until its scheduled packets have
left.

When a VOQ's head packet is of the other kind than the last cell it sent,
rsf_spr holds the packet's first cell until every cell of the old kind can
have left the destination. The hold is 4,160 cycles from the last cell of the
old kind. rsf_spr keeps one bit per VOQ with the kind of its last cell and,
per class, two counters that restart at 4,160 with every scheduled or credit
cell of the class and count down to zero. A credit head after a scheduled
cell gets no go until the class's scheduled counter is zero, and a scheduled
head after a credit cell takes no slot until the credit counter is zero. The
counters are shared by the 16 VOQs of a class, so a VOQ can wait longer than
its own cells need, but never less. A credit cell kept after a refused load
restarts its class's credit counter in every cycle until it is loaded, so
the hold runs from the cell's real send. Otherwise a plane that stays down
longer than the hold would let the VOQ's scheduled packet take the slots
ahead of the kept cell.

The bounds are as follows:

* Scheduled to credit. A scheduled cell has left the destination or been
  dropped by its stamp + D, so 4,160 is stamp + D + 64 cycles for the largest
  D (4,096). We use the largest D rather than the active one, so a change of
  D during the hold needs no care.
* Credit to scheduled. The first scheduled cell leaves the destination at
  least 4,160 + D cycles (4,416 or more) after the last credit cell was sent.
  That covers the plane transit and the release of a full resequencing memory
  (512 cells, 2,048 cycles) with the host taking ``m_axis`` at its full rate.

The second bound is a time bound and not a handshake. A host that holds
``m_axis`` back for longer, or a lost credit cell whose gap is decided only at
the gap timeout, can still let a scheduled cell pass older credit packets of
its stream. A sync of the flow before its first scheduled cell would close
that gap, at the cost of a round trip at every change.

VOQ state
~~~~~~~~~

The state of the 64 VOQs lives in ``rsf_ing_voq``. We split it by who needs
it when.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Store
     - Fields
     - Why it sits there
   * - Table, ``rsf_ram_2p`` of 64 x 19 bits
     - head packet length, bytes in its last cell, cells already popped from
       it, scheduled flag, parity
     - Only the pipeline reads it, one cycle after the request. It maps to
       one 64 x 22 macro
   * - Head register file, 64 x 11 bits
     - head cell address
     - A pop must address the cell buffer and the link RAM in its own cycle
       to keep ``RSF_POP_LAT`` at 3. Pops and flush steps have a read port
       each, so the pop valid does not steer the address
   * - Tail register file, 64 x 11 bits
     - tail cell address
     - The append writes the old tail's link word in the write stage's own
       cycle, which is the only cycle the write stage owns port B of the link
       RAM without a pop
   * - Count register file, 64 x 12 bits
     - cells queued
     - The queue cap in ``rsf_ing_rx`` needs the count of the beat's VOQ in
       the cycle of the beat
   * - Summary registers, 64 x 5 bits
     - ``ing_voq_nonempty``, ``ing_voq_sched``, head busy, head flushing,
       packet behind the head charged
     - Flush selection and the other units

Each register file word and each VOQ's summary bits are an ``rsf_preg`` with
their own parity, so a write of one VOQ never waits for a parity tree over
all 64. The table word carries even parity and is initialized while the
free list is built. We use parity rather than SECDED here because a single
upset is the fault we must catch, and a correcting decoder would sit in the
same stage-1 path as the link RAM decoder. The table is read every cycle, and
every word read after the init pass is checked whether a request uses it or
not. A parity error is registered into the parity checker flag, which raises
``fault``. Because the init pass writes every word, a latent fault held
during init is seen as soon as the pass ends.

The pipeline takes one request per cycle, in this order of priority: a pop
from rsf_spr, an append from the write stage, a flush step.

* Stage 0 reads the table word. An append reads its count and old tail and
  writes its new count and tail here.
* Stage 1 reads the count, computes the new table word, writes it back,
  writes the count of a pop or flush step, sets the summary bits and loads
  the update register and a pending head register.
* In the next cycle the pending register writes the head register file.

Three hazards are closed by forwarding, all for a request on the VOQ that
an older request is still writing:

* The table RAM returns the old word when stage 0 reads the word that stage 1
  writes in the same cycle, so the last written word is kept for one cycle
  and used instead.
* A step in stage 1 writes its count at the end of the cycle, so an append in
  stage 0 for the same VOQ takes the step's cell off its own count, and the
  two writes are merged into the append's write.
* The head pointer of a request is written two cycles after it, so a head
  read in between takes it from the pending register.

The link RAM decoder output arrives late in stage 1, so only the head length,
scheduled flag and next pointer of a new head packet are taken from it. The
cells that the update leaves out of ``ing_voq_upd_cells`` (the unsent rest of
a started head packet) are counted from the old table word, and the head
register file is written from the pending register rather than from the
decoder.

For a pop, stage 1 also has the link word of the popped cell. If the cell is
not the last of its packet, the position advances. If it is the last and more
cells follow, the next packet's descriptor from the link word becomes the new
head packet and the head pointer takes the next pointer. The cell's SOP, EOP
and size go to the second stage of the pop pipeline from the table word.

The accesses per cycle are well inside the ports. In the worst case
(65-byte packets, two cells each, at the full host rate) there are at most
4 pops per 18 cycles and one append per 5 cycles, so the table sees about
0.42 requests per cycle against one read and one write per cycle. Flush steps
use the cycles left over, at most one every other cycle. Port A of the link
RAM reads for pops (4 per 18 cycles), allocations (2 per 5 cycles) and flush
steps, and the look-ahead walk takes the cycles that none of them uses. Port B writes for pops and flush steps (the freed cell goes to the
free list), for the link of every cell that is not the last of its packet,
and for appends and drops. The cell buffer sees 4 reads per 18 cycles and 2
writes per 5 cycles, about 62% busy.

VOQ updates
~~~~~~~~~~~

Stage 1 of every request loads the update register, so ``ing_voq_upd_valid``
follows a request by two cycles and never comes more than once per cycle.
``ing_voq_upd_cells`` is the queued cell count less the unsent cells of a head
packet that has started or is being flushed. ``ing_voq_upd_head_new`` is set for an append to an
empty VOQ and for a pop or flush step of a head packet's last cell with
another packet behind it. The one exception is a flush step that ends a head
with a charged packet behind. That packet is flushing from this step on, so
the update shows no head and ``head_new`` stays clear. A pop at cycle t
gives its update at t + 2, well before a later pop of the same VOQ (no
earlier than t + 4) returns data at t + 7. The summary registers change in
the same cycle as the update register.

Look-ahead walk
~~~~~~~~~~~~~~~

rsf_crd can charge a VOQ for the packet behind its head while the head is
sent, but it needs that packet's length, and the length sits in the link word
of the head's last cell. We find it with one walk register for the credit
head in progress. The pop of a credit head's cell that is not its EOP starts
the walk at the next cell, with the number of cells left to the head's last
cell. The walk reads one link word in a cycle where port A has no pop, flush
step or allocation, takes the next pointer in the following cycle and reads
again, so it covers a cell every second free cycle. The link word of the last
cell names the packet behind, and its length (0 for a scheduled packet or
none) is kept in the register until the head's EOP step. Every later update
of that VOQ carries it in ``ing_voq_upd_next_len``. Only one credit packet is
in progress at a time, so one register is enough, and the walk is not a
search. For example, a 9-cell head needs eight walk reads, about 16 free
cycles, while its other eight pops take at least 32 cycles.

Three cases need care:

* The pops free each cell they pass, and a freed cell can be written for a
  new packet. A walk that the pops have caught up with (its cells left are
  more than the head has left after the pop) starts again at the next cell
  to pop.
* A packet appended right behind the head is reported by the append's own
  update, because the walk may already have read the last cell. A walk that
  found nothing behind also reads the last cell again after any append to
  its VOQ, which covers an append whose stage 0 met a pop.
* A walk read with an uncorrectable error drops the walk. It is neither
  counted nor flagged, since the pop of the same cell reports it, and the
  next pop may start the walk again.

A go that comes while the head is busy charges the packet behind it. rsf_ing
sets that VOQ's fifth summary bit, and the EOP pop of the head moves it into
the busy bit, so the charged packet is busy from its first cell on and the
flush never takes it. After a disable the head is flushing instead, and its
EOP step makes the charged packet a flushing head too, so a disable drops
every packet whose go was given.

Flushes
~~~~~~~

A flush step is a pop without the cell buffer read. It reads the head's link
word, puts the head cell on the free list and goes through the pipeline like
a pop, so the head, count and head packet move exactly as for a pop. The
flushed cell is counted in ``ING_FLUSH``. Steps only run in cycles with no pop,
no write-stage cell and ``crd_upd_ready`` high, never while a packet's last
cell waits in the write stage (the table read address already points at its
VOQ), and at most every other cycle so that each step sees the register files
and flags written by the last one. A round-robin arbiter picks the VOQ among those that want a
flush, and the pick is registered and checked again against the current
flags in the cycle of the step. A VOQ wants a flush when it is not empty and:

* the destination is at or above ``csr_ep_count``, or
* ``crd_peer_lost`` is set for the destination and the head packet is a
  credit packet, or
* its head is flushing.

A VOQ whose head is busy is never stepped. The head is busy from the go that
rsf_crd gives for it (or, for a scheduled packet, from its first pop), or
from the EOP pop of the head before it when it was charged behind that head,
until the pop of its last cell, and also while a go request for the VOQ is
waiting for its answer. So a packet that has started always finishes and the flush
takes the packets behind it.

rsf_crd learns that a head is being flushed only from the update of the step
that took its first cell, and that update reaches the compute stage of the
source pipeline some cycles after the step, behind any go already queued
there. A go asked for in between would be charged from the old flow word,
and rsf_spr would then pop the rest of a packet whose first cells are gone.
So rsf_crd sets the VOQ's bit of ``crd_voq_flush_wait`` when such an update
(``ing_voq_upd_flush_sop``) enters its update queue and clears it when the
compute stage applies the update. While the bit is set every go of the VOQ
is refused and nothing is charged. rsf_ing steps the VOQ no further while
the bit is set or the update still sits in its own update register, so at
most one such update per VOQ is on its way and one bit covers it. For
example, when the first step of a 6-cell head of VOQ 7 is made in cycle t
and rsf_spr asks for a go of VOQ 7 in cycle t+1, the update enters the
queue at the end of cycle t+2, the go is computed in cycle t+4 and refused, and the
walk goes on with VOQ 7 after the update has been applied. The rule does
not ask why the walk took the head, so a removed destination is covered as
well as a lost peer, also when the endpoint count grows back in between.

Each head packet has one owner, and busy and flushing never meet. rsf_ing
holds every queued cell. A busy head belongs to the sender: rsf_crd has
charged it and rsf_spr holds it as its packet in progress or its charged
packet, and only pops take it, to its EOP. A head is flushing from the flush
step of a cell that is not its EOP to the step of its EOP, and only flush
steps take it. Its summary scheduled bit is clear and its updates show no
head, so neither a go nor the calendar can start it once rsf_crd has seen
the first of them, and the refusal above covers the cycles before. The walk
takes it whatever the destination's state is. A loss that ends, or an endpoint count
that grows back, therefore stops only the start of new flushes, never one
inside a packet. At a disable rsf_spr forgets its packet in progress and its
charged packet, with any cell popped but not loaded, and rsf_crd unsyncs the
flows and leaves their fresh bits clear. rsf_ing turns every busy head into a
flushing one, in a cycle with no pop or write of that VOQ in its pipeline,
from the cycle ``csr_enable`` falls until three cycles after it rises: pops
and go answers of the old life end one cycle after the fall, and those of the
new life start later than that after the rise. The flush counts the rest of
the packet in ``ING_FLUSH``, and unless the packet behind was charged, its
EOP step names that packet with ``head_new``, which makes that head fresh
in rsf_crd, so it gets a go after the next enable. A charged packet had its
go, so it is flushed whole as well. A go answered in the cycle a busy head
turns flushing charged the packet behind it, so that packet is marked
charged, and a go answered for a head that is already flushing starts
nothing. To know about the go, rsf_ing watches
``spr_go_valid``, ``spr_go_voq``, ``crd_go_done`` and ``crd_go_ok``. The walk
sits in ``rsf_ing_flush``. It registers ``csr_ep_count`` and
``crd_peer_lost`` before they enter the requests, which keeps the port inputs
off the arbiter and the step decision, so a change takes effect one cycle
late. A credit
head that is not busy is never popped, because rsf_spr pops a credit packet
only after its go. A scheduled head of a removed destination is popped by
nobody, because rsf_spr pops no VOQ at or above the endpoint count. A lost
peer's scheduled packets are not flushed and drain through the calendar.

A credit packet whose first beat arrives while its peer is lost is never
stored. ``rsf_ing_rx`` lets it through without a room check and drops it at
``tlast`` with the number of cells it had, and the write stage adds that many
to the flush count. One ``ING_FLUSH`` pulse leaves per cycle from an 8-bit
count of owed pulses, which is never more than a packet's cells plus a few
steps.

Link RAM errors
~~~~~~~~~~~~~~~

Every link word read (pop, flush step, allocation, walk) is decoded straight
from the RAM output, and everything below applies to all but the walk. A single-bit error is corrected and counted. A double-bit
error sets the ECC2 checker flag in the following cycle, from a flop. A pop
whose link word or cell has an uncorrectable error still returns the cell,
marked ``ing_cell_uncorr``, and the cell is counted in ``ING_UNCORR``. Note
that a bad next pointer is still loaded as the new head, so the rest of that
queue is lost. A double-bit error on a flush step or an allocation read is
reported only through the ECC2 flag and its sticky status bit. The flag is
not in the fault mask of rsf_sm today, so it raises ``irq`` but not
``fault``.

The ECC flags, the events and the VOQ updates leave flops. The register
parity and FSM flags of ``ing_chk`` stay combinational on their flops, as in
the other units, because rsf_sm registers them once more and a second flop
would break its 2-cycle budget. ``s_axis_tready`` is combinational from the
skid flops, the packet state, the room flop of the next cell, the enable and
``sm_kill``.

Resequencer
-----------

rsf_rob keeps the state of its 64 windows (one per source and class) in
tables and serves them with one pipeline that handles one window per cycle.
A credit cell waits in the input stage while its window decides on it. The
stage takes a cell from rsf_spr only while it is empty, so ``rob_rx_ready``
comes from flops and no decision of the pipeline reaches the plane
receivers. The stage then stays empty for one cycle after each cell. To make
up for that, a credit cell asks the pipeline in the cycle it is taken, from
the output registers of rsf_spr, and asks again from the input stage only
if a free or a sync took that cycle. A credit cell that gets the pipeline at
once holds the stage for four cycles, which allows 4.5 cells in 18 cycles
against the four of a full load. An
accepted cell is written to the resequencing memory and the metadata RAM at
an address from the free map, and its address goes into the reorder table at
``window * 64 + seq mod 64``. Releases, gap skips and the end of a sync flush
leave through a short queue, where the release's metadata is read back and
checked before the descriptor goes to rsf_rsm.

The unit is split into these modules:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``rsf_rob_in``
     - Input stage and the held sync request
   * - ``rsf_rob_wpipe``
     - Window pipeline: request pick, stage registers, head bits, the
       plane-order question, with ``rsf_rob_wread`` (stage 1 tables and
       forwarding) and ``rsf_rob_wnext`` (stage 2, the new window word)
   * - ``rsf_rob_write``
     - Cell write, scheduled admission and release (``rsf_rob_rel``) and
       the free map (``rsf_rob_free``)
   * - ``rsf_rob_mem``
     - Resequencing memory and metadata RAM with their SECDED codes
   * - ``rsf_rob_out``
     - Reorder table, release queue, metadata check and descriptor queue
   * - ``rsf_rob_flush``, ``rsf_rob_loss``
     - Sync flush walk, plane-order loss check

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
       then a sync, then the cell in the input stage, then an owed flush
       descriptor, then a skip found by the loss check, then a release of
       the window the round-robin arbiter over the head bits granted in the
       cycle before, and otherwise a gap scan step of the next window in
       turn.
       Read the window's word and its credit copy.
   * - S1
     - The raw RAM words arrive and are registered with their SECDED
       syndromes. An uncorrectable error is decoded here straight into the
       ECC2 flag flop. The window is checked against the window under sync
       and the flags of windows owed a flush descriptor.
   * - S2
     - Correct the words from the registered syndromes, take the newest word
       of the same window from the later stages, and work out the new word
       and the result.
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
from credit cells when they pass S3 (accepted or dropped) and from
``spr_stamp_*``. These are all send-time stamps. Scheduled cells carry the
calendar timebase, which a late pulse or a load can step back, so they stay
out of the tables, because a cell stamped just before a backward step would
otherwise look newer than one stamped just after it. The stamps are kept in
four tables, one per plane and one word per source, each a ``rsf_rob_tab``
with SECDED on a 64 x 32 two-port macro, so the stamps take no flip-flops. A
control stamp that meets a data cell's stamp in the same cycle waits in a
four-entry queue. A control stamp can be taken in before an earlier data cell
of its plane has passed S3, but that cell then sits in the input stage, and
no window skips while a cell of its own sits there, so the early stamp never
decides a gap the cell would fill.

A restart of a source is handled per plane. A shut bit per (source, plane)
sits in one 64-bit parity register. An accepted restart announcement
(``crd_peer_upd_restart``) clears the source's words in the four tables and
sets its four shut bits. A normal control cell of the source clears the shut
bit of the plane it came in on. We know that plane from the stamp path held
for one cycle, the same pairing the up mask uses below, and when the two do
not pair nothing opens, which only keeps the plane shut until the next
control cell.

A stamp is judged by the shut bit when it enters rsf_rob, not when it reaches
the table. A credit cell takes the bit of its (source, plane) in the cycle it
is taken into the input stage, and each entry of the control stamp queue
carries the bit of its own cycle. This matters because the old-life credit
cell just ahead of the reopening control cell can still sit in the input
stage after the plane has opened, and an old control stamp can still wait in
the queue. A restart announcement of any source also drops every stamp that
is waiting in the input stage or the queue at that moment, since we do not
keep their sources apart. The reopening control cell loses its own stamp,
because it enters one cycle before rsf_crd accepts it. For example, when B
restarts while planes 1 and 2 toward us are loaded, B's first normal control
cell on plane 0 opens plane 0 alone, B's old cells still queued on plane 1
write nothing, and plane 1 opens when B's next control cell arrives on it
behind them.

Stamps also age out. A known bit and a touched bit per (source, plane) sit in
one 128-bit parity register, and a free-running 21-bit counter sweeps when
it wraps. A write sets both bits. A sweep clears the known bits that were not
touched since the previous sweep and then clears every touched bit, and a
restart clears both bits of the source. A stamp written just after a sweep
is therefore forgotten 2^22 cycles later at most. The known bits of the
queried source are taken in the cycle of the table read and travel with the
question, and a plane counts only when both its table word and this bit are
known. Taking them later would let a write between the read and the answer
lend a fresh bit to an aged word.

Each source also has the transmit mask it last announced
(``crd_peer_upd_*``, all ones after reset) and a drain mask, both in one
parity register per source. A plane that leaves the transmit mask while the
source's ``up_mask`` shows it up is set in the drain mask, and it stays there
until the source's close cell arrives on it, the source announces it back or
down, or ``spr_plane_up`` drops it. rsf_crd reports an accepted control cell
exactly one cycle after rsf_spr passes its stamp, so we hold the stamp
path's up mask and close flag for one cycle and apply both in the order the
cells arrived. Should the two ever fail to pair, the up mask is taken as all
ones, which only keeps a plane draining longer. For example, when plane 3
(200 cycles) leaves the mask of endpoint 1, the control cell that says so
reaches us on plane 0 after 20 cycles. Plane 3 then drains, so the windows
of endpoint 1 keep waiting for it, and the close cell that endpoint 1 sent
on plane 3 behind its last data cells ends the wait about 180 cycles later.

A scan step of a window with a gap asks whether every plane that carries the
source's traffic (up in ``spr_plane_up`` and set in the source's transmit or
drain mask) has delivered a stamp after the window's bound. The bound is the
stamp in ``bmin`` if it is known, and otherwise ``bmax``. The question is
asked in the cycle after S2, from registers. It reads the source's word of
the four tables, and the answer comes two cycles later from the corrected
words. A yes comes back as a skip request for that window and ``expected``,
which the pipeline takes before releases and scans. A stamp written while
the question waits is not seen, which can only delay a skip. A skip request
that finds a cell of its window in the input stage is asked for again,
because that cell is decided first and may fill the gap. The skip request
checks again that the gap is still there, then skips to the next present
cell. Keeping the stamp compares out of S2 shortens its longest path. The
stamps are compared modulo 2^24 with the half-range rule through four
``rsf_tsadd_chk``. For example, with cells 100 to 111 sprayed round robin
and 102 lost on plane 2, cell 103 sets ``bmin``, and as soon as planes 0, 1,
2 and 3 have each delivered anything from that source stamped after 103, the
scan of that window skips 102.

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
walk in ``rsf_rob_flush``, which reads the reorder entries one per free
cycle of the table, registers each entry, frees its address, counts it as
``ROB_RESYNC`` and takes it off the drain count. Cells of that window wait
in the input stage until the walk is over, so a new cell never takes a
reorder entry that the walk has still to read.

The sync is answered when the walk is over, and the window's flag in a
64-bit vector of owed flush descriptors is set. The lowest flagged window
goes through the pipeline as a request of its own, ahead of skips and
releases but only with room in the queues, and its S3 puts the flush
descriptor with the window's current epoch into the release queue, behind
every release of that window decided before the sync. Until then the window
neither releases nor skips, because its new releases must not pass the
descriptor. The cells the window held stay in the drain count until rsf_rsm
frees them, so the answer never waits for the host. For example, with
``m_axis`` held low and the descriptor queue full, a sync of window 5 is
answered two cycles after its walk ends, and the flush descriptor follows
once the host has taken a descriptor. A second sync of a window that is
still owed its descriptor needs no second one, because nothing of the
window was released in between.

A free from rsf_rsm whose epoch is the window's own advances ``freed`` by one
and sends ``rob_free_*``. A free with another epoch only takes one cell off
the drain count (design review row B3).

Scheduled cells
~~~~~~~~~~~~~~~

A scheduled cell in the input stage is offered to ``rsf_rob_rel`` (``arr_*``)
in a cycle with a free address, no release read and no cell write waiting.
The cell and its metadata are written in that same cycle, before the cell is
admitted, so the admission adders never reach the memory enables. The
admission takes two stages in ``rsf_rob_rel``. The first picks the D of the
stamp's superframe and the release time, the second checks them against the
timebase and the plane's last release time, and ``arr_ok`` or ``arr_drop``
leaves a flop two cycles after the offer. rsf_rob enqueues an admitted cell
(``enq_*``) in that cycle. A refused cell's address goes back to the free map
through the flush's free port, which is why the flush holds its reorder
reads in the cycle a scheduled cell is offered. A refusal is counted by its
reason, and a cell that finds the memory full is counted as
``SCHED_PART_FULL``. Each cell takes the D of its stamp's superframe, so
``rsf_rob_rel`` keeps the boundary time and the D of the superframe before it.
A cell of the current superframe whose release time is below the boundary time
plus the previous D is refused as ``SCHED_ORDER``. This only happens after D
has gone down, and it keeps every cell of the new D behind every cell of the
old one, whatever plane they came on. Without it a stream whose cells
alternate between planes leaves out of order. On ``rel_valid`` (cycle T - 4)
the cell memory and the metadata RAM are read before anything else and the
address is freed. The raw words are registered in T - 3, and
``rob_sched_valid`` is high in T - 2 with the payload and fields decoded from
those registers. ``rel_drop`` frees the address without a read and counts
``SCHED_MISMATCH`` or ``SCHED_LATE``. ``rel_mismatch`` and ``chk_relcmp``
raise the release compare flag.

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
   * - Stamp tables
     - Stamp of a data cell at S3 or a queued control stamp on the write
       port, the loss question on the read port

A cell write that loses the port to a scheduled read waits a cycle, and a
release whose head cell is still being written waits in S2 and is asked for
again. The release queue holds eight entries and the descriptor queue eight,
and a release, skip, scan or owed flush descriptor is only started while
both have room for it with one place to spare.

Uncorrectable errors
~~~~~~~~~~~~~~~~~~~~

A double-bit error in a word of the window table, the credit copy, the stamp
tables, the reorder table or the metadata is decoded from the raw macro output
into an ECC2 flag flop in the cycle the word leaves the macro, so ``rob_chk``
shows it in the next cycle. A bad reorder or metadata word is never freed,
because its address may belong to another cell, and the release goes out as a
null descriptor. An uncorrectable error in cell payload is not a fault and
goes to rsf_rsm as ``rob_rd_uncorr``, which drops the packet.

Size and timing
~~~~~~~~~~~~~~~

The figures below come from ``make synth RSF_TOP=rsf_rob``, which runs the
flow of the whole block on rsf_rob alone. Constants are mapped to one tie
cell per module, as in the stock OpenROAD flow. The unit's ports get the
same 30% input and output delays as the block's ports, so paths through
ports are pessimistic.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Item
     - Figure
   * - Cells after mapping to IHP SG13G2
     - 39,603
   * - Window pipeline, cell write with scheduled release and free map,
       memories, release path, plane stamps
     - 11,280, 12,462, 5,534, 3,505, 3,926
   * - Flip-flops
     - 5,328
   * - SRAM macros
     - 26
   * - Worst setup slack after ``repair_design``, slow corner
     - -9.8 ns

Before the admission was pipelined, the worst path (-22.5 ns) started at
the free map, whose any-free flag enabled the admission, ran through the
release time adders and checks of ``rsf_rob_rel`` and came back into the
enable and address of the cell memory and into ``rob_rd_ready``. The
scheduled cell is now written before it is admitted, the admission has two
register stages and the any-free flag comes from a count register, so the
memory enables and ``rob_rd_ready`` are a few gates from flops.

The worst paths left are these:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Slack
     - Path
   * - -9.8 ns
     - ``cal_sf_start`` reloads the release countdowns of ``rsf_rob_rel``,
       and the due head pops and updates the partition count and the
       head. The port's input delay makes this 4.7 ns worse than in the
       block, where ``cal_sf_start`` leaves a flop of rsf_cal.
   * - -7.0 ns
     - Free map into ``rob_chk`` toward rsf_sm, which meets the 30% output
       delay of the port.
   * - -6.0 ns
     - Input stage valid through the write request into the read enable
       of the cell memory. The logic is short, and most of the delay is the
       fanout to nine macros and their address multiplexers.
   * - -4.8 ns
     - Window pipeline stage 2 into the stage 3 word.

Planes and spraying
-------------------

rsf_spr holds the four plane links. Each plane has a transmitter
(``rsf_spr_tx``), a receiver (``rsf_spr_rx``) and an up/down state machine
(``rsf_spr_health``). One selector (``rsf_spr_sel``) decides what every slot
carries, with the credit packets kept in ``rsf_spr_credit`` and the mode
change hold in ``rsf_spr_mode``, and ``rsf_spr`` itself builds the headers,
frames control cells and hands received cells on.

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
       next credit cell. A control cell goes ahead of credit data after
       data has passed it seven times, or at once when rsf_crd flags it
       as an owed refresh (``crd_ctl_refresh``).
   * - S
     - Pop toward rsf_ing, and the scheduled sequence number is read and
       written back
   * - S + 3
     - rsf_ing returns the cell, the header is built and the cell is loaded
       into the transmitter, unless the plane has gone down meanwhile
   * - S + 4
     - Beat 0 is on the wire, which is the cycle of the stamp
   * - S + 5
     - Beat 1 carries the stamp's low bits and the CRC-8

A slot is left empty, and nothing is popped for it, in two cases. While
``cal_realign`` is high the grid is about to jump (see `Timing grid and
calendar`_), and a cell decided now would be loaded on the new grid in a phase
that is not its plane's, or in the cycle the timebase jumps, where the stamp
predicted for beat 0 is wrong. The other case is a plane that would still be
sending at S + 3. The selector asks its transmitter whether the last beat is
out by then (``tx_free``) and checks that no earlier decision for the plane is
still on its way to the load. Normally the plane is always free by then,
because a cell takes exactly one slot. After a realignment, slot 0 of a plane
can start fewer than 18 cycles after its last cell on the old grid, and then
only that slot is lost. No scheduled cell is affected, because slot 0 after a
realignment carries none. Neither case counts as a missed scheduled slot: the
scheduled cell stays in its VOQ and leaves in the next slot its calendar gives
it. The misses that are counted (``TX_SCHED_MISS``) are slots whose plane is
down, not in the destination's receive mask, or out of link credit.

A link restart between S - 1 and S + 3 clears the plane's credit, and the
load stage then loads nothing. What happens next depends on the kind of the
refused cell:

* A credit cell is kept and sent in a later slot (see Credit packets below).
* A scheduled cell has been popped already, so it is dropped and its slot is
  counted in ``TX_SCHED_MISS``. The count is registered once more
  (``u_sched_refused``) because the load of one plane falls in the decision
  cycle of the next, and a miss of that decision must not merge with it. The
  scheduled sequence number is used, so the destination sees a gap.
* A control cell is not reported to rsf_crd, because ``spr_ctl_ready`` comes
  with the load. rsf_crd keeps offering it, and it leaves in a later slot
  with the same control sequence number, since that counter also moves only
  on a load.
* A keepalive stays due, because the keepalive timer and count also move
  only on a load, and a close cell stays owed.

Credit packets
   The selector keeps the packet in progress (VOQ, next sequence number,
   cells left) and one more packet that rsf_crd has already charged, which
   can come from the same VOQ. When no go is outstanding and no charged
   packet waits, it picks a VOQ that ``crd_voq_elig`` and
   ``ing_voq_nonempty`` mark, whose head is not scheduled and whose
   destination has an active plane in its receive mask. A VOQ granted in the
   cycle of the choice is left out, because its hint shows the charge one
   cycle later. These candidates are registered, and
   two pickers (``rsf_spr_pick``) choose among them, GC before BE. Each
   picker is a round robin over eight groups of eight VOQs (two destinations
   each) and a round robin inside every group, which keeps the carry chains
   of the arbiters short. The answer comes exactly ``RSF_GO_LAT`` cycles
   after ``spr_go_valid``, and an ok becomes the packet in progress or waits
   behind it. The hints can lag, so a refusal only costs the round trip. A
   credit cell takes the next slot of any plane that is active and in the
   destination's receive mask, and its number is ``crd_go_seq`` plus its
   index in the packet.

   A link restart between the decision and the load clears the plane's
   credit, so rsf_spr refuses a credit cell whose plane has no credit or is
   down at the load. It keeps the payload (``kept_data_q``) and flags, and
   the selector keeps the VOQ and number (``u_kept``). From the decision of
   that same cycle on, the kept cell takes the place of the packet's next
   cell, and no newer credit cell is taken until it has been loaded, which
   keeps the flow in sequence order for the receiver's loss rule. The load
   of one plane is in the decision cycle of the next, except from plane 3 to
   plane 0, so a refused cell usually leaves four cycles later on the next
   plane. The path of the kept cell is judged in the preparation cycle like
   that of the packet, from the third pipeline stage when the cell is not
   kept yet. A disable drops the kept cell.

   The VOQ in progress becomes eligible again once rsf_ing has reported the
   length of the packet behind its head (see `Look-ahead walk`_) and the
   credit covers it. Until then the BE picker would fill the gap of a GC
   VOQ with a whole BE packet, and one GC VOQ against one BE VOQ would get
   half the link. So the BE picker is held while any GC VOQ has
   ``crd_voq_more`` set, which rsf_crd keeps for a VOQ from the write of its
   go until the update that shows the end of its last charged packet, while
   the VOQ holds cells behind it. The mark clears early when the packet
   behind is known and its credit falls short. The update that makes the GC
   VOQ eligible keeps the mark, and the hold is registered with the
   candidates, so the GC VOQ is judged before any BE VOQ can take the slot.
   A granted GC go also sets the hold for one cycle until the mark shows.
   Other GC VOQs are not held, so two busy GC VOQs still alternate with no
   gap. For example, when a GC VOQ and a BE VOQ both hold twelve packets
   and have all the credit they need, the BE VOQ is charged only while the
   last GC packet is sent.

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

Close cells
   ``rsf_spr_close`` holds one owed bit per (plane, peer). When
   ``csr_plane_mask`` takes out a plane that is up, the bits of every enabled
   peer are set for it, and they are cleared when the plane goes down, comes
   back into the active mask, or the endpoint is disabled or quiet. In the
   preparation cycle of a plane that is up and not active, the lowest owed
   peer is registered, and the decision sends its close cell unless an
   urgent keepalive takes the slot. The cell travels down the pipeline as a
   control cell with a close flag, so it neither takes crd's control cell
   nor counts a control sequence number, and its bit is cleared at the load.

Transmitter
   The payload goes into a 544-bit shift register that shifts in every cycle,
   so it needs no hold multiplexer, and its spare bottom word covers the
   cycle of beat 1. Scheduled cells and keepalives are stamped from
   ``cal_time``, credit and control cells from the send time, a 24-bit
   counter in rsf_spr that runs from reset and is never loaded. Every beat
   is registered before the pins. Beat 0 therefore carries the stamp's high
   byte predicted one cycle ahead (bits 23:16 plus the carry out of bits
   15:0), and beat 1 takes bits 15:0 and the CRC-8 in the cycle beat 0 is on
   the wire. The prediction holds because no cell is loaded in the cycle the
   timebase jumps, and the send time never jumps. ``tx_free`` is high
   while the transmitter is idle or at beat 13 or later, so a load four
   cycles on never cuts a cell short. The CRC-16 of a control or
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
   rsf_rob, control cells go to rsf_crd with their stamp to rsf_rob, close
   cells go to rsf_rob alone, and keepalives go to the plane's state
   machine. A control cell waits until
   the output stage is free, so its stamp never overtakes a data cell that
   its plane delivered earlier. The output registers take the granted head
   in every cycle in which the stage is free, and only the valid flags say
   whether it counts, which keeps the arbiter off the enables of 576
   flip-flops. The filter takes its checks in the order of the interface
   description, so a control cell or keepalive with a bad CRC-16 counts as
   ``RX_CTL_CRC`` even when its address is wrong too.

   The receiver returns a link credit pulse for every cell that leaves the
   head. It also counts the cycles since its last beat. A link restart
   flushes the buffer, advertises both cells (two pulses) and starts the
   count again, and while the plane stays down each further ``KA_TIMEOUT``
   of silence advertises them once more. Without the new start, a plane that
   went down on a credit stall would advertise again a few cycles later,
   when its input timed out as well.

   After ``KA_PERIOD`` cycles of silence the plane is quiet, and a due
   keepalive then goes ahead of control and credit cells. Once a keepalive
   is due on a quiet plane, we hold the quiet flag until that keepalive is
   loaded. A control cell that arrives just before the free slot would
   otherwise put the keepalive back behind the other cells, and with
   scheduled cells in seven slots of eight it could then wait for thousands
   of cycles.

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

These figures predate the split of ``rsf_spr_credit`` and ``rsf_spr_mode``
out of the selector and the plane guard, and ``make synth`` has not been run
since.

Timing grid and calendar
------------------------

rsf_cal keeps the 48-bit timebase, the slot counters and the calendar. The
phase counts 0 to 17 and the slot 0 to 1,023, and both run from reset,
whether or not the block is enabled or locked. So the planes carry
keepalives, restart announcements, control cells and credit cells as soon
as ``CTRL.ENABLE`` is set, and only scheduled cells wait for the lock. Plane
p starts its slots at phase 4p on whatever grid the counters show, and the
first pulse after reset moves that grid to the pulse. For example, an
endpoint enabled 3,000 cycles after reset, with the next pulse 9,000 cycles
later, sends its announcements on the free-running grid and then moves to
the pulse's grid, which costs at most one slot per plane.

A pulse edge leaves the synchronizer and edge detector, and rsf_cal acts on
it exactly ``RealignLead`` (5) cycles later. The edge is judged at once
against the grid position it will meet then, so we know five cycles ahead
whether it will move the counters or load or step the timebase, and we warn
rsf_spr with ``cal_realign`` for those five cycles. An armed load on the grid
is the exception, because it waits for the last cycle of the superframe, so
its warning ends with the load and lasts four to six cycles. A slot decision
is loaded four cycles after it is made, so a decision taken before the
warning is loaded on the old grid and one taken after it on the new grid.
Because of the lead, the boundary a pulse makes comes 8 or 9 cycles after
the pin rises rather than 3 or 4. A second edge while one waits to act is
ignored, which only matters for a pin that toggles faster than the 3-cycle
minimum high time allows.

What a pulse does depends on the lock and on the arm, as below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Pulse, seen when it acts
     - Effect
   * - Armed with ``TB_CTRL.ARM``, locked, within one cycle of the boundary
     - The counters stay, and the timebase takes ``TB_LOAD`` at the expected
       boundary
   * - Armed with ``TB_CTRL.ARM``, otherwise
     - The timebase takes ``TB_LOAD`` at the boundary the pulse makes, the
       lock is set, and the counters restart unless they are already at the
       end of a superframe
   * - Not locked, not armed
     - The counters restart, the timebase runs on
   * - Locked, within one cycle of the boundary
     - Nothing moves
   * - Locked, further off
     - The counters restart and the timebase steps to the nearest nominal
       boundary value, ``PULSE_OFFGRID`` is raised
   * - No pulse in a superframe
     - ``PULSE_MISSING`` is raised and the counters run on

The calendar entry of each plane's next slot is read one slot ahead, plane
p in phase 4p - 1, so plane 0 reads two slots ahead. A realignment clears
every entry register and reads plane 0's slot 1 in the realigning cycle, so
slot 0 after it carries no scheduled cell on any plane. The swap of banks,
the sweep that clears both banks after reset and the APB access to the
shadow bank are described in the interface specification.

The banks, the sweep, the look-ahead reads and the APB port sit in
``rsf_cal_table``, and ``rsf_cal`` keeps the pulse logic, the counters and
the timebase. No look-ahead read is issued before the sweep ends, and an
entry register only takes the RAM output in the cycle after a read was
issued. A pulse during the sweep therefore empties the entries and leaves
them empty, rather than loading whatever the RAM output held and reporting
it as a parity error. The parity flag of an entry goes to ``cal_chk`` through
a flop, one cycle after the read data, because the read data of the SRAM
macro arrives late in the cycle.

Register block
--------------

rsf_csr decodes the APB address in the setup phase and registers the read
data, so every access outside the calendar completes without wait states.
``rsf_csr_cfg`` holds the configuration registers, the shadow and active
mode copies and the two arms, ``rsf_csr_irq`` the interrupt status and
enable, and ``rsf_csr_cnt`` the counters. A counter write loads the written
value, and an event in the same cycle is added to it, so software can both
clear and preset a counter. ``INT_STATUS.LOCKED`` is set by every timebase
load that is taken (``cal_tb_loaded``), not only by the first one that
raises ``STATUS.LOCKED``, so software sees each armed load complete.

Reassembly
----------

rsf_rsm turns the released credit cells back into packets and drives the
host egress port. A credit packet is delivered whole and without a break
from another credit packet, and the scheduled cells that ``rsf_rsm_sched``
takes from rsf_rob cut in between its beats at their exact cycles. The unit
is split into these modules.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Job
   * - ``rsf_rsm``
     - Connects the parts, collects drop events and checker flags
   * - ``rsf_rsm_stream``
     - Stream table with one word per window, and the drop rules of the
       credit classes
   * - ``rsf_rsm_queue``
     - Queue of eight complete packets, and the 512-word link RAM under SECDED
   * - ``rsf_rsm_check``
     - Check walk, and the read port of the resequencing memory
   * - ``rsf_rsm_fetch``
     - Delivery walk into the output slots, and the walk that frees a dropped
       packet
   * - ``rsf_rsm_out``
     - Two output slots, the beats and the output register
   * - ``rsf_rsm_sched``
     - Scheduled cells

Stream table
~~~~~~~~~~~~

Every window has a word in an ``rsf_preg`` with its mode (idle, packet or
discard), epoch, the length given by the SOP cell, the number of cells seen
and the addresses of the first and the last cell. One descriptor is taken per
cycle. A cell that extends the open packet is chained behind the last one by
writing its address into the link RAM word of the cell before it. When the
EOP completes the packet, the packet joins the queue with the address of its
first cell and its cell count. A packet that a gap, a flush, a wrong length or
a missing SOP ends goes into the queue as a drop, so its cells are freed in
order with the others. A SOP that cuts an open packet short is taken twice:
the first pass drops the open packet and the second starts the new one, so
one descriptor never pushes two entries.

Check before delivery
~~~~~~~~~~~~~~~~~~~~~

An uncorrectable error in cell payload drops the whole packet, counted once
as ``RSM_UNCORR``, and the host must never see a part of it. The SECDED
result of a cell is only known when the cell is read, so every cell of a
packet of two or more cells is read once before the first beat goes out.

The check walk in ``rsf_rsm_check`` takes the next packet from the queue
while the fetch engine delivers the one before it. It follows the chain at
one cell every two cycles (a link read, then the next address) and reads
each cell from the resequencing memory. Only ``rob_rd_uncorr`` of the answer
is kept. Once the last read is back, the packet is held with its verdict
until the fetch engine takes it. A clean packet is walked a second time and
read into the output slots. A packet with a bad cell is walked only to free
its cells, and ``RSM_UNCORR`` counts it in the cycle that walk starts. A
packet of one cell and a packet that is already a drop skip the check,
because a slot holds the whole cell before its first beat and drops a bad
single cell itself.

Both walks share the link RAM and the read port of the resequencing memory.
The delivery walk goes first on both. On the link RAM an append from the
stream table comes next and the check walk last, so the check never holds up
the descriptors and with them the releases of rsf_rob. A read that
waits keeps the port until rsf_rob takes it. The words come back in the
order they were asked for, so a queue of four tags tells the words for the
slots from those for the check. In both walks the next address goes from
the link RAM through the SECDED decoder straight into the walk register,
which is what lets a walk advance every second cycle.

The costs of the check are these. The port figures come from
``rsm_credit`` with the host and the read port always ready and a descriptor
offered in every cycle, against the same testbench on the unit before the
check was added. Descriptors that come that fast keep the check walk off the
link RAM, so the figures are the worst case for the check.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cost
     - Figure
   * - Latency
     - A packet of N cells that finds the port idle waits 2N + 2 cycles
       longer for its first read into a slot when no append takes the link
       RAM, 66 cycles for 32 cells. Behind
       a packet in delivery the check is hidden, because the port needs 4N
       cycles for N cells.
   * - Port use, beats per cycle, packets of 1, 4, 12 and 32 cells
     - 0.811, 0.901, 0.984, 0.984 (before: 0.812, 0.951, 0.985, 0.995)
   * - Read port
     - Every cell of a packet of two or more cells is read twice, so at a
       full port rsf_rsm asks for a read in up to half of all cycles instead
       of a quarter. rsf_rob serves these reads after its scheduled reads and
       cell writes.
   * - Area
     - 525 cells in ``rsf_rsm_check`` and 95 more flip-flops in the unit
       (7,083 against 6,988). The unit as a whole maps to 33,083 cells
       against 33,428 before, because the split also changed how the logic
       around the old fetch engine was optimized. Both figures come from
       Yosys on rsf_rsm alone with the flow of ``make synth``
       (``RSF_TOP=rsf_rsm`` and a file list of ``rtl/lib.f`` and
       ``rtl/rsm``), with the link RAM as its macro. They were taken before
       appends were put ahead of the check walk, a change of a few gates.

We also looked at checking each cell as it is released into the stream
table, which spreads the reads evenly over time. The verdict of the EOP cell
then arrives two or more cycles after its descriptor has been decided, so
the push of the packet would have to wait for it, and the descriptor path
would need a skid buffer for the cycles in which rsf_rob holds a read off.

A word that goes bad between its check read and its delivery read is still
caught in the slots. A bad first cell drops the packet, and a bad later cell
ends it with an abort beat (``tlast``, ``tkeep`` zero and
``m_axis_tuser[2]``) and counts ``RSM_UNCORR``. Only an upset in the time
between the two reads of a cell, at most about two packet delivery times,
can cut a packet this way.

Link RAM errors
~~~~~~~~~~~~~~~

A link word with an uncorrectable error, or a decoded address above the
512 cells, cannot be followed. It raises the ECC2 checker of rsf_rsm in the
cycle after it leaves the macro, and both walks stop in their error state.
A single-bit error is corrected and reported as ECC1.

Output slots
~~~~~~~~~~~~

Two slots hold one cell each. A slot is reserved when its read is issued and
filled when the word comes back, and the head slot is cut into up to four
beats with ``tkeep`` from the size of the last cell. The output register
takes a scheduled beat ahead of a packet beat, holds a beat the host has not
taken, and is emptied at once by ``sm_kill``. After a kill the slots keep
draining with the port off, which lets rsf_rob free its memory and answer
syncs while the endpoint is silent. The walk that frees a dropped
packet starts only when both slots are empty, so the frees of a window reach
rsf_rob in order.

Safety mechanisms
-----------------

Every control and configuration register is meant to be an instance of
``rsf_preg``, which stores the parity of its next value and checks the current
value against it every cycle. Every FSM uses the 9-bit Hamming-distance-3
codes in an ``rsf_preg``, and its default branch is an error state that holds
the FSM's critical outputs inactive until reset. RAM words carry SECDED or
parity. Sequence comparators and timestamp adders are ``rsf_seqcmp_chk`` and
``rsf_tsadd_chk``, which take constant test vectors through a multiplexer in
idle cycles when rsf_sm requests a test. The latent-fault input corrupts every
checksum generator, so that each checker can be seen to fire at power-up. The
scheme follows "Structural, scalable and flexible methodology for the
application of digital security mechanisms in critical functional safety
systems" (sections "Finite State Machine Failure Detection" and "Detection of
latent failures"). The duplicated release compare of scheduled cells follows
"Design Diversity for Concurrent Error Detection in Sequential Logic
Circuits".

Each unit drives seven checker flags (``RSF_CHK_*`` in ``rsf_drop.vh``).
rsf_sm ORs every flag into its sticky bit of ``FAULT_STATUS`` and, for the
classes in ``RSF_CHK_FAULT_MASK`` (parity, FSM, test vector, release compare
and ECC2), sets ``fault`` in the next cycle from the raw flag, not from the
sticky bit. A flag that is combinational on the flop it checks therefore
raises ``fault`` one cycle after the flip, and a flag that is registered first
raises it after two. The table gives the latency that follows from the RTL.
Measured figures are in the README (``top_fault_campaign`` and
``top_ram_fault``).

.. list-table:: Checkers
   :header-rows: 1
   :widths: 20 26 14 8 32

   * - Checker
     - Where
     - Class
     - Fault
     - Latency to ``fault``
   * - Parity register
     - Every ``rsf_preg``, in every unit and in rsf_sm itself
     - ``PARITY``
     - yes
     - 1 cycle after the flip
   * - FSM code
     - Unit state of rsf_ing and rsf_crd, plane health, control-cell
       transmitter, resequencer flush, reassembly fetch
     - ``FSM`` (a single flip also sets ``PARITY``)
     - yes
     - 1 cycle after the state leaves the code
   * - SECDED, single error
     - Every SECDED word
     - ``ECC1``
     - no
     - Corrected and counted in ``ECC_CORR``
   * - SECDED, double error in a control RAM
     - Link RAM (rsf_ing), source and destination tables and both lane
       tables (rsf_crd), window table, credit copy, reorder table and
       metadata (rsf_rob), link RAM (rsf_rsm, also sets ``PARITY``)
     - ``ECC2``
     - yes
     - 2 cycles after the word leaves the macro
   * - SECDED, double error in cell payload
     - Cell buffer (rsf_ing), resequencing memory (rsf_rob)
     - none
     - no
     - The packet is dropped and counted (``ING_UNCORR``, ``RSM_UNCORR``)
   * - Word parity
     - VOQ table (rsf_ing), release list links (rsf_rob), scheduled
       sequence table (rsf_spr), scheduled stream table (rsf_rsm)
     - ``PARITY``
     - yes
     - 1 or 2 cycles after the word is read
   * - Calendar entry parity
     - Calendar (rsf_cal)
     - ``ECC1``
     - no
     - The slot stays empty. An unwritten word can read back with either
       parity, so this is not a fault.
   * - CRC-8
     - Cell header, plane receivers (rsf_spr)
     - ``CRC``
     - no
     - Dropped and counted (``RX_HDR_CRC``), ``LINK_CRC`` interrupt
   * - CRC-16
     - Control and keepalive payload, plane receivers (rsf_spr)
     - ``CRC``
     - no
     - Dropped and counted (``RX_CTL_CRC``), ``LINK_CRC`` interrupt
   * - Sequence comparator
     - ``rsf_seqcmp_chk`` in rsf_crd, rsf_rob and rsf_rsm
     - ``TVEC``
     - yes
     - 2 cycles after the test cycle that fails
   * - Sequence check at release
     - The sequence number read back from the metadata against the one
       released (rsf_rob)
     - ``PARITY``
     - yes
     - 1 cycle after the release
   * - Timestamp adder
     - ``rsf_tsadd_chk`` in the loss rule and the release queues of
       rsf_rob, and in rsf_rsm
     - ``TVEC``
     - yes
     - 2 cycles after the test cycle that fails
   * - Release-compare diversity
     - Timebase equality against the countdown at each release queue head
       (rsf_rob)
     - ``RELCMP``
     - yes
     - 2 cycles after the compares disagree. The cell is dropped and
       counted (``SCHED_MISMATCH``).
   * - Test vectors
     - One request every ``TV_PERIOD`` cycles (default 1,024, 0 stops
       them) to every checked comparator and adder, applied in its next idle
       cycle
     - ``TVEC``
     - yes
     - One vector per request, so a pass of the 16 vectors takes 16
       periods. A stuck-at fault is found at the first vector that exposes
       it.
   * - Latent-fault input
     - ``latent_fault`` is registered in rsf_sm and inverts the stored
       parity of every ``rsf_preg``, check bit 0 of every SECDED and CRC
       generator, and the expected value of every test vector
     - ``PARITY``, ``ECC1``, ``CRC``, ``TVEC``
     - yes
     - 3 cycles after the input rises for a register written every cycle.
       Other registers fire at their next write, test vectors at the next
       test.

When the fail-silent bit is set (the default), ``fault`` also forces the plane
transmitters and both host ports inactive.

Not every flop is covered by these checkers. The register audit in
``doc/register_audit.rst``, which ``make audit`` regenerates from the
elaborated RTL, lists every flop outside an ``rsf_preg``, an FSM code or a
checker with its reason, and fails on any that no rule explains. The data path
(cell and beat buffers, output registers) carries no parity, so a flip there
is not detected. The audit lists those flops as unprotected with their
reasons.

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

Credit unit
-----------

rsf_crd keeps the state of both roles in small tables, one word per peer on
each side (the flow words of its four classes on the source side, its four
windows on the destination side), and serves each side with its own
pipeline that handles one entry per cycle. Only a few
bits per entry live in flops, where an arbiter or a hint output needs them for
every entry at once: the eligible hint, the more-behind mark and the
fresh-head bit of each VOQ, and for each window whether it sits in the
scheduler's active list or waits for a sync retry. The message block sits
between the two pipelines and rsf_spr. It queues the lanes of received
control cells for both pipelines and builds outgoing cells from two lane
tables that the pipelines keep up to date. The endpoint state (disabled,
quiet, running) and the merge of the checker flags into ``crd_chk`` are
``rsf_crd_ctl``, so rsf_crd itself only connects its five parts, and each
part is laid out on its own.

Tables
~~~~~~

Every table is built from ``rsf_ram_2p`` blocks with a Hsiao SECDED check
byte per word. Both tables have 16 words, one per peer. Each of the four
flow words of a source word sits in its own RAM with its own check byte, so
the 16 x 4 x 55 bits are the same as one word per flow. A destination word
holds four windows, and each window is kept in two RAMs of its own (grant
and request part), so the destination side has eight RAMs of 16 words. Both
lane tables are split the same way into four RAMs of 16 lanes.
A pipeline reads on port A and writes on port B, and a lane table is written
by its pipeline on port A and read by the message block on port B.
We chose SECDED rather than parity because a word holds sequence numbers and
credit that must not be lost to a single upset, and because a parity bit
would miss the double-bit errors that have to raise ``fault``.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Table
     - Data bits
     - Fields, low bits first
   * - Peer (source)
     - 4 x 55
     - Four flow words, class 0 lowest, each with ``limit``, ``next_seq``,
       epoch, synced, backlog, head length, head scheduled, packet in
       progress, length of the packet behind, charged ahead
   * - Window grant (destination)
     - 48
     - ``limit``, ``freed``, applied epoch, synced, deficit (signed, 10 bits),
       rob epoch, cells granted since the last queued control cell (3 bits),
       resync, resync epoch
   * - Window request (destination)
     - 41
     - ``next_seq``, backlog, ``pkt_end``, sync parked, parked epoch,
       epoch kept
   * - Request lanes
     - 41
     - credit class, sync, epoch, backlog, ``next_seq``, ``pkt_end``
   * - Grant lanes
     - 17
     - valid, resync, epoch, ``limit``

All eight destination RAMs share one address and are read and written
together, so the destination pipeline sees one word of four 89-bit windows,
class 0 lowest. The rob epoch is our own
count of the syncs sent to rob for the window. It is what ``crd_sync_epoch``
carries and what a free must match, and it is not the protocol epoch that the
source chooses.

After reset, and again when the endpoint is disabled, a scan walks all 64
flows and all 64 windows, one per cycle. After reset it writes zero words and no word is
checked until it is done. After a disable it unsyncs every entry and keeps
the VOQ fields. A flow whose packet was started or charged has its fresh bit
clear until rsf_ing has flushed that packet and names the next head
(`Flushes`_). The scan takes 64 cycles and VOQ updates wait for it in a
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
       register, corrected. The index is compared with those of the words
       in s2, s3 and the newest written word, and the matches are
       registered for s2.
   * - s2
     - The word is replaced by the newest of the three words still in s3 or
       just written, if one has the same index, and the new word is
       computed. Credit accounting, syncs, triggers and the go answer are
       registered here.
   * - s3
     - The new word is encoded and written, its lane goes to the lane table,
       and the window update to rob leaves from these flops.

Both pipelines take their scans and the four steps of a peer unsync from one
shared block, ``rsf_crd_feed``. Both arbiters take all four lanes of a
control cell in one slot, because they all land in the same peer word. The
request stages, the refresh counter and the table stage (read, SECDED check,
word register, forwarding and write-back) are ``rsf_crd_table`` in both
pipelines, with the peer word split over four RAMs on the source side and
eight on the destination side, and each lane table is built from
``rsf_crd_lanes``. Each pipeline has its own arbiter (``rsf_crd_src_arb``,
``rsf_crd_dst_arb``).

On the source side the flow rules of s2 are ``rsf_crd_src_flow``, one copy
per class working on its own quarter of the peer word. A control cell hits
all four copies, each with its own grant lane. Any other request hits only
the copy of its class, and the other three pass their quarters through
unchanged. The go answer is taken from the copy of the go's class. Every
write-back passes all four flows through ``rsf_crd_src_out``, which derives
their eligible hints, more-behind marks, stuck marks and request lanes as a
refresh would, and raises at most one trigger for the peer.

The destination side works the same way. The window rules of s2 are
``rsf_crd_dst_word``, one copy per class on its own quarter. A control cell
hits all four copies, each with its own request lane, and any other request
hits only the copy of its class. The grant decision and the credit space
work on the window of the request's class. Only one sync to rob can be open,
so when several lanes of one cell would apply a sync, the lowest class
applies it and the others park theirs for a retry, as they would behind an
open sync.

A pass of a control cell can change up to four windows, while rob takes one
window update per cycle and the scheduler one push. ``rsf_crd_dst_out``
therefore queues what leaves the written word. Window updates wait in an
8-entry queue, one entry per written word, and leave one window per cycle,
oldest first. With the queue empty the first window goes out straight from
the write-back flops. The grant lane of a window is written to its lane table
as the window's update leaves, and a sync to rob leaves in the same cycle as
the update of its window, so a control cell never carries a limit that rob
has not seen, and rob never sees a sync ahead of an older update. A window
whose lane changed but whose ``limit``, ``next_seq`` and synced flag did not
uses an entry too, but sends no update to rob. Pushes of a control cell set
a flag per window and go to the scheduler in cycles that no visit or other
push uses. Resync events are counted out one per cycle.

The go charges the whole packet, so ``next_seq`` in the flow word is
already the packet end while its cells are still being sent. The flow word
therefore has a packet-in-progress bit, set by the go and cleared by the
first VOQ update that shows a new head packet or an empty queue. A flow that
loses its sync while the bit is set keeps its epoch, ignores grants and sends
no request until the bit clears, and only then moves to the next epoch and
asks for a sync. This way the sync request never overtakes cells that were
sent under the old epoch.

A window that loses its peer keeps the epoch it applied and marks it kept.
Its last grant may still be on its way to the source, so a copy of the same
sync request arriving later is answered with ``gnt_resync`` instead of
syncing the window again at ``limit = next_seq``. The source moves to a new
epoch on that resync, and the old grant no longer matches. A restart
announcement clears the kept mark, because the restarted peer ignores
everything of its previous life.

A request therefore always sees the result of the request before it, even on
the same entry in the next cycle, and a go is answered exactly four cycles
after ``spr_go_valid``. The sequence comparisons of s2 and s3 go through
``rsf_seqcmp_chk``. The refresh takes only every fourth idle slot, because
the checked comparators run their test vectors in the empty ones.

.. list-table:: Requests of the source pipeline, in priority order
   :header-rows: 1
   :widths: 25 75

   * - Request
     - Work on the peer word
   * - Packet go
     - Start the head packet if the flow is synced, its head is fresh,
       ``limit - next_seq`` covers it and the VOQ's bit of
       ``crd_voq_flush_wait`` is clear, and advance ``next_seq`` by its length
   * - Scan after reset
     - Write a zero word, once for each of the four flows of a peer
   * - VOQ update
     - Record backlog and head, set the fresh bit on ``head_new``, clear the
       VOQ's bit of ``crd_voq_flush_wait`` on ``ing_voq_upd_flush_sop``.
       Takes turns with control cells, and goes first once 8 updates wait.
   * - Scan after disable
     - Unsync the flow
   * - Peer restart or loss
     - Unsync the flow and advance its epoch, four flows per peer
   * - Control cell
     - Apply each valid grant lane to its flow, a grant or a resync of the
       flow's epoch, all four in one slot. A resync also moves an unsynced
       flow to its next epoch.
   * - Refresh
     - Rewrite the word with the lanes and eligible hints of its four flows,
       one peer in every fourth idle cycle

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
     - Unsync the window, four windows per peer. After a loss the window
       keeps its epoch, after a restart it forgets it.
   * - Control cell
     - Apply each valid request lane to its window by the rules of the
       interface specification, "Sync epochs", all four in one slot
   * - Reclaim scan
     - Resync idle windows, one per cycle over all 64
   * - Scheduler visit
     - Make at most one grant, of one or more units
   * - Refresh
     - Rewrite the word and its lane, and put a window with demand back in
       the active list, one window in every fourth idle cycle

Accesses per cycle
~~~~~~~~~~~~~~~~~~

The planes bring at most four cells per 18 cycles into the endpoint, control
and data together. On the destination side a control cell costs one slot
whatever the number of its request lanes, and a data cell causes at most one
free later on. In the worst case the requests that cannot wait are:

.. list-table:: Destination pipeline demand, worst case
   :header-rows: 1
   :widths: 30 30 20 20

   * - Request
     - Rate
     - Slots per cycle
     - Window updates per cycle
   * - Control cell
     - 4 per 18 cycles (the planes carry nothing else)
     - 0.22
     - up to 0.89
   * - Free
     - 4 per 18 cycles (one per data cell)
     - 0.22
     - 0
   * - Total
     -
     - 0.44
     - 0.89

The two rows cannot both be at their rate, because control and data cells
share the planes, so the table is asked for at most 0.44 requests per cycle.
Scheduler visits, sync retries, unsyncs and scans use the slots that are
left. The tighter limit is the window update port, which a control cell with
four changed windows keeps busy for four cycles. A request that can change
what rob sees (control cell, visit, retry, unsync, reclaim or the scan after
a disable) starts only while the update queue has room for it and for every
such request already in s0 to s3. Control cells come before visits, so at
the full rate they take up to 16 of every 18 update cycles and visits the
rest. A waiting control cell waits at most for one queue entry to drain (up
to four cycles) and for one free, so the control receive queue (4 entries)
does not fill at the rate the links allow. Window updates and syncs
reach rob a few cycles after the write in that case, which is safe because
a source can use a new limit only after its grant has crossed the fabric.

The source table serves one request per cycle, and a control cell costs it
one slot whatever the number of its grant lanes. In the worst case the
requests that cannot wait are:

.. list-table:: Source pipeline demand, worst case
   :header-rows: 1
   :widths: 40 30 30

   * - Request
     - Rate
     - Per cycle
   * - Packet go
     - one per 5 cycles
     - 0.20
   * - VOQ update of a pop
     - 4 per 18 cycles
     - 0.22
   * - VOQ update of an append
     - one per 4 cycles (one-cell packets at the host rate)
     - 0.25
   * - Control cell
     - 4 per 18 cycles (the planes carry nothing else)
     - 0.22
   * - Total
     -
     - 0.89

So the rule is that the go, pops, appends and control cells together ask for
at most 0.89 requests per cycle, and the slots left over (about 2 in 18)
go to flush steps, scans, peer unsyncs and the refresh. Scans and unsyncs
are events, not a rate. A scan takes 64 slots and a peer unsync four, and
the queues ride them out as they did before.

The go is served first. VOQ updates wait in a 16-entry queue and take turns
with control cells, so while both wait each gets every other slot that the
go leaves. Updates go ahead of control cells only once 8 wait, and only pops
and appends that outrun their turns get the queue that far. Below that level
a waiting control cell is taken within three cycles (one slot to a go, one
to an update), unless a scan or a peer unsync comes first. The control
receive queue (4 entries) therefore never fills from the source side at the
rate the links allow.

Flush steps can wait, and they would otherwise come every other cycle for
hundreds of cells, which the 0.11 left over cannot carry. We keep the hold
for them: rsf_ing makes a step only while ``crd_upd_ready`` is high, and we
register it from a cycle in which no control cell waits and at most one
update is queued. Steps are two cycles apart, so at most two more reach the
queue after it falls, and the walk never fills more than three of its 16
entries. For example, a walk over 800 cells of a lost peer, while fifteen
peers each send a control cell every 100 to 300 cycles and a packet is being
sent, takes about twice as long as it would alone.

Grant scheduler
~~~~~~~~~~~~~~~

Windows with demand wait in one of two FIFOs of window indices, GC before BE,
and a flag per window keeps each window in at most one of them. A window is
put in when a request lane changes its demand, when a sync or a free leaves
it with demand, and by the refresh scan. A visit that leaves demand puts the
window back at the tail, so a window that is blocked by its window bound or
by credit space goes round and round. The push leaves a flop one cycle after
s2, because the list write behind it does not fit in the compute cycle.
After such a blocked GC visit one BE window is visited, so a stuck GC window
cannot stop the BE tier.

A disable clears every flag at once, while both FIFOs are popped one entry a
cycle for as long as the endpoint is disabled or quiet, so a short disable
leaves no stale entry for the next life to add to. The quiet period is far
longer than the 64 cycles of a full drain, and nothing is put in before it
ends.

The grant decision is ``rsf_crd_grant``, with the rules of the interface
specification. A visit makes either a completion grant or one extra grant of
as many 4-cell units as the smallest of its bounds allows (deficit, queue,
window, credit space and tokens). Each bound is already a whole number of
units, so the grant is their minimum, found by four 7-bit compares in s2. The grant
lane carries the absolute ``limit``, so a grant of 16 cells costs the same
control cell as one of 4. We keep the backlog itself in the window word and
compare it with ``limit - next_seq``, because the queue end ``next_seq +
backlog`` can lie 4,095 cells ahead and a modular compare would read the
far half as behind.

Deficit round robin needs the turn of a window to last until its deficit is
spent. With the token bucket as the bottleneck, a visit often finds fewer
tokens than its deficit allows, and if the window then went to the tail,
every backlogged window would get one unit per round whatever its quantum.
So such a visit asks to keep the turn. The scheduler then holds the window
in a turn register instead of the list, visits only that window in its tier
(and nothing of BE while the holder is GC) until the visit comes back
without the request, and marks those visits as continuing, so that
``rsf_crd_grant`` adds no quantum to them. A turn also continues after a
completion grant that leaves demand and a unit of deficit. A GC window may
take the turn from a BE holder, which goes back to the tail of its list.

A visit learns in s2 whether it may hold the turn. The scheduler works out
the holder of the next cycle from its register and the push flop and
answers ``turn_free`` for the window in s2. A visit that may not hold the
turn and finds no tokens leaves its deficit as it was, so it takes no
quantum for a turn it did not get. Pushes of a window picked in the last
three cycles come from requests that its visit has already seen, so the
scheduler drops them. Otherwise a free that lands during the visit would
put the window back in the list, the request to keep the turn would be
lost, and the next visit would add the quantum a second time.

As an example, take two backlogged GC windows with quanta of 16 and 4 cells
and tokens that arrive one unit at a time. The first window holds the turn
for four units and the second for one, so they get 80% and 20% of the
cells.

The reserved space lives in ``rsf_crd_space`` as one register, changed only
in s2: a grant adds to it,
and a free, a sync or a drop takes the window's ``limit - freed`` out. A
disable is a drop of every window. The scan after it takes each window's
reservation out as it unsyncs the word, so the register matches the sum over
the windows in every cycle, and requests still in the pipeline when the
endpoint is disabled are charged and released like any other. Frees that rob
reports during the disable or the scan are dropped before the free queue.
The scan takes every slot for 64 cycles and outlives the disable when the
endpoint is enabled again soon, while rob goes on releasing a free every few
cycles, so the 4-entry queue would otherwise overflow. Nothing is lost,
because the scan returns each window's whole reservation and moves the window
to a new rob epoch, so a later free of the old epoch would be ignored. A sync
moves the old reservation into a hold register that stays charged until rob
answers, and ``rob_drain_cells`` takes over from there. The space left for a
grant is ``512 - SCHED_PART`` less the reserved space, the hold and the
draining cells. The answer and ``rob_drain_cells`` are registered together
on the way in, so the hold is released in the same cycle in which the
draining count that replaces it is used. The token bucket likewise takes a
grant out one cycle after s2 and holds it back from the tokens offered until
then, so a visit in the next cycle never spends it again.

Message block
~~~~~~~~~~~~~

The receive side is ``rsf_crd_rx``. A received control cell is checked
against the newest control sequence of its peer, and an accepted one is
reported as a peer mask update and put in a
4-cell lane queue. A cell leaves the queue when both pipelines have taken its
valid lanes, at one lane per cycle each. Outgoing cells are one pending bit
per peer, picked round robin once 32 cycles have passed since that peer's
last cell. The picked peer's four lanes are read from both lane tables in
four cycles, and the cell is offered to rsf_spr until it takes it.

Every refresh tick (``REFRESH - 63`` cycles) and the end of the quiet period
mark every enabled peer as owed a refresh. Owed peers are picked before the
others, round robin under a pointer of their own, and a peer stays owed
until a cell picked for it as owed is taken. While the peer of the offer is
owed, ``crd_ctl_refresh`` is high and rsf_spr sends the cell in the next
slot of its plane instead of letting data pass it seven times. Cells queued
by grants, syncs, mask changes and the like still give way to data.

We need the flag because a control cell offered on one plane under full
load otherwise waits for eight slots of that plane, about 145 cycles. With
fifteen peers picked in turn, each one then got a cell only every 2,170
cycles or so, and peers with ``REFRESH`` 400 counted us lost. With the
flag an owed cell costs about 18 cycles, so fifteen owed peers are served
in about 280 cycles. For example, with 16 endpoints and ``REFRESH`` 320
under full load (``crd_refresh_load``), every peer gets a cell at least
every 292 cycles.

Only a cell picked as owed pays the refresh, because of the cell that is
already in hand when the tick comes. It goes first once its peer is owed,
but if it paid, that peer would drop out of the owed order and its next
refresh could come a whole round of owed cells late. The peer instead gets
one more cell in its usual place. The
offer names one plane, and rsf_spr loads a control cell only on a plane in
the peer's receive mask that has a link credit. So when the offered plane
goes down, leaves the peer's receive mask or its transmitter waits for a
link credit (``spr_tx_credit_wait``, set after 64 cycles without one), we
move the offer to the planes that are active and in that mask, or to every
active plane when the mask shares none, leaving out waiting planes while any
other is left. The pick leaves waiting planes out of the rotation in the same
way. Announcements follow the same rule. For example, when the link from
plane 3 to endpoint 2 dies, endpoint 2 drops plane 3 from its receive mask,
and a cell to endpoint 2 that was offered on plane 3 moves to planes 0 to 2.
When instead our own transmit link to plane 3 dies, the plane stays active
for up to ``KA_TIMEOUT``, and a cell offered on it moves to planes 0 to 2
about 64 cycles after the last credit. Without the move every other control
cell of this endpoint would wait behind it for that long.

The per-peer state is a small set of flops: the newest control sequence, the
known and restarting bits, the receive mask, a 3-bit silence count, a 4-bit
hold-off count and a 6-bit spacing count. The silence and hold-off counts
advance on shared ticks (every ``REFRESH - 63`` cycles and every sixteenth of
``QUIET``), so there is one wide timer for all peers instead of one per peer.
A peer is lost after six silent refresh ticks. The first announcement of a
restart unsyncs the peer's windows and flows, and so does every
announcement from a peer that is lost, since it may have restarted again
while silent.

Each peer has a 2-bit count of announcements still owed. The start of the
quiet period sets every count to two, and an announcement taken during the
quiet period clears its peer's count. A peer that was not enabled at any
round start therefore ends the quiet period with two owed. While the count
is non-zero and the peer is enabled, a pick of that peer makes an
announcement instead of reading the lanes, and the count steps down when it
is taken. Such an announcement does not pay a refresh that is owed. After a change between normal
cells and announcements from a peer, cells of the other kind are dropped
until nine hold-off ticks have passed, which is at least half and at most
9/16 of ``QUIET``.

Size
~~~~

``make synth RSF_TOP=rsf_crd`` gives the figures below for the credit unit
alone, with the tables on nine 64x32 two-port macros. Cells are counted after
fanout repair, and the buffers that the repair places outside the units are
in the row of rsf_crd itself.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Part
     - Cells
     - Flip-flops
     - Worst setup slack (slow corner)
   * - rsf_crd (own logic and repair buffers)
     - 1,757
     - 0
     - -4.1 ns (checker flags to ``crd_chk``)
   * - rsf_crd_msg
     - 11,195
     - 1,986
     - -6.9 ns
   * - rsf_crd_dst (5 macros)
     - 8,962
     - 933
     - -1.3 ns
   * - rsf_crd_src (4 macros)
     - 8,009
     - 1,091
     - 2.0 ns
   * - rsf_crd_sched
     - 6,276
     - 1,053
     - -0.5 ns
   * - Whole unit
     - 36,343
     - 5,090
     - -6.9 ns

The slack was -10.8 ns before the forwarding matches moved to s1 and the
scheduler push, the token spend and rob's answer and draining count were
registered. The worst path now runs from ``spr_ctl_rx_src`` through the
control sequence check of ``rsf_crd_rx`` into the newest sequence of the
peer. It starts with the 30% input delay of the constraints, and cutting it
would take a register of the whole 496-bit control cell. The figure of that
path moved between -3.3 and -6.9 ns over four runs with no change to the
message block, because it depends on where the repair places its buffers.
The checker flags leave rsf_crd without a flop, so the checked comparators
and parity trees of the pipelines end at the output delay of ``crd_chk``.
