=========================
Kenmare-SCB Design Review
=========================

The architecture was reviewed twice before design work, by working concrete cases through it, and
later changes to it were reviewed in the same way (rows D1 to D22). Each row below is a failing case
that a review showed, with the fix now in Kenmare-SCB Interface and Kenmare-SCB Architecture or
"open" where no fix has been made, and the test or run that covers it. A test marked planned does not exist
yet, and one marked not yet passing exists but has not passed against the design. ``make model`` runs the Murphi models.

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
     - ``make model`` and dv/sys/two_socket test read_after_store_cross_cluster
   * - A2
     - A core holds S in a socket that owns the line and is its only holder. Its ReadUnique must
       return data that nobody can supply, and it hangs.
     - high
     - Such a ReadUnique gets a dataless Comp granting E once every other holder is invalidated.
     - ``make model`` and dv/sys/two_socket test upgrade_sole_sharer
   * - A3
     - ReadUnique with sharers in two clusters. The forward reaches its target while the SnpInv to
       the other cluster waits for a credit, and the other core reads the old value after the store.
     - high
     - Forwarding snoops, fills and grants in E or M go out only after every invalidation has been
       answered.
     - ``make model`` and dv/sys/two_socket test inval_before_forward
   * - A4
     - An eviction holding the socket's last dirty copy waits for a tracker entry, a home snoop waits
       for the eviction, the home waits for the snoop and the entry waits for the home.
     - high
     - A snoop waits only for the back-invalidation and is answered from the eviction's buffer, and
       the eviction hands its data to the writeback buffer.
     - ``make model`` and dv/sys/two_socket test dirty_evict_vs_snoop_full
   * - A5
     - Two requests for one full set enter one cycle apart and pick the same victim, losing a tag. A
       snoop one cycle behind a request misses the request's CAM entry.
     - high
     - CAM entries are visible to the next search, and a lookup one stage behind another of its set is
       held one cycle and takes the committed ways by forwarding.
     - dv/unit/engine_lookup tests alias, alias_2 and race (same-set lookups now wait for the older
       one's writes), and dv/sys/two_socket test alias_set_back_to_back
   * - A6
     - A broadcast way whose line is evicted by its holder is never freed, broadcast ways fill a set
       and requests park for good. Broadcasting on every lookup also invalidates the forwarding core.
     - high
     - Broadcast only on a miss of every valid way, one broadcast way per set with a count, release
       when the count reaches zero, dirty data found goes home.
     - dv/unit/engine_lookup tests count_race and two_lost for the count, and dv/unit/slice test
       ue_alias_set
   * - A7
     - A link goes down while the lost socket holds lines of this home. A later ReadUnique either
       grants M while the lost socket still reads, or fails forever, and directory sets fill up.
     - high
     - Both ends walk their arrays. The home cleans the directory and poisons owned lines after HOLD.
     - dv/sys/four_socket test retrain_fail_shared_owned
   * - A8
     - One bridge is reset in mid-traffic. Its partners replay into it, it advertises full credits,
       and its cleared directory serves stale memory while a partner holds M.
     - high
     - Clusters reset with the bridge, links initialize, INIT while up takes the link down, and the
       partners contain the reset socket until a system reset.
     - dv/sys/four_socket test lone_reset_mid_traffic
   * - A9
     - A core stalls on a snoop. The requesting socket's tracker times out first and contains the
       healthy home, which then contains the stalled core's socket.
     - high
     - Only entries waiting directly on a core or a link time out, limits are nested 4,000 cycles
       apart and checked by the RAS unit, and inner timeouts answer outward with an error.
     - dv/sys/four_socket test stalled_core_contained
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
     - dv/unit/engine_lookup test rate (0.939 lookups per cycle for one slice), and
       dv/sys/four_socket test lookup_rate (not yet passing)
   * - A12
     - Socket writebacks and Evicts share the remote tracker, which then sustains 0.85 to 1.0 lines
       per cycle instead of 1.3.
     - high
     - A writeback buffer of 32 lines per slice, and Evicts posted without an entry.
     - dv/sys/four_socket test remote_line_rate, which measures the rate at the reduced size (48
       trackers) and does not check it, and no run at the shipped size (planned)
   * - A13
     - All 128 cores store to one line, each socket visit serves two or three stores, and the last
       store waits over 6,000 cycles.
     - high
     - A home snoop waits for the local operations queued before it, so a socket in O serves its whole
       queue per visit.
     - dv/sys/four_socket test all_cores_one_line (not yet passing)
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
     - dv/unit/dbuf test rate (two writes and two reads per cycle) and dv/sys/two_socket test
       fill_writeback_throughput (not yet passing)
   * - B1
     - A WriteBack and a read of another socket meet at the home. The line is released before the
       memory write response, and the memory serves the read with the old data.
     - high
     - The home keeps a line blocked until the write response of every write it issued for the line.
     - ``make model``, dv/unit/home tests mixed, contend and victim_contend (the testbench fails a read
       or snoop of a line whose write response is outstanding), and dv/sys/two_socket test
       writeback_then_read_slow_bresp
   * - B2
     - A home snoop arrives between WbGo and the WbData of the socket's last dirty copy, finds no
       holder and answers I, and the store is lost.
     - high
     - A core WriteBack is local-only from WbGo until its data arrives, so the snoop waits and takes
       the data.
     - ``make model`` and dv/sys/two_socket test snoop_in_wbgo_window
   * - B3
     - Two sockets park cross-cluster reads on sets that their own escalated reads fill, and the home
       snoops that would free the ways wait behind the parked reads in both sockets.
     - high
     - A request is local-only only while it holds its way and eviction entry, and snoops pass
       parked requests.
     - ``make model`` and dv/sys/four_socket test parked_alias_crossed
   * - B4
     - An Evict whose entry an earlier snoop removed misses every valid way and releases the broadcast
       way, leaving a modified line untracked.
     - high
     - One broadcast way per set with a count of lost lines. An Evict of an untracked line broadcasts
       and releases only when a core reports the line. The suggested set-wide snoop is not adopted,
       because no core can find every line of a snoop filter set without walking its cache.
     - dv/unit/slice test bcast_stale_evict
   * - B5
     - After a bridge reset alone, the home grants its lines from memory while another socket still
       holds them in M, before that socket's walk has reached them.
     - high
     - The home tracker opens only when every link is up or HOLD after the sweep. The home memory of
       a socket reset alone is undefined until software rewrites it.
     - dv/sys/four_socket test lone_reset_home_lines
   * - B6
     - All 128 cores request one line, one socket reading and three mostly writing. Each writing
       socket is granted S first and needs a second visit, which takes 4,317 cycles at 150 per visit
       and 27 per hand-off.
     - high
     - The home grants O to a RdShared when other requests wait, and a socket sends RdUnique for a
       ReadShared with requests queued behind it. The mix then takes 4 visits. Recomputed at 115
       cycles per visit, 22 per hand-off and two hand-offs of 31 per visit, any burst completes
       within 3,704 cycles (row D4).
     - dv/sys/four_socket test one_line_mixed (not yet passing)
   * - C1
     - A victim way is chosen while its line has a parked or woken request or an eviction in its
       back-invalidation phase, so two operations act on one way.
     - high
     - Victim choice refuses a way whose line has any entry in the hazard CAM, and the request parks.
     - dv/unit/engine_lookup tests victim_parked and victim_evicting
   * - C2
     - Two uncorrectable entries of one set are found while a broadcast snoop of that set ends. The
       count of lost lines is written as an absolute value and one loss is forgotten.
     - high
     - The count moves by increments and decrements applied in order through the update path.
     - dv/unit/engine_lookup test count_race
   * - C3
     - Two ways of one set become uncorrectable, and each is rewritten as a broadcast way.
     - medium
     - The update path keeps one broadcast way per set and frees further lost ways into its count.
     - dv/unit/engine_lookup test two_lost
   * - C4
     - The update queue forwards pending writes per way to every lookup and costs about 69,000 cells
       per cluster.
     - medium
     - A lookup of a set with a pending write waits for it, and the queue holds 12 writes per
       cluster. The update path of a slice synthesizes to 38,298 cells.
     - ``make synth UNIT=kmr_sf_update`` and dv/unit/engine_lookup test rate
   * - C5
     - A slice whose home tracker is full holds the request queue of a link, and requests of that
       link for the other slices wait.
     - medium
     - The link switch keeps a request queue per link and slice. A slice that holds 32 requests of one
       link still stops that link, because the link returns its credit when the switch takes a
       message.
     - dv/unit/link_switch tests home_full and home_full_2
   * - C6
     - A link whose partner never comes up stays in initialization for ever, and requests to that
       socket never complete.
     - medium
     - After the initialization limit the link is contained and goes down, and the event is logged.
     - dv/unit/top_ras test contain, and dv/sys/two_socket test link_init_limit
   * - C7
     - Two requests whose snoop filter sets are full of each other's parked lines wait for ever,
       because a parked request keeps its line's entries from being chosen as victims.
     - high
     - A parked request gives up its hazard CAM entry and inserts itself again at the tail of its line
       when it repeats its lookup, so an eviction of its line can go ahead of it.
     - dv/unit/engine test park_cycle (two sets full of each other's lines with every eviction entry
       held by slow back-invalidations, which hangs without the fix)
   * - C8
     - The broadcast way of a set becomes uncorrectable and its count is lost, so the lines it covered
       are no longer covered by any entry.
     - high
     - A lost way within two bits of the broadcast pattern is taken as a lost broadcast way, and the
       set's new broadcast way takes the count 255, which it keeps until reset.
     - dv/unit/engine_lookup test bcast_lost, and the lost-line coverage check of every engine_lookup
       test
   * - D1
     - A read chained behind another read of its line forwards from a holder that has sent Evict, and
       the bridge fills it from the clean line that it kept from the earlier read. Kenmare-SCB
       Interface said that such a read is served by the holders left or escalates, so a model written
       from it rejects the fill.
     - medium
     - Kenmare-SCB Interface, section Snoops and answers, allows the fill from the kept line and makes
       the choice free.
     - dv/sys/four_socket test home_line_evict_chain, whose reference model checks the value only
   * - D2
     - With a one-entry skid on each slice channel of the cluster port, a snoop waits in the skid for a
       credit while its core is contained. The engine, which withdraws only the snoops it still holds,
       makes up the answer and completes the read with an error fill, and the snoop then leaves to the
       core, which may answer a completed read. A beat 0 in the DAT skid can likewise leave as a good
       fill after its requester is contained.
     - high
     - From the first cycle of a core's CONTAIN_CORE bit the port drops every snoop to the core that
       waits in a skid or enters one, and a fill to the core whose beat 0 leaves after that cycle
       leaves as an error fill (Kenmare-SCB Interface, section Contained cores). RSP down messages to
       the core still leave, because the interface gives a contained core its Comp with ERR and every
       grant decided before it was contained.
     - dv/unit/port tests contain_snoop (a snoop waiting for a credit when its core is contained) and
       contain_fill (a beat 0 waiting for a credit), both failing on the skids without the
       withdrawal, and contain_random
   * - D3
     - An escalated ReadShared is marked for RdUnique only by a request chained directly behind it,
       so a request chained behind a home snoop that passed it is missed, and a marked request whose
       successor is contained and leaves the chain still goes as RdUnique.
     - low
     - Every LTT request entry counts the requests queued behind it, a home snoop in the chain keeps
       the request nearest ahead of it for the requests chained behind the snoop, and a request leaves
       the count when it ends. The engine tells the remote side of each change of the op until the
       message is first offered (Kenmare-SCB Interface, section Home and requester protocol).
     - dv/unit/engine tests unique_snoop and contain_successor, and dv/sys/four_socket test
       escalation_upgrade for the direct case
   * - D4
     - Every core stores to one line in a loop and sends its next ReadUnique as soon as a snoop has
       taken its copy. That request reaches its lookup at about the time the read it answered wakes
       its own successor, so its chaining lookup holds the set for 7 cycles, the successor's early
       lookup waits behind it, and the hand-off takes the late path of about 31 cycles. Each
       hand-off therefore brings the request that makes the next one late. In the engine test
       handoff_burst, 29 of 30 hand-offs already take 27 cycles at the engine's ports, which leave out
       the port's cycles. Nothing keeps late hand-offs to half of a chain as the bound assumes, and
       with all of them late the last request waits ``8 x 115 + 120 x 31 = 4,640`` cycles, or 4,304
       for the worst single-burst mix.
     - high
     - The first lookup of a request whose line is in the hazard CAM is issued past the holds of
       its set and holds no later lookup or direct write, because it only chains and writes
       nothing. Every hand-off of the loop then takes the early path. With 22 cycles a hand-off
       and two hand-offs of 31 cycles in each visit, as measured in the four-socket tests
       all_cores_one_line and store_loop_one_line, the last request waits at most 3,704 cycles
       (Kenmare-SCB Architecture, section Completion bound).
     - dv/unit/engine tests handoff_loop (every core stores to one line in a loop and sends its
       next ReadUnique as soon as it is snooped, 256 stores, each within 4,000 cycles and each
       hand-off within 25) and handoff_burst, and dv/sys/four_socket tests all_cores_one_line,
       one_line_mixed and store_loop_one_line (the loop on four sockets)
   * - D5
     - Two entries of one directory set hold single-bit errors, for instance two injected errors in
       ways 1 and 3 that no access has read yet. The first access counts both in DIR_CE but repairs
       and reports only way 1, and the read of the set that follows for way 3 counts that way again,
       so COUNT rises by three for two errors. Two uncorrectable entries of a set are counted three
       times in DIR_UE in the same way. The directory counted every entry in error in a set read,
       but an access repaired and reported only the lowest corrected and the lowest uncorrectable
       way.
     - medium
     - An access repairs every way in error that it counts, in one repair write. Every corrected way
       is written back, and every uncorrectable way is freed or joins the broadcast way by the rules
       of Kenmare-SCB Interface, section Array errors (Kenmare-SCB Architecture, section Home
       tracker and directory).
     - dv/unit/dir tests ce_pair, ue_pair and ce_ue, which add up the counts of three reads of the
       set, and dv/unit/home tests count_ways and count_lost, in which a second read of the set
       counts nothing, and dv/sys/four_socket tests dir_ce_two_in_set and dir_ue_two_in_set, which
       place two errors in one set with no read between them and read the set three times
   * - D6
     - An escalated ReadShared of core A is granted O, and the ReadShared of core B of the same
       cluster, woken early, decides a forward from A, whose CompAck write shows A alone in O. A sends
       Evict right after its CompAck and answers the forward as evicting. With no kept line yet, B's
       request repeats its lookup while the read ahead has still not ended, because that read ends
       only once the event queue is empty. The repeated decision applies the CompAck write again over
       the answer that removed A, and forwards from A once more, round after round. When A is
       contained in one of these rounds, its made-up answer carries poisoned data because the socket
       holds O and A is the only holder on record, so B receives an error fill and a clean line goes
       home poisoned.
     - medium
     - An early lookup applies the CompAck write of the read ahead only when it left the retry phase
       before that CompAck arrived. A later lookup takes the write from the array, where the evicting
       answer has removed A, so B escalates instead of forwarding from A again (Kenmare-SCB
       Architecture, section Hazard CAM and transaction table).
     - dv/unit/engine test contain_early_evict, in which the ACK channel toward the home is held
       for 24 cycles after the CompAck, so the read ahead is still open when A answers as evicting,
       and A is contained afterwards. It
       failed on the design without the fix with an error fill of B and the line sent home
       poisoned.
   * - D7
     - A read decides a forward from core A and records the kept line of its line. Before A answers
       as evicting, a ReadShared of a contained core for the same line completes at its decision and
       ends with no request chained behind it, which gives up the kept line (Kenmare-SCB
       Architecture, section Hazard CAM and transaction table). The kept entry and its
       buffer are then free, a new request takes them and its data is written there, and the read
       fills its requester from that buffer with the data of another line.
     - high
     - A kept line that is given up leaves the decision at once, and its entry and buffer are freed
       only once no allocated request records it (Kenmare-SCB Architecture, section Hazard CAM and
       transaction table).
     - dv/unit/engine test contain_kept, in which a contained core reads the line while a read
       waits for the answer of a forwarding target that has sent Evict, and reads of other lines
       take the free entries
   * - D8
     - A socket visit of a hot line ends with a RdUnique of another socket, which leaves no copy
       and no kept line in this socket. The ReadShared of core A escalates and is granted, and its
       read, which then owes only A's CompAck, wakes the ReadShared of core B early. B finds no
       kept line to record and decides a forward from A. A sends CompAck and at once Evict. The read
       ahead can end 3 cycles after that CompAck reaches the slice, but it ends only in a cycle with
       an empty event write queue and no event write, so event writes of other operations of the
       slice keep it open. A answers the forward as evicting about 8 cycles after its CompAck, B
       still has no kept line, repeats its lookup and escalates. The hand-off then costs a socket
       visit of 115 cycles instead of 22, or up to four visits when the three other sockets have
       requests waiting at the home. Kenmare-SCB Architecture, section Completion bound, counts it
       as a hand-off. This can happen once in each visit, so four of the 8 visits on the path of the
       last request give ``3,632 + 4 x 93 = 4,004`` cycles, and one with three other sockets
       waiting gives ``3,632 - 22 + 4 x 115 = 4,070`` cycles, over the limit of 4,000.
     - medium
     - A request decided early whose forwarding target answers as evicting while the read ahead is
       open, with no kept line recorded and no dirty data, waits for that read to end. It then
       fills from the line that the read keeps and records it as its source, so the kept line is
       not freed under it, or repeats its lookup from the array when the read keeps no line
       (Kenmare-SCB Architecture, sections Hazard CAM and transaction table and Completion bound).
       Each such hand-off still grows by the cycles that the read is held open by its own CompAck
       write in the event queue or by its CompAck toward the home, and the bound holds while that
       is at most 37 cycles in each visit.
     - dv/unit/engine test handoff_early_evict, in which the ACK channel toward the home is held
       for 24 cycles after the CompAck, so the read ahead is still open when A answers as evicting,
       and B must be filled without a second
       escalation. It failed on the design without the fix with B escalating. A four-socket test
       in which the first reader of each visit evicts after its CompAck, with stores from other
       sockets and traffic on other lines of the slice, checked against the 4,000-cycle bound, is
       planned
   * - D9
     - The read of core A owes only A's CompAck, asks the CAM for its successor in cycle p, and the
       ReadShared of core B, chained just before, takes the early wake in cycle p + 1. A's CompAck
       is taken in cycle p or p + 1. B records CompAcks of the read ahead only from cycle p + 2,
       once it holds the read's index, and the accept clears what it had recorded, so this CompAck
       is lost. B decides early but holds its forward until the read ahead has ended instead of
       until the CompAck, which adds at least the 3 cycles to that end and every cycle that event
       writes of the slice keep the read open. In the engine test the forward left 54 cycles after
       the CompAck, against 4 when the CompAck comes after the wake.
     - low
     - A CompAck of the read taken in the cycle of the CAM read is registered with the read's index
       and handed to B with the early wake, and B also records a CompAck of the read taken in the
       cycle of the wake. B's lookup then waits at issue for the CompAck's write and reads it from
       the array, and the forward left 16 cycles after the CompAck in the engine test.
     - dv/unit/engine tests handoff_early_ack and handoff_early_ack_wake, in which the CompAck is
       taken at the early wake and the forward must reach core A before the read ahead ends, and
       handoff_early_ack_late, the same with the CompAck after the wake. The first two failed on
       the design without the fix
   * - D10
     - A read R of cluster 1 finds a broadcast way in cluster 0, snoops cluster 0 whole and records
       it, then parks for a way of its own cluster and leaves the CAM. A read of core 0.5 for the
       same line is not chained behind R, is granted O and takes a way of cluster 0, whose entry
       then takes an uncorrectable error. R is woken, its lookup shows only a broadcast way in
       cluster 0, which R skips as already snooped, and it escalates. The home grants E, and core
       0.5 still holds the line in E.
     - high
     - A request forgets the clusters that it has snooped whole when it parks (Kenmare-SCB
       Architecture, section Hazard CAM and transaction table).
     - dv/unit/engine test bcast_park, and dv/unit/slice_small test random_bcast_153, which failed
       on the design without the fix with two exclusive holders of line 9 at cycle 27,133
   * - D11
     - A line L of this home. Every core of the socket loops ReadUnique, then at once Evict when
       filled in E or WriteBack when filled in M, while each other socket keeps one RdUnique for L
       queued at the home. The chain of L holds reads with Evicts and WriteBacks between them. One
       of these is decided while the home snoop of the next visit waits in the slice, not yet
       started, and goes to the wait-snoop phase, so nothing ahead holds the snoop. The snoop
       passes every read behind it and takes the line, and each passed read escalates alone behind
       the other sockets' requests, so the slowest ReadUnique of the loop takes more than 4,000
       cycles.
     - medium
     - An Evict or WriteBack chained ahead of a home snoop that has not started, with a read
       chained behind it, is served before the snoop. A read of a line of this home that finds no
       holder is filled from the kept line when the kept line's right allows it, and any dirty data
       of the line that leaves a core gives the clean kept line up. A WriteBack of a core in M with
       a request chained behind it keeps its dirty line for that request, and a home snoop answers
       from a dirty kept line that nothing has taken (Kenmare-SCB Architecture, section Hazard CAM
       and transaction table). For loops in which Evicts or WriteBacks lie between the reads ahead
       of a snoop, the completion bound is measured, not derived.
     - dv/unit/engine tests visit_late, visit_late_2 and visit_alone, which failed on the design
       without the fix with 21, 17 and 9 reads passed by a home snoop, visit, visit_2,
       visit_clean and visit_clean_2, and kept_fill (a read behind the Evict of the last holder
       filled from the kept line), and bcast_kept (a read that takes dirty data in its own
       broadcast round must not fill from an older kept line); ``make model`` with the kept line of
       the home socket in the message model, whose first run found that an eviction taking dirty
       data must give the kept line up
   * - D12
     - The lookup of request R reads the busy ways of its set while operation X holds the only way
       that R could take in its cluster. X ends before R is decided, which wakes every parked
       request of the set, but R has not parked yet. R then parks, and when no other operation of
       the set ends afterwards, R waits for ever.
     - high
     - A request whose lookup is in flight when a way of its set is freed, or when another decision
       wakes the parked requests of its set, repeats its lookup as soon as it parks (Kenmare-SCB
       Architecture, section Victims, evictions and parking).
     - dv/unit/slice_small tests random_bcast_221, which hung on the design without the fix with
       the ReadUnique of core 2.2 parked from cycle 37,931, and random_bcast_115, in which a
       ReadUnique parked five times and took 4,362 cycles without the fix (the slowest request
       takes 1,632 with it). Those runs used the end rule of Kenmare-SCB Architecture, section
       Hazard CAM and transaction table, under which operations end as soon as their own event
       writes have left the queue. The race does not depend on that rule, but no run with the
       earlier rule was seen to reach it
   * - D13
     - A line of this home. Core 0.0 reads it with ReadUnique, is granted O and stores, and the
       ReadShared reads of cores 0.1 and 2.0 wait behind it, so the first read keeps its clean line
       when it ends. The forward gives the dirty line to core 0.1, which leaves the kept line valid,
       and the entry of the line in cluster 0 then takes an uncorrectable error. The read of core 2.0
       finds only the broadcast way, takes the dirty line from core 0.1 in its broadcast snoop and
       sends it home, repeats its lookup, finds no holder and is filled in E from the kept line, which
       holds the value from before the store. A request forgets the dirty data of a round at its next
       decision, and the kept line is given up only at the end of an operation that saw dirty data.
     - high
     - Any snoop answer or WbData that brings dirty data of a line gives up the clean kept line of
       that line at once, and a read is filled from a kept line only while no dirty data of the line
       has left a core since the line was kept (Kenmare-SCB Interface, section Home and requester
       protocol, and Kenmare-SCB Architecture, section Hazard CAM and transaction table).
     - dv/unit/engine test bcast_kept, which failed on the design without the fix (core 2.0 read the
       value from before the store) and passes with it
   * - D14
     - A home snoop that has not started waits for every Evict and WriteBack queued ahead of it, and
       each of them is a whole step of the chain, about 15 cycles at the slice's ports. In the engine
       test visit (seed 101) a snoop waited from cycle 1041 to cycle 1462 for 28 WriteBacks. The socket
       visit of Kenmare-SCB Architecture, section Completion bound, counts 18 cycles for the snoop at
       the previous owner. In the eight-visit case, a core that writes back as soon as it has sent its
       CompAck puts three WriteBacks ahead of each snoop. By the socket visit table, Data reaches the
       socket 64 cycles into a visit and the next snoop arrives at cycle 133 (next transaction at
       113, then 8 and 12), and three reads complete in those 69 cycles at 22 cycles a hand-off. The
       last request then waits ``3,704 + 8 x 3 x 15 = 4,064`` cycles, over the limit of 4,000 before
       any slow hand-off of row D8 is counted.
     - medium
     - An Evict or WriteBack goes ahead of a home snoop only when a read was chained behind it. In
       the eight-visit case every read of a socket is queued before its grant and every Evict or
       WriteBack after its own read, so no snoop waits for one and the 3,704 cycles stand. For loops
       in which cores ask again after giving the line up, the bound is measured (Kenmare-SCB
       Architecture, section Completion bound).
     - dv/sys/four_socket test writeback_loop_one_line (every core stores to one line and writes it
       back at once, four rounds per home) shows the snoop's wait but does not reach the limit: worst
       completion 3,076 cycles before the home kept-line change, 3,376 with the snoop waiting for
       every Evict and WriteBack ahead of it, and 3,066 with the fix. A test of the eight-visit case
       does not exist
   * - D15
     - A core WriteBack of a line of this home keeps its dirty line for the read chained behind it,
       and that read's core is contained while it waits, so the read fails without taking the line.
       No other request of the line is queued. The dirty kept line then holds its LTT request entry
       until a read or a home snoop of the line arrives, which need never happen, and each such case
       takes one of the 64 request entries of the slice for good.
     - low
     - Open, in the README's Known issues. A dirty kept line whose chain has run dry could be sent
       home as a socket WriteBack, which would free its entry.
     - none
   * - D16
     - Worked through with no fault found for the change that serves Evicts, WriteBacks and reads
       from a kept line ahead of a home snoop that has not started: a home snoop arriving while each
       of them is chained, woken, decided, waiting for WbData or keeping its line; the snoop waits
       only for a Comp or WbGo on RSP down, the core's WbData and a fill from the bridge's own buffer,
       never for the home, another socket or writeback buffer room (a WriteBack of another home's
       line is lendable once its data is in); the dirty kept line met by a home snoop (answered from
       it and given up at that decision), by a contained core before and after the taking read's
       decision (the read fails without it, or the contained core counts as the holder in O as for
       any other fill), by an uncorrectable snoop filter entry (no core can hold a copy, and the
       snoop skips the broadcast), and by the link-down walk or a lost home (only lines of this home
       are kept); and the right of a kept line against another socket, because every read of another
       socket snoops the home's own clusters and gives the kept line up when that snoop is decided
       active.
     - none
     - no fault found
     - engine tests visit, visit_2, visit_late, visit_late_2 and visit_alone
   * - D17
     - Worked through with no fault found for the CompAck of the read ahead taken in the cycle of the
       CAM read or of the early wake: a CompAck taken earlier clears the read's wait for it, so the
       read asks the CAM for no successor, and a CompAck in either of the two cycles is compared with
       the index that travels with the wake.
     - none
     - no fault found
     - engine tests handoff_early_ack, handoff_early_ack_wake and handoff_early_ack_late
   * - D18
     - Worked through with no fault found for clearing the record of clusters snooped whole when a
       request parks: only a park takes a request out of the chain of its line, and a request that
       waits for a home snoop, repeats its lookup after an evicting answer or returns to the chain
       after an early lookup keeps its place, so no operation can give the line to a core of a
       recorded cluster meanwhile.
     - none
     - no fault found
     - engine test bcast_park and slice_small test random_bcast_153
   * - D19
     - Worked through with no fault found for the way queue of a directory set whose only way not
       held is its broadcast way: every way that a transaction holds is written when it ends, the
       failed back-invalidation included, and each such write wakes the head. A release lookup wakes
       it too, and no access issues before a release's repair write lands. A head whose lookup was in
       flight at either event looks up again. The broadcast way is needed for no head's progress,
       because the held ways are released by transactions that wait only for snoops, memory and
       CompAcks.
     - none
     - no fault found
     - home test way_queue_bcast
   * - D20
     - Worked through with no fault found for ending an operation once its own event writes have
       left the four-entry event queue. A lookup of the set that is in flight when the last write is
       taken still finds the operation's ways busy, because the direct port refuses a write of a
       set while a lookup of that set issues or is in its read or ECC stage, so the write is taken
       at the lookup's forward stage at the earliest, where the busy query is made, and the owner
       ends a cycle later. The woken successor is held at issue while the write is in the update
       path, writes of other operations of the set hold a lookup from the queue, a home snoop whose
       lookup straddles an end repeats it, and the kept line, the early wake and the rows D9 and
       D10 depend on no other operation's writes.
     - none
     - no fault found
     - the engine suite (68 tests, lookup rate 0.974) on the end rule merged with the registered
       issue holds, including straddle_inval, bcast_kept and bcast_park
   * - D21
     - Worked through with no fault found for the wake of a request that parks after its set freed
       a way: a freed way, a wake by another decision of the set or a freed eviction entry during
       the lookup is kept until the park, its own decision's wake is left out, and an event in the
       issue cycle that is not kept is already in the lookup's read and busy query.
     - none
     - no fault found
     - slice_small tests random_bcast_221 and random_bcast_115
   * - D22
     - Worked through with no fault found for the skids on the engine's port streams and the issue
       holds registered a cycle ahead, together with the end rule of row D20: an event write
       pushed in the issue cycle of a lookup is ordered after it and held off the direct port until
       the lookup's forward stage, and a CompAck write of the read ahead pushed after an early
       successor was taken at ingress either holds it at issue or is applied by its hand patch,
       which gives the same record for a first early lookup. A home SnpUnique injected at every
       offset around the last invalidation answer of an escalated ReadUnique never snoops the
       invalidated core again.
     - none
     - no fault found
     - engine test straddle_inval on main, on the registered holds and on the end rule, and the
       engine suite on the two merged
