======================================
Ralstonite-FAB interface specification
======================================

Ralstonite-FAB connects one host card to a cell fabric of up to 16 endpoints
and four switch planes. Host packets enter on a 128-bit AXI4-Stream port, are
cut into 64-byte cells, queued per destination and class in 64 virtual output
queues, and sprayed over the active planes. The destination puts the cells
back in order, reassembles the packets and delivers them on its own 128-bit
AXI4-Stream port. Guaranteed-credit (GC) and best-effort (BE) classes are
lossless and run a credit loop per flow. A class in scheduled mode is sent in
calendar slots and leaves the destination exactly D cycles after it was
stamped.

Everything here is seen at the ports of ``rsf_top`` and at the APB registers.
The block has one clock (``clk``, 64 MHz) and one asynchronous active-low
reset (``rst_n``).

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - 64 MHz clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, deasserted through a two-flop synchronizer
   * - ``s_axis_tdata``
     - in
     - 128
     - Host ingress data, byte 0 of the beat at bits 7:0
   * - ``s_axis_tkeep``
     - in
     - 16
     - Byte enables
   * - ``s_axis_tlast``
     - in
     - 1
     - Last beat of a packet
   * - ``s_axis_tdest``
     - in
     - 4
     - Destination endpoint
   * - ``s_axis_tuser``
     - in
     - 2
     - Class 0 to 3
   * - ``s_axis_tvalid``
     - in
     - 1
     - Beat valid
   * - ``s_axis_tready``
     - out
     - 1
     - Beat accepted when ``tvalid`` and ``tready`` are both high
   * - ``m_axis_tdata``
     - out
     - 128
     - Host egress data
   * - ``m_axis_tkeep``
     - out
     - 16
     - Byte enables, all ones except on the last beat of a packet
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a packet or of an aborted scheduled packet
   * - ``m_axis_tid``
     - out
     - 4
     - Source endpoint
   * - ``m_axis_tdest``
     - out
     - 2
     - Class
   * - ``m_axis_tuser``
     - out
     - 3
     - Bits 1:0 class, bit 2 abort
   * - ``m_axis_tvalid``
     - out
     - 1
     - Beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - Host accepts the beat
   * - ``pl_tx_data``
     - out
     - 128
     - Plane p transmit data at bits 32p+31:32p
   * - ``pl_tx_valid``
     - out
     - 4
     - Plane p transmit valid, high for all 18 beats of a cell
   * - ``pl_tx_credit``
     - in
     - 4
     - One-cycle pulse per link credit returned by plane p
   * - ``pl_rx_data``
     - in
     - 128
     - Plane p receive data
   * - ``pl_rx_valid``
     - in
     - 4
     - Plane p receive valid
   * - ``pl_rx_credit``
     - out
     - 4
     - One-cycle pulse per receive buffer entry freed on plane p
   * - ``sf_pulse``
     - in
     - 1
     - Superframe pulse, asynchronous, at least 3 cycles high
   * - ``paddr``
     - in
     - 16
     - APB byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``pstrb``
     - in
     - 4
     - APB write strobes
   * - ``pprot``
     - in
     - 3
     - APB protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pready``
     - out
     - 1
     - APB ready
   * - ``pslverr``
     - out
     - 1
     - APB error
   * - ``latent_fault``
     - in
     - 1
     - Latent-fault test, corrupts every checksum generator while high
   * - ``fault``
     - out
     - 1
     - Safety fault, sticky until reset
   * - ``irq``
     - out
     - 1
     - Interrupt, high while any enabled status bit is set

Reset and enable
================

While ``rst_n`` is low, ``s_axis_tready``, ``m_axis_tvalid``,
``pl_tx_valid``, ``pl_rx_credit``, ``pready``, ``irq`` and ``fault`` are low.
Every register takes its reset value. After reset the block is disabled until
software sets ``CTRL.ENABLE``. While disabled, no port accepts a transfer:
``s_axis_tready`` is low, nothing is sent on any plane, and no receive credit
is returned. The APB port works in every state except reset. Because
``rst_n`` is released through the synchronizer, an access whose setup phase
falls in the first or second cycle after ``rst_n`` rises is decoded in its
access phase instead and sees two or one wait states. It is otherwise answered
normally, and a write takes effect.

When ``CTRL.ENABLE`` goes high, each plane receiver returns two credits (two
one-cycle pulses on ``pl_rx_credit[p]``) and the endpoint starts its quiet
period (`Restart announcements`_). Clearing ``CTRL.ENABLE`` while traffic runs
behaves as a reset of the endpoint seen from its peers, except that registers
and counters keep their values. A packet that was started toward the fabric
(its credit go is given, or its first cell is sent) is dropped whole: the
cells it has not sent are flushed and counted in ``ING_FLUSH``. The packets
queued behind it stay and are sent after the next enable. A packet being
delivered on ``m_axis`` is paused and finished after the next enable. Every
plane goes down and raises ``PLANE_DOWN``. A credit pulse on
``pl_rx_credit`` can still appear in the first cycle after the write's access
phase, and none follows it.

Plane links
===========

A cell is 18 beats of 32 bits with ``pl_tx_valid[p]`` high for all 18. Beat 0
carries header bits 63:32, beat 1 header bits 31:0, and beats 2 to 17 carry
payload bits 32i+31:32i for i = 0 to 15. Payload byte k is at bits 8k+7:8k,
so payload byte 0 goes first, in bits 7:0 of beat 2. Cells on one plane may
follow each other back to back.

Link credits
------------

The transmitter keeps one credit count per plane. It starts a cell only when
the count is non-zero, decrements it when beat 0 goes out and increments it on
every ``pl_tx_credit[p]`` pulse. The count saturates at 2. The receiver has a
two-cell buffer per plane and pulses ``pl_rx_credit[p]`` once for every cell
that leaves the buffer, whether it was delivered or dropped.

Two cells carry a plane at full rate because the link's credit round trip is
short. With the resequencer idle, the credit pulse for a cell leaves at most
14 cycles after its last beat, even when all four planes finish a cell in the
same cycle, because rsf_rob holds each credit cell in its input stage for four
cycles. The far end sends the next cell on its second credit in the meantime,
so a link whose far end starts a cell within 4 cycles of a credit pulse never
idles for lack of credit. The same holds in
the other direction for the plane's own buffer.

Link restart
------------

A plane goes down when nothing has been received on it for ``KA_TIMEOUT``
cycles, or when its transmitter has waited that long for a link credit. When
it goes down, the transmitter clears its credit count and the receiver
flushes its buffer. While the plane stays down, the receiver sends two
credit pulses again each time its input has been silent for ``KA_TIMEOUT``
cycles. Because counts saturate, a repeated advertisement is harmless. A cell
already on the wire is always finished. Only the safety kill (`Faults`_)
stops a cell in the middle.

Keepalive and plane state
-------------------------

A keepalive is due when the transmitter has not sent one for ``KA_PERIOD``
cycles. A due keepalive takes the next slot of its plane that has nothing else
to carry. Once the plane's receiver has also heard nothing for ``KA_PERIOD``
cycles, the keepalive takes the next slot that carries no scheduled cell,
ahead of control and credit cells. This keeps a plane up under one-way
traffic, where our own keepalives are the only cells we receive on it. A
keepalive is addressed to the sender itself, and it is sent on down planes
too.

A down plane comes back after four of its own keepalives have returned in a
row with consecutive counts. A plane is active when it is up and set in the
active plane mask. The ``rx_mask`` and ``tx_mask`` fields of our control
cells both carry the active planes, because a plane has one up state for
both directions.

Cell header
===========

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Content
   * - 63:60
     - destination
     - Endpoint the cell is for
   * - 59:56
     - source
     - Endpoint that sent it
   * - 55:54
     - class
     - Class 0 to 3, 0 in control and keepalive cells
   * - 53:52
     - kind
     - 0 credit data, 1 scheduled data, 2 control, 3 keepalive
   * - 51:40
     - sequence
     - Flow sequence (data), per-peer control sequence (control), 0 (keepalive
       and close cell)
   * - 39:16
     - stamp
     - In the cycle beat 0 is on the wire, ``cal_time[23:0]`` of the sender
       (scheduled cell and keepalive) or its send time (credit and control
       cell)
   * - 15
     - SOP
     - First cell of a packet, 1 in control and keepalive cells
   * - 14
     - EOP
     - Last cell of a packet, 1 in control and keepalive cells
   * - 13:8
     - size
     - On an EOP cell the valid bytes (0 means 64). On a SOP cell that is not
       EOP, the packet length in cells. Otherwise 0.
   * - 7:0
     - CRC-8
     - Over header bits 63:8

The CRC-8 uses the polynomial 0x07 with initial value 0, no reflection and no
final XOR. It runs over header bits 63:8, bit 63 first. Credit data cells use
a sequence counter per flow. Scheduled cells use a separate counter per flow
that starts at 0 when ``CTRL.ENABLE`` is set and never touches the credit
state.

The send time is a 24-bit count of cycles that starts at reset and is never
loaded or realigned, so the send-time stamps of one endpoint follow the order
in which it sent its cells whatever happens to its timebase.

Every beat is registered before the pins, so the stamp's bits 23:16, which
leave in beat 0, are predicted from the cycle before. When the timebase is
loaded or realigned in the cycle beat 0 of a scheduled cell or keepalive goes
out, those bits can differ from the new timebase.

Receive filter
--------------

Every received cell is checked in this order, and the first failing check
decides. The cell is dropped, counted per cell, and its buffer entry credited
back.

#. CRC-8 bad (``RX_HDR_CRC``).
#. Control or keepalive cell with a bad CRC-16 (``RX_CTL_CRC``).
#. Keepalive whose source or destination is not this endpoint or whose plane
   index is not the plane it arrived on, or data or control cell whose
   destination is not this endpoint (``RX_MISROUTE``).
#. Data or control cell whose source is not below the active endpoint count or
   not set in ``PEER_EN`` (``RX_SRC_DISABLED``).

Control and keepalive payloads
==============================

A control cell carries, for one peer, the requests of this endpoint as a
source and its grants as a destination, one 64-bit lane per class at payload
bits 64c+63:64c, and the endpoint fields in lane 4. Bits 495:320 are zero.

.. list-table:: Class lane (bit positions within the lane)
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Content
   * - 63
     - ``req_valid``
     - The request fields are valid
   * - 62
     - ``req_sync``
     - Sync request
   * - 61:59
     - ``req_epoch``
     - The flow's sync epoch
   * - 58
     - ``gnt_valid``
     - The grant fields are valid
   * - 57
     - ``gnt_resync``
     - Resync demand
   * - 56:54
     - ``gnt_epoch``
     - Epoch echoed from the request being answered
   * - 53:48
     - reserved
     - Zero
   * - 47:36
     - ``backlog``
     - Cells queued for the flow, including the unsent rest of the packet in
       progress, saturating at 4,095
   * - 35:24
     - ``next_seq``
     - Sequence number of the flow's next credit cell
   * - 23:12
     - ``pkt_end``
     - ``next_seq`` plus the unsent cells of the packet in progress, or plus
       the head packet length when no packet is in progress. A packet being
       flushed is no head packet, so with ``backlog`` 0 it is ``next_seq``
   * - 11:0
     - ``limit``
     - The window's limit

.. list-table:: Lane 4 (payload bits 319:256)
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Content
   * - 319
     - ``restart``
     - Restart announcement
   * - 318:315
     - ``rx_mask``
     - Planes this endpoint currently receives on (up and in its active mask)
   * - 314:311
     - ``tx_mask``
     - Planes this endpoint currently sends data on (its active planes)
   * - 310
     - ``close``
     - Close cell (`Plane selection`_)
   * - 309:306
     - ``up_mask``
     - Planes that are up at this endpoint
   * - 305:303
     - ``mask_epoch``
     - Number of cycles, modulo 8, in which this endpoint's active planes
       gained a plane, sampled in the cycle the cell is loaded, like
       ``tx_mask``
   * - 302:300
     - ``echo_epoch``
     - ``mask_epoch`` of the newest control cell accepted from the peer,
       announcements included. It is 0 after reset and while the endpoint
       is disabled, until one is accepted. Zero in a close cell, where the
       receiver ignores it
   * - 299
     - ``echo_valid``
     - Set once this endpoint has accepted a control cell from the peer,
       announcements included, since its reset or since it was last
       enabled. Zero in a close cell
   * - 298:256
     - reserved
     - Zero

A close cell is a control cell with ``close`` set, sequence 0 and the four
class lanes zero. The receiver passes only its stamp, source and plane to the
resequencer, so a close cell never meets the control sequence check and
changes no credit state.

A keepalive has kind 3, destination and source equal to the sender, class 0,
sequence 0, SOP and EOP set, size 0. Its payload bits 1:0 hold the plane index,
bits 31:16 a keepalive count that increments per keepalive on that plane,
and the other bits up to 495 are zero.

Control and keepalive cells carry a CRC-16 in payload bits 511:496, with
``crc[7:0]`` in byte 62 and ``crc[15:8]`` in byte 63. It is CRC-16/CCITT-FALSE
(polynomial 0x1021, initial value 0xFFFF, no reflection, no final XOR) over
payload bytes 0 to 61, byte 0 first, each byte MSB first.

Credit protocol
===============

Each GC or BE flow (source, destination, class) runs its own credit loop. The
source side of a flow is a VOQ (index destination * 4 + class) and the
destination side is a window (index source * 4 + class). All message fields
are absolute, so a lost or reordered message is repaired by the next one.
Sequence numbers are 12 bits and compared modulo 4,096: a is ahead of b when
(a - b) mod 4,096 lies in 1 to 2,047.

Source
------

The source keeps ``next_seq``, ``limit``, a synced flag and a 3-bit epoch per
flow. It starts the head packet of a VOQ only when the flow is synced, the
quiet period is over and ``(limit - next_seq) mod 4,096`` covers the whole
packet, and then sends all its cells back to back. Every credit cell it sends,
including one found uncorrectable and not sent, consumes one sequence number.
It accepts a grant's ``limit`` only if the grant echoes the flow's current
epoch and the new limit is ahead of its own by 0 to 2,047.

Destination
-----------

The destination keeps per window: ``limit``, ``expected``, ``freed`` (every
sequence before it has left the resequencing memory), the last reported
``backlog``, ``next_seq`` and ``pkt_end``, a DRR deficit, the applied epoch
and a synced flag. The reserved space of a window is ``limit - freed``. A
credit cell is accepted only if its window is synced, ``expected <= seq <
limit`` and ``seq - freed < 64``, all modulo 4,096. The sum of reserved space
over all windows never exceeds the credit space, which is 512 cells less
``SCHED_PART``.

Control sequence
----------------

Each endpoint keeps one 12-bit control sequence counter per peer. It starts at
0 at reset and increments for every control cell sent to that peer,
announcements included and close cells excepted. The receiver keeps the newest control sequence it has
accepted from each peer. A control cell that is not ahead of it is dropped
whole and counted (``CTL_STALE``). The first control cell after reset and a
restart announcement are accepted and set the tracked value.

The last announcements of a restart can arrive after the first normal control
cell of the new life, and normal cells of the old life can arrive after the
first announcement. The receiver therefore holds off the other kind after a
change. When it accepts an announcement from a peer whose last accepted cell
was a normal one, or the reverse, it drops cells of the kind it left for nine
ticks of a shared timer that ticks every ``QUIET`` / 16 cycles (between 8/16
and 9/16 of ``QUIET``). A held announcement, and a held normal cell outside
the quiet period, is counted as ``CTL_STALE``.

Control cells of one peer that arrive on different planes and finish less than
72 cycles apart may be judged in either order, because the plane receive
buffers are drained round robin.

Grant scheduler
---------------

#. A completion grant is made when ``limit`` is behind ``pkt_end``. It
   advances ``limit`` past ``pkt_end`` in whole units of 4 cells and may use
   all the credit space, but only when the new ``limit - freed`` is at most
   64 and the deficit is positive. It may drive the deficit negative.
#. An extra grant is made while ``backlog`` is greater than ``limit -
   next_seq``. The two are compared as plain numbers, so every backlog up to
   4,095 asks for credit. One visit grants the largest whole number of 4-cell
   units that each of these allows:

   * the deficit,
   * the cells queued beyond ``limit``, rounded up to a unit,
   * the window, so that ``limit - freed`` stays at most 64,
   * the credit space, so that at least 36 cells stay free,
   * the tokens.

#. GC windows are served before BE windows. Within a tier the scheduler runs
   deficit round robin over the windows with demand. The class quantum
   (``QUANTUM``, in cells) is added to the deficit at the first visit of a
   window's turn. The window keeps the turn, and is visited again without a
   new quantum, while the tokens alone are short of the grant its deficit
   allows, and after a completion grant that leaves demand and at least one
   unit of deficit. A window blocked by its window or by credit space ends
   its turn without taking the quantum. Backlogged windows of one tier are
   therefore granted cells in proportion to their quanta. A BE window is
   visited only while no GC window waits for a visit or holds the turn, and
   once after each GC visit that was blocked by its window or by credit
   space.
#. Grants are paced by a token bucket that gains ``DRAIN_RATE`` tokens per
   1,024 cycles, holds at most 64 and spends one per granted cell.

Every visit reads the window's word, decides and writes it back in one pass
of the window pipeline, and a later request for the same window sees that
result, so two grants for one window never overlap.

A control cell to a peer is queued when a completion grant is made, when 8 or
more cells have been granted to one of its windows since the last cell was
queued for it, when a source's head packet becomes stuck or its backlog
leaves zero, when a sync, resync or reclaim is applied, when this endpoint's
receive or transmit mask changes, when the quiet period ends, and at least
once per ``REFRESH`` cycles for every enabled peer. Control cells to one peer are at least 32 cycles apart and
rotate over the planes in both endpoints' receive masks, one plane after
another.

Sync epochs
-----------

A flow that is not synced sends requests with ``req_sync`` set and its epoch,
and no data. It sends its first sync request only after the packet in
progress is finished, so the ``next_seq`` it reports is final. The
destination handles a request as follows, after the control sequence check.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Request and window state
     - Action
   * - Sync, window not synced or epoch differs from the applied epoch
     - Apply the sync (below), unless the next row applies
   * - Sync, window unsynced by a peer loss, same epoch as applied before
     - Reply with ``gnt_resync``, echoing the request's epoch
   * - Sync, same epoch as applied
     - Treat as a normal request
   * - Normal, window not synced
     - Reply with ``gnt_resync``, echoing the request's epoch
   * - Normal, ``next_seq`` ahead of ``limit``
     - Reply with ``gnt_resync``, echoing the request's epoch
   * - Normal, otherwise
     - Record ``backlog``, ``next_seq`` and ``pkt_end``. A ``next_seq``
       behind ``freed`` is normal.

Applying a sync drops every cell the window holds (``ROB_RESYNC`` per cell,
``RSM_RESYNC`` for an open packet), sets ``expected = freed = limit =
next_seq``, records the epoch, marks the window synced and queues a grant
that echoes the epoch. When the window is synced and the request's
``next_seq`` lies inside ``[freed, limit]``, the sync is deferred instead. The
window keeps accepting cells, its gap timeout uses the request's ``next_seq``,
and the sync is applied once ``freed`` has reached that ``next_seq`` and rob
has answered every sync sent before it, so no cell in flight is lost.

A source that receives ``gnt_resync`` with its current epoch while synced
finishes the packets it has charged (the one in progress and one charged
behind it), sets ``limit = next_seq``, advances its epoch and restarts the
sync. The epoch advances after the last cell of the last charged packet, and
until then the flow sends no request and ignores grants. A flow
that is not synced and has no packet in progress also advances its epoch on
a resync with its current epoch, because the window has refused that sync. A
resync with another epoch is ignored. The source leaves the unsynced state
only on a grant, without resync, that echoes its current epoch.

Idle credit reclaim
-------------------

A completion grant that waits for credit space longer than ``REFRESH`` cycles
makes the destination reclaim space from idle windows. It sends
``gnt_resync`` to every synced window of the same tier or lower whose last
reported ``backlog`` is zero and whose ``limit - freed`` is non-zero. The
source answers with a sync request, which is deferred until ``freed``
reaches its ``next_seq``. The window then holds no reserved space, and the
waiting packet is granted within about two refresh periods.

Every control cell to the source carries the ``gnt_resync`` until the sync is
applied. A destination whose host does not take ``m_axis`` never frees the
cells it holds, so it repeats the resync in each control cell, about once per
``REFRESH`` period. For example, when the host stops while a window holds
17 cells of a finished flow, the destination sends that flow's source one
grant with resync per refresh period for as long as the host stays stopped.

Restart announcements
---------------------

After reset or enable an endpoint spends ``QUIET`` cycles in its quiet
period. It sends keepalives and restart announcements (control cells with
``restart`` set and no valid lane). The announcements go in rounds of 64
cycles, and each round takes the next plane in turn (0, 1, 2, 3, 0, ...).
Every round start whose plane is active marks one announcement pending for
each enabled peer, and a peer has at most one pending. Pending announcements
leave one per slot, round robin over the peers, and each goes on the plane of
the round that is current when it is picked, unless it moves off a plane that
cannot carry it (`Plane selection`_). With n enabled peers a peer
therefore gets an announcement about every n slots, or one per round when n
is three or less. With 16 endpoints that is 3 or 4 in a quiet period of
1,024 cycles, and all of them can use one plane. During the quiet period the
endpoint sends no data, request or grant, and it drops every received data
and control cell except announcements.

A peer that is not enabled at any round start of the quiet period hears no
announcement then, and it still holds the control sequence of our previous
life. Once it is enabled again after the quiet period (its ``PEER_EN`` bit is
set again, or ``EP_COUNT`` grows past it), our next two control cells to it
are announcements, at least 32 cycles apart, and our other cells to it
follow them. The peer takes the first one as our restart. Our normal cells
that reach it within its hold-off after the announcement are dropped there
and counted (``CTL_STALE``), and the next refresh carries their requests and
grants again. For example, with the defaults a peer whose bit is set again
after our reset accepts our announcement about one plane latency later and
our normal cells about 9/16 of its ``QUIET`` after that.

Announcements need an active plane, and after reset a plane is up only once
four of its own keepalives have come back, which can take longer than
``QUIET``. The quiet period therefore counts only the cycles in which at
least one plane is active. For example, when the first plane comes up 1,100
cycles after enable, the endpoint leaves its quiet period about 2,124 cycles
after enable with the default ``QUIET``.

An endpoint that accepts an announcement (it can be held off, see `Control
sequence`_) takes its control sequence as the newest from that peer, marks every window from the peer unsynced (dropping
what they hold), marks every flow toward it unsynced with its epoch advanced,
resets the peer's receive mask to all planes, and ends the peer's lost state.

``QUIET`` must be at least twice the worst plane latency plus the time of the
latest announcement that is relied upon. While every plane is active, each
peer has its m-th announcement within m * S cycles of the start of the quiet
period, where S = max(64, 18 * (n + 1)) for n enabled peers. Every peer then
gets at least m announcements when ``QUIET`` is at least twice the worst plane
latency plus m * S. Their planes are not bounded in the same way. With up to
three peers a peer gets one announcement in every round, so k of them in a
row use k different planes (k up to 4). With more peers the announcements of
one peer drift only slowly across the planes, and many in a row can use the
same one. For example, with 16 endpoints and the defaults (1,024 cycles,
200-cycle planes) the first 624 cycles count, S is 288 and every peer gets at
least two announcements, which can both use one plane. A plane that fails
toward one peer while it stays active at the sender keeps the announcements
offered on it, so that peer can receive none of them. The peer then judges
the new control cells against the control sequence of the sender's previous
life, and the design gives no guarantee in that case.

Peer loss
---------

A peer is lost when no control cell from it has been accepted for six
refresh ticks. The tick comes every ``REFRESH - 63`` cycles, so with
``REFRESH`` of 320 or more a peer is lost after at least four and at most six
``REFRESH`` periods of silence. While a peer is lost, every credit packet
queued for it is dropped whole, as is every credit packet for it that
completes at ingress (``ING_FLUSH``). Its windows and flows are unsynced once,
when the loss starts. A window that still holds a reservation then sends rob
a sync to its own ``limit`` under a new rob epoch, so rob drops and drains
what it holds and the reservation is returned when rob answers. The window
keeps the epoch it had applied, and a sync request of that epoch is answered
with ``gnt_resync`` (`Sync epochs`_), because the grant that answered it may
still be in flight. A restart announcement clears the kept epoch. A packet
for a lost peer never holds
``s_axis_tready``. The peer stops being lost when a control cell from it is
accepted.

A peer that is not enabled (at or above the active endpoint count, with its
``PEER_EN`` bit clear, or this endpoint itself) is never lost, and its silence
count starts again when it is enabled. It hears no control cell from us
meanwhile and may count us lost. So when a peer stops being enabled, we unsync
our flows toward it once, as at the start of a loss, but flush nothing for it.
Each of those flows sends a sync request and waits for its grant before its
next packet, whether the peer counted us lost or not. The windows we keep for
the peer are left as they are, because a peer that counted us lost resyncs its
own flows.

Timing grid
===========

The timebase ``cal_time`` is 48 bits and counts cycles. The superframe is
1,024 slots of 18 cycles (18,432 cycles). Plane p's slot k starts in the cycle
where the slot counter is k and the phase is 4p. A plane starts at most one
cell per slot, and the stamp of a scheduled cell is ``cal_time[23:0]`` in the
cycle its beat 0 is on the wire.

``sf_pulse`` passes a two-flop synchronizer and a rising-edge detector, and
the pulse acts 5 cycles after its edge is detected, so the boundary it makes
comes 8 or 9 cycles after the pin rises. An edge that comes while an earlier
one waits to act is ignored. The slot counters run from reset, and the first
pulse aligns them. The planes carry keepalives, control
cells and credit cells as soon as ``CTRL.ENABLE`` is set, and only scheduled
cells wait for the lock. At a pulse with ``TB_CTRL.ARM`` set, the timebase
is loaded with ``TB_LOAD`` in the cycle of the boundary, the endpoint becomes
locked, and ``ARM`` clears.

Once locked, a pulse captured within one cycle of the expected boundary is on
the grid: nothing moves and no interrupt is raised. An armed load is applied
at the expected boundary. A pulse two or more cycles off realigns the slot
counters and steps the timebase to the pulse, raises ``PULSE_OFFGRID`` and
keeps the lock. Every release countdown is reloaded from the new timebase in
the same cycle, and cells whose release time was stepped over are dropped as
late. No plane sends a scheduled cell in slot 0 after a realignment, because
its calendar entries cannot be read in time. A superframe without a pulse
raises ``PULSE_MISSING`` and the counters run on, so a pulse that comes late
raises ``PULSE_MISSING`` and then ``PULSE_OFFGRID``.

The first cycle of every superframe (slot 0, phase 0, also after a
realignment or a load) is its boundary, and ``cal_time[23:0]`` in that cycle
is the boundary time. A stamp belongs to the superframe that starts at the
last boundary when ``(stamp - boundary time) mod 2^24`` is below 2^23, and to
the one before otherwise. The destination keeps only the D of the current
and of the previous superframe, which is enough because an older stamp is
late anyway.

Scheduled release
-----------------

The first beat of a scheduled cell is presented on ``m_axis`` in exactly the
cycle T where ``cal_time[23:0]`` equals ``(stamp + D) mod 2^24``, with D the
destination's active delay in the superframe that contains the stamp. Every
endpoint must be given the same D at the same boundary. The beats of the cell
take cycle T and, while the host keeps ``m_axis_tready`` high, the next three
cycles. An EOP cell with fewer than 64 valid bytes has fewer beats. For
example, with D = 1,024 a cell stamped 0x00F000 on plane 2 has its first beat
on ``m_axis`` in the cycle where ``cal_time[23:0]`` is 0x00F400, whatever the
plane latency was.

A scheduled cell arriving at the destination gets its release time and is
checked in the order of this table. The first condition that holds decides,
and the cell is dropped and counted. The arrival cycle is the cycle in which
rsf_rob takes the cell, 6 cycles after its last beat on ``pl_rx_data`` when no
cell of another plane is taken ahead of it. A release time up to 6 cycles
after that beat is therefore ``SCHED_LATE``, and one 7 to 13 cycles after it
is ``SCHED_CLOSE``. Cells of several planes that finish together are taken
one at a time, and each cell taken ahead can delay the arrival by up to 4
cycles, so by up to 12 cycles when all four planes finish a cell in the same
cycle.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Condition at arrival
     - Counter
   * - Endpoint not locked, or ``CTRL.ENABLE`` clear
     - ``SCHED_UNLOCKED``
   * - Release time already passed (T at or before the arrival cycle)
     - ``SCHED_LATE``
   * - Release time less than 8 cycles ahead
     - ``SCHED_CLOSE``
   * - Release time more than D + 64 cycles ahead
     - ``SCHED_FAR``
   * - Release time not after that of the last admitted cell of the same
       plane that has not left yet
     - ``SCHED_ORDER``
   * - Stamp in the current superframe and release time before the boundary
       time plus the D of the previous superframe
     - ``SCHED_ORDER``
   * - Scheduled partition full (``SCHED_PART`` cells held)
     - ``SCHED_PART_FULL``

An admitted cell joins the release queue of its plane. A plane delivers its
cells in stamp order, so each queue is in release order and only its head is
watched. The head is released by two compares that must agree: the timebase
plus the pipeline lead equal to the release time, and a countdown loaded when
the cell becomes head and reloaded at every superframe boundary. If they
disagree the cell is dropped (``SCHED_MISMATCH``) and the release compare
checker raises ``fault``. A cell leaves the scheduled partition when its head
decision is taken, 5 cycles before T.

A cell is never released late. It is dropped as ``SCHED_LATE`` when its
release time is found passed at the head, which happens in these cases:

* A realignment stepped the timebase over it. The queue then drops one
  stepped cell every 2 cycles, so after a forward step of S cycles the cells
  due within about S / 9 + 12 cycles of the new time can be dropped as well.
* Two heads of different planes are due in the same cycle. The lower plane is
  released and the other is dropped.
* A cell reached the head less than 5 cycles before T, for example because the
  cell ahead of it on the same plane is due 1 cycle earlier.

A step of the timebase within 5 cycles before T cannot be honoured, and such
a cell leaves at T as counted in the old timebase.

Release times of one destination must be at least 4 cycles apart, which the
plane offsets give in normal operation. When D goes up at a boundary, every
cell of the new D is released after the last cell of the old D. When D goes
down by S cycles, the cells stamped in the first S cycles of the new
superframe would be released among the cells of the old D, ahead of earlier
cells of the same stream on other planes. They are dropped at arrival as
``SCHED_ORDER`` by the second order rule of the table, so a stream never
leaves out of order. For example, after a change from D = 2,048 to D = 512
the cells stamped in the first 1,536 cycles of the new superframe are
dropped. Software that wants no such drops keeps the scheduled slots of that
stretch empty. A change by a multiple of 18 cycles keeps every release time
on the grid of its plane. Any other change can bring the first cell of the
new D closer than 4 cycles to the last cell of the old D, and the later one
is then lost (``RSM_SCHED_BP`` or ``SCHED_LATE``).

Admissible load
---------------

A scheduled cell occupies the destination's memory from arrival to release,
which is at most D cycles. The calendars of all sources must therefore put at
most ``SCHED_PART`` scheduled cells addressed to one destination into any
window of D cycles. Traffic above this is dropped as ``SCHED_PART_FULL`` and
never released late. The calendar must also leave at least one slot free in
every 8 consecutive slots of a plane, which bounds the keepalive delay to 144
cycles.

Mode changes
------------

A class's mode changes at the boundary after a commit, and each VOQ takes the
new mode at its next packet boundary. A packet keeps the kind it was queued
with. A VOQ whose head packet is of the other kind than the last cell it sent
is held for 4,160 cycles after the last cell of the old kind of its class.
From scheduled to credit this covers stamp + D + 64 cycles for the largest D.
From credit to scheduled the first scheduled cell then leaves the destination
at least 4,160 + D cycles after the last credit cell was sent, which covers
the plane transit and the release of a full resequencing memory while the
host takes ``m_axis`` at its full rate. A host that holds ``m_axis`` longer
than that, or a credit cell that waits out the gap timeout, can still let a
scheduled cell overtake an older credit packet of its stream. Otherwise the
packets of one (source, class) stream on ``m_axis`` never interleave or
overtake across a change.

Plane selection
---------------

Plane p's slot k starts in the cycle where the slot counter is k and the
phase is 4p, and its cell's beat 0 is on the wire four cycles later. The cell
is chosen in the cycle before the slot starts, in this order:

#. the scheduled cell named by the plane's calendar entry for the slot
#. a keepalive that is due while the plane's receiver is quiet
#. a control cell from rsf_crd that may use the plane, if it pays a refresh
   owed to its peer or credit data has passed it in the last seven slots in
   a row
#. the next cell of the credit packet in progress
#. a control cell from rsf_crd that may use the plane
#. a keepalive that is due

Only keepalives and close cells can use a plane that is not active. Every
cell needs a link credit at the time of choice. A control cell that waits behind credit
data counts every slot of a plane it may use that data takes from it, so
under full load control cells take at least one slot in eight and wait at
most seven such slots. We let data go first because rsf_crd has a control
cell ready for nearly every third slot under load, and with control first
``top_throughput`` delivered 3.5 Gb/s instead of 4.6 Gb/s.

One slot in eight of a single plane cannot reach fifteen peers within
``REFRESH``, so refreshes are owed. Every refresh tick and the end of the
quiet period mark every enabled peer owed, rsf_crd picks owed peers first
(round robin among them), and a cell picked as owed goes in the next slot
of its plane and pays its peer off. With 16 endpoints and ``REFRESH`` 320
the owed cells take about one slot in four under full load.

When the active plane mask takes out a plane that is up, the endpoint owes
every enabled peer one close cell on that plane. A plane out of the active
mask carries only keepalives and close cells, so the close cell to a peer
follows every cell sent to that peer on the plane, because a plane keeps its
order. Owed close cells go lowest peer first in the plane's slots, after an
urgent keepalive and ahead of a due one. They are dropped when the plane
goes down or returns to the active mask, and none are owed in the quiet
period, when no data is sent. For example, with three peers and plane 3
taken out, plane 3 carries the three close cells in its next three slots
that have a link credit.

A peer's receive mask is the ``rx_mask`` of the newest control cell accepted
from it, all ones until then. Scheduled cells go to a peer only on planes that
are active here and set in its receive mask. A control cell does too, unless
the peer's mask shares no active plane with ours, in which case it may use any
active plane in the mask that rsf_crd gives it. Credit cells go only on those
planes that are also open toward the peer.

A transmitter that has had no link credit for 64 cycles counts as waiting for
one, because a healthy link returns a credit well within that time. A control
cell passes over such a plane in its peer's rotation while another plane it
may use is not waiting. rsf_crd offers one control cell at a time, so an
offer whose planes have all gone down, left the peer's receive mask or begun
to wait for a link credit moves at once to the planes it may still use. This
holds for announcements and owed refreshes as well, and a moved owed cell goes
in the next slot of one of its new planes. Without the move a dead link, which
stays active for up to ``KA_TIMEOUT``, would hold every later control cell of
the endpoint. For example, when the transmit link to plane 2 dies under
traffic, the cell offered on plane 2 moves to planes 0, 1 and 3 about 64
cycles after the last credit, and the cells after it rotate over those three
planes until plane 2 is back.

When every plane a peer may use waits for a link credit, for example when the
peer hears only on plane 2, that peer is not picked and keeps its pending cell
and owed refresh until one of those planes gets a credit, goes down or leaves
its receive mask. An offer already made to it gives way, with its planes
cleared at once and the offer withdrawn eight cycles later, so the cells to
the other peers are not held. This does not apply to announcements, which
keep the plane of their round.

A plane is open toward a peer once the peer has shown that it counts the plane
in our transmit mask, because its loss rule only waits for such planes
(`Resequencing and egress`_). ``mask_epoch`` steps in the cycle after our
active planes gain a plane, so while it holds, the active planes have only
shrunk since any control cell that carried it. When we accept a control cell
from the peer with ``echo_valid`` set and an ``echo_epoch`` equal to our
``mask_epoch``, the peer has accepted a cell of ours whose ``tx_mask`` covers
every plane active now. The planes open toward the peer then become those
active both in that cycle and in the one before. A plane that leaves the
active planes closes toward every peer. Nothing is open after reset, and a
peer that has never echoed our epoch gets no credit cell. This adds no wait
after a reset, because a flow needs a grant before its first credit cell,
and the grant's control cell carries the echo. After a plane comes back, the wait is one control cell round trip, at
most one ``REFRESH`` period and two plane latencies.

For example, endpoint B sends credit packets to A on planes 0, 1 and 2 when
plane 3 (200 cycles) comes back at B. B's ``mask_epoch`` steps from 5 to 6,
and B queues a control cell with ``tx_mask`` 1111 to every peer. When that
cell takes plane 3, A accepts it 200 cycles later and echoes 6 in its next
control cell to B. Until that cell reaches B, B's credit cells to A stay on
planes 0, 1 and 2, so none of them can sit on plane 3 while A's loss rule
does not wait for plane 3.

An echo without ``echo_valid`` opens nothing. A peer that has just reset
holds ``echo_epoch`` 0 until it accepts a cell from us, and our epoch can be
0 too. For example, A resets while B's ``mask_epoch`` is 7 and B's link to
plane 3 is down. B's sync request with ``tx_mask`` 0111 is still on its way
to A when plane 3 comes back at B, and B's epoch becomes 0. A's next
control cell carries ``echo_epoch`` 0 with ``echo_valid`` clear, so B keeps
plane 3 closed. Once A has accepted the sync request it echoes 7, which no
longer matches, and plane 3 opens only after A has echoed a cell of B that
carried it.

A restart needs no rule of its own. When we restart, the peer's first
valid echo of our new life comes from a cell it sent after accepting our
announcement, and the announcement has already set our transmit mask in
its view to all planes. A cell it sent earlier still echoes our previous
life, but it arrives in our quiet period and is dropped there. When the
peer restarts, its ``echo_valid`` is clear until it accepts a cell of ours,
as after a reset.

A credit packet is sent only after rsf_crd has charged it against the flow's
limit. Among the VOQs that have a complete credit packet, that rsf_crd marks
eligible and whose destination has a plane open toward it, GC VOQs
go before BE VOQs, and round robin applies within each class of service. The
packet's cells then take whichever slot of an allowed plane starts next, in
sequence order, so a 6-cell packet on four planes is usually spread over
planes 0, 1, 2, 3, 0, 1. One packet is sent at a time, and the next one is
charged while it is sent, also when it comes from the same VOQ. A VOQ whose
packet is being sent becomes eligible for the packet behind it once rsf_ing
has reported that packet's length and the flow's credit covers it. While a
GC VOQ has a charged packet that is not finished and cells queued behind it,
no BE packet is charged, unless the packet behind is known to lack credit.
So a GC VOQ with an eligible packet always goes before a BE VOQ. rsf_ing
finds the length behind a head only after the head's first cell has left,
so a VOQ that sends packets of a few cells alone can still leave slots empty
between them. A packet whose destination has no open plane waits until one
opens.

A plane can go down between the choice of a cell and its start, and then
the cell is not started on it. A credit cell is kept and takes the next slot
of a plane that may carry it and holds a link credit, before any later cell
of its packet, so the cells of a flow still leave in sequence order. For
example, when plane 2 goes down between choosing cell 7 of a packet and
loading it, cell 7 goes in the next slot of plane 3 and cell 8 follows in a
later slot. A scheduled cell chosen for such a slot is dropped, its
sequence number is used and the slot is counted (``TX_SCHED_MISS``). A
control cell is not taken from rsf_crd, so it goes in a later slot with the
same control sequence number. A keepalive stays due.

A calendar entry with its valid bit set names a destination and class. When
the endpoint is locked and past its quiet period, and the head packet of that
VOQ is scheduled, the slot sends the VOQ's next cell as a scheduled cell with
the flow's scheduled sequence number. When the plane is not active, not in
the destination's receive mask or holds no link credit, the cell stays in
its VOQ for a later slot and the slot is counted (``TX_SCHED_MISS``). A slot
whose VOQ is empty or holds a credit packet at its head carries other
traffic and is not counted. After a slot has sent the last cell of a
scheduled packet, the slots that start in the next 8 cycles do not send from
that VOQ, which gives rsf_ing time to present the next head packet. For
example, when plane 1 sends the last cell of VOQ 13's packet in slot 40, the
slots of planes 2 and 3 in slot 40 skip VOQ 13 even if their entries name it,
and plane 0's slot 41 may send the next packet.

A cell that rsf_ing returns with an uncorrectable error is not sent and its
slot stays empty. Its sequence number, credit or scheduled, is still used.

When a plane or one of its links dies, the cells inside it are lost. So are
the cells an endpoint starts on the plane before it marks the plane down, and
the cells that peers send toward an endpoint on its dead link until its new
receive mask reaches them. That can take ``KA_TIMEOUT`` plus one ``REFRESH``
period and the plane latency. When the link comes back in the meantime, such
a cell can arrive while the plane is still down at the endpoint. A window
does not wait for a plane that is down at its receiver, so the cell may find
its number skipped and be dropped as ``ROB_WINDOW``, and its packet is then
lost like the others. Every such cell has used its sequence number,
and its window skips it as a gap (`Resequencing and egress`_). A packet that lost a
cell is dropped whole and counted once (``RSM_GAP``, ``RSM_NO_SOP`` or
``RSM_LENGTH``), while a packet that lost every cell, such as a lost
single-cell packet, leaves no count. No other packet is lost and no packet
that lost a cell is delivered.

Only the SOP cell carries the packet length, so a packet that lost its SOP is
discarded up to the next EOP that arrives. When one gap takes that packet's
EOP together with the SOP of the next packet of the flow, the receiver cannot
tell where the first packet ends. The second packet is then discarded with the
first and adds no count of its own. For example, when packet 46 of a flow
loses its SOP cell and a later gap of two cells takes its EOP and the SOP of
packet 47, the two packets add one to ``RSM_NO_SOP`` between them.

Ingress
=======

A packet is checked at ``tlast`` and dropped whole, counted once, when it is
shorter than 64 bytes, longer than 2,048 bytes, has a ``tkeep`` that is not
all ones on a beat other than the last or not contiguous from byte 0 on the
last beat, or has a destination that is not below the active endpoint count,
not set in ``PEER_EN`` or equal to ``EP_ID``. The length counts 16 bytes for
every beat before the last and the bytes enabled on the last beat, so a
64-byte packet with a hole in an earlier beat is a ``tkeep`` error
(``ING_TKEEP``), not a runt. A last beat with no byte enabled is a ``tkeep``
error too, but a packet of more than 128 beats is always a giant. The checks
are applied in the drop counter order. A
good packet is appended to its VOQ in one step, so a VOQ only ever holds
complete packets.

The cell buffer has 2,048 cells, of which 2,046 can hold queued packets,
because ingress keeps two free cells back for linking.

For a credit class, ``s_axis_tready`` is held low while the cell buffer cannot
take the next cell or the VOQ would pass ``VOQ_CAP`` cells. The hold comes at
the first beat of a later cell, and after at most two beats of the first
cell, so a packet of at most 32 bytes is taken whole and dropped as a runt
without holding ``tready``. A scheduled packet never holds ``tready``. At the
cap, or when the cell buffer cannot take it, it
is dropped whole at ``tlast`` and counted as ``ING_SCHED_CAP``, and while the
endpoint is not locked it is dropped as ``ING_SCHED_UNLOCKED``. The class mode is taken with the first beat of a
packet and stays with the packet, so a packet never mixes modes. The lock is
taken with the last beat.

A destination whose peer is lost, or which is at or above the active endpoint
count, has its queued packets flushed. For a lost peer only credit packets are
flushed, and a credit packet for it whose first beat arrives while the peer is
lost is dropped at ``tlast`` without holding ``tready``. For a destination
removed by a smaller ``EP_COUNT``, every queued packet is flushed, and a
packet to it whose last beat comes after the change is dropped as ``ING_DEST``
and adds nothing to ``ING_FLUSH``. A packet
that has already been started toward the fabric (its credit go is given, or
its first cell is sent) always finishes, and the flush takes the packets
behind it. A flush takes whole packets: a packet whose flush has begun is
never started, and it is flushed to its last cell, even if the peer's loss
ends or the endpoint count grows back meanwhile. ``ING_FLUSH`` counts the flushed cells, one per cell,
whether the packet was queued, dropped at ingress or dropped at a disable. For example, a lost peer with two
credit packets of 3 and 5 cells queued and one of 2 cells arriving adds 10.

Credit packets already queued for a destination whose ``PEER_EN`` bit is
cleared stay queued, and no go is given for them until the bit is set again.
The packet being sent and the one already charged behind it finish. A
scheduled packet still leaves in its calendar slots, so software takes a
peer's slots out of the calendar before it clears the peer's bit.

Resequencing and egress
=======================

A credit cell that fails the acceptance rule of the destination (see
`Destination`_) or is already present is dropped before it takes memory and
counted (``ROB_UNSYNCED``, ``ROB_WINDOW`` or ``ROB_DUPLICATE``). A cell that arrives
after its window has skipped past it is dropped as ``ROB_WINDOW``, and
rsf_rsm drops its packet whole.

A window releases the cell at ``expected`` when it is present and advances
``expected`` across every present cell that follows. A missing cell below a
present cell ``x`` is lost once every plane that carries the source's traffic
to this endpoint has delivered a credit cell or control cell from that source
stamped after ``x``. Only send-time stamps are compared (24 bits, modulo
2^24 with the half-range rule), so a step of the timebase, back or forward,
by a pulse or a load, at either end, never changes a decision. The window
then skips to the next present cell and marks a gap.

Only stamps of the source's current life count. When we accept a restart
announcement from a source, its stamps are forgotten on every plane. After
that a plane takes in no stamp from the source until we accept a normal
control cell of the source that arrived on that plane, and a cell is judged
by the state of its plane when it arrives. A plane delivers in order, so no
cell of the old life follows that control cell on it, however long the old
cells waited in the plane's output queue. A plane with no stamp from the
source has delivered nothing after ``x``.

Stamps are also forgotten when they get old. Every 2^21 cycles each stamp
that has not been renewed since the previous sweep is forgotten, so no stamp
older than 2^22 cycles is compared, which keeps every compare well inside the
half range. For example, when a source's link to plane 3 is down at the
source for 200 ms while plane 3 stays up here, our last stamp from it on
plane 3 is forgotten after at most 66 ms, and the first cell it sends on
plane 3 after the link returns waits for a new stamp there. The same holds
for a plane that is down here alone and for a source that is lost and
returns without a restart.

A plane carries the source's traffic while it is up at this receiver and
either set in the transmit mask the source last announced or draining. A
plane starts draining when an accepted control cell takes it out of the
source's transmit mask while its ``up_mask`` shows the plane up. It stops
draining when a close cell from that source arrives on it, when a later
accepted control cell from the source sets it in the transmit mask or clears
it in ``up_mask``, or when the plane goes down here. So a cell that is only
queued on a slow plane that is up is never skipped, and neither are a
source's last cells on a plane it takes out of its mask. A plane that joins
the mask needs no such care, because the source sends credit cells on it
only after we have accepted the control cell that sets it (`Plane
selection`_). A plane that goes down at the source is not drained, because
the cells it holds count as lost (`Plane selection`_).

A close cell only ends a drain that has already started. The control cell
that takes the plane out normally arrives first, because it travels on a
plane that stays active. Should the close cell come first, the plane keeps
draining until it stops for one of the other reasons, and gaps of that
source are closed only by the fallback below. Every cell the source sent on
the plane has arrived by then, so this delays skips and loses nothing.

As a fallback, a window that has waited ``GAP_TIMEOUT`` cycles with a later
cell present, or with the reported ``next_seq`` beyond ``expected``, skips to
the next present cell or to that ``next_seq`` (at most 64 numbers) and marks
a gap. No skip happens while a cell of the window is in the input stage of
rsf_rob. The timeout can fire on a cell that is only late, and the cell is
then dropped as out of window when it arrives. ``GAP_TIMEOUT`` must therefore be
at least the worst in-flight time of a credit cell, from the cycle its
sequence number is consumed to its arrival here. A credit cell waits in a
plane's output queue toward its destination behind at most 511 other cells,
because every such cell is covered by the credit space or by the admissible
load of the scheduled partition, and the two add up to the 512 cells of the
resequencing memory. Each cell takes 18 cycles on the link, so with 200-cycle
planes the bound is 511 * 18 + 200 = 9,398 cycles. The reset value of 10,240
cycles leaves 46 cell times for control cells queued ahead, and slower planes
need a larger value. The timeout is measured from the first gap scan that
sees the gap, which can be up to about 230 cycles after the gap opened.

A skip returns the space of the skipped numbers to rsf_crd at once. A cell
leaves the memory when rsf_rsm frees it, and ``freed`` then advances by one
if the free carries the window's current epoch. ``freed`` is therefore
``expected`` less the cells released and not yet freed, which is the space
rsf_crd must keep charged. A free of an older epoch only lowers
``rob_drain_cells``.

Reassembly delivers a packet contiguously on ``m_axis`` once it is complete.
A packet is dropped whole, counted once, when a gap falls inside it, a cell
comes without a preceding SOP, its EOP disagrees with the length in its SOP
cell, it runs past 32 cells, any of its cells has an uncorrectable error, or
its window is resynced.

Every beat on ``m_axis`` leaves an output register. A scheduled beat takes
the register ahead of a packet beat, so scheduled cells cut in between the
beats of a packet at their exact cycles. Each (source, class) is its own
stream on ``m_axis_tid`` and ``m_axis_tdest``, and a packet beat never belongs
to the scheduled stream it is cut by.

The first beat of a scheduled cell goes into the register at the end of cycle
T - 1. If the host holds a beat in that cycle (``m_axis_tvalid`` high and
``m_axis_tready`` low), or an earlier scheduled cell still has a beat to load,
the cell is dropped and counted (``RSM_SCHED_BP``), and later cells keep their
cycles. For example, a host that holds ``m_axis_tready`` low for one cycle
just before T loses exactly the cell due at T. Once the first beat is in the
register, the rest of the cell follows as the host accepts it.

Each scheduled stream keeps its expected sequence number, an open packet flag
and the time the packet opened. A cell is handled as follows.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cell
     - Output in its cycles
   * - Next in sequence, inside the open packet
     - Its beats
   * - SOP with no packet open
     - Its beats, and the packet opens
   * - After a gap, or a SOP, while a packet is open
     - A null beat, and the cell and the rest of its packet are discarded
       (``RSM_GAP`` or ``RSM_LENGTH``)
   * - Not a SOP with no packet open
     - Nothing, the rest of its packet is discarded (``RSM_NO_SOP``)
   * - Uncorrectable memory error
     - A null beat if a packet is open, otherwise nothing (``RSM_UNCORR``)

A null beat has ``tlast``, abort (``m_axis_tuser[2]``), ``tkeep`` zero and
``tdata`` zero. When a cell of an open packet is dropped as ``RSM_SCHED_BP``,
the rest of the packet is discarded and the stream owes a null beat. A scan
that visits one stream per free cycle sends it in a cycle with no scheduled
cell. If a cell of that stream comes first, the null beat takes that cell's
cycles and the cell is discarded too. The same scan closes a packet that has
been open longer than ``SCHED_TIMEOUT`` cycles with a null beat and counts it
as ``RSM_GAP``. A scheduled and a credit drop of the same reason in one cycle
count once.

Drop counters
=============

Every drop reason has a 32-bit counter at ``0x0100 + 4 * index``.

.. list-table::
   :header-rows: 1
   :widths: 8 10 30 12 40

   * - Index
     - Offset
     - Name
     - Counted per
     - Reason
   * - 0
     - 0x100
     - ``ING_RUNT``
     - packet
     - Shorter than 64 bytes
   * - 1
     - 0x104
     - ``ING_GIANT``
     - packet
     - Longer than 2,048 bytes
   * - 2
     - 0x108
     - ``ING_TKEEP``
     - packet
     - Bad ``tkeep``
   * - 3
     - 0x10C
     - ``ING_DEST``
     - packet
     - Destination not allowed
   * - 4
     - 0x110
     - ``ING_SCHED_CAP``
     - packet
     - Scheduled VOQ at its cap, or no room in the cell buffer
   * - 5
     - 0x114
     - ``ING_SCHED_UNLOCKED``
     - packet
     - Scheduled packet while not locked
   * - 6
     - 0x118
     - ``ING_UNCORR``
     - cell
     - Uncorrectable cell buffer error, cell not sent
   * - 7
     - 0x11C
     - ``ING_FLUSH``
     - cell
     - Cell flushed for a lost peer or a removed destination
   * - 8
     - 0x120
     - ``RX_HDR_CRC``
     - cell
     - Header CRC-8 bad
   * - 9
     - 0x124
     - ``RX_CTL_CRC``
     - cell
     - Control or keepalive CRC-16 bad
   * - 10
     - 0x128
     - ``RX_MISROUTE``
     - cell
     - Not for this endpoint
   * - 11
     - 0x12C
     - ``RX_SRC_DISABLED``
     - cell
     - Source disabled or beyond the endpoint count
   * - 12
     - 0x130
     - ``TX_SCHED_MISS``
     - slot
     - Scheduled slot missed because its plane was not active, not in the
       destination's receive mask or without a link credit. The cell stays
       queued, unless it was already chosen when the plane went down and is
       dropped.
   * - 13
     - 0x134
     - ``CTL_STALE``
     - cell
     - Control cell not newer than the newest accepted
   * - 14
     - 0x138
     - ``ROB_UNSYNCED``
     - cell
     - Window not synced
   * - 15
     - 0x13C
     - ``ROB_WINDOW``
     - cell
     - Outside the window
   * - 16
     - 0x140
     - ``ROB_DUPLICATE``
     - cell
     - Already present
   * - 17
     - 0x144
     - ``ROB_RESYNC``
     - cell
     - Held by a window when a sync was applied
   * - 18
     - 0x148
     - ``SCHED_LATE``
     - cell
     - Release time passed
   * - 19
     - 0x14C
     - ``SCHED_CLOSE``
     - cell
     - Release time too close
   * - 20
     - 0x150
     - ``SCHED_FAR``
     - cell
     - Release time too far
   * - 21
     - 0x154
     - ``SCHED_PART_FULL``
     - cell
     - Scheduled partition full
   * - 22
     - 0x158
     - ``SCHED_ORDER``
     - cell
     - Release time not after the queue tail, or among the old D's releases
       after D went down
   * - 23
     - 0x15C
     - ``SCHED_UNLOCKED``
     - cell
     - Scheduled cell while not locked
   * - 24
     - 0x160
     - ``SCHED_MISMATCH``
     - cell
     - The two release compares disagreed
   * - 25
     - 0x164
     - ``RSM_GAP``
     - packet
     - Gap inside the packet
   * - 26
     - 0x168
     - ``RSM_NO_SOP``
     - packet
     - Cells without a SOP
   * - 27
     - 0x16C
     - ``RSM_LENGTH``
     - packet
     - EOP disagrees with the SOP length
   * - 28
     - 0x170
     - ``RSM_TOO_LONG``
     - packet
     - Past 32 cells
   * - 29
     - 0x174
     - ``RSM_UNCORR``
     - packet
     - Uncorrectable resequencing memory error
   * - 30
     - 0x178
     - ``RSM_RESYNC``
     - packet
     - Open packet of a resynced window
   * - 31
     - 0x17C
     - ``RSM_SCHED_BP``
     - cell
     - Scheduled cell held off its cycle by the host

Cells dropped by reassembly as part of a dropped packet are not counted again
per cell.

Faults
======

Every unit reports seven checker classes: parity, FSM, test vector, release
compare, ECC corrected, ECC uncorrectable and CRC. Parity, FSM, test vector,
release compare and ECC uncorrectable raise ``fault`` no later than 2 cycles
after the event. For a RAM word the 2 cycles count from the word leaving the
macro. ECC uncorrectable is only raised for RAMs that hold pointers, sequence
numbers or window state, because an uncorrectable cell payload is a counted
packet drop instead. The other classes are counted and can raise ``irq`` but
are not faults.
``FAULT_STATUS`` keeps one sticky bit per unit and class, bit ``7 * unit +
class`` with units in the order ing, spr, crd, cal, rob, rsm, sm, csr. When
``CTRL.FAIL_SILENT`` is set and ``fault`` rises, ``s_axis_tready``,
``pl_tx_valid`` and ``m_axis_tvalid`` go low at once and stay low until reset.
While ``latent_fault`` is high, every parity, SECDED, CRC and test-vector
checker sees a corrupted checksum and must fire.

Registers
=========

Registers are 32 bits wide at word-aligned byte offsets. A write must have all
four ``pstrb`` bits set. A write with other strobes is ignored and answered
with ``pslverr``, as is any access to an offset with no register. Writes to
read-only registers are ignored. Every access completes with ``pready`` in
its access phase, except calendar accesses, which complete within 32 cycles,
and an access right after reset (`Reset and enable`_). Unused bits read as
zero.

.. list-table::
   :header-rows: 1
   :widths: 9 22 8 14 47

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x52534601
     - 31:0 block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0x00000002
     - 0 ``ENABLE``, 1 ``FAIL_SILENT``
   * - 0x008
     - ``EP_ID``
     - RW
     - 0
     - 3:0 own endpoint number. Software must write it only while
       ``CTRL.ENABLE`` is clear. A write while enabled takes effect at once
       and traffic is then undefined until the endpoint is disabled.
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x2
     - 0 ``LOCKED``, 1 ``QUIET`` (quiet period running, and set from reset
       until the quiet period after enable ends), 2 ``FAULT``, 3
       ``COMMIT_PEND`` (commit pending), 7:4 ``PLANE_UP`` (planes up), 11:8
       ``PLANE_ACT`` (planes active)
   * - 0x010
     - ``COMMIT``
     - WO
     - 0
     - 0 ``GO``: writing 1 sets commit pending
   * - 0x020
     - ``PLANE_MASK``
     - RW
     - 0xF
     - 3:0 planes enabled (shadow)
   * - 0x024
     - ``EP_COUNT``
     - RW
     - 16
     - 4:0 endpoints in the fabric, 2 to 16 (shadow)
   * - 0x028
     - ``CLASS_MODE``
     - RW
     - 0x05
     - 7:0, 2 bits per class at 2c+1:2c, 0 BE, 1 GC, 2 scheduled (shadow)
   * - 0x02C
     - ``DELAY``
     - RW
     - 1024
     - 12:0 D in cycles, 256 to 4,096 (shadow)
   * - 0x030
     - ``ACT_PLANE_MASK``
     - RO
     - 0xF
     - 3:0 planes enabled (active copy)
   * - 0x034
     - ``ACT_EP_COUNT``
     - RO
     - 16
     - 4:0 endpoints in the fabric (active copy)
   * - 0x038
     - ``ACT_CLASS_MODE``
     - RO
     - 0x05
     - 7:0 class modes (active copy)
   * - 0x03C
     - ``ACT_DELAY``
     - RO
     - 1024
     - 12:0 D in cycles (active copy)
   * - 0x040
     - ``PEER_EN``
     - RW
     - 0xFFFF
     - 15:0, bit n enables peer n
   * - 0x044
     - ``KA_PERIOD``
     - RW
     - 256
     - 15:0 cycles
   * - 0x048
     - ``KA_TIMEOUT``
     - RW
     - 1024
     - 15:0 cycles
   * - 0x04C
     - ``REFRESH``
     - RW
     - 2048
     - 15:0 cycles
   * - 0x050
     - ``QUIET``
     - RW
     - 1024
     - 15:0 cycles
   * - 0x054
     - ``GAP_TIMEOUT``
     - RW
     - 10240
     - 15:0 cycles
   * - 0x058
     - ``SCHED_TIMEOUT``
     - RW
     - 4096
     - 15:0 cycles
   * - 0x05C
     - ``SCHED_PART``
     - RW
     - 128
     - 8:0 cells, at most 384
   * - 0x060
     - ``QUANTUM``
     - RW
     - 0x08081010
     - 31:0, 8 bits per class at 8c+7:8c, in cells. The least useful value
       is 1. With 0 the class is never granted and its packets wait for good.
   * - 0x064
     - ``DRAIN_RATE``
     - RW
     - 256
     - 15:0 cells per 1,024 cycles
   * - 0x068
     - ``VOQ_CAP``
     - RW
     - 256
     - 11:0 cells per VOQ. A credit packet longer than the cap holds
       ``s_axis_tready`` low until the cap is raised, so the cap must be at
       least 32 cells (the longest packet).
   * - 0x06C
     - ``TV_PERIOD``
     - RW
     - 1024
     - 15:0 cycles between test vectors
   * - 0x080
     - ``TB_LOAD_LO``
     - RW
     - 0
     - 31:0 timebase load value bits 31:0
   * - 0x084
     - ``TB_LOAD_HI``
     - RW
     - 0
     - 15:0 timebase load value bits 47:32
   * - 0x088
     - ``TB_CTRL``
     - RW
     - 0
     - 0 ``ARM``: write 1 to arm, reads 1 until the load is taken
   * - 0x08C
     - ``TB_NOW_LO``
     - RO
     - 0
     - 31:0 timebase bits 31:0. Reading it latches bits 47:32 for
       ``TB_NOW_HI``.
   * - 0x090
     - ``TB_NOW_HI``
     - RO
     - 0
     - 15:0 timebase bits 47:32 latched by the last ``TB_NOW_LO`` read
   * - 0x094
     - ``CAL_CTRL``
     - RW
     - 0
     - 0 ``ARM``: write 1 to arm a swap, reads 1 until the swap
   * - 0x098
     - ``CAL_STATUS``
     - RO
     - 0
     - 0 ``BANK``: active bank
   * - 0x0A0
     - ``INT_STATUS``
     - W1C
     - 0
     - 10:0 as in the interrupt status bits below
   * - 0x0A4
     - ``INT_ENABLE``
     - RW
     - 0
     - 10:0, ``irq`` is the OR of status and enable
   * - 0x0A8
     - ``FAULT_STATUS_LO``
     - RO
     - 0
     - 31:0 sticky checker bits 31:0
   * - 0x0AC
     - ``FAULT_STATUS_HI``
     - RO
     - 0
     - 23:0 sticky checker bits 55:32
   * - 0x100 + 4r
     - ``DROP[r]``
     - RW
     - 0
     - 31:0 drop counter of reason r, see `Drop counters`_
   * - 0x200 + 4p
     - ``TX_CELLS[p]``
     - RW
     - 0
     - 31:0 data cells (credit and scheduled) sent on plane p. Keepalives
       and control cells are not counted.
   * - 0x210 + 4p
     - ``RX_CELLS[p]``
     - RW
     - 0
     - 31:0 data cells received on plane p that pass the receive filter.
       Keepalives, control cells and data cells dropped by the filter are not
       counted.
   * - 0x220
     - ``TX_CTRL``
     - RW
     - 0
     - 31:0 control cells sent. Close cells are not counted.
   * - 0x224
     - ``RX_CTRL``
     - RW
     - 0
     - 31:0 control cells that pass the receive filter, stale ones and those
       dropped in the quiet period included. Close cells are not counted.
   * - 0x228
     - ``ECC_CORR``
     - RW
     - 0
     - 31:0 corrected single-bit errors
   * - 0x22C
     - ``RESYNC_CNT``
     - RW
     - 0
     - 31:0 syncs applied and resync demands sent (a ``gnt_resync`` answer
       or a reclaim) as destination
   * - 0x230
     - ``PKTS_IN``
     - RW
     - 0
     - 31:0 packets appended to a VOQ
   * - 0x234
     - ``PKTS_OUT``
     - RW
     - 0
     - 31:0 packets delivered on ``m_axis``. A scheduled packet counts when
       the first beat of its EOP cell goes out.
   * - 0x4000 + 4 * (1024p + s)
     - ``CAL[p][s]``
     - RW
     - 0
     - 7:0 shadow calendar entry of plane p, slot s

Counters are 32 bits and wrap. A write sets a counter to the written value.

.. list-table:: Interrupt status bits
   :header-rows: 1
   :widths: 10 30 60

   * - Bit
     - Name
     - Set when
   * - 0
     - ``DROP``
     - Any drop counter increments
   * - 1
     - ``ECC_CORR``
     - A single-bit memory error is corrected
   * - 2
     - ``LINK_CRC``
     - A header or control CRC fails
   * - 3
     - ``PLANE_DOWN``
     - A plane goes down
   * - 4
     - ``PLANE_UP``
     - A plane comes up
   * - 5
     - ``PULSE_OFFGRID``
     - A pulse realigned the grid
   * - 6
     - ``PULSE_MISSING``
     - A superframe ended without a pulse
   * - 7
     - ``LOCKED``
     - A timebase load was taken
   * - 8
     - ``CAL_SWAPPED``
     - The calendar banks swapped
   * - 9
     - ``PEER_RESTART``
     - A restart announcement was accepted
   * - 10
     - ``FAULT``
     - ``fault`` rose

Checker classes in ``FAULT_STATUS``, bit ``7 * unit + class``, are numbered as
below. The units are numbered in the order given in `Faults`_.

.. list-table:: Fault status classes
   :header-rows: 1
   :widths: 10 20 15 55

   * - Class
     - Name
     - Fault
     - Raised by
   * - 0
     - ``PARITY``
     - yes
     - A parity register, a word under parity, or a sequence number read
       back at release that differs from the one released
   * - 1
     - ``FSM``
     - yes
     - A state outside the FSM's code words
   * - 2
     - ``TVEC``
     - yes
     - A checked comparator or adder fails a test vector
   * - 3
     - ``RELCMP``
     - yes
     - The two release compares disagree
   * - 4
     - ``ECC1``
     - no
     - A corrected single-bit error, or a calendar entry with bad parity
   * - 5
     - ``ECC2``
     - yes
     - An uncorrectable error in a word with pointers, sequence numbers or
       window state
   * - 6
     - ``CRC``
     - no
     - A header CRC-8 or control CRC-16 error

Calendar entries (``CAL[p][s]``) address the shadow bank and hold the fields
below. Bit 7 reads back the stored parity (the XOR of bits 6:0) and is ignored
on write.

.. list-table:: Calendar entry
   :header-rows: 1
   :widths: 10 20 70

   * - Bits
     - Name
     - Meaning
   * - 3:0
     - ``DST``
     - Destination endpoint
   * - 5:4
     - ``CLASS``
     - Class
   * - 6
     - ``VALID``
     - The slot carries a cell
   * - 7
     - ``PARITY``
     - Stored parity, read only

After reset a sweep writes zero to both banks, shadow bank first, and takes a
little over 8,192 cycles. Swaps and look-ahead reads start only when it ends,
so an earlier ``CAL_CTRL.ARM`` waits for it. Software can program the shadow
bank at once. An access to a word the sweep has not reached yet first clears
the aligned block of 16 words that holds it, which the sweep then skips, and
completes in about 20 cycles. For example, a write to plane 3, slot 1000 (word
4,072) right after reset clears words 4,064 to 4,079 of the shadow bank.

Shadow configuration
--------------------

``PLANE_MASK``, ``EP_COUNT``, ``CLASS_MODE`` and ``DELAY`` are shadows.
Writing 1 to ``COMMIT`` sets commit pending. At the next superframe boundary
the active copies take the shadow values, in the cycle after the boundary, and
commit pending clears. Shadow writes while commit is pending are ignored and
answered with ``pslverr``.

Requests that meet
==================

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests in the same cycle
     - Outcome
   * - APB write to a counter and a counted event
     - The counter takes the written value plus the event
   * - ``INT_STATUS`` write-1-to-clear and a new event on that bit
     - The bit stays set
   * - ``COMMIT`` write and a superframe boundary
     - The commit applies at the following boundary
   * - ``TB_CTRL.ARM`` write and a pulse
     - The load is taken at the following pulse
   * - ``CAL_CTRL.ARM`` write and a superframe boundary
     - The swap happens at the following boundary. The same holds for a
       write whose access phase is fewer than 20 cycles before the boundary,
       because the swap is decided at plane 0's look-ahead read of slot 0.
   * - Calendar APB access and the look-ahead read
     - The look-ahead read goes first, the APB access waits
   * - Calendar APB access while a swap is armed
     - Order free: the access lands in whichever bank is shadow when it is
       performed. Software waits for ``CAL_SWAPPED``.
   * - Pop and append on one VOQ
     - Both apply. A VOQ that was empty is not popped in that cycle.
   * - Two control cells for one peer on different planes
     - Passed on one per cycle, in round-robin order over the planes. Either
       may be judged first (`Control sequence`_).
   * - Sync applied to a window and a cell arriving for it
     - The sync goes first and the cell is judged against the new window
   * - Gap timeout and the missing cell arriving
     - The cell is accepted and nothing is skipped
   * - Grant received and a credit cell sent on one flow
     - Both apply
   * - Packet go and a grant or VOQ update for the same flow
     - The go is served first and answered exactly ``RSF_GO_LAT`` cycles
       later. The grant or update then sees the advanced ``next_seq``.
   * - Free from rob and a request lane for the same window
     - They take turns in the window pipeline, the free first once its queue
       is three deep. Each sees the other's result.
   * - Realignment and a release countdown reaching zero
     - The countdown is reloaded from the new timebase first
   * - Two release queue heads due in one cycle
     - The lower plane is released, the other is dropped as ``SCHED_LATE``
   * - Scheduled first beat and a packet beat for the output register
     - The scheduled beat goes first, the packet beat waits
   * - Scheduled first beat and a held output beat
     - The scheduled cell is dropped (``RSM_SCHED_BP``)
   * - Owed null beat and a cell of the same scheduled stream
     - The null beat takes the cell's cycles and the cell is discarded
   * - Fault kill and a cell on the wire
     - ``pl_tx_valid`` drops at once and the cell is cut short

Changes from the architecture
=============================

* A quiet endpoint drops every received cell except announcements, and
  ``QUIET`` must cover twice the worst plane latency after the latest
  announcement relied upon. Without this, a message from a peer that had not
  yet seen the announcement could reach the new life after its quiet period.
* ``pkt_end`` and ``backlog`` count the unsent rest of the packet in progress.
* A resync echoes the epoch of the request it answers, and a source acts on it
  only for its current epoch.
* A sync for a synced window whose ``next_seq`` lies inside ``[freed,
  limit]`` is deferred until ``freed`` reaches it. This is used by idle
  credit reclaim and mode changes.
* The ``GAP_TIMEOUT`` reset value is 10,240 cycles instead of 512. At 512
  cycles cells that were queued in the planes under full load were skipped
  and then dropped on arrival (`Resequencing and egress`_ gives the bound).
* The scheduled release queues are linked lists in a link RAM of their own
  (512 words of next address, release time and parity), not in the cell
  metadata, so the metadata port stays free for arrivals and credit releases.
* Release countdowns are reloaded at every superframe boundary and not only
  at a realignment, because an armed load also steps the timebase on the
  grid.
* A scheduled cell dropped from an open packet for host backpressure leaves
  the stream owing a null beat, which is sent in a free cycle.
* The reorder table of rsf_rob carries a (14,9) SECDED code instead of
  parity, so a double-bit error in an entry is detected as the uncorrectable
  fault that design review row B5 asks for.
* A skip frees the space of the skipped sequence numbers at once, so
  ``freed`` counts ``expected`` less the released cells not yet freed rather
  than the first sequence number still in memory.

* A plane link has two cells of buffer and two credits in each direction
  instead of four. Two cells cover the link's credit round trip
  (`Link credits`_), and the four-cell receive buffers would have taken about
  9,200 flip-flops.
* ``TX_SCHED_MISS`` counts scheduled slots that could not be used. The cell
  stays queued, except a cell already popped for a slot whose plane restarts
  before its load, which is dropped at the source and counted there.
* Credit cells go to a peer only on planes it has confirmed through
  ``echo_epoch``, not on every plane in its receive mask. A plane that came
  back would otherwise carry credit cells that the peer's loss rule does not
  yet wait for.
* Idle credit reclaim, peer loss, receive masks with rotating control cells,
  busy-plane keepalives with a free calendar slot in every 8, the one-cycle
  pulse tolerance with countdown reload, and the mode change hold are new.

Protocol model
==============

The credit loop is checked with a Murphi model (``dv/model/credit_msgs.m``),
which ``make model`` runs with rumur. The model has one source flow and one
window. Each direction holds up to two messages in flight, which may be lost
or delivered in any order, so it stands for two planes. A data cell can be
overtaken by one later cell and a control cell by one later control cell.
Either end can be reset at any time, and the destination can lose its peer
while the window is synced. The source can stop serving its peer at any time
(the peer's ``PEER_EN`` bit is cleared or ``EP_COUNT`` shrinks past it) and
serve it again later. A stop unsyncs a synced flow exactly as a peer loss
does and leaves an unsynced flow as it is, so a stop followed at once by
serving again also stands for a peer loss at the source, in any state. While
the source does not serve its peer, it drops every message from it, sends no
request or announcement and starts no packet, but the cells of the packet in
progress still leave. At some point faults stop, and from then on nothing is
lost or reset and the source serves its peer. After every step we rotate the
sequence and control numbers so that the sender's own counter is zero, which
covers a wrap at every position without extra states.

The model has no planes, stamps or plane masks, so it does not model the
loss rule of `Resequencing and egress`_. A skip by plane order is one of its
gap timeouts, which may fire at any time. The model therefore shows that the
credit loop recovers from any skip, but not that only lost cells are
skipped, which rests on plane order and the close cells.

.. list-table:: Sizes
   :header-rows: 1
   :widths: 40 30 30

   * - Quantity
     - Block
     - Model
   * - Sequence numbers
     - modulo 4,096
     - modulo 8
   * - Window
     - 64 cells
     - 2 cells
   * - Grant unit
     - 4 cells
     - 1 cell
   * - Packet
     - 1 to 32 cells
     - 1 or 2 cells
   * - Epoch
     - 3 bits
     - 1 bit
   * - Control sequence
     - 12 bits
     - modulo 6

At this size a wrap, a window-full stall, a lost grant, a lost request, a
reordered sync request and a reset of either end all meet in one run. Cells
carry no identity. Instead every sync session of the source has a ghost
number, which moves on when a synced flow gives its credit back or the source
is reset, and the data checks compare sessions and sequence numbers.

.. list-table:: Checked properties
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Meaning
   * - Window bound
     - ``limit - freed`` never exceeds the window, ``expected`` lies between
       ``freed`` and ``limit``, and every held cell lies below ``limit``.
   * - Ownership
     - An accepted cell belongs to the session the window was synced to, and
       no two cells are held for one sequence number. A source takes a grant
       only from a window synced to its current session.
   * - Order
     - A window is synced again only to the same or a newer session, and a
       sync of a newer session is never taken as a repeat. With release in
       sequence order this rules out duplicated and misordered cells.
   * - Credit conservation
     - While flow and window are synced in the same session, the reserved
       space from ``freed`` to ``limit`` is the sum of cells released but not
       freed, cells held, in flight or lost, credit unused at the source, and
       grants the source has not yet received. Every part is non-negative,
       and every held cell lies below the source's ``next_seq``.
   * - Complete handling
     - A message that a state does not expect is an error.
   * - Deadlock freedom
     - From every state, faults can stop and a cell can then reach the head
       of the window (a rumur liveness property). No state is stuck.

.. list-table:: Result of ``make model``
   :header-rows: 1
   :widths: 25 20 20 35

   * - Model
     - States
     - Result
     - Run time
   * - ``credit_msgs``
     - 4,566,100
     - No error found
     - 288 s with two threads on a busy 8-core machine
   * - ``plane_join``
     - 3,558,693
     - No error found
     - 152 s with two threads on a busy 8-core machine

To see that the model can fail, we planted one fault at a time in a copy.

.. list-table:: Planted faults
   :header-rows: 1
   :widths: 55 45

   * - Fault
     - Caught by
   * - The destination applies a sync request with its applied epoch
     - Credit conservation, after 32,813 states
   * - A completion grant ignores the window
     - Window bound, after 42,317 states
   * - The source takes a grant of another epoch
     - Ownership, after 25,222 states
   * - A quiet destination takes requests and data
     - Credit conservation, after 75,992 states
   * - The source takes a late grant behind its limit and skips its control
       sequence check
     - Credit conservation, after 33,011 states
   * - After a peer loss the window applies a sync request of the epoch it
       kept
     - Credit conservation, after 24,380 states
   * - An unsynced source ignores a resync that echoes its epoch
     - Cells keep flowing (liveness), after 4,518,796 states

The source's test that a new limit lies ahead of its own never decides in the
model, because the control sequence check already drops every late grant.
Removing that test alone gives no error.

A stop that leaves a synced flow synced gives no error either. When the
window has lost its peer meanwhile, the source's next request is answered
with a resync, and the cells it sends before that are dropped by the
unsynced window. The model allows such drops and tracks no packets, so it
does not show that the unsync at a stop keeps those packets from being lost.

What the model leaves out
-------------------------

* The grant scheduler's DRR, pacing and completion reserve, and the credit
  space shared by several windows.
* Idle credit reclaim, deferred syncs and mode changes.
* Reassembly. Cells carry no SOP or EOP, so a packet cut by a gap skip is
  left to the reassembly tests.
* Scheduled traffic, keepalives and receive masks.
* The quiet period is abstracted. A reset end's own messages vanish at the
  reset. It leaves its quiet period only once one of its announcements has
  arrived, none is still in flight, and nothing the peer sent before hearing
  the last copy is still in flight. Every copy is thus treated as relied
  upon, including the ones sent after 512 cycles. A source that restarts
  while it does not serve its peer stays quiet in the model until it serves
  the peer again and one of its announcements has arrived. The block ends its
  quiet period on time, and that peer gets no announcement of the restart.
* The packet charged behind the one in progress. The model's source charges
  a packet only when it starts it.

The number of resets and stops is not bounded.

Decisions and counterexamples
-----------------------------

Each counterexample below is also a test.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Decision
     - Test
   * - The window must hold the longest packet plus one grant unit less one
       cell. With a 2-cell window, a 2-cell unit and a source left with one
       cell of credit, a 2-cell packet could never start, because its
       completion grant rounds up to two cells and would take ``limit -
       freed`` to three. The block meets it, since 64 is at least 32 + 4 - 1.
     - ``crd_completion_misaligned``
   * - The window must be smaller than half the sequence space, or a fresh
       grant a full window ahead looks like a stale one. With 64 and 2,048 the
       block has a wide margin.
     - none, a size rule
   * - A flow that loses its sync in the middle of a packet finishes the
       packet under the old epoch, and the epoch advances after the last cell.
       When the model advanced it at once, the window accepted cells of the
       new session under the old sync.
     - ``crd_resync_mid_packet``
   * - Announcements and resyncs can advance the epoch of an idle unsynced
       flow, but its next sync reports the same ``next_seq``. A window that
       applies an older copy and then a newer one ends in the same state, so
       syncing again to the same session is allowed.
     - ``crd_sync_copies``
   * - A window that loses its peer keeps its applied epoch and answers a
       sync request of that epoch with ``gnt_resync``, and an unsynced source
       advances its epoch on that resync. Without this, a copy of the sync
       request synced the window again at ``limit = next_seq`` while its old
       grant was still on its way, and the source then took credit the
       window did not reserve.
     - ``crd_peer_loss_stale_grant``

A 1-bit epoch is enough in the model because the control sequence check
already drops any sync request older than the newest accepted control cell.
The epoch only has to tell a sync from later copies of itself that are still
newer than everything accepted. In the block a sync request can be overtaken
by at most seven later control cells to the same peer (32-cycle spacing,
20 to 200-cycle planes), and the 3-bit epoch keeps its value over that span.

Grant scheduler
---------------

The grant scheduler needs no model of its own. A visit is one request in the
window pipeline of ``rsf_crd_dst``, like a request lane or a free. The
pipeline computes one window per cycle from the word it read, with the three
words still on their way into the table forwarded over it, and updates the
reserved-space sum in the same stage. So every request, a visit included,
sees the result of every earlier one, and the ``a_reserved_sum`` assertion
checks the sum against the table in every cycle.

Plane join
----------

A second model (``dv/model/plane_join.m``) checks the join handshake of
`Plane selection`_ against the loss rule of `Resequencing and egress`_. One
source sends to one window over two planes. Each plane keeps its order and
delivers its head cell whenever it likes, so the two planes overtake each
other freely. The source's link to either plane can go down and come back at
any time, and any cell can be lost until faults stop. The source sends credit
cells and control cells with its transmit mask and mask epoch, and the
destination answers with control cells that carry the echo. The destination
keeps the newest stamp per plane and skips a missing cell once every plane in
the source's announced transmit mask has delivered a later stamp. Stamps are
kept as send order, so they compare exactly and never wrap.

The model checks that no skipped cell is still in a plane that stayed up at
the source, that every plane open toward the peer is in the peer's view of
our transmit mask, and that from every state, once faults stop, the window
drains and the source can send again. Cells in a plane that went down at the
source count as lost and may be skipped.

.. list-table:: Sizes
   :header-rows: 1
   :widths: 40 30 30

   * - Quantity
     - Block
     - Model
   * - Planes
     - 4
     - 2
   * - Window
     - 64 cells
     - 3 cells
   * - Cells in flight on one plane
     - up to 512 toward one destination
     - 2
   * - Later control cells that can overtake one
     - up to seven
     - one
   * - Mask epoch
     - 3 bits
     - current or older

With the handshake switched off (``HANDSHAKE`` 0) the model fails after
270,114 states. The source sends cell 0 on plane 1, its link to plane 0 goes
down, and a control cell on plane 1 takes plane 0 out of its transmit mask.
Plane 0 comes back and cell 1 goes on it at once. Cells 2 and 3 follow on
plane 1 behind the control cell, and once they have arrived the window skips
cell 1 while it is still in plane 0. ``top_plane_join_slow`` is this case in
the block.

We had to decide two things. The window needs three cells, because with two
the only stamp after the bound can come from a control cell, and that cell
already carries the new mask. The gap timeout fires in the model only once no
cell of the window is left in a plane, which the bound on ``GAP_TIMEOUT``
gives the block. Without it, a window whose last cells were lost waits
forever, because no later cell comes to bound the gap.

The model leaves out:

* the receiver's link state and receive masks, so the destination's planes
  are always up,
* the active plane mask with its close cells and drain, with which the model
  ran past 10 million states and six minutes at a window of two cells,
* restarts of either end, and with them the restart rule for stamps and the
  echo after a peer's reset (design review row C4),
* the wrap of the 24-bit stamps (design review row C3) and of the 3-bit
  epoch, which needs eight gains within one round trip,
* the cycle between a gain and the epoch increment, because the model opens
  the active planes at once,
* the credit loop, which ``credit_msgs`` covers. The source may send while
  ``next_seq`` is less than a window ahead of ``expected``.
