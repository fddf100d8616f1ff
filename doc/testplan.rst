=========
Test plan
=========

Every test is self-checking against the transaction-level reference model or
an independent implementation, runs on fixed seeds, and is listed with what it
must show. Unit tests run the unit alone. Top-level tests run four endpoint
instances over the four-plane model with random latency of 20 to 200 cycles
unless stated.

Protocol model
==============

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Shows
   * - ``model_credit_msgs``
     - ``make model`` runs the credit loop model to the end within five
       minutes. It reports no error, so every invariant, assertion and the
       liveness property hold.

Credit protocol
===============

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Shows
   * - ``crd_window_bound``
     - One middle cell of a 32-cell packet is lost on fast planes while the
       source is stuck. The packet is dropped, no foreign data is delivered,
       and ``limit - freed`` never passes 64 (bound assertion in rsf_crd and
       rsf_rob).
   * - ``crd_skew_no_resync``
     - Steady traffic on planes of 20 and 200 cycles gives zero resyncs and
       zero drops.
   * - ``crd_sync_copies``
     - Start-up with skewed planes and duplicated, reordered sync requests.
       No window is rewound and nothing is dropped.
   * - ``crd_stale_control``
     - A control cell overtaken by a newer one is dropped and counted as
       ``CTL_STALE``, and its grant is never applied.
   * - ``crd_resync_epoch``
     - A resync echoing an old epoch is ignored. A resync for the current
       epoch is followed by exactly one sync and no data loss.
   * - ``crd_lost_grant``
     - A grant is dropped by the plane model. The next refresh repairs it.
   * - ``crd_peer_reset``
     - One endpoint is reset while its peers hold its flows. Its peers drop
       and count what they hold from it, resync and deliver every packet
       queued after the reset.
   * - ``crd_quiet_drops_old``
     - A grant for a reset endpoint's old life arrives during its quiet
       period and is dropped. No flow syncs from it.
   * - ``crd_idle_reclaim``
     - With ``SCHED_PART`` = 384, 33 idle flows hold 99 cells. A 2,048-byte
       packet from a twelfth source is granted within two refresh periods
       and no in-flight cell is lost.
   * - ``crd_deferred_sync``
     - A sync arriving with cells still in flight is deferred until ``freed``
       reaches its ``next_seq``. Nothing is dropped.
   * - ``crd_peer_lost``
     - A peer loses power under best-effort load. After four refresh periods
       its packets are dropped and counted as ``ING_FLUSH``, and traffic to
       the other peers keeps its throughput.
   * - ``crd_incast``
     - 3-to-1 incast with no drop.
   * - ``crd_seq_wrap``
     - Sequence wrap with a full window, no drop and no misorder.

Planes
======

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Shows
   * - ``plane_kill_mid_packet``
     - A plane dies mid-packet and is revived. Affected packets are dropped
       and counted, no corrupt packet is delivered, and throughput is back
       within two refresh periods on three planes and later on four.
   * - ``plane_half_link_loss``
     - Only the link from plane 0 to one endpoint fails. Its peers stop
       sending to it on plane 0 within a refresh period, and its traffic
       moves to the other three planes without gap drops after that.
   * - ``plane_oneway_sched_keepalive``
     - Two endpoints, scheduled traffic one way only on plane 2. The plane
       never goes down.
   * - ``plane_link_credit_restart``
     - Link credits are re-advertised while a plane is down, and counts
       saturate at 4.
   * - ``plane_rx_filter``
     - Cells with a bad CRC-8, a bad CRC-16, a wrong destination or a
       disabled source are dropped and counted in filter order.

Timing and scheduled traffic
============================

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Shows
   * - ``cal_pulse_jitter``
     - With a scheduled cell counting down, the pulse is captured one cycle
       early and one cycle late. Nothing realigns, no interrupt, no drop, no
       fault.
   * - ``cal_pulse_step``
     - A pulse five cycles off realigns the grid, countdowns are reloaded,
       stepped-over cells are dropped as late, and no release compare fault
       is raised.
   * - ``cal_pulse_missing``
     - A missing pulse is reported, the counters run on and the lock stays.
   * - ``sched_exact_release``
     - Every scheduled cell leaves at stamp + D to the cycle, at D = 256 and
       D = 4,096 at the admissible load, under full best-effort load and
       48 cycles of plane skew.
   * - ``sched_over_partition``
     - Above the admissible load, partition drops are counted and nothing is
       released late.
   * - ``sched_host_backpressure``
     - ``m_axis_tready`` low in the cycle before a due cell drops exactly that
       cell, counted, and later cells keep their cycles.
   * - ``sched_tid_streams``
     - Bound AXI4-Stream checker per (``tid``, ``tdest``) on mixed scheduled
       and best-effort traffic from one source.
   * - ``sched_mode_change``
     - Class 1 changes from GC to scheduled with 300 credit cells waiting at
       the destination. No packet of a (source, class) stream is interleaved
       or overtaken, and back again.
   * - ``sched_calendar_swap``
     - A calendar swap while a scheduled cell is in flight.
   * - ``sched_plane_down``
     - The plane carrying a scheduled flow dies under mixed load. Credit
       throughput holds and scheduled drops are counted. Same while unlocked.

Registers, reset and safety
===========================

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Shows
   * - ``csr_map``
     - Reset values, access types and ``pslverr`` for every register.
   * - ``csr_collisions``
     - Each row of the requests-that-meet table in the interface
       specification.
   * - ``reset_mid_traffic``
     - Reset under traffic, then an access on every port in the first cycle
       after reset ends.
   * - ``safety_flip``
     - 10,000 single-bit flips into protected flip-flops. At least 99% raise
       ``fault`` within 2 cycles, and misses are printed.
   * - ``safety_latent``
     - Every checker fires under ``latent_fault``.
