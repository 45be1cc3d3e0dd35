=========================
Kenmare-SCB Design Review
=========================

The architecture was reviewed twice before design work, by working concrete cases through it. Each row
below is a failing case that a review showed, with the fix now in Kenmare-SCB Interface and
Kenmare-SCB Architecture, and the test or run that covers it. A test marked planned does not exist
yet. ``make model`` runs the Murphi models.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 28 18

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - A1
     - A core owning a remote line in M is read by a core of another cluster and keeps S. Both later
       evict clean, the socket sends Evict, and the next reader gets stale memory.
     - high
     - SnpShared takes M to I with the data, and a read served from dirty data is granted M, so dirty
       data has one holder.
     - ``make model`` and dv/sys/two_socket test read_after_store_cross_cluster (planned)
   * - A2
     - A core holds S in a socket that owns the line and is its only holder. Its ReadUnique must
       return data that nobody can supply, and it hangs.
     - high
     - Such a ReadUnique gets a dataless Comp granting E once every other holder is invalidated.
     - ``make model`` and dv/sys/two_socket test upgrade_sole_sharer (planned)
   * - A3
     - ReadUnique with sharers in two clusters. The forward reaches its target while the SnpInv to
       the other cluster waits for a credit, and the other core reads the old value after the store.
     - high
     - Forwarding snoops, fills and grants in E or M go out only after every invalidation has been
       answered.
     - ``make model`` and dv/unit/engine test inval_before_forward (planned)
   * - A4
     - An eviction holding the socket's last dirty copy waits for a tracker entry, a home snoop waits
       for the eviction, the home waits for the snoop and the entry waits for the home.
     - high
     - A snoop waits only for the back-invalidation and is answered from the eviction's buffer, and
       the eviction hands its data to the writeback buffer.
     - ``make model`` and dv/sys/two_socket test dirty_evict_vs_snoop_full (planned)
   * - A5
     - Two requests for one full set enter one cycle apart and pick the same victim, losing a tag. A
       snoop one cycle behind a request misses the request's CAM entry.
     - high
     - CAM entries are visible to the next search, and a lookup one stage behind another of its set is
       held one cycle and takes the committed ways by forwarding.
     - dv/unit/engine test alias_set_back_to_back (planned)
   * - A6
     - A broadcast way whose line is evicted by its holder is never freed, broadcast ways fill a set
       and requests park for good. Broadcasting on every lookup also invalidates the forwarding core.
     - high
     - Broadcast only on a miss of every valid way, one broadcast way per set with a count, release
       when the count reaches zero, dirty data found goes home.
     - dv/unit/engine test ue_alias_set (planned)
   * - A7
     - A link goes down while the lost socket holds lines of this home. A later ReadUnique either
       grants M while the lost socket still reads, or fails forever, and directory sets fill up.
     - high
     - Both ends walk their arrays. The home cleans the directory and poisons owned lines after HOLD.
     - dv/sys/four_socket test retrain_fail_shared_owned (planned)
   * - A8
     - One bridge is reset in mid-traffic. Its partners replay into it, it advertises full credits,
       and its cleared directory serves stale memory while a partner holds M.
     - high
     - Clusters reset with the bridge, links initialize, INIT while up takes the link down, and the
       partners contain the reset socket until a system reset.
     - dv/sys/four_socket test lone_reset_mid_traffic (planned)
   * - A9
     - A core stalls on a snoop. The requesting socket's tracker times out first and contains the
       healthy home, which then contains the stalled core's socket.
     - high
     - Only entries waiting directly on a core or a link time out, limits are nested 4,000 cycles
       apart and checked by the RAS unit, and inner timeouts answer outward with an error.
     - dv/sys/four_socket test stalled_core_contained (planned)
   * - A10
     - Acknowledgements stored in replayed flits are stale, and after a sequence wrap a stale value
       acknowledges flits that never arrived.
     - high
     - ACK and credits are cumulative, filled in at every transmission and taken from every good flit.
     - ``make formal`` proof kmr_link_deliver (bounded, depth 34) and dv/unit/link test replay_limit
   * - A11
     - Completions and responses take lookup slots, so request lookups reach at most 0.5 per port
       and cycle against 0.9.
     - high
     - Completions go to an update path on banks the lookup does not use, eight banks per cluster
       and slice. The measurement names its mix.
     - dv/sys/four_socket test lookup_rate (planned)
   * - A12
     - Socket writebacks and Evicts share the remote tracker, which then sustains 0.85 to 1.0 lines
       per cycle instead of 1.3.
     - high
     - A writeback buffer of 32 lines per slice, and Evicts posted without an entry.
     - dv/sys/four_socket test remote_line_rate (planned)
   * - A13
     - All 128 cores store to one line, each socket visit serves two or three stores, and the last
       store waits over 6,000 cycles.
     - high
     - A home snoop waits for the local operations queued before it, so a socket in O serves its whole
       queue per visit.
     - dv/sys/four_socket test all_cores_one_line (planned)
   * - A14
     - Reads in both directions of a link need more message slots than a data flit has, and the link
       carries 0.43 lines per cycle.
     - medium
     - Two message slots in a data flit and five in a control flit.
     - dv/unit/link tests dat_rate and clean
   * - A15
     - A slice data buffer in two single-port macros gives two accesses per cycle, short of two writes
       and two reads.
     - low
     - Four banks with write staging.
     - dv/sys/two_socket test fill_writeback_throughput (planned)
   * - B1
     - A WriteBack and a read of another socket meet at the home. The line is released before the
       memory write response, and the memory serves the read with the old data.
     - high
     - The home keeps a line blocked until the write response of every write it issued for the line.
     - ``make model`` and dv/sys/two_socket test writeback_then_read_slow_bresp (planned)
   * - B2
     - A home snoop arrives between WbGo and the WbData of the socket's last dirty copy, finds no
       holder and answers I, and the store is lost.
     - high
     - A core WriteBack is local-only from WbGo until its data arrives, so the snoop waits and takes
       the data.
     - ``make model`` and dv/unit/engine test snoop_in_wbgo_window (planned)
   * - B3
     - Two sockets park cross-cluster reads on sets that their own escalated reads fill, and the home
       snoops that would free the ways wait behind the parked reads in both sockets.
     - high
     - A request is local-only only while it holds its way and eviction entry, and snoops pass
       parked requests.
     - ``make model`` and dv/sys/four_socket test parked_alias_crossed (planned)
   * - B4
     - An Evict whose entry an earlier snoop removed misses every valid way and releases the broadcast
       way, leaving a modified line untracked.
     - high
     - One broadcast way per set with a count of lost lines. An Evict of an untracked line broadcasts
       and releases only when a core reports the line. The suggested set-wide snoop is not adopted,
       because no core can find every line of a snoop filter set without walking its cache.
     - dv/unit/engine test bcast_stale_evict (planned)
   * - B5
     - After a bridge reset alone, the home grants its lines from memory while another socket still
       holds them in M, before that socket's walk has reached them.
     - high
     - The home tracker opens only when every link is up or HOLD after the sweep. The home memory of
       a socket reset alone is undefined until software rewrites it.
     - dv/sys/four_socket test lone_reset_home_lines (planned)
   * - B6
     - All 128 cores request one line, one socket reading and three mostly writing. Each writing
       socket is granted S first and needs a second visit, which takes 4,317 cycles at 150 per visit
       and 27 per hand-off.
     - high
     - The home grants O to a RdShared when other requests wait, and a socket sends RdUnique for a
       ReadShared with requests queued behind it. The mix then takes 4 visits. Recomputed at 115
       cycles per visit and 25 per hand-off, any burst completes within 3,920 cycles.
     - dv/sys/four_socket test one_line_mixed (planned)
