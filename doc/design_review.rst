=============
Design review
=============

The plan was reviewed before design work by reviewers who saw only the
requirements and the plan, and again later with a second reading of the plan.
Rows 1 to 10 come from the first review. Rows 11 to 17 come from the second
reading and from the protocol model. Each row gives the failing case, the fix
now in the specification and the test or run that covers it. Test names are
those of ``dv/tests.list``. A test marked planned does not exist yet and is
described in the test plan under that name.

.. list-table::
   :header-rows: 1
   :widths: 4 38 12 26 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A completion grant could take ``limit - freed`` past the 64-entry
       reorder window. With cell 100 lost and the source stuck on a 32-cell
       packet, cell 164 took the entry of cell 100 and a spliced packet
       passed reassembly.
     - data corruption
     - Every grant keeps ``limit - freed <= 64``, a cell is accepted only if
       ``seq - freed < 64``, and the full sequence is checked at release.
     - ``top_review1``, ``crd_review``, window bound assertions in
       ``rsf_crd_sva`` and ``rsf_rob_sva``, ``make model``
   * - 2
     - A request overtaken by its own data on a faster plane had ``next_seq``
       behind ``freed`` and forced repeated resyncs that dropped good packets.
     - livelock
     - Per-peer control sequence, a ``next_seq`` behind ``freed`` is normal,
       resync only for an unsynced window or ``next_seq`` beyond ``limit``.
     - ``top_review1``, ``crd_review``, ``top_random``
   * - 3
     - A late copy of a sync request rewound a window after data had started.
     - livelock
     - Sync epoch per flow. A repeat of the applied epoch is a normal request.
     - ``crd_review``, ``crd_sync_copies``, ``make model``
   * - 4
     - One cycle of host backpressure pushed a scheduled cell and the next
       three off their exact cycles.
     - requirement missed
     - A scheduled cell that cannot start on time is dropped and counted.
       Later cells keep their cycles.
     - ``top_sched_backpressure``, ``rsm_sched``
   * - 5
     - Scheduled beats cut into a packet of the same source on the same
       ``tid``, and the host closed the packet early.
     - data corruption
     - ``tid`` is the source and ``tdest`` the class, so each (source,
       class) is its own stream.
     - ``top_sched_interleave`` with the per-stream AXI4-Stream checker
   * - 6
     - A scheduled VOQ that could not drain reached its cap and held
       ``s_axis_tready`` low for every class.
     - hang
     - Scheduled packets are dropped at ``tlast`` at the cap or while
       unlocked, and never hold the port.
     - ``top_sched_plane_loss``, ``top_sched_unlocked``
   * - 7
     - Link credits were never re-established after a plane died, so it
       could never return.
     - hang
     - Link restart rule with re-advertised, saturating credits.
     - ``top_plane_kill``, ``top_plane_revive``, planned:
       ``plane_link_credit_restart``
   * - 8
     - A 128-cell scheduled partition could not hold scheduled traffic across
       the D range.
     - requirement limit
     - Partition up to 384 cells and a stated admissible load.
     - ``top_sched_exact_256``, ``top_sched_exact_4096``,
       ``top_sched_overload``, ``rob_rel``
   * - 9
     - One off-grid pulse cleared the lock and stopped scheduled traffic.
     - requirement missed
     - Realignment keeps the lock and raises an interrupt.
     - ``top_regs``, ``top_sched_pulse``, ``cal_grid``
   * - 10
     - Two budget figures were off (cell buffer port load, control overhead).
     - figure wrong
     - Figures corrected. Both stay inside capacity.
     - ``top_throughput`` reports control overhead, ``make synth``
   * - 11
     - A pulse captured one cycle late by the synchronizer counted as off the
       grid. The timebase stepped, a countdown disagreed with the timebase
       compare, and fail-silent shut the endpoint down.
     - availability
     - A pulse within one cycle of the boundary is on the grid. A larger step
       reloads every release countdown.
     - ``top_regs``, ``cal_grid``, ``rob_rel``
   * - 12
     - 33 idle flows kept their rounded-up completion grants, 99 of 128 cells,
       and a 32-cell packet from another source could never be granted.
     - hang
     - Idle credit reclaim by resync, with the sync deferred until ``freed``
       reaches ``next_seq``.
     - ``crd_idle_reclaim``
   * - 13
     - A class changed from credit to scheduled while credit cells of the
       same source waited at the destination. The scheduled cell joined or
       overtook the old packet on the same stream.
     - data corruption
     - A VOQ whose head packet changes kind is held until the old kind's
       cells can have left the destination, 4,160 cycles after the class's
       last cell of that kind.
     - ``top_sched_mode``
   * - 14
     - One endpoint lost its link to plane 0 and its peers kept spraying a
       quarter of their cells into it.
     - requirement missed
     - Control cells carry the receive plane mask and rotate over planes.
       Data goes only on planes both ends use.
     - ``top_link_loss``, ``top_link_kill``
   * - 15
     - A powered-off peer filled its credit VOQ and blocked the host input
       port for all traffic.
     - hang
     - A peer silent for four refresh periods is lost. Its packets are
       dropped and counted and its credit released.
     - ``top_dead_peer``, planned: ``crd_peer_lost``
   * - 16
     - One-way scheduled traffic kept the transmitter busy, no keepalive
       went out, and a working plane went down again and again.
     - requirement missed
     - A due keepalive takes the next slot without a scheduled cell, and the
       calendar leaves one slot in every 8 free.
     - planned: ``plane_oneway_sched_keepalive``
   * - 17
     - A message a peer sent before it heard a restart announcement reached
       the restarted endpoint after its quiet period. An old grant with epoch
       0 then synced a new flow to a foreign limit.
     - data corruption
     - A quiet endpoint drops everything but announcements, and the quiet
       period covers twice the worst plane latency after the announcements
       relied upon.
     - ``make model``, planned: ``crd_quiet_drops_old``

State tables and the loss rule
==============================

Moving the per-window state into pipelined tables and deciding loss from
plane order got the same kind of review. Its rows are numbered B1 to B5.

.. list-table::
   :header-rows: 1
   :widths: 4 38 12 26 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - One gap expiry per window, armed when a plane went down, missed gaps
       that opened later. With packets 100 to 111 sprayed round robin and
       102, 106 and 110 lost on plane 2, the window skipped 102 and then
       waited a whole gap timeout for 106 and again for 110. A dead link to
       one receiver kept its senders spraying onto it for up to a refresh
       period, and each of those gaps waited the full timeout too.
     - recovery target missed
     - A missing cell below a present cell is lost once every plane that
       carries the source's traffic has delivered a later-stamped cell from
       that source. Control cells carry the receive and transmit masks, and
       a mask change sends a control cell to every peer.
     - ``top_plane_kill``, ``top_link_kill`` (recovery time against two
       refresh periods)
   * - B2
     - The short expiry also skipped cells that were only queued. Under
       3-to-1 incast cell 200 waited in plane 0 after 201 had arrived, plane
       2 went down, and the window skipped 200. A packet that never touched
       the dead plane was lost, and every flap did it again.
     - loss on a lossless class
     - The same plane-order rule. The long gap timeout stays only as the
       fallback for a plane that carries nothing from the source.
     - ``top_flap_incast``
   * - B3
     - A sync gave the credit space back while the window's cells still sat
       in memory. With 40 cells held behind host backpressure and the peer
       reset, the sync set ``freed = limit = next_seq``, the space was
       granted again and new cells found the memory full. The old frees
       then moved the new ``freed``.
     - credit overcommit
     - Held cells stay charged as a draining count until reassembly frees
       them, and each free carries its window's epoch, so an old free
       returns space without moving the new ``freed``.
     - ``top_sync_drain``
   * - B4
     - A stale eligible bit started a second packet two cells past
       ``limit``, and the destination dropped it.
     - loss on a lossless class
     - Summary bits are hints. A credit packet starts only on a go from the
       source pipeline, which checks the credit and advances ``next_seq``
       in the same pass.
     - The scoreboard check that no credit cell is sent at or past its
       limit, in every top-level test. A unit test of the source pipeline
       is planned.
   * - B5
     - Raising ``fault`` within 2 cycles of the read of an uncorrectable
       control word could not be met through the macro latency, the
       registered output and two flops.
     - figure not meetable
     - The check is decoded from the raw macro output into the unit's flag
       flop, and the limit counts from the cycle the word leaves the macro.
     - ``top_ram_fault``

Plane join and restart stamps
=============================

Two changes got the same review: a source's restart now forgets the stamps
of its earlier life, and credit cells use a plane that has joined a source's
active set only after a handshake. Their rows are numbered C1 to C6. Row C6
is open, and so is the second restart described in row C5. Their fix column
gives the proposed fix, and no test covers them yet.

.. list-table::
   :header-rows: 1
   :widths: 4 38 12 26 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Endpoint B reset while its link to plane 2 was down at B alone, so A
       kept B's newest stamp on plane 2 from before the reset (0x0038C0).
       When plane 2 came back at B, 190 cycles slow, A read that stamp
       modulo 2^24 as later than B's new cells (0x001D79). It skipped a cell
       that was still in plane 2 and lost its packet.
     - loss on a lossless class
     - An accepted restart announcement forgets the source's stamps on every
       plane, and no stamp of the source is written until its first normal
       control cell is accepted.
     - ``top_restart_old_stamps``
   * - C2
     - Plane 3 (190 to 200 cycles) came back at B while B sent credit cells
       to A at full rate. B's cells used plane 3 at once, while the control
       cell that put plane 3 in B's transmit mask was still on plane 3. A did
       not count plane 3 yet, skipped a cell still in it and lost its packet.
     - loss on a lossless class
     - Credit cells go to a peer only on planes opened toward it. A plane
       opens when the peer echoes our mask epoch, which counts the gains of
       our active plane set.
     - ``top_plane_join_slow``, ``make model`` (``plane_join`` with the
       handshake switched off)
   * - C3
     - B's link to plane 3 is down at B alone for 200 ms (12,800,000
       cycles), and A keeps plane 3 up. A's newest stamp from B on plane 3 is
       then more than 2^23 cycles old, so it reads as later than B's new
       cells. When plane 3 comes back, the control cells of the handshake
       can take planes 0 and 1, so the first cell B sends on plane 3 is a
       credit cell. It is skipped as soon as planes 0 to 2 pass it. A plane
       down at A alone for that long does the same once it comes back, and
       so does a peer that is lost for that long and returns without a
       restart.
     - loss on a lossless class
     - A stamp is forgotten once it is old. A known bit and a touched bit
       per (source, plane) are kept in a parity register. Every 2^21 cycles
       the known bits not touched since the previous sweep clear, so no stamp
       older than 2^22 cycles is compared. A forgotten stamp is after no
       cell, like one never written.
     - ``rob_stamp_age``, ``a_compared_known`` in the resequencer checker
   * - C4
     - A resets while B's mask epoch is 7 and B's link to plane 3 is down.
       B's sync request (epoch 7, transmit mask 0111) leaves on plane 2 at
       cycle 985 and reaches A at 1,010, just after A's quiet period ends at
       1,000. Plane 3 comes back at B at 990, so B's epoch becomes 0. A's
       control cell sent at 1,003 echoes the reset value 0, because A has
       accepted nothing from B yet, and B opens plane 3 when it arrives at
       1,023. A grants the sync at 1,010, B starts a packet at about 1,066,
       and its cell on plane 3 is skipped at about 1,120. A's view of B's
       transmit mask stays 0111 until B's next control cell arrives on
       plane 3 at about 1,215.
     - loss on a lossless class
     - Lane 4 bit 299 carries ``echo_valid``. It is set once the endpoint
       has accepted a control cell from the peer since its reset or its
       last enable, and an echo without it opens nothing. An accepted
       restart announcement sets it like any other cell, because the
       announcement already makes the receiver count every plane in the
       sender's transmit mask, and older echoes reach the sender in its
       quiet period. That last point rests on the quiet bound of row C5.
     - ``crd_echo_valid``, assertions ``a_no_open_unechoed`` and
       ``a_echo_valid_sent``
   * - C5
     - The argument for C1 needs every cell of the old life to arrive before
       the first normal control cell of the new life is accepted, which rests
       on ``QUIET`` covering twice the worst plane latency. Cells also wait
       in the plane's output queue, up to 511 cells by the bound in
       Resequencing and egress. C, E and F send to A at full rate on two
       classes each with their links to planes 0 and 3 down at their end, so
       planes 1 and 2 hold about 170 cells each toward A, about 3,100 cycles.
       B resets, and its first normal control cell reaches A on plane 0
       about 2,150 cycles later. B's old cells on planes 1 and 2 keep
       arriving for about 950 cycles after that and write their old stamps,
       so A skips a new cell of B that is still queued on plane 1. B's late
       announcements on those planes also arrive after the hold-off and are
       taken as a second restart.
     - loss on a lossless class
     - The stamp gate is kept per (source, plane). A plane opens with an
       accepted normal control cell of the source that came in on it, and a
       stamp is judged by its plane's gate when it enters rsf_rob, so the
       stamps no longer depend on ``QUIET``. The late announcements taken as
       a second restart are still open, and so is a late normal control cell
       of the old life that rsf_crd accepts after the hold-off, which would
       open its plane early. The proposal there is to state the quiet bound
       against the worst time in flight, output queue included (9,398 cycles
       with 200-cycle planes, so ``QUIET`` of at least about 19,400 cycles),
       or to bound the queue.
     - ``rob_restart_plane_gate``, ``a_no_stamp_while_shut`` in the
       resequencer checker
   * - C6
     - A runs on planes 0 to 2 (``PLANE_MASK`` 0x7) while B uses all four,
       and plane 3 stays up at A through its keepalives. B sends nothing to A
       on plane 3, because A's receive mask leaves it out, but A counts
       plane 3 as carrying B's traffic because it is up and in B's transmit
       mask. Every gap of B then waits for the gap timeout (10,240 cycles)
       instead of plane order, for example after a cell of B is dropped for
       a bad header CRC on plane 1. This predates the two changes.
     - recovery time
     - None yet. The loss rule would have to count only planes in our own
       receive mask, and a source would then owe a close cell on a plane
       that leaves the peer's receive mask, so that the cells it sent there
       before it saw the new mask are not skipped.
     - none yet
