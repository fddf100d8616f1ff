=========
Test plan
=========

We verify Ralstonite-FAB at three levels. The primitives in ``rtl/lib`` and
the two hardest units, ``rsf_crd`` and ``rsf_rob``, have testbenches of their
own, each with a reference model of the unit. The top-level testbench
(``dv/top/tb_top.sv``) runs four endpoint instances over a four-plane model
and scores every delivered packet against the transaction-level reference
model. Unless a test says otherwise, each plane adds a random latency of 20 to
200 cycles, and every class runs in credit mode.

Every test is self-checking and is listed in ``dv/tests.list`` with its fixed
seed. ``make test`` builds and runs the list from a random initial state with
assertions on. A test passes when it prints ``TEST PASSED`` and no assertion
has fired. In the tables below, a test that does not exist yet is marked
planned, with the name it will get.

End-of-test checks
==================

Most top-level tests close with the same checks once traffic has gone quiet,
so the tables below only add what a test does beyond them.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - Meaning
   * - Delivery
     - Every packet arrives once, in order within its flow, on the right
       ``tid`` and ``tdest``, with an intact payload. A packet may be missing
       only if the test caused a loss on its flow, and a packet that lost a
       cell is never delivered.
   * - Credit conservation
     - Each flow's last request has ``next_seq`` equal to the next sequence
       seen on the links and no backlog. ``limit - next_seq`` lies between 0
       and 64, and the unused credit toward a destination fits its credit
       space.
   * - Counters
     - Every drop counter read over APB equals the model's count, except
       ``CTL_STALE``. For it we record every control cell as it reaches an
       endpoint and work out the smallest and largest count that any judging
       order and hold-off end allowed by the control sequence rules gives, and
       the counter must lie in that range.
       ``PKTS_IN`` and ``PKTS_OUT`` equal what the hosts sent and received.
   * - No resync
     - ``RESYNC_CNT`` has not moved since start-up and no grant with
       ``resync`` was seen on the planes. Tests with a reset or a dead plane
       leave this check out.
   * - Fault
     - The ``fault`` output is low.

Primitive library
=================

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Must show
     - Test
   * - ``rsf_preg`` follows random writes, flags every flipped stored bit and
       every write with the latent input, and clears its error on reset.
     - ``lib_preg``
   * - ``rsf_fifo`` matches a queue model through fill and drain phases, flags
       a latent fault on a pointer write, and takes a push in the first cycle
       after a reset in mid-traffic.
     - ``lib_fifo``
   * - ``rsf_secded_enc`` and ``rsf_secded_dec`` correct every single-bit
       error in all 72 positions, flag random double errors, keep the Hsiao
       column structure, and flag the latent input.
     - ``lib_secded``
   * - The multi-lane codec at 8 lanes and 1 lane matches the single-lane
       primitive, corrects one error in each of two lanes, and flags two
       errors in one lane.
     - ``lib_secded_w``
   * - ``rsf_crc8`` and ``rsf_crc16`` match a table-driven byte-wise
       reference, including the check value of "123456789", and the latent
       input corrupts the result.
     - ``lib_crc8``, ``lib_crc16``
   * - The single-port and two-port RAM models match an array model. A read
       holds its data through later writes and idle cycles, and a two-port
       read sees the word before a write in the same cycle.
     - ``lib_ram_sp``, ``lib_ram_2p``
   * - ``rsf_sync2`` delays by two edges, and ``rsf_rst_sync`` asserts
       asynchronously and releases on the second edge.
     - ``lib_sync``
   * - ``rsf_rr_arb`` at 5 and 64 requesters grants the first request after
       the last grant, is fair with every requester active, flags a latent
       pointer fault, and restarts at requester 0 after reset.
     - ``lib_rr_arb``
   * - ``rsf_seqcmp_chk`` and ``rsf_tsadd_chk`` give the functional result
       with no test pending, run every test vector in idle cycles (including
       a request in the only idle cycle of a busy stretch), flag the latent
       input and a flipped vector index, and recover.
     - ``lib_seqcmp_chk``, ``lib_tsadd_chk``
   * - The 32 state codes of ``rsf_fsm_codes.vh`` are 9 bits wide, at a
       pairwise distance of at least 3, carry the state number in their data
       bits, and match the published eight-state example.
     - ``lib_fsm_codes``

Credit protocol
===============

The unit tests drive ``rsf_crd`` against peer models and check its windows,
grants and control cells every cycle. Among the checks: no window passes
``limit - freed`` of 64, a limit never moves back, grants come in whole
units, the reserved space fits the credit space, and a best-effort grant never
goes out while a guaranteed window waits, except after a GC visit that may
have been blocked by its window or by credit space. The testbench sees the
visits through a probe in the compute stage and judges the block from its own
window model. A window update to rsf_rob that repeats the limit, ``next_seq``
and synced flag of the window's previous update fails as well, unless it
goes with a sync of the window or a reset, a disable or an unsync of its peer
came in between.

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Must show
     - Test
   * - With one peer and one flow each way, the quiet period lasts
       ``QUIET`` cycles and carries announcements only, each window syncs
       once, one packet goes each way, and 20 more packets over three refresh
       periods cause no resync.
     - ``crd_basic``
   * - Six endpoints with mixed class modes, three active planes and 3% of
       control cells lost, delayed or reordered. One peer restarts in
       mid-traffic and is announced to. Traffic keeps flowing and every
       per-cycle check holds.
     - ``crd_random``
   * - A cell is lost while the source is stuck on a 32-cell packet.
       ``limit - freed`` stays within 64 and the completion grant follows the
       gap skip.
     - ``crd_review``
   * - A request overtaken by its own data, and an older control cell
       arriving late, leave the window synced. The late cell is counted as
       ``CTL_STALE`` and causes no resync.
     - ``crd_review``
   * - A late copy of a sync request with a newer epoch does not rewind the
       window. At the source, a grant echoing an old epoch after a resync
       sends nothing, and the new echo restarts the flow.
     - ``crd_review``
   * - The same middle-cell loss at the top level on planes of 20 to 24
       cycles. The packet is dropped and counted, no foreign data is
       delivered, and the window bound assertions in ``rsf_crd_sva`` and
       ``rsf_rob_sva`` hold.
     - ``top_review1``
   * - Steady traffic on two planes of 20 cycles and two of 200 cycles gives
       no resync and no drop.
     - ``top_review1``
   * - A grant and then a request of a busy flow are dropped by the plane
       model. Refresh repairs both, and no credit leaks.
     - ``top_lost_ctrl``
   * - One flow passes sequence 4,095 while a slow host keeps its window
       full, with no drop and no misorder.
     - ``top_seq_wrap``
   * - One endpoint is reset under traffic while its peers hold its flows.
       The peers drop what they hold from it and resync on their own. Every
       packet they had not started when its restart announcement reached
       them is delivered, including packets queued before the reset, and
       credit is conserved on every flow.
     - ``top_ep_reset``
   * - A peer resets while this endpoint holds unused credit from it. The
       old credit carries no cell into the peer's new life, and every packet
       queued for the peer after it is announced is delivered.
     - ``top_peer_reset``
   * - A window holds 40 cells of complete packets behind host backpressure
       when its source resets. Through the sync they stay charged until
       delivered or dropped, so with another source and the restarted one
       asking for the whole credit space, no credit cell is lost and no
       scheduled cell is dropped except for host backpressure.
     - ``top_sync_drain``
   * - A destination loses power with 200 packets queued for it. Traffic from
       the same source to other peers, and all other traffic, is still
       delivered.
     - ``top_dead_peer``
   * - A peer falls silent (its control cells toward the source are dropped
       by the plane model) until the source counts it lost and flushes, and
       its next control cell arrives while the flush still runs, three times
       with ``REFRESH`` of 320 to 400 and packets of 1,024 to 2,048 bytes.
       Every flow sends each packet from its SOP cell on, and ``ING_FLUSH``
       grows by exactly the cells of the packets for the peer that never
       arrive.
     - ``top_flush_loss_ends``
   * - Sixteen endpoints at one source, twelve of them stand-ins whose
       control cells the testbench puts on the planes every 100 to 180
       cycles, and every endpoint with ``REFRESH`` of 320 to 400. The source
       keeps packets of 1,024 to 2,048 bytes queued, two in three for one
       peer, until that peer falls silent and is counted lost, three times.
       With the two live real peers, that makes about one control cell every
       10 cycles while the flush runs. No assertion fires, ``ING_FLUSH``
       grows by exactly the cells that were queued or taken for the lost
       peer and not started, ``RX_CTRL`` equals the control cells seen at the
       receive pins, no backlogged flow to a live peer stalls for 2,048
       cycles, and every other packet is delivered.
     - ``top_flush_ctl_burst``
   * - Fifteen peers at one source, twelve of them stand-ins, each sending
       control cells every 32 to 40 cycles on its own plane while fewer
       than two cells wait for that link, so the four receive links carry
       close to four control cells per 18 cycles for 6,000-cycle stretches.
       The stand-ins grant 64 cells beyond the reported ``next_seq``, echo
       the source's ``mask_epoch`` and change the backlog of their requests
       in every cell. The source's host sends packets of 64 to 2,048 bytes,
       two in five of one cell, to every peer. Between stretches one real
       peer falls silent until it is counted lost, and the source's
       ``EP_COUNT`` is lowered to 8 and raised to 16 again. No assertion
       fires, ``RX_CTRL`` equals the control cells from sources below the
       count seen at the receive pins, ``RX_SRC_DISABLED`` grows by the
       others, ``ING_FLUSH`` grows by exactly the cells of the packets that
       never left, every packet that started leaves whole, and the links
       average at least three control cells per 18 cycles.
     - ``top_ctl_flood``
   * - Sixteen endpoints at one source, twelve of them stand-ins that send
       control cells every 100 to 300 cycles, with ``REFRESH`` 344 at the
       source, 240 to 300 at the peer that falls silent and 320 to 400 at
       the other two. The source's host keeps four
       packets of one to three cells at the port (each count equally likely),
       two in three for one peer, in all four classes. That peer falls silent
       toward the source until ``ING_FLUSH`` moves and speaks again 200 to
       800 cycles later, 96 times with 2,500 cycles between, and after the
       last time one packet of each class for it must arrive. Every credit
       cell to the peer belongs to a packet whose SOP cell left before it,
       in sequence order, every packet that started is delivered, and
       ``ING_FLUSH`` grows by exactly the cells of the packets for the peer
       that never left. The peer counts no reassembly drop and no assertion
       fires. With ``+sva_off`` the assertions are switched off, so the
       test's own checks judge the run alone.
     - ``top_loss_go_flush``
   * - Four endpoints. The source's host keeps four packets of 64 to 192
       bytes at the port, two in three for ep3, in all four classes. With
       ``REFRESH`` 320 to 400, ten times the source's ``EP_COUNT`` drops to 3
       at one boundary and returns to 4 at the next. Then, with the default
       ``REFRESH``, ``CTRL.ENABLE`` is cleared 16 times for 10 to 1,500
       cycles, and after the last enable
       two packets of every flow must arrive. A SOP cell to ep3 must leave
       within 20 cycles of a removal in at least one round, and likewise of
       a disable. Every credit cell of the source belongs to a packet whose
       SOP cell left before it, in sequence order. At most two packets to
       ep3 start after a removal, and none later than 300 cycles after it. A
       packet that started leaves whole unless a disable cut it, at most one
       is cut per disable, and one that left whole in the count phase is
       delivered. Every packet to ep3 taken more than 40 cycles
       after a return is delivered whole and in order, unless it was still
       queued at the next removal or a disable took it, and each lost one is
       named. A packet counts as queued at the removal only if no later
       packet of its flow left before it. After each return, the first
       credit cell of every class to ep3 must follow a control cell to ep3
       with a sync request for that class, sent after the return.
       ``ING_DEST`` counts the packets that reached the port
       while ep3 was removed, and ``ING_FLUSH`` the unsent cells of the
       others that never left or were cut, each packet within 40 cycles of
       a count change going to one counter or the other.
     - ``top_flush_go_race``
   * - Four endpoints, eight rounds, each with its own source, destination
       and ``REFRESH`` (320 to 1,000 at the source and the other endpoints,
       320 to 2,048 at the destination but at most four of the source's
       refresh ticks, so no live peer is counted lost). The source's host keeps three packets of 64 to 1,024
       bytes queued or in flight for every peer in every class. At a random
       cycle the destination's ``PEER_EN`` bit is cleared at the source.
       Six rounds keep it clear for 600 to 4,000 cycles beyond six of the
       destination's refresh ticks, so the destination counts the source
       lost, and two end it before five ticks where the tick allows. Meanwhile
       the host keeps one packet of each class for the destination at the
       port. After the clear at most two packets to the destination start,
       none later than 648 cycles after it, and no control cell goes to it
       later than nine slots after it.
       ``ING_DEST`` grows by exactly the packets given while the bit is clear,
       none of them arrives, and ``ING_FLUSH`` does not move. Every packet
       queued for the destination at the clear and every one given after the
       bit is set again is delivered, and ``ROB_UNSYNCED`` stays zero at the
       destination. After the set, the first packet of each class to the
       destination follows a sync request of that class and a grant that
       echoes its epoch and was sent after it.
     - ``top_peer_en_hold``
   * - Four endpoints, eight rounds, each with a random source and
       destination, ``REFRESH`` of 320 to 2,048 at each of the two (the other
       endpoints take the smaller) and packets of 64 to 512 bytes in all four
       classes at every host port, two in three of the source's for the
       destination and half of the destination's for the source. In each
       round, chosen at random, the destination clears its ``PEER_EN`` bit for
       the source for more than six of the source's refresh ticks, or its
       ``EP_COUNT`` drops to the source's number for one superframe, or both
       ends clear each other's bit at different times for 2 to 9 ticks of the
       other end. As soon as an end serves its peer again, its host gives one
       single-cell packet per class for that peer, which a flow still holding
       old credit would send at once. We find the stretches in which an end
       may count the other lost from the control cells at its receive pins. A
       packet that reached the port while its destination was not served
       counts in ``ING_DEST``, one that reached it during a sure loss or was
       queued when a loss or removal began counts its cells in ``ING_FLUSH``,
       and one within 64 cycles of an edge may go to either.
       ``RX_SRC_DISABLED`` counts the cells that reached the pins from a peer
       that was not served. At most two packets start toward a peer after it
       stops being served. A packet whose first cell leaves after its source
       serves the destination again, or after both serve each other again, is
       lost only when the destination refused one of its cells. Each packet
       taken after both ends also hear each other again is delivered in order,
       within 40,000 cycles and before the next round, as is every packet
       between other endpoints, and ``ROB_UNSYNCED`` stays at zero.
     - ``top_peer_en_far``
   * - Endpoint 0 (``REFRESH`` 813, its peers 1,000, 1,100 and 926) lowers
       its ``EP_COUNT`` to 2 under traffic of 64 to 1,024 bytes in every
       class, so endpoints 2 and 3 are no longer served. In phase A it is
       reset once they have surely counted it lost, programmed again with
       ``EP_COUNT`` 2 and enabled, and 1,500 cycles after ``STATUS.QUIET``
       clears the count goes back to 4. Phase B resets it 300 cycles after
       the count drops, before any peer can count it lost, and phase C
       restarts it by clearing ``CTRL.ENABLE`` for 200 cycles. We take a
       control cell as accepted at a peer once more of the cells from
       endpoint 0 have been judged there than its ``CTL_STALE`` grew by.
       Each peer accepts one within two of its own ``REFRESH`` periods of
       the count taking effect, and every packet endpoint 0 is given for it
       after that is delivered in order within 40,000 cycles. ``CTL_STALE``
       at the peer grows by at most the cells of endpoint 0 that reach it
       between the count taking effect and 9/16 of ``QUIET`` after the
       accepted cell. Packets to and from endpoint 0 during a phase may be
       lost, and every later one is delivered.
     - ``top_reset_ep_count``
   * - Four endpoints on four planes of 20 to 200 cycles, ``REFRESH`` 983 at
       endpoint 0 and the other two, 1,109 at endpoint 1, and packets of 64
       to 1,024 bytes in all four classes to every peer. Endpoint 0 clears its
       ``PEER_EN`` bit for endpoint 1 and restarts in three phases while the
       bit is clear: a reset once endpoint 1 has surely counted it lost (six
       ticks of 1,046 cycles after the last control cell, plus 600), a reset
       200 cycles after the clear so that the bit is set again before five
       ticks, and a restart by ``CTRL.ENABLE``. The bit is set again 1,500
       cycles (200 in the second phase) after ``STATUS.QUIET`` falls. A
       control cell counts as accepted once more of endpoint 0's cells have
       surely been judged at endpoint 1 than its ``CTL_STALE`` has grown.
       Endpoint 1 must accept one within two of its refresh periods of the
       set, and every packet given for it from the set until 2,000 cycles
       after it accepts is delivered in order. ``CTL_STALE`` at endpoint 1 stays within
       the range that every judging order and hold-off end allow over all
       the control cells it received.
     - ``top_reset_peer_off``
   * - Two sources keep 200 cells queued in both GC classes toward one
       destination with ``QUANTUM`` 16 and 4, ``DRAIN_RATE`` 32 to 64 and
       planes of 30 cycles. Over 60,000 cycles the class with quantum 16
       gets 0.80 of the granted cells, within 0.06.
     - ``top_drr_quantum``
   * - One flow of single-cell packets on planes of 50 cycles runs for
       6,000 cycles with its real backlog of about 1,900 cells, and then with
       the plane model raising the reported backlog to 3,000, beyond what
       the 2,048-cell buffer can hold. Completion grants alone give one
       4-cell unit per round trip of at least 2 * (50 + 17) = 134 cycles, so
       at most 45 units and the 64 cells of the window, 244 cells in all.
       Both runs must move more than that, and the second at least 90% of
       the first. The specification bounds no latency inside an endpoint, so
       no higher least rate can be derived.
     - ``top_big_backlog``
   * - A peer that falls silent is counted lost after six refresh ticks of
       ``REFRESH - 63`` cycles, and no earlier than five. Every window of it
       that held credit sends rob a sync to its limit, the credit goes back to
       the windows of the live peers, no packet toward the lost peer is
       started, and traffic with the live peers goes on. The ``ING_FLUSH``
       count of its queued packets is left to the top level.
     - ``crd_peer_lost``
   * - A peer leaves the enabled set while a packet toward it is in progress
       and more are queued, by its ``PEER_EN`` bit for 1,500 cycles, by an
       ``EP_COUNT`` below it for 4,000, by ``PEER_EN`` for 8,000 with its
       control cells coming back three ticks after the enable, and by
       ``PEER_EN`` for three cycles. The packet in progress finishes and no
       other packet toward the peer is started while it is out. No control
       cell goes to it, its windows toward us send rob no sync, and it is
       never counted lost, nor within six ticks of the enable. After the
       enable every flow toward it sends a sync request, in the first
       control cell for a flow with work after a long absence, and starts
       no packet before a grant of that request's epoch comes back. Every
       packet kept queued, and every packet given after ``EP_COUNT`` is
       raised again, reaches the peer. The same holds for a flow whose sync
       request is unanswered when the bit is cleared.
     - ``crd_peer_off``
   * - Start-up with skewed planes and duplicated, reordered sync requests.
       No window is rewound and nothing is dropped. An older and then a newer
       copy of a sync to the same session end in the same state.
     - ``crd_sync_copies``
   * - A resync echoing an old epoch is ignored. A resync for the current
       epoch is followed by exactly one sync and no data loss.
     - ``crd_resync_epoch``
   * - With ``SCHED_PART`` at 384, 33 idle flows hold 99 cells. A 2,048-byte
       packet from another source is granted within two refresh periods, and
       no cell in flight is lost.
     - ``crd_idle_reclaim``
   * - A sync arriving with cells still in flight waits until ``freed``
       reaches its ``next_seq``. Nothing is dropped.
     - ``crd_deferred_sync``
   * - A grant from a reset endpoint's old life arrives after its quiet
       period has started and is dropped. No flow syncs from it.
     - ``crd_quiet_drops_old``
   * - A source left with one cell of credit starts a packet whose completion
       grant rounds up past a grant unit, and the window bound holds.
     - ``crd_completion_misaligned``
   * - Two GC windows of one peer with quanta of 16 and 4 cells stay
       backlogged with 200 cells while ``DRAIN_RATE`` is 32 to 64. Over
       60,000 cycles the first gets 80% of the granted cells, within 3
       points, and no more cells are granted than the tokens allow.
     - ``crd_drr_quantum``
   * - A flow of single-cell packets reporting a backlog of 3,000 gets extra
       grants up to the window. In 6,000 cycles it moves at least 400 cells
       and at least 80% of what a flow reporting 1,900 moves beside it.
     - ``crd_big_backlog``
   * - A request to a lost peer during the flush of its head packet reports
       backlog 0 with ``pkt_end`` equal to ``next_seq``.
     - ``crd_flush_pkt_end``
   * - A control cell stays offered while its peer's new receive mask drops
       the plane it was offered on. Within 40 cycles the offer moves to the
       planes the peer still receives on, and it is taken once rsf_spr takes
       control cells again.
     - ``crd_offer_mask_change``
   * - Four endpoints, ``REFRESH`` 400, every flow backlogged and control
       cells taken as in ``crd_refresh_load``. The transmit link of a random
       plane dies once in the quiet period and twice under traffic, and under
       traffic its plane goes down ``KA_TIMEOUT`` later (1,024, then 2,560)
       and comes back 400 cycles after that. rsf_spr is modelled to report
       the link waiting for a credit 64 cycles after it died. Every peer must
       get an announcement at least every 192 cycles in the quiet period, and
       a control cell at least every ``REFRESH`` plus 82 cycles under
       traffic. The assertion ``a_offer_moves`` checks in every unit and top
       test that an offer resting only on planes that cannot take it moves
       within two cycles when another plane can.
     - ``crd_dead_link``
   * - The same four endpoints and load, but peer 1 receives only on one
       random plane, and it is that plane's transmit link that dies, twice
       under traffic (``KA_TIMEOUT`` 1,024, then 2,560). Nothing can reach
       peer 1 until its plane goes down, but peers 2 and 3 must still get a
       control cell at least every ``REFRESH`` plus 82 cycles. The assertion
       ``a_offer_gives_way`` checks in every unit and top test that an offer
       whose every usable plane waits for a link credit is gone within ten
       cycles, except an announcement.
     - ``crd_dead_link_lone_plane``
   * - Sixteen endpoints, ``REFRESH`` 360, and every peer sends a control
       cell every 100 to 300 cycles, no faster than four planes carry them.
       Packets of 16 to 32 cells are queued, two in three for one peer,
       which then falls silent until it is lost. A walk over its 500 to 800
       queued cells makes a step every other cycle while
       ``crd_upd_ready`` is high, and every cell sent gives an update as
       well. No control cell or update is pushed into a full queue, the
       update queue stays below 8 entries, at least 40 control cells arrive
       during the walk and the walk finishes.
     - ``crd_flush_lanes``
   * - Fifteen peers send a control cell every 62 to 78 cycles for 20,000
       cycles, so the planes often carry four control cells in 18 cycles,
       each with four grant lanes. The host appends a packet of 1 to 3
       cells every 4 cycles and every pop gives an update. A flow that the
       model has allowed to start for 256 cycles must be eligible, a go
       the model allowed that long must be answered ok, and every control
       cell delivered must give its peer update.
     - ``crd_ctl_burst``
   * - Fifteen peers send a control cell every 62 to 78 cycles for 12,000
       cycles from the end of reset, so the syncs of all 60 windows are taken
       at the full rate too. Every flow keeps packets queued, so the cells
       carry four request lanes whose ``next_seq`` moves as cells are sent.
       No control cell may be lost (each one delivered gives its peer
       update, and no queue overflows), and after the peers fall silent every
       window whose last request was not a sync must show that request's
       ``next_seq`` in its window update. At least 200 cycles see four control
       cells in 18, at least 1,000 cells carry four lanes, and at least 500
       lanes change ``next_seq``.
     - ``crd_dst_burst``
   * - Sixteen endpoints, ``REFRESH`` 320, and every flow backlogged. Control
       cells are taken as the plane selector takes them under full credit
       load: in a slot of the offered plane, once data has passed the cell
       in seven such slots, or at once when it is flagged as an owed
       refresh. For 40 refresh periods every one of the fifteen peers must
       get a control cell at least every ``REFRESH`` cycles. The assertion
       ``a_refresh_offered`` checks every unit and top test for a peer that
       is offered no control cell for ``REFRESH`` plus 512 cycles, counted
       while some plane the peer may use has a link credit.
     - ``crd_refresh_load``
   * - Ingress appends good packets whole, drops bad ones at ``tlast`` with
       their counters and keeps the VOQ table in step with the link RAM.
     - ``ing_basic``
   * - A peer's loss ends while the flush walk is inside a 10-cell packet.
       The walk finishes that packet, and every packet that stays is sent
       from its SOP.
     - ``ing_flush_loss_ends``
   * - The VOQ updates of a head being flushed show no head and leave its
       cells out.
     - ``ing_flush_pkt_end``
   * - The VOQ updates of a head being sent report the length of the packet
       behind it before the head's last pop, a go given meanwhile makes that
       packet busy from the head's EOP pop, and a packet appended behind a
       head in progress is reported too.
     - ``ing_next_len``
   * - ``CTRL.ENABLE`` is cleared with a packet half sent and the next one
       charged. The rest of the started packet and the charged one are
       flushed and counted, and the packets behind them are sent after the
       enable.
     - ``ing_disable_mid_packet``
   * - The same at the top level under traffic. Every packet offered after
       the enable arrives, and the host port drains.
     - ``top_ing_disable_mid_packet``
   * - ``CTRL.ENABLE`` of one endpoint is cleared 42 times under full load in
       every class both ways and set again after 7 to 44 cycles (every value
       once), after a few gaps of 45 to 80 cycles and after one of several
       hundred, at a random phase. A second endpoint is disabled once for 9
       cycles. No queue inside the design overflows, the ports move again
       after each quiet period, only the started and charged packets are
       lost, and each disable's ``ING_FLUSH`` step lies between the number
       of packets it dropped and their cells.
     - ``top_enable_gap``
   * - rsf_ing with the source pipeline of rsf_crd. A go is asked for in the
       cycle after the first flush step of a lost peer's 6-cell head, and
       after the flush step of a single-cell head while ``EP_COUNT`` drops
       and grows back. Both gos are refused, nothing is charged, the heads
       are flushed whole and the next packet of each VOQ leaves whole. A
       charge behind a busy head answered in the first cycle of a disable
       makes that packet flushed too. No flush step of a VOQ is made while
       its bit of ``crd_voq_flush_wait`` is set or the update of its first
       flush step still sits in rsf_ing's update register.
     - ``ing_go_flush_race``
   * - The same bench. A 2-cell head of VOQ 14 is started by a go, and a
       single-cell packet to the same VOQ completes so that its append waits
       behind the head's SOP pop, which comes in the first cycle of a
       disable. Four cycles into the disable no head is busy, exactly the
       head's unsent cell is flushed, and the packet behind leaves whole
       after the enable.
     - ``ing_disable_pop_append``
   * - With 2,046 cells queued, a credit packet whose last cell the buffer
       refuses is followed by a 64-byte scheduled packet, which must be
       taken within 16 cycles.
     - ``ing_sched_behind_full``
   * - With 2,046 cells queued, runts of 16 and 32 bytes and 64-byte
       scheduled packets are offered back to back. Every beat is taken in the
       cycle it is offered, and a 48-byte credit packet is then held at its
       third beat.
     - ``ing_runt_then_sched``
   * - A flow that loses its sync in the middle of a packet finishes the
       packet under the old epoch. No cell of the next session is accepted
       under the old sync.
     - ``crd_resync_mid_packet``
   * - A window is synced and its grant is in flight when the destination
       loses the peer. A repeated sync request and the old grant must not
       leave the source with credit the window does not reserve.
     - ``crd_peer_loss_stale_grant``
   * - A restart announcement from a peer that was counted lost brings it
       back, resynchronizes every flow toward it and forgets its control
       sequence.
     - ``crd_lost_restart``
   * - One peer with its ``PEER_EN`` bit clear and one at ``EP_COUNT`` while
       the unit restarts, by reset and then by a disable. Neither gets a
       control cell in the quiet period. Once both are enabled after it,
       each gets two announcements with no valid lane, at least 32 cycles
       apart, before any normal cell, and nothing more of the kind later.
       The peers that heard the quiet period get no announcement after it.
     - ``crd_late_announce``
   * - A peer's echo of the mask epoch without ``echo_valid`` opens no plane,
       even when it equals the unit's epoch, in a normal cell and in an
       announcement. The unit sends its echo without ``echo_valid`` to a peer
       it has not heard from since reset or since it was last enabled, and
       with it once it has accepted a cell from that peer (design review row
       C4).
     - ``crd_echo_valid``
   * - A packet start races grant updates on one VOQ (design review row B4).
     - ``crd_go_b4``
   * - Table words with one and two flipped bits. One is corrected, two raise
       the unit's flag.
     - ``crd_ecc``
   * - Every kind of request meets the others on one window and one VOQ.
     - ``crd_same_window``
   * - A request of some kind in every cycle.
     - ``crd_every_cycle``
   * - Fifteen peers with a packet on every flow in turn, each way.
     - ``crd_all_windows``
   * - Every window update sent to rsf_rob matches the window model after
       grants, syncs, a restart and a peer loss. A missing, extra or wrong
       update fails.
     - ``crd_win_update``
   * - A normal request that is answered with a resync leaves the window and
       rsf_rob's copy unchanged.
     - ``crd_win_update_resync``
   * - A request that changes only the grant lane of a window (a resync of
       another epoch on a synced or unsynced window, or a copy of an old sync
       after a peer loss) sends no window update to rsf_rob.
     - ``crd_win_update_lane``
   * - A go with credit of exactly the packet length is given, and one cell
       less is refused, over a full lap of the sequence space.
     - ``crd_exact_fit``
   * - A best-effort packet blocked by idle windows of both tiers gets its
       space from the idle best-effort windows alone within two refresh
       periods, and a window whose synced peer restarts syncs at once to a
       request that reuses the old epoch.
     - ``crd_free_scan``
   * - Under full credit traffic from the peers, with a free from rsf_rob
       in most cycles, the endpoint is disabled and enabled again after
       gaps of 7 to 44 cycles and some longer ones (63, 64, 65, 100 and
       300). No queue of the unit is pushed while full. After each quiet
       period every window syncs again, the reserved cells fit the pool and
       frees keep moving.
     - ``crd_enable_gap``
   * - The same disables of 2 to 20 cycles with fifteen peers and every class
       in GC mode, so that most windows wait in the GC active list when the
       endpoint is disabled. The lists must not be pushed while full once the
       quiet period ends.
     - ``crd_enable_gap_lists``

Resequencing
============

The ``rsf_rob`` testbench checks every release against its model: ``freed``
never moves back or passes a held cell, a skip happens only after the gap
timeout, each read returns its own cell, and the drop counts match.

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Must show
     - Test
   * - One window with in-order and then reordered arrival releases every
       cell in order with no gap skip.
     - ``rob_basic``
   * - Twelve windows, one starting just below the wrap, with 2% loss, 3%
       duplicates and 4% stray cells. Gaps are skipped after the timeout and
       the unsynced, window, duplicate and resync drops match the model.
     - ``rob_random``
   * - A sync of a window that holds cells flushes them, counts them as
       resync drops, and restarts the window at the new sequence.
     - ``rob_sync``
   * - Five syncs are answered while rsf_rsm takes no descriptor, and the
       flush descriptors follow once it takes them again.
     - ``rob_sync_stall``
   * - While rsf_rsm takes nothing, seven descriptors wait for it, one fewer
       than the queue holds, and flush descriptors sent between timed-out gap
       skips leave the skips in window order with no gap passed over.
     - ``rob_budget_flush``
   * - Every kind of request returns to one window within the pipeline depth,
       and the forwarded word matches the model.
     - ``rob_b2b``
   * - All 64 windows open in turn with a request in every cycle.
     - ``rob_allwin``
   * - A double-bit error in a window table word and in reorder table entries
       raises the unit's flag.
     - ``rob_ecc``
   * - The plane-order rule skips a lost cell early and keeps a cell that is
       only queued on a slow live plane.
     - ``rob_plane``
   * - A source's last stamp on plane 2 before its restart reads as later than
       every cell of its new life. After the announcement, the resync and the
       first normal control cell, the new life's cells wait on plane 2 for
       3,000 cycles and none is skipped. Losses on plane 1 afterwards are
       still skipped by plane order.
     - ``rob_restart_stamp``
   * - Two old-life control stamps of a source that read as later than its
       new life wait on planes 1 and 2 and arrive only after the source's
       first normal control cells of the new life on planes 0 and 3. The new
       life's cells then wait on plane 2 for 3,000 cycles and none is
       skipped. Losses on plane 2 afterwards are skipped by plane order once
       a new-life control cell has come through it (design review row C5).
     - ``rob_restart_plane_gate``
   * - A source takes plane 3 out of its transmit mask with plane 3 down at
       its end, and 2^23 + 2^20 cycles pass with plane 3 up here. Its first
       cells on plane 3 after it returns wait there for 3,000 cycles while
       later cells pass on planes 0 to 2, and none is skipped. Losses on
       plane 3 afterwards are skipped by plane order (design review row C3).
       The run takes about 90 s.
     - ``rob_stamp_age``
   * - A cell that turns up after its window skipped it is dropped as behind
       the window, and its packet with it.
     - ``rob_behind``
   * - A sync while the window's released cells wait for the host keeps them
       charged as a draining count (design review row B3).
     - ``rob_drain``
   * - Scheduled cells next to credit traffic are presented two cycles before
       their release.
     - ``rob_sched``
   * - The release queues of ``rsf_rob_rel`` against their own model:
       admission drops, the exact release cycle, and no cell of a lower D
       among the old D's releases.
     - ``rob_rel``
   * - Single-cell scheduled cells due in every cycle from 8 before the wrap of
       the 24-bit stamp to 8 after it leave in their exact cycle, and the
       release checker stays quiet.
     - ``rob_rel_stamp_wrap``

Reassembly, calendar and registers
==================================

These units have short directed testbenches of their own, each with its
expected values computed in the testbench.

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Must show
     - Test
   * - Scheduled cells cut into credit packets at their exact cycles, host
       backpressure drops exactly the due cell, and gaps and timeouts close
       an open scheduled packet with an abort beat.
     - ``rsm_sched``
   * - The fail-silent kill lands at random points of a credit stream with the
       host ready 100, 60 and 20 percent of cycles. ``m_axis_tvalid`` is low
       in the first cycle of the kill.
     - ``rsm_fail_silent_valid``
   * - An armed load at a pulse one cycle early or late is applied at the
       expected boundary, and the grid stays.
     - ``cal_armed_tolerance``
   * - Credit descriptors of 1 to 32 cells, SOP lengths past the largest
       packet, early and late EOP, gaps, cells with no SOP and flushes. Payload,
       frees and every drop count match the model.
     - ``rsm_release_size``
   * - Packets of 1 to 32 cells, one in five with an uncorrectable cell. A bad
       packet is dropped whole, counted once and never reaches the port.
     - ``rsm_credit``
   * - The slot grid, the realignment warning, pulses one cycle early and
       late, and the calendar read one slot ahead.
     - ``cal_grid``
   * - Pulses up to three cycles off the grid, a bank swap armed at every
       offset around a boundary, and calendar accesses across it.
     - ``cal_boundary``
   * - Register writes with strobes, commit pending, clamps and the shadow
       registers applied at a boundary.
     - ``csr_regs``
   * - ``PEER_EN`` reset value, single peers set and cleared, partial strobes
       refused, and writes to every other register leave it unchanged.
     - ``csr_peer_enable``
   * - The go picker alone, against hints driven as rsf_crd times them. A
       BE VOQ gets no go while a GC VOQ is marked with cells behind its
       charged packet, also after that packet's last cell. The GC VOQ wins
       when its mark clears with its hint set in the same cycle, and a GC
       packet with nothing behind lets the BE packet be charged behind it.
     - ``spr_gc_hold``
   * - rsf_spr alone with plane 0 looped back. The link is cut one way until
       its silence restarts it, with ``KA_TIMEOUT`` swept over two slots so
       that some restarts fall between the choice of a cell and its load.
       Every control cell that rsf_crd sees taken is on the wire once, in
       order and with consecutive control sequence numbers. Every slot that
       the calendar gives the VOQ either starts its scheduled cell or counts
       ``TX_SCHED_MISS``. A refused keepalive goes in the next slot. A kept
       credit cell whose VOQ turns scheduled while the plane stays down past
       the mode change hold is still sent, and the VOQ's cells change kind
       only a full hold apart. On every plane ``spr_tx_credit_wait`` must
       follow a credit count kept at the pins, set once the count has been
       zero for 64 cycles and clear before, within four cycles either way.
     - ``spr_restart_ctrl``, ``spr_restart_sched``,
       ``spr_restart_keepalive``, ``spr_restart_mode_hold``
   * - The same bench with credit traffic to a peer that has not confirmed
       plane 0. No credit cell leaves until an update with a matching echo
       opens plane 0. An update whose echo does not match, or one that leaves
       plane 0 out, opens nothing. After the link restarts, plane 0 carries
       no credit cell until the next confirmation, and every credit cell
       popped is sent.
     - ``spr_restart_open_plane``
   * - The go picker alone, with one GC and one BE VOQ that each hold twelve
       packets of 9 to 32 cells and all the credit they need. Every GC
       packet is charged while the one before it is sent, no slot is left
       empty between GC packets, and every GC packet leaves before the first
       BE packet.
     - ``spr_gc_next``
   * - rsf_spr alone with all four planes looped back and active, offered
       control cells whose plane mask holds one or two planes, so that most
       offers leave out planes that are free. The peer hears every plane,
       then planes 0 and 1, planes 1 and 2, plane 3 alone and none of ours.
       Every cell leaves on a plane of its mask that is active and that the
       peer hears, or on any active plane of its mask when the peer hears
       none. Every offer is taken within 300 cycles and sent once, in order
       and with consecutive control sequence numbers.
     - ``spr_ctl_mask``

Traffic and throughput
======================

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Must show
     - Test
   * - A few packets of every class between every pair of endpoints,
       including 64-byte packets.
     - ``top_smoke``
   * - Random traffic from 64 to 1,500 bytes with gaps at the sources and
       host backpressure (``m_axis_tready`` 60% of cycles) on planes of 20 to
       200 cycles.
     - ``top_random``
   * - Uniform 64 to 1,500-byte packets on three planes sustain 4 Gb/s per
       endpoint over a 24,000-cycle window, with no drop. The run prints the
       rate of each endpoint, the control-cell overhead and a ``TARGET``
       line.
     - ``top_throughput``
   * - Three sources send every class into one destination with no drop,
       and the run prints the rate into it.
     - ``top_incast``
   * - A source queues 12 packets of 513 to 2,048 bytes in one GC and one
       BE class for one destination, BE first, while the plane model rewrites
       the destination's grants to the limits the source already holds, and
       then again in both GC and both BE classes. Once the grants pass, both
       windows hold credit for their next packets. Packets are charged in the
       order they leave, each after its credit arrived, so a BE packet must
       not leave while the source was known to hold credit for the next GC
       packet. The source is known to hold the limit that charged the last
       packet of that class and every limit that left the plane 72 cycles
       before the latest credit so far. A window can still hold up to 64
       cells of credit from the case before, so the first packets may leave
       during the hold. We therefore count cells from the next sequence
       number the links carried and judge every packet from the first one
       queued, and a GC packet competes only once it has been queued for 16
       cycles. The run prints the order in which the classes left.
     - ``top_spr_gc_first``
   * - Packets shorter than 64 bytes, longer than 2,048 bytes, with a bad
       ``tkeep`` or with an invalid destination are dropped whole and counted
       in drop counter order.
     - ``top_ing_bad_packets``
   * - The endpoint count is lowered at a boundary with packets queued for
       the endpoint beyond it, which still sends with the credit it holds.
       The flushed packets and the refused cells are counted. A packet
       toward it whose last beat comes after the change never reaches its
       VOQ and counts once in ``ING_DEST``, not per cell in ``ING_FLUSH``.
       Then the plane mask is narrowed with traffic running and nothing
       lost. The removed endpoint's host stops taking packets, so its credit
       space fills and it may reclaim idle credit. Its grants with resync
       are therefore allowed, while the kept endpoints must send none and
       apply no sync.
     - ``top_changes``
   * - One GC and one BE VOQ toward one destination fill while its control
       cells are held, BE first, and then again with both GC and both BE
       classes, on planes of 40 cycles. The newest held control cell then
       brings the grants of every class at once. With the same rule as
       ``top_spr_gc_first``, judged from the cells sent, no BE packet is
       chosen while a queued GC packet is covered by credit the source held.
     - ``top_gc_before_be``

Planes
======

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Must show
     - Test
   * - Plane 1 dies while packets of 1,024 to 2,048 bytes are spread over
       every plane. Affected packets are dropped and counted, no corrupt
       packet is delivered, every endpoint takes the plane down, and after
       revival every endpoint brings it back without a reset.
     - ``top_plane_kill``
   * - After a plane dies under full load, every endpoint is back to 4 Gb/s
       on three planes within two refresh periods.
     - ``top_plane_kill``
   * - A dead plane comes back without a reset. Every endpoint delivers at
       least 4 Gb/s on four planes, and the revived plane carries at least
       15% of the data cells.
     - ``top_plane_revive``
   * - A 32-cell packet has cells queued in a plane when it dies and the
       rest on the other planes. It is dropped whole and counted once.
     - ``top_split_dying``
   * - Under 3-to-1 incast, a fourth plane has two short outages and three
       longer than the keepalive timeout. Only packets with a cell inside
       the plane when it died may be missing.
     - ``top_flap_incast``
   * - The active plane mask goes to two planes and back to four under
       traffic. No data cell enters a masked plane after the boundary, and
       nothing is lost or resynced.
     - ``top_two_planes``
   * - Plane 3 has 190 to 200 cycles of latency and the others 20 to 30.
       Under full credit load it leaves the active plane mask of every
       endpoint at one boundary, comes back and leaves again. Every packet
       is delivered and nothing is dropped as ``ROB_WINDOW``.
     - ``top_rob_loss_mask_close``
   * - With two endpoints and four planes of 20 to 30 cycles, endpoint 1
       sends credit packets of 1,024 to 2,048 bytes to endpoint 0 at full
       rate. After 16,000 cycles the link from plane 2 to endpoint 1 fails,
       endpoint 1 takes the plane down and is reset, and it syncs again on
       the other three planes. Its load then stops, and the link comes back
       with plane 2 at 190 to 200 cycles. Plane 2 drops the control cells of
       endpoint 1 to endpoint 0 until the first credit cell of endpoint 1 has
       entered it, so the join completes through the echo on the fast planes
       and the first new cell on plane 2 is a credit cell. Full load resumes
       once the wider ``tx_mask`` has reached endpoint 0 on a fast plane. The
       plane 2 stamp that endpoint 0 holds from the old life must read as
       after the first new cell on the plane in each of eight rounds. In at
       least four rounds a credit cell on a fast plane, stamped after one
       still in plane 2, must reach endpoint 0 while the wider mask is known
       and no new cell has come out of plane 2. Every packet endpoint 1 takes
       in after its release is delivered, and endpoint 0 counts no
       ``ROB_WINDOW`` or ``RSM_GAP`` drop once the plane is back.
     - ``top_restart_old_stamps``
   * - With the same plane latencies and two endpoints, endpoint 1 sends
       credit packets of 1,024 to 2,048 bytes to endpoint 0 at full rate.
       The link from plane 3 to endpoint 1 dies, so endpoint 1 takes the
       plane down while endpoint 0 keeps it, and the link comes back about
       2,500 cycles after the down, 24 times. On every second return the
       control cells of endpoint 1 that announce plane 3 in ``tx_mask`` are
       dropped on planes 0 to 2 until the one the rotation puts on plane 3
       has had time to arrive, so endpoint 0 learns of the plane only from
       plane 3 itself. Plane 3 must carry credit cells of endpoint 1 again within one
       refresh period, two slow transits and 512 cycles of coming back up.
       No cell is lost in this case, so endpoint 0 must count no
       ``ROB_WINDOW``, ``RSM_GAP``, ``RSM_NO_SOP`` or ``RSM_LENGTH`` and
       deliver every packet.
     - ``top_plane_join_slow``
   * - The same case with 30 returns, where on every return each control
       cell of endpoint 1 whose ``tx_mask`` has plane 3 is dropped on all four
       planes for 1,500 cycles from the first one, so endpoint 0 keeps the old
       mask that long. No credit cell of endpoint 1 may enter plane 3 before
       endpoint 0 has sent an echo of the new ``mask_epoch`` after taking in
       a cell that carries it, and that echo has reached endpoint 1. Plane 3
       must carry credit cells again within one refresh period, two slow
       transits and 512 cycles of the release, and every packet is
       delivered with no ``ROB_WINDOW`` or reassembly drop.
     - ``top_plane_join_withheld``
   * - The echo race of design review row C4, with the plane latencies above
       and two endpoints. Endpoint 1 sends classes 0 to 2 to endpoint 0 at
       full rate, and its link from plane 3 goes down and up until its
       ``mask_epoch`` is 7. With the link down, endpoint 0 is reset. The
       link comes back at once, but plane 3 returns nothing to endpoint 1
       until a release timed from the first active plane of endpoint 0, so
       the plane comes up at endpoint 1 (epoch 0) at a chosen cycle after the
       quiet period of endpoint 0 ends. A 64-byte class 3 packet, whose
       queue was empty, makes endpoint 1 send its sync request shortly
       before that. Twelve rounds sweep the request from 0 to 30 cycles and
       the gain from 20 to 70 cycles after the end of the quiet period, and
       every second round drops the new ``tx_mask`` on planes 0 to 2 until
       it has arrived on plane 3. A round hits the race when the first normal
       control cell of endpoint 0 echoes 0 before endpoint 0 could have
       accepted a cell of epoch 0 and reaches endpoint 1 after the plane came
       up there. The test prints the hits, and how many of them had the
       request without plane 3 accepted first, and fails when there are none.
       Endpoint 1 must send no credit cell on plane 3 before an echo of its
       epoch with ``echo_valid`` set, sent after endpoint 0 took in a cell
       of that epoch, has reached it. This holds on every join, the
       preparatory ones included, and every packet that endpoint 1 started
       after the restart announcement reached it is delivered.
     - ``top_echo_before_accept``
   * - Only the link from plane 0 to endpoint 2 fails. After the keepalive
       timeout plus one refresh period, no peer sends a cell toward it on
       plane 0.
     - ``top_link_loss``
   * - The same with the link from plane 3 under full load. Every endpoint
       is back to 4 Gb/s within two refresh periods.
     - ``top_link_kill``
   * - Endpoint 0 runs with ``REFRESH`` of 320 to 500, the same on every
       endpoint, while all four endpoints send credit packets of 64 to
       1,500 bytes to each other in all classes. 3,000 to 5,000 cycles into
       the traffic both directions of its link to one plane die, so the
       plane takes none of its cells, returns no link credit and delivers
       nothing to it. Once the plane is down at endpoint 0 and 2,048 cycles
       have passed, the link comes back and credit cells must use the plane
       again both ways. This runs once with ``KA_TIMEOUT`` 1,024 and once
       with 2,560. The gap between two control cells from endpoint 0 to a
       peer, taken where a plane accepts them, must never pass ``REFRESH``
       plus 512 cycles, the margin of the crd refresh checker. No peer may
       hear nothing from endpoint 0 for six refresh ticks or grow
       ``ING_FLUSH``, and every packet is delivered or counted.
     - ``top_link_dead_refresh``
   * - Endpoint 2 restarts under traffic with ``REFRESH`` of 420 to 480,
       200 more at its peers, and ``KA_TIMEOUT`` 2,560. Once every plane is
       active in its quiet period, its link into one plane returns no more
       credit until the plane goes down there, which must not happen within
       ``KA_TIMEOUT`` of the last credit. While every plane is active, each
       peer must get an announcement at least every 218 cycles, that is a
       64-cycle round, the spacing S of 72 cycles, the 64-cycle credit wait
       and one slot for the move. Credit cells toward endpoint 2 that are in
       the plane 64 cycles before its down, or enter it until it is back,
       may be lost. Then, in eight rounds, one plane delivers nothing to a
       peer until the peer takes it down. The peer's control cells to
       endpoint 2 are held in the planes, and the newest, which lacks the
       plane in ``rx_mask``, is let through just after a control cell of
       endpoint 2 to that peer has entered the plane before, so that the next
       one is due on the dropped plane. The hold ends within four refresh
       tick periods of endpoint 2 after the last control cell from the peer,
       so the peer is never counted lost. Planes take 20 to 40 cycles here,
       the peers send no data to endpoint 2, and the rounds start once what
       they sent it before has been delivered, or after 4,000 cycles. Credit
       cells of the peer that are in the dropped plane when the hold starts,
       or enter it until the peer takes it down, may be lost, since the
       peer's new ``tx_mask`` can overtake them. From 77 cycles after the new
       mask has arrived, endpoint 2 must start no control or credit cell to
       the peer on the dropped plane. A round reaches the case when the last
       cell before the mask went on the plane before and the next did not go
       on the dropped plane within those 77 cycles. The test prints the count
       and fails when no round reaches it. Throughout, control cells to one
       peer must be at most ``REFRESH`` plus 249 cycles apart, and before
       the restart every control cell to a peer must take the plane after
       that of the cell before. No peer may grow ``ING_FLUSH``.
     - ``top_announce_blocked_plane``
   * - A data cell header and a control cell header are corrupted. Both are
       dropped and counted, and the packet behind the data cell is never
       delivered.
     - ``top_hdr_corrupt``
   * - Cells with a bad CRC-8, a bad CRC-16, a wrong destination or a
       disabled source are dropped and counted in filter order.
     - ``top_plane_rx_filter``
   * - Link credits are advertised again while a plane is down, and counts
       saturate at 2.
     - ``top_plane_link_credit_restart``
   * - One endpoint hears nothing on one plane until it takes the plane down,
       with ``KA_TIMEOUT`` swept over a slot, and the link comes back 200
       cycles after the plane went down. No cell is loaded without its
       credit, and every packet is delivered or counted. A credit cell that
       a peer sends on the plane after the link is back and before the plane
       is up again at the endpoint may arrive after its window skipped it.
       Its packet may then be lost, and the cell adds at most one
       ``ROB_WINDOW`` drop.
     - ``spr_credit_restart_sweep``
   * - Two endpoints send scheduled traffic one way only on plane 2. The
       plane never goes down.
     - ``top_plane_oneway_sched_keepalive``
   * - The active plane mask drops a plane of 190 to 200 cycles, with the
       others at 20 to 30 cycles, at one boundary on every endpoint while the
       three peers send credit packets to endpoint 0 at full rate, and takes
       it back, four times. The removals come under steady load, 1,000 cycles
       after the load restarts, with single-cell packets and with 32-cell
       packets. Each removal must find credit cells for endpoint 0 inside the
       slow plane, and their packets are checked by name besides the
       scoreboard. No data cell enters the plane while it is out of the mask,
       every packet is delivered and nothing is resynced.
     - ``top_mask_slow_plane``
   * - Plane 1 delivers nothing to endpoint 2, while link credits still
       flow, until the endpoint takes the plane down, once for each of 18
       ``KA_TIMEOUT`` values from 1,024 to 1,041. A model of the link credit
       count on the pins (saturating at 2, cleared at the down) sees no cell
       start without a credit. Because the down cycle is only known to
       within 2 cycles from the pins, a start counts as wrong only when the
       count is zero at both ends of that range. Beats are counted from
       reset, because cells can follow each other back to back for thousands
       of cycles and only a count from an idle link finds beat 0.
     - ``top_link_credit_sweep``
   * - The same silence on plane 1 toward endpoint 2, placed so that the
       endpoint takes the plane down once at each of the 18 phases of its
       slot grid (``KA_TIMEOUT`` from 1,024 to 1,041, chosen from the last
       received beat). Meanwhile endpoint 2 sends scheduled cells to
       endpoint 0 in every other slot of plane 1 and in slots 1, 3 and 5 of
       every eight on planes 0, 2 and 3, and exchanges credit packets with
       endpoints 1 and 3. No two of these slots start within 8 cycles of each
       other, so none falls in the pause behind the last cell of a packet.
       Every host leaves 60% of its beats idle, and endpoint 2 queues its
       scheduled packets ahead of its credit packets, so its VOQ seldom runs
       dry. Plane 1 takes 20 to 30 cycles and the others 80 to 100, so the
       cells endpoint 2 started on plane 1 arrive before the control cells
       that take the plane out of its masks.
       Each silence starts while the plane is receiving, and the plane never
       hears nothing for ``KA_TIMEOUT`` cycles outside these silences. The
       plane model keeps the endpoint's link credit count from the pins,
       cleared at the down, and sees no cell start without a credit. The
       control sequence numbers and the keepalive counts that endpoint 2
       sends never skip. A skip in the scheduled sequence is a cell dropped
       at its load, so plane 1 must have gone down between the flow's
       previous cell and the next one. The model then loses its packet like
       a cell lost in a plane and expects the reassembly count, and the null
       beat when that packet is already open on ``m_axis``. Over the sweep
       every slot of the flow that sends no cell while its VOQ holds a
       packet taken 24 cycles before adds exactly one to ``TX_SCHED_MISS``,
       whether the cell stayed queued or was dropped. A slot with nothing
       queued adds none. Slots within 10 cycles of a counter read or just
       after a packet was taken may go either way. From the down until four
       of its keepalives have come back in a row, only keepalives start on
       plane 1, and the plane is not up before then.
       Every other scheduled cell leaves at stamp plus D or is counted, and
       after the sweep every credit packet is delivered and the credit held
       at quiescence fits the window.
     - ``top_restart_phase_cells``

Recovery and restarts
---------------------

The recovery tests keep every source busy with uniform 64 to 1,500-byte
packets to the other three endpoints and count the bytes each host receives,
beat by beat. After the fault we slide a 1,024-cycle window in steps of 64
cycles. The recovery time is the end of the first window, starting at or
after the fault, in which every endpoint delivered at least 4 Gb/s (7.8 bytes
per cycle), provided that every window ending in the next 2,048 cycles does
too. Without that condition the burst of packets released by a gap skip
could pass for recovery. The target is two refresh periods, 4,096 cycles at
the reset value, and each test prints one line of the form ``RECOVERY
cycles=N target=4096 window=1024``, with N = -1 when the rate never came
back. A missed target fails the test.

When an endpoint resets, a peer may lose the packets toward it that it
started before the endpoint's first restart announcement reached it, plus 64
cycles for the peer to act on it. Every other packet toward it must be
delivered.

RAM errors are injected through a small module bound into every
``rsf_ram_sp`` and ``rsf_ram_2p`` model. It finds its endpoint from its
instance path and is picked by the memory's depth and width, so a test
refuses a target that is not unique. A control word is flipped just before
the next read of it, and a cell word right after the write of a middle cell
of a packet.

Timing grid and scheduled traffic
=================================

The scheduled tests set up the timebase, the class modes, D and the calendar
over APB, and lock every endpoint on one load value. The scoreboard takes the
stamp of each scheduled cell as it enters its plane and works out the release
cycle from stamp + D, with the D of the stamp's superframe. At the destination
it judges the cell against the arrival rules of the interface specification,
in table order, from the cycle its last beat reaches the receive pins. Because
the destination judges a cell a few cycles later, a cell that comes within 40
cycles of a rule may go either way, and the drop counters are then checked
against a range. The same holds for the partition rule. A cell admitted while
the partition has fewer free places than the cells that reach the destination
within the next 40 cycles may be refused, because the destination can take one
of those in first. The partition is also checked from the cells that left a
host port. Each of them was held at least from 40 cycles after its arrival to
5 cycles before its first beat, and no more of them may be held at once at one
destination than its partition. A released cell must present its first beat on
``m_axis`` in exactly the predicted cycle, and the cells of one stream must
leave in sequence order. ``m_axis_tready`` low in the cycle before the release
cycle, with a beat waiting on the port, drops the cell (``RSM_SCHED_BP``).
With the port idle in that cycle the cell may leave or be dropped. At the end,
every scheduled cell that reached its destination and did not leave must be
counted once in the drop counters, and every cell must sit in a slot of the
calendar in force in its superframe, at phase 4p of the slot. Stamps of all
cells, credit, control and keepalive cells included, must follow the timebase.
Each test prints a line such as ``SCHED cells=3120 worst_dev=0`` with the
number of cells checked on a host port and the largest deviation seen.

The plane model queues cells in arrival order and gives scheduled cells no
priority. At D = 256 the best-effort load therefore runs between partner
endpoints (0 and 1, 2 and 3), so that no plane output toward an endpoint is
oversubscribed. Plane p adds 16p cycles, so the planes are 48 cycles apart.

Tests that set up a single scheduled flow with the harness task
``setup_sched`` (``top_sync_drain``, ``top_sched_plane_loss``) get the same
model and checks. The task locks every endpoint on a load value of 0, sets D
and the partition in the model and tells it from which boundary the class
mode and the calendar are in force.

These tests are written from the specification while the scheduled class is
being built, and they are listed in ``dv/known_failures.list`` until it is
integrated.

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Must show
     - Test
   * - An armed load value is taken at the first pulse and the endpoint
       locks. A pulse one cycle late stays on the grid with no interrupt and
       no fault. A pulse 100 cycles late realigns, keeps the lock and raises
       the off-grid interrupt.
     - ``top_regs``
   * - With a scheduled cell counting down, the pulse is captured one cycle
       early and one cycle late. Nothing realigns and there is no interrupt,
       drop or fault.
     - ``cal_grid``, ``top_sched_pulse``
   * - A pulse five cycles off realigns the grid. Countdowns are reloaded,
       stepped-over cells are dropped as late, and no release compare fault
       is raised.
     - ``cal_grid``, ``top_sched_pulse``
   * - A missing pulse is reported, the counters run on, and the lock stays.
     - ``cal_grid``, ``top_sched_pulse``
   * - Under full credit load on planes of 20 to 200 cycles, six pulses each
       come 100 to 3,000 cycles after the expected boundary and step every
       timebase back. Every packet is delivered and none is lost to the loss
       rule.
     - ``top_rob_loss_step_back``
   * - Every scheduled cell leaves at stamp + D to the cycle, at D = 256 and
       D = 4,096 at the admissible load, under full best-effort load and with
       48 cycles of plane skew.
     - ``top_sched_exact_256``, ``top_sched_exact_4096``
   * - Above the admissible load, partition drops are counted and nothing is
       released late.
     - ``top_sched_overload``
   * - ``m_axis_tready`` low in the cycle before a due cell drops exactly that
       cell, counted and aborted, and later cells keep their cycles.
     - ``top_sched_backpressure``
   * - Mixed scheduled and best-effort traffic from one source passes the
       per-(``tid``, ``tdest``) stream checks of ``rsf_axis_sva``.
     - ``top_sched_interleave``
   * - Class 1 changes from GC to scheduled with 300 credit cells waiting at
       the destination, and back again. No packet of a (source, class) stream
       is interleaved or overtaken.
     - ``top_sched_mode``
   * - A calendar swap while a scheduled cell is in flight. The cell leaves on
       time and the new calendar starts at the boundary.
     - ``top_sched_swap``
   * - The only plane with a scheduled flow's slots dies under mixed load.
       Credit traffic is back to 4 Gb/s within two refresh periods, and every
       lost scheduled packet is counted.
     - ``top_sched_plane_loss``
   * - The same while the endpoint is not locked.
     - ``top_sched_unlocked``

   * - With scheduled cells in flight, a pulse one cycle late stays on the
       grid with no interrupt. A pulse 100 cycles early steps the timebase to
       the value of the boundary, raises ``PULSE_OFFGRID`` and keeps the lock,
       and the cells due inside the step are dropped as late. A pulse 100
       cycles late steps back, and every cell still leaves at its stamp + D on
       the new timebase. A missing pulse raises ``PULSE_MISSING``, the counters
       run on and the next pulse is on the grid. There is no fault and no
       ``SCHED_MISMATCH``.
     - ``top_sched_pulse``
   * - Single-cell scheduled packets in half the slots of every plane meet
       pulses 21 to 1,500 cycles early. Every cell is released or counted
       once, also when two are dropped late in one cycle.
     - ``rob_late_double``
   * - Every scheduled cell leaves at stamp + D to the cycle with no drop, at
       D = 256 between partner endpoints and at D = 4,096 with a 384-cell
       partition and uniform traffic, both under full best-effort load. The
       D = 4,096 calendar gives a destination at most 304 cells in any 4,096
       cycles. The 24-bit stamp wraps during the D = 256 run.
     - ``top_sched_exact_256``, ``top_sched_exact_4096``
   * - D goes from 256 to 2,048 and then to 512 at boundaries on every
       endpoint. Each cell uses the D of its stamp's superframe. After the
       decrease, cells of the new D whose release is not after the last
       release time of the old D are dropped as ``SCHED_ORDER``, as the model
       predicts, every stream leaves in order and none is released late.
     - ``top_sched_dchange``
   * - Above the admissible load (32-cell partition, calendars for about 0.19
       cells per cycle into one endpoint and hosts that fill about 0.15 of
       them, at D = 1,024), at least 100 partition drops are counted and
       nothing is released late.
     - ``top_sched_overload``
   * - ``m_axis_tready`` low in the cycle before a due cell, with a beat
       waiting, drops exactly that cell, counted as ``RSM_SCHED_BP``, and later
       cells keep their cycles. When the dropped cell is the middle cell of a
       3-cell packet, the cycle of the last cell carries a null beat with
       ``tlast`` and abort. Four single cells and two middle cells must be
       held off this way.
     - ``top_sched_backpressure``
   * - Long best-effort packets and scheduled packets from one source to one
       destination. Scheduled beats cut into the open best-effort packet of
       the same ``tid`` at least 20 times, and the per-(``tid``, ``tdest``)
       stream checks of ``rsf_axis_sva`` hold.
     - ``top_sched_interleave``
   * - Class 1 changes from GC to scheduled while the destination hosts take
       one beat in four, so credit cells of the class wait at the
       destination, and later back to GC. Every packet is sent in one kind of cell, the class runs
       in both modes, and no packet of a stream is lost, interleaved or
       overtaken.
     - ``top_sched_mode``
   * - A calendar swap while scheduled cells are in flight. Cells stamped
       before the boundary leave on time after it, and the new calendar is in
       force from the boundary.
     - ``top_sched_swap``
   * - Endpoint 3 is not locked. Its scheduled packets are dropped at
       ``tlast`` (``ING_SCHED_UNLOCKED``) without holding ``s_axis_tready``,
       scheduled cells sent to it are dropped on arrival
       (``SCHED_UNLOCKED``), and its best-effort traffic is delivered.
     - ``top_sched_unlocked``
   * - The plane carrying a scheduled flow dies under mixed load. Credit
       traffic keeps its throughput, scheduled drops are counted and
       ``s_axis_tready`` is never held.
     - ``top_sched_plane_down``
   * - Six pulses, each 100 to 3,000 cycles late, step every timebase back
       while credit packets of 64 to 1,500 bytes flow both ways at full rate
       on planes of 20 to 200 cycles. Every packet is delivered.
     - ``top_late_pulses``
   * - A locked endpoint is armed with a new ``TB_LOAD`` and the next pulse
       comes one cycle early, and for another endpoint one cycle late. The
       grid does not move and no interrupt is raised. Every keepalive stamp
       after the expected boundary equals ``TB_LOAD`` plus the cycles since
       that boundary, and lies 4p + 4 cycles after a slot start on plane p.
       Credit and control cells keep their send-time stamps. ``TB_NOW``
       agrees within 4 cycles.
     - ``top_armed_load_grid``
   * - The lock puts the wrap of ``cal_time[23:0]`` three superframes and
       5,000 cycles later, and the calendars send single-cell scheduled
       packets in 7 of every 8 slots. Cells due within 8 cycles of the wrap
       are released, every cell leaves at stamp + D, and no bound checker
       fires.
     - ``top_sched_stamp_wrap``
   * - With ``VOQ_CAP`` at 4,095 and peers that hold ``m_axis``, credit
       packets leave 2,046 cells in the cell buffer. A 64-byte scheduled
       packet is then offered alone, and another right behind a 32-byte
       credit packet, which must be taken whole as a runt. No beat of the
       three packets waits for ``s_axis_tready``, no credit cell leaves in
       the meantime, and ``ING_RUNT`` and ``ING_SCHED_CAP`` rise by 1 and 2.
     - ``top_sched_behind_full``
   * - Single-cell scheduled packets from endpoint 0 to endpoint 1 in 4 of
       every 8 slots of every plane, at D = 1,024, while eight pulses come
       21 to 1,500 cycles early. Every cell that entered a plane is either
       released or counted once in the scheduled drop counters of endpoint 1.
     - ``top_sched_late_count``

Registers and reset
===================

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Must show
     - Test
   * - An APB read in the first cycle after power-on reset completes with the
       ID value. Every register reads its reset value on every endpoint, 20
       writable registers read back, and ``ACT_PLANE_MASK`` keeps its value
       until a commit.
     - ``top_regs``
   * - ``INT_STATUS`` is write-1-to-clear, ``irq`` follows it, and unmapped
       addresses give ``pslverr`` on read and write.
     - ``top_regs``
   * - Every register sits at its offset in ``rsf_regs.vh`` and
       ``sw/rsf_regs.h`` with its reset value, access type, field width and
       output port. Partial strobes, holes and unaligned offsets are refused
       with ``pslverr`` and change nothing, and each counter and interrupt
       bit follows its own source.
     - ``csr_map``
   * - The register rows of the requests-that-meet table. A counter write
       and a counted event, and an ``INT_STATUS`` clear and a new event, are
       tried at offsets of -6 to +3 cycles around the access cycle, and a
       ``COMMIT`` write and a boundary at -3 to +3. A read next to an event
       loses no count, a shadow write near the boundary that applies a
       commit is refused or taken consistently, and a ``CAL_CTRL.ARM``
       written in the boundary cycle is not yet seen by the calendar.
     - ``csr_collisions``
   * - With rsf_cal behind rsf_csr, ``TB_CTRL.ARM`` and ``CAL_CTRL.ARM`` are
       written in a boundary cycle, one cycle before and after it, and 40
       cycles before it. An arm written in the boundary cycle or later is
       taken at the following boundary, one written 40 cycles before is
       taken at that boundary, and a load puts ``TB_LOAD`` on the timebase
       in its boundary cycle.
     - ``csr_cal_collisions``
   * - Random calendar reads and writes over two superframes, with rsf_cal
       behind rsf_csr, complete within 32 cycles with the right data while
       every look-ahead entry stays right. Writes to one entry through an
       armed swap leave the old shadow bank holding a prefix of them and the
       new one the last.
     - ``csr_cal_access``
   * - One endpoint is reset under traffic. An APB read and an AXI beat are
       offered in the first cycle after reset. The read completes,
       ``s_axis_tready`` stays low while disabled, and traffic resumes after
       enable.
     - ``top_ep_reset``, ``top_peer_reset``, ``top_sync_drain``
   * - ``CTRL.ENABLE`` is cleared while a packet to a peer is half sent and
       set again 10 to 2,000 cycles later. Packets taken before the clear may
       be lost, but every packet offered afterwards is taken within 22,528
       cycles of the end of the quiet period and delivered whole, and every
       class carries traffic to the peer again.
     - ``top_disable_mid_packet``

Safety
======

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Must show
     - Test
   * - Single-bit flips are forced into every ``rsf_preg`` of one endpoint,
       uniformly over the protected bits, and at least 99% raise ``fault``
       within 2 cycles. Misses are printed. Every bit of every FSM state
       register is also flipped once. The census of ``rsf_preg`` instances
       must match the injection sites, and ``fault`` must stay low without a
       flip. The test runs 2,000 flips and ``make campaign`` runs 10,000.
       Either fails below 99%, and on any flip that raises ``fault`` later
       than 2 cycles, FSM sweep included.
     - ``top_fault_campaign``
   * - Under traffic, two bits are flipped in a link RAM word of one
       endpoint and, separately, in a reorder table entry of another.
       ``fault`` rises within 2 cycles of the word leaving the RAM, the
       unit's uncorrectable or parity bit is set in ``FAULT_STATUS``, and
       both host ports and the plane transmitters stay inactive.
     - ``top_ram_fault``
   * - With a beat held on ``m_axis`` and packets offered on ``s_axis``,
       ``latent_fault`` is raised on a fail-silent endpoint. In the first
       cycle with ``fault`` high, ``s_axis_tready``, ``m_axis_tvalid`` and
       ``pl_tx_valid`` are all low.
     - ``top_fail_silent_valid``
   * - Two bits are flipped in a middle cell of a packet, once in the cell
       buffer and once in the resequencing memory. Each packet is dropped
       whole and counted (``ING_UNCORR`` and a reassembly gap, or
       ``RSM_UNCORR``), and everything else is delivered.
     - ``top_ram_fault``
   * - With ``latent_fault`` held at power-up, parity, test vector, SECDED
       and CRC checkers all fire and ``fault`` rises. After a reset with the
       input low, the endpoint carries clean traffic with ``fault`` low.
     - ``top_latent``
   * - One sequence comparator in each of rsf_crd, rsf_rob and rsf_rsm has
       its outputs stuck at a value that no test vector expects. With
       ``TV_PERIOD`` at 0, no unit shows ``TVEC`` for two default periods
       and ``fault`` stays low. After ``TV_PERIOD`` is set to 64, all three
       units show ``TVEC`` within one pass of the 16 vectors plus 64 cycles,
       ``fault`` is high, and no other unit shows ``TVEC``.
     - ``top_tv_period``

Bound checkers
==============

The checkers in ``dv/sva`` are bound into every top-level test except the
fault campaign, which injects faults on purpose. The unit testbenches bind only
the primitive checkers, because they check their unit against its model every
cycle. A failed property fails the test.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - Properties
   * - ``rsf_apb_sva``, ``rsf_axis_sva``
     - Port handshakes, nothing moves in reset, bounded APB wait states,
       ``tkeep`` and ``tuser`` rules, and open packets per (``tid``,
       ``tdest``) stream. An abort is a null beat that closes an open packet
       of its own stream. Beats that cut into an open packet of another
       stream with the same ``tid`` are counted.
   * - ``rsf_ing_sva``
     - Pop handshake, one user per RAM port, and every cell free, spare or
       queued.
   * - ``rsf_crd_sva``
     - Window bound, reserved space against the credit space, and no VOQ
       eligible in the quiet period.
   * - ``rsf_spr_sva``
     - Plane link handshakes, control cells held until taken, plane state,
       no cell started without a link credit, and a credit cell refused at
       its load sent again with its number and payload before any newer
       credit cell.
   * - ``rsf_rob_sva``, ``rsf_rsm_sva``
     - Handshakes, read latency of two cycles, memory ownership, window
       bound, and credit packets sent whole.
   * - ``rsf_cal_sva``
     - Grid, timebase, lock, pulse tolerance of one cycle, bank swap and
       calendar port.
   * - ``rsf_csr_sva``, ``rsf_sm_sva``
     - Zero wait states outside the calendar, active copies moving only at a
       superframe start, interrupt output, fault latency and stickiness.
   * - ``rsf_fifo_sva``, ``rsf_ram_2p_sva``, ``rsf_rr_arb_sva``
     - FIFO order and count against a queue model, no write of one address
       on both RAM ports, one-hot grant and a held request granted within N
       advanced grants.
   * - ``rsf_seqcmp_chk_sva``, ``rsf_secded_sva``
     - Modulo-4,096 order of every compare, the vector test failing only
       under ``lat``, and a SECDED result that is a codeword at distance one
       for a single error.
   * - ``rsf_rob_free_formal_sva``
     - Every offered address free, the lowest free address offered, and
       ``double_free`` exactly after a return of a free address. Bound in
       the rob unit tests and the top-level tests.
   * - ``rsf_preg_sva``
     - A single upset flagged in its cycle and a write under ``lat``
       flagged. Loaded by ``lib_preg`` only, because the campaign and
       several tests force register bits on purpose.

Formal proofs
=============

``make formal`` runs every proof in ``dv/formal`` with SymbiYosys and is part
of ``make ci``. A proof is a small harness that instantiates one primitive,
drives all its inputs freely and states each property as a plain immediate
assertion, because sby takes no implication or sequence. The same properties,
as far as a testbench can see them, are written as SVA in the bound checkers
above, so the unit and top-level tests check them at the sizes the block
uses. They are concurrent assertions except in ``rsf_secded_sva``, which uses
deferred immediate assertions because the decoder has no clock. The target prints
one line per proof with its result, engine and depth. Anything but a pass
fails it, including a timeout (``FORMAL_TIMEOUT``, 1,800 s per proof) and a
missing solver. The six proofs take about five minutes on two cores, most of it the bounded free map.

Two harnesses also assert an internal invariant through a hierarchical
reference (the arbiter's pointer, the free map bit of the watched address),
because without it k-induction does not close. The invariants are true of
the design and a broken one fails the proof like any other property. Each
proof was also run once on a copy of the RTL with a planted fault and failed.

.. list-table::
   :header-rows: 1
   :widths: 14 44 14 8 20

   * - Proof
     - Property
     - Engine
     - Depth
     - Leaves out
   * - ``fifo_order``
     - ``rsf_fifo`` at 8 words of 3 bits against a shift-register queue
       model. Count, ``full`` and ``empty`` agree with the model, and
       ``rdata`` is the model's head whenever a word is held, so every
       accepted word leaves once and in order. ``err`` stays low.
     - abc pdr
     - full
     - Other depths and widths, ``lat``, a reset after the first cycle.
   * - ``rr_arb_fair``
     - ``rsf_rr_arb`` at 64 requesters. The grant is one-hot within the
       requests, ``any`` and ``grant_idx`` agree with it, and a request held
       high is granted by the 64th advanced grant at the latest.
     - smtbmc bitwuzla
     - full
     - Other sizes, ``lat``. A request that drops starts its count again.
   * - ``preg_flip``
     - ``rsf_preg`` at 8 bits. One inverted bit of value or parity, in any
       cycle, raises ``err`` in that cycle and until the next write. A write
       under ``lat`` raises ``err`` until the next clean write, and ``q`` is
       the last value written.
     - abc pdr
     - full
     - Two or more flips, which parity cannot see.
   * - ``secded_code``
     - Hsiao (72,64) encoder and decoder for every data word with zero, one
       or two flipped codeword bits, ``lat`` counting as a flip of check bit
       0. A clean word passes, a single error is corrected and flagged, and a
       double error is flagged as uncorrectable.
     - smtbmc bitwuzla
     - full
     - Three or more errors, the multi-lane wrappers.
   * - ``seqcmp_order``
     - ``rsf_seqcmp_chk`` for every pair of 12-bit sequences with
       ``use_valid`` high. ``diff`` is a - b modulo 4,096, ``equal`` is
       a = b, and a is ahead of b exactly when (a - b) mod 4,096 lies in 1
       to 2,047. The vector test never fails without ``lat`` and always
       fails when ``lat`` is high in its cycle.
     - abc pdr
     - full
     - ``rsf_tsadd_chk``, and the window acceptance in ``rsf_crd`` and
       ``rsf_rob`` that uses the outputs.
   * - ``rob_free_own``
     - ``rsf_rob_free`` at 128 cells (two map words). A watched address is
       free in the map exactly when the model says so, an offered address is
       never in use, no free address lies below the offered one, the free
       count equals the free bits of the map, and a return of a free address
       raises ``double_free`` in the next cycle. Ownership is promised only
       up to the first double free, which is a fault.
     - smtbmc bitwuzla
     - bounded, depth 20
     - The 512 cells of the block, ``lat``, a ``double_free`` without cause
       (the simulation checker covers that direction). Since the map gained
       its free count, k-induction does not close within 600 s.

The 512-cell map was proved in about 100 s before the free count was added.
Yices is not used, because on the 64-bit arbiter it reported a
counterexample that bitwuzla, boolector, abc pdr and simulation of the same
inputs all refute. The ingress free list and VOQ link lists of ``rsf_ing``
and the buffer ownership across ``rsf_rob`` are not proved. Their state sits
in RAMs sized by the block's constants, and no parameter cuts them to a size
a solver can take.

Coverage
========

``make coverage`` builds every test again with Verilator's line and branch
counters, runs the whole list and merges the results with
``verilator_coverage``. Only files under ``rtl/`` count, and ``lcov``
reports the totals. The target is 90% of lines and of branches. A file or
line left out of the figure is listed in ``dv/coverage_exclusions.tsv`` with
its reason. The check fails when a test leaves no coverage data, and when a
figure is below target or a cover point below is never hit, unless
``coverage`` is listed in ``dv/known_failures.list``.

The cover points sit in ``dv/tb/rsf_tb_cover.sv``, which watches the pins of
the four endpoints and the plane model in every top-level test. Each is a
``cover property`` and must be hit at least once over the whole list.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Event
   * - ``cp_seq_wrap``
     - A flow's sequence wraps at a destination: a credit cell with a
       sequence below 64 arrives after one of the top 64 values.
   * - ``cp_sched_plane_0``, ``cp_sched_plane_1``, ``cp_sched_plane_2``,
       ``cp_sched_plane_3``
     - A scheduled cell arrives on each plane.
   * - ``cp_sched_stamp_wrap``
     - A scheduled cell arrives with a stamp within 4,096 of the 24-bit wrap.
   * - ``cp_swap_in_flight``
     - A superframe pulse, and so a possible calendar swap, comes less than
       256 cycles after a scheduled cell left its source, so the cell is
       still in flight.
   * - ``cp_plane_dies_mid_packet``
     - A plane dies while a packet has cells on it and its last cell is not
       yet sent.
   * - ``cp_link_dies_mid_packet``
     - The same for one plane's link to the destination.
   * - ``cp_two_planes``
     - Credit cells arrive on exactly two planes over 1,024 cycles, as with
       a plane mask of two planes.
   * - ``cp_grant_resync``, ``cp_sync_request``, ``cp_restart_announced``
     - A control cell carries a resync grant, a sync request or a restart
       announcement.
   * - ``cp_ctrl_lost``
     - The plane model drops a control cell, so a grant or request is lost.
   * - ``cp_reset_in_traffic``
     - An endpoint enters reset within 256 cycles of traffic on its host
       ports.
   * - ``cp_access_first_cycle``
     - ``s_axis_tvalid`` is high in the first cycle after an endpoint's
       reset ends.
   * - ``cp_host_held``
     - ``s_axis_tready`` holds a valid beat for 16 cycles.
   * - ``cp_sink_held_sched``
     - The host holds ``m_axis`` while the scheduled class runs.
   * - ``cp_packet_min``, ``cp_packet_max``
     - A 64-byte and a 2,048-byte packet are delivered.
   * - ``cp_incast``
     - Cells from three sources reach one destination within 64 cycles.
   * - ``cp_fault``, ``cp_irq``
     - ``fault`` and ``irq`` are raised.

Deliberate test bugs
====================

``dv/mutants/mutants.tsv`` holds one-line RTL faults, each with the line's
old text, its new text and the test that must fail with it. These are
deliberate test bugs and are never applied to the product. ``make mutants``
copies the tree once per row, puts the new text on the row's line in the
copy, builds the named test there and runs it. A row is killed when its test
fails, including by the testbench's cycle watchdog. A row whose line no
longer holds the old text, whose copy does not build, whose test times out
or whose test is a known failure counts as not run, and that fails the
target like a survivor. At most two survivors can be waived, each with its
reason in ``dv/mutants/waivers.tsv``. CI runs the whole table and prints the
counts of killed, surviving, waived and not-run rows.

The first 30 lines were drawn with ``scripts/mutants_draw.sh``, which
shuffles the candidate lines of a unit with ``shuf``, takes half of them from
control logic and picks each fault from a fixed list of operators. Later
draws added rows. When the RTL under a row was rewritten, the row moved to
the line that now holds its text. The rows below changed more than their
line number, or left the table and came back. Every row that left was
dropped as if its line were gone, while for five of them the statement was
still in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 12 50 38

   * - Row
     - What happened
     - Now
   * - M001
     - Dropped when the spacing of the adder's operand line changed,
       although the statement stayed.
     - Back with its fault on the same line.
   * - M007
     - Drawn on the per-window freed bus to rsf_crd, dropped when that bus
       became the free port.
     - Back on the free port, whose freed sequence is tied to all ones.
   * - M008
     - Drawn on the index of the flush walk, which fed both the read
       address and the bit the walk clears. Dropped while the statement
       was still there with other spacing. The walk has since moved to
       ``rsf_rob_flush``.
     - Back on the read address of the walk.
   * - M011, M013
     - Moved with the same fault to the rebuilt credit unit, then dropped
       while their lines were still in place.
     - Back on their present lines.
   * - M012
     - Drawn on the freed sequence that the deferred-sync compare reads.
       Rewritten to tie the defer flag low when the credit unit was rebuilt,
       then dropped while that line was still in place.
     - Back with its first fault on the compare's freed operand, which is a
       port connection. The rewritten fault is row M044.
   * - M014
     - Drawn as a window update on every written word instead of on its
       report flag. Rewritten with the destination pipeline to drop only the
       report condition, then redrawn so that ``crd_win_update`` kills it.
     - Kept as last drawn, which again sends an update on every written
       word. The fault in between is row M043.
   * - M016, M023
     - Their lines were rewritten by RTL changes, and the rows took the new
       text with the same operator change.
     - Unchanged since.

Runs outside the test list
==========================

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Run
     - Must show
   * - ``make model``
     - The Murphi credit loop model finishes within five minutes with no
       error, so the window bound, ownership, order, conservation and
       deadlock properties hold.
   * - ``make campaign``
     - The fault campaign of 10,000 flips described under Safety.
   * - ``make faultsim``
     - Stuck-at simulation of the checked comparators and adders under their
       test vectors reaches 90% coverage.
   * - ``make mutants``
     - Every row of ``dv/mutants/mutants.tsv`` is killed by its test, apart
       from at most two rows waived with their reasons (see `Deliberate test
       bugs`_).
   * - Gate-level reset
     - planned: the synthesized netlist, started from X in Icarus, leaves
       reset with every control output known.
