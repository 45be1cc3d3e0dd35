========================
Kenmare-SCB Verification
========================

The block is verified at two levels. The harder units have testbenches of their own under
``dv/unit``, and the system testbench under ``dv/sys`` joins two or four ``kmr_top`` instances into a
system that runs coherent traffic end to end. Both are written from Kenmare-SCB Interface, and every
expected value comes from the C reference model or from the models of the testbench, never from the
design.

Slice testbench
===============

The slice testbench (``dv/unit/slice``) runs one ``kmr_slice`` as the slice 2 of socket 1, with
nothing inside the slice replaced. Four clusters of eight MESI cores drive its cluster streams, a
memory model answers its memory requests after 4 to 14 cycles, and lines of this socket travel through
the link-3 loopback to the slice's own home tracker. For lines of other sockets the three link streams
act as a simple remote home that grants S or O, answers WriteBacks with WbGo and sends home snoops.
The testbench keeps its own scoreboard of the latest value of every line and checks every fill
against it, single writer and multiple readers after every message, E or M in the socket only while
the modelled home lists the socket as owner, completion within 4,000 cycles and no protocol error.
It is the first place where the units meet. Its link side models the other three sockets as
requesters of this socket's lines: they send RdShared, RdUnique, WriteBack and Evict, check every Data
they receive, answer the home's snoops from their own state and send CompAck and WbData, and single
writer and multiple readers are checked over the local cores and these sockets together. A core
keeps the state it held when it receives an error fill, so a core whose upgrade from S fails still
holds S, and every later check of holders counts it until a snoop or the link-down walk takes it. At
the end of every test, each copy held by a core must be named in the presence vector of a way of its
cluster's snoop filter, except in sets where the test has placed an array error. The folder
``dv/unit/slice_small`` runs the same tests at the reduced configuration.

System testbench
================

Each socket of the system is a ``kmr_top`` with four cluster models, two AXI4 memory models and an
APB4 driver. The links of the sockets are joined through PHY models as the section Socket link of
Kenmare-SCB Interface wires them, so link k of socket s reaches socket ``(s + k + 1) mod 4``. The
two-socket system joins link 0 of socket 0 with link 2 of socket 1 and clears the other links in
LINK_ENABLE during the initialization sweep.

Each socket is wrapped in ``kmr_sys_bridge``, which Verilator builds once as a hierarchical block shared
by every socket, with ``kmr_engine``, ``kmr_home`` and ``kmr_remote`` as blocks inside it. Every checker
is bound to a module inside the block, so every assertion runs. ``dv/sys/four_socket`` builds the
reduced configuration (define ``KMR_SMALL``, sizes in Kenmare-SCB Architecture, section
Configurations), in which full trackers and snoop filter and directory evictions come within a few
hundred requests, and ``dv/sys/four_socket_full`` builds the shipped configuration with a short list.
Both run in ``make test``. The tests take their pool sizes and aliasing sets from the same defines.

The folder ``dv/testbugs`` holds deliberate test bugs: faults applied to a copy of the RTL to show that
a check of the testbench fires. They are never part of the shipped RTL.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - model
     - behaviour
   * - cluster model
     - eight MESI cores with private caches. Each core answers snoops from the state it has when the
       snoop arrives, forwards data to another core of the cluster, does the two-phase WriteBack,
       sends CompAck and keeps the credits of every channel. A core can be stalled (no snoop answer,
       no CompAck or no WbData), which takes it out of the reference model. A core can also lose
       chosen beats of a dirty line, which it then sends poisoned, or send the header of a WbData and
       hold its beats, and a cluster can return credits beyond the window of a down channel. A core
       can store to one line in a loop, asking for it again as soon as it has answered the snoop that
       took its copy, or take a line with ReadUnique and give it up by Evict or WriteBack as soon as
       it has sent CompAck, asking again when that request is answered. The cores of a cluster can
       pass one store of a line at a time from core to core, each sent a few cycles after the CompAck
       of the one before. The CompAck, the WbData and a forward can each be delayed by a random
       number of cycles within the limits of Kenmare-SCB Interface, section Performance.
   * - memory model
     - one AXI4 port with programmable latency, jitter, ready rate, read interleaving, read and
       write errors and poison. It fails a read of a line issued before the write response of an earlier write of
       that line.
   * - PHY model
     - a fixed latency of 8 cycles per direction, random or forced corruption of single flits, and
       retrain control with a programmable result.
   * - link monitor
     - checks every flit sent against the flit format, records each new sequenced flit, checks that a
       replay repeats its content and counts what the receiver accepts in sequence.

Tests are selected with ``+test=<name>`` and run on the seed given in the ``tests`` file of their
directory. A test passes only when it prints ``TEST PASSED``, which it does after the checks of
Checks below.

Reference model
===============

The reference model (``dv/ref``) is a transaction-level model in C, called over DPI from the cluster
and memory models. It keeps, for every line, its coherence order as a version count and the state and
version of every core's copy. Every store makes a new version, and line data is an encoding of the
line address and the version, so a value identifies its place in the coherence order.

The model checks each event as it happens:

* a load returns the latest version (or poison on a poisoned copy),
* a fill, a forwarded line and a dataless grant give the latest version in the state the snoop and
  request tables of the section Requests allow,
* a snoop answer is the transition of the section Snoops and answers, with data exactly when the
  table gives it,
* single writer and multiple readers hold over all cores of all sockets after every event,
* a memory write never puts back an older version than memory already holds, and a read or write of
  memory happens only at the line's home,
* poison reaches a core or memory only from a declared source (an injected error, a contained core or
  a lost link).

At the end of a test every line that no core holds in M must hold its latest version in memory. A
reset of one socket and the loss of a link are declared to the model, which then accepts the data
loss that the section Errors, poison and containment allows.

Checks
======

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - check
     - rule
   * - reference model
     - every event, as above, and the memory contents at the end
   * - completion bound
     - in the random, case, race and one-line tests, which keep the environment of the section
       Performance, a request without its completion after 4,000 cycles fails the test
   * - watchdog
     - a test fails after ``+max_cycles`` (2,000,000 by default) and when no request completes for
       the hang limit while anything is busy
   * - drain
     - at the end every cluster holds all its REQ, RSP and DAT credits, and every link has delivered
       every new flit exactly once in sequence
   * - registers
     - no error class is logged and no core or link is contained unless the test allows it, and
       ``irq`` follows IRQ_STATUS
   * - inclusion
     - every copy is covered by the snoop filter of its cluster and by the home's directory (below)
   * - coherence sweep
     - after a directed case, one unused core stores every line of the case, and the reference model
       then requires every other copy to be gone
   * - reset of the ports
     - bound assertions in ``kmr_port_chk``, ``kmr_link_chk``, ``kmr_mem_chk`` and ``kmr_top_chk``
       require every cluster port, PHY port, AXI port and the APB port to be idle in every cycle of
       ``rst``. A transfer, credit, flit or AXI response that arrives during reset is neither taken
       nor logged, a link sends no flit before ``s_phy_ready``, and PREADY, RREADY and BREADY are
       high from the first cycle after reset
   * - DAT down order
     - ``kmr_port_chk`` requires beat 0 before beat 1 and each exactly once for every request id and
       core, and that the DAT down arbiter keeps the channel for a slice from its beat 0 until its
       next beat

Inclusion check
---------------

The inclusion check compares the caches of the core models with the bridge's own arrays. Checkers are
bound to the write ports of ``kmr_set_array`` and ``kmr_dir`` and rebuild an image of each array from
the sets and entries written there, cleared by ``rst``. The snoop filter image of a set array is taken
whole at every set write. Its slice comes from the ``slice_id`` input of the enclosing
``kmr_sf_lookup`` and its cluster from the generate index of the instance. The directory image is
taken entry by entry from directory updates, with the slice from the ``slice_id`` input of
``kmr_dir``. The socket of
both is taken from the testbench path.

The check runs with the system idle, after every directed case and race sweep, every 50 operations per
core of each random test (``+inclusion_every``) and at the end of every test. Each tracked core copy
(socket s, cluster c, core k, line l, state) must meet these rules, with the hashes and entry layouts
of the section Addresses of Kenmare-SCB Interface and the section Arrays and SRAM macros of
Kenmare-SCB Architecture:

* The snoop filter of cluster c, slice ``slice(l)``, set ``sf_set(l)`` has a valid way with tag
  ``l[39:13]`` and presence bit k set, or a broadcast way with a count above zero.
* A copy in E or M has that way in socket-level state O.
* When l is homed at another socket h, the directory of socket h, slice ``slice(l)``, set
  ``dir_set(l)`` has a valid entry with tag ``l[37:14]`` and the sharer bit of the link from h to s,
  owned by s alone when the copy is in E or M, or the set has a broadcast way.

A copy that no entry covers fails the test, and so does a check that cannot see all the arrays (for
example when the design has no set array under a lookup pipeline). The test
``two_socket/inclusion_rules`` applies the rules to made-up images without traffic and requires them
to reject a copy without an entry, without its presence bit, in E under an entry in S, under another
cluster's entry or under a broadcast way with a zero count, and a directory entry without the holder
or not owned for an E copy.

Test plan
=========

Features and tests
------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - feature
     - tests
   * - ReadShared end to end across two instances, with fill, CompAck and the home's memory read
     - ``two_socket/read_remote``
   * - idle intra-cluster forward, SnpFwdShared and SnpFwdUnique, latency against 14 cycles
     - ``two_socket/intra_cluster_forward``
   * - idle cross-cluster read, timed to the holder's SnpShared and to the fill, and an idle miss
       to each other home, timed to the fill, reported without a limit
     - ``four_socket/idle_latency``
   * - read served by another cluster, dirty and clean
     - ``two_socket/cross_cluster_read``, ``two_socket/read_after_store_cross_cluster``
   * - ReadUnique with invalidations in the cluster, in other clusters and in another socket,
       upgrade from S
     - ``two_socket/read_unique_invalidate``, ``two_socket/upgrade_sole_sharer``,
       ``two_socket/inval_before_forward``
   * - WriteBack and Evict at core and socket level
     - ``two_socket/writeback_evict``
   * - home snoops (SnpShared, SnpUnique, SnpInv) to a socket that holds the line
     - ``two_socket/home_snoop``
   * - fixed-seed random traffic over 64 hot lines
     - ``two_socket/random_hot64``, ``four_socket/random_hot64``
   * - lines aliasing into one snoop filter set
     - ``four_socket/random_alias``, ``two_socket/alias_set_back_to_back``,
       ``four_socket/parked_alias_crossed``
   * - completion bound under one-line contention
     - ``four_socket/all_cores_one_line``, ``four_socket/one_line_mixed``
   * - a store loop on one line, run once for a line of each home socket, in which every one of the
       128 cores stores four times and asks for the line again as soon as it has answered the snoop
       that took its copy, with every store held to the completion bound and the local hand-offs
       (CompAck to CompAck at the ports of one socket) reported
     - ``four_socket/store_loop_one_line``
   * - a write-back loop on one line, run once for a line of each home socket, in which every one
       of the 128 cores stores four times and writes the line back as soon as each store is done,
       with every request held to the completion bound
     - ``four_socket/writeback_loop_one_line``
   * - a store loop of the home socket on one of its own lines for 10,000 cycles, in which every
       core of the socket takes the line with ReadUnique, gives it up by Evict (even cores) or by
       WriteBack after a store (odd cores) as soon as it has sent CompAck and asks again when that
       request is answered, while one core at a time of each other socket stores to the line and
       gives it up, so that each of those sockets keeps a request for it at the home, with every
       request held to the completion bound and the slowest ReadUnique reported
     - ``four_socket/home_store_loop``, ``four_socket/home_store_loop_2``,
       ``four_socket_full/home_store_loop``
   * - hand-offs of a line whose two holders per cluster send Evict as soon as they have sent
       CompAck, while 24 cores store in pairs to 12 other lines of the same slice, so that
       CompAcks and snoop answers reach the slice as fast as it takes them. It runs alone, with
       the other sockets keeping requests for the line, and with each pair in two clusters, against
       the completion bound. The hand-offs whose snoop found its target evicted are reported
       against a local hand-off of 22 cycles plus the 37 cycles that Kenmare-SCB Architecture,
       section Completion bound, allows them
     - ``four_socket/handoff_event_load``, ``four_socket/handoff_event_load_remote``,
       ``four_socket/handoff_event_load_cross``
   * - the same home store loop at one slice, where the link side plays the other three sockets,
       each keeping a RdUnique for the line at the home, storing to every grant and asking again 2
       to 6 cycles after its CompAck once the home has taken its copy, with messages from the link
       side arriving 2 to 4 cycles after the slice sends what they answer, and once more with
       messages taking 26 to 28 cycles (two link crossings and the answer) and memory 10 to 60
     - ``slice/home_store_loop``, ``slice_small/home_store_loop``,
       ``slice_small/home_store_loop_2``, ``slice_small/home_store_loop_far``
   * - cross-cluster hand-offs of ReadUnique and ReadShared along a chain formed behind a held snoop,
       of a burst in which all 32 cores store to one line, and of a loop of eight stores per core in
       which each core asks again as soon as it is snooped, each hand-off within 25 cycles at the
       slice's ports and each store of the loop within 4,000 cycles, with the core answering in 4
       cycles and sending CompAck 2 cycles after its fill
     - ``engine/handoff_cross``, ``engine/handoff_cross_shared``, ``engine/handoff_burst``,
       ``engine/handoff_loop``
   * - an early lookup that does not find the way of the read ahead, lost to a double-bit error
       while that read waits for its CompAck, goes back to the chain and then snoops the cluster whole
     - ``engine/handoff_lost_way``
   * - an early-decided read whose forwarding target answers as evicting while the read ahead is
       held open by a held ACK channel toward the home, which waits for that read to end and fills from the line it keeps
       without escalating, also with the target contained afterwards
     - ``engine/contain_early_evict``, ``engine/handoff_early_evict``
   * - an early-decided read whose read ahead takes its CompAck in the cycle of the early wake or
       the cycle before, or after the wake, with the ACK channel holding the read ahead open, whose
       forward must reach its target before the read ahead ends
     - ``engine/handoff_early_ack``, ``engine/handoff_early_ack_wake``,
       ``engine/handoff_early_ack_late``
   * - a store loop at one slice on a line of this home, in which every core sends ReadUnique and,
       after its CompAck, at once Evict or WriteBack, while the testbench's home keeps one to three
       other sockets' requests queued and snoops the slice at the start of each of their visits.
       No read queued 16 cycles or more before a home snoop may be passed by it while the socket
       holds the line in O and has no escalation open, and every read completes within 4,000
       cycles. Variants differ in the gap after which another socket asks again, the number of
       other sockets and whether cores store
     - ``engine/visit``, ``engine/visit_2``, ``engine/visit_late``, ``engine/visit_late_2``,
       ``engine/visit_alone``, ``engine/visit_clean``, ``engine/visit_clean_2``
   * - a read of a line of this home behind the Evict of its last holder, filled in E from the line
       that the read before it kept, without a second escalation, and a read that takes dirty data
       in its own broadcast round, which must not fill from an older kept line
     - ``engine/kept_fill``, ``engine/bcast_kept``
   * - link errors and the throughput figure, every message delivered once and in order (the message
       ledger of the four-socket testbench), requests per cycle against the same operations run
       clean, and for every link direction the share of its sent flits that are lost and replayed
     - ``four_socket/link_errors``, ``four_socket/link_error_links``
   * - eight failed replays in a row, then a retrain that resumes from the oldest unacknowledged flit
     - ``four_socket/link_retrain_resume``
   * - a failed retrain, with every read bound for the lost socket completing with ERR and poisoned
       beats while the other sockets finish their traffic
     - ``four_socket/retrain_fail_errors``
   * - array errors at one per 10,000 lookups
     - ``four_socket/array_errors``
   * - lookup rate, at the top level and for one slice under the four ports' share of the same
       traffic (0.9 lookups per cycle for the slice)
     - ``four_socket_full/lookup_rate``, ``engine/rate``
   * - remote line rate, reported beside the sizing figure of the remote trackers
     - ``four_socket/remote_line_rate``, ``four_socket_full/remote_line_rate``
   * - timeouts and containment of a stalled core
     - ``*/stalled_core_contained``, ``two_socket/case_sys_stall_snoop_home``
   * - reset of one bridge alone and the opening of its home
     - ``*/lone_reset_mid_traffic``, ``four_socket/lone_reset_home_lines``
   * - failed retrain with lines shared and owned across the link
     - ``*/retrain_fail_shared_owned``
   * - fills of several slices interleaved on a cluster port, beat 0 first
     - ``port/interleave``
   * - a snoop to a core held behind an older RSP down message to the same core
     - ``port/rsp_order``
   * - a snoop and a fill beat 0 waiting in the cluster port for a credit when their core is
       contained, and cores contained under random traffic
     - ``port/contain_snoop``, ``port/contain_fill``, ``port/contain_random``
   * - core timeout for a missing snoop answer, CompAck or WbData, the answers made up for a
       contained core, and a read of a line whose only holder in an O socket is contained
     - ``engine/contain_snoop``, ``engine/contain_ack``, ``engine/contain_wb``,
       ``engine/contain_owned``, ``engine/hot_timeout``, ``top_ras/core``
   * - every error counted, several of one class in one cycle from different sources included, with
       saturation and the first record, and an error storm at the memory adapter with no event lost
     - ``top_ras/several``, ``top_ras/several_2``, ``top_ras/events``, ``mem/error_storm``,
       ``four_socket/error_storm``, ``four_socket/mem_error_count``
   * - error logs of four bridges read and cleared over APB4 while random traffic runs, with link
       corruption and injected array errors as sources, counts against the link monitors and INJECT,
       and ``irq`` raised only by the enabled classes
     - ``four_socket/ras_logs_traffic``
   * - timeout expiry between the limit and the limit plus 512 cycles
     - ``remote/timeout``, ``remote/timeout_2``, ``remote/timeout_3``
   * - timeout limits written out of order refused and read back unchanged, and at the tightest legal
       limits a stalled core contained by its own socket alone, its reader filled no earlier than
       TO_CORE and no later than TO_CORE plus 512 cycles and 400 cycles for the answer after the snoop
     - ``four_socket/timeout_order``
   * - socket and request timeouts toward a partner whose answers never arrive, the link contained
       no earlier than the limit after the request and no later than the limit plus 512 cycles after
       the message that the answer belongs to, with its TIMEOUT and CONTAIN logs, the partner gone
       down by silence and the clean-ups of both homes
     - ``four_socket/timeout_snoop_bounds``, ``four_socket/timeout_read_bounds``,
       ``four_socket/timeout_writeback_bounds``
   * - a link or the loopback that takes no request for thousands of cycles while the other homes'
       requests complete
     - ``remote/req_hold``, ``link_switch/req_hold``, ``link_switch/stall``
   * - Evicts for every home while one home takes no request, those of the other homes leaving and
       those beyond the held home's eight dropped, in the remote side and while a link of four
       bridges retrains
     - ``remote/evict_hold``, ``remote/evict_hold_2``, ``four_socket/evict_retrain``
   * - a home snoop answered from the LTT entry's buffer or the outgoing WriteBack queue while the
       writeback buffer is full
     - ``engine/wb_full_snoop``, ``engine/wb_full_transit``
   * - containment windows: a snoop withdrawn before it leaves, a read decided before its requester
       was contained, a contained core's chained request, late beats behind a made-up header, a
       cancelled made-up WbData and a TIMEOUT report held until taken
     - ``engine/contain_queued``, ``engine/contain_requester``, ``engine/contain_chained``,
       ``engine/contain_late_data``, ``engine/contain_late_wb``, ``engine/contain_wb_cancel``,
       ``engine/contain_report_held``, ``four_socket/contained_queued_snoop``,
       ``four_socket/contained_decided_read``, ``four_socket/contained_request_waits``,
       ``four_socket/contained_late_beats``
   * - link-down walk of the snoop filters, alone, under traffic and with a second link lost in the
       middle of a pass, with every way of some sets lost and with broadcast ways present, within
       4,096 + 2M + 32K cycles
     - ``engine_lookup/walk``, ``engine_lookup/walk_traffic``, ``engine_lookup/walk_two``,
       ``engine_lookup/walk_full``, ``engine_lookup/walk_bcast``, ``engine/walk``,
       ``four_socket/lost_home_walk``
   * - scrubbing at SCRUB 1 against requests offered in every cycle, taking at most one lookup slot
       and one directory slot in 16 cycles from them and still ending its pass, and keeping its
       interval at SCRUB 20
     - ``engine_lookup/scrub_starve``, ``home/scrub_starve``
   * - parked requests of one set woken oldest first
     - ``engine/park_order``, ``engine/park_cycle``
   * - remote reads waiting for a way of a full directory set, parked without lookups and given
       ways in arrival order, a read that arrives while others wait included, and the same in a set
       whose only way not held is its broadcast way, whose release goes to the oldest read
     - ``home/way_queue``, ``home/way_queue_bcast``, ``home/victim``, ``home/victim_contend``,
       ``four_socket/random_alias``
   * - a victim chosen next to the end of the operation that held its way
     - ``engine_lookup/end_gap``
   * - home transactions failed by a lost socket, back-invalidations open at the loss, and the
       clean-up walk under traffic
     - ``home/lost_read``, ``home/lost_victim``, ``home/lost_hot``, ``home/lost_memory_wait``,
       ``home/lost_grant_sent``, ``home/lost_error_at_once``, ``home/lost_requester_dirty``
   * - writeback data leaving while its home is lost, and a held own home without TO_REQ
     - ``remote/down_wbdata``, ``remote/down_wbdata_2``, ``remote/hold_local``
   * - two uncorrectable ways in one aliased set, a stale Evict of a line a broadcast snoop removed,
       and a broadcast snoop crossing an Evict's Comp
     - ``slice/ue_alias_set``, ``slice/bcast_stale_evict``, ``slice/bcast_evict_comp``
   * - a ReadUnique meeting a home snoop while the socket holds the line in O through another
       cluster, with the snoop sent before and after the request and chained behind a ReadShared
     - ``slice/ru_owned_snoop``, ``slice_small/ru_owned_snoop``
   * - a contained core's made-up answer when another holder of the snoop round supplies the line
     - ``engine/contain_other_holder``, ``four_socket/contained_snoop_other_holder``
   * - a contained core's read ending while another read waits to fill from the kept line, with
       new requests taking the free entries
     - ``engine/contain_kept``
   * - new requests for lines of a lost home that the socket still caches, each an error fill
     - ``engine/lost_home``, ``four_socket/lost_home_cached_reads``
   * - a ReadUnique from S that fails, at its decision for a lost home or by an error grant from a
       lost link or a live home, after which the core keeps S until the walk or a home snoop takes it
     - ``engine/lost_home_unique``, ``engine/lost_home_grant``, ``engine/error_grant``,
       ``slice/upgrade_error``, ``slice_small/upgrade_error``, ``slice_small/upgrade_link_lost``
   * - an upgrade from S that fails because its home is lost, sent after the loss, escalated before
       it, failed by TO_REQ and under random traffic, with every holder still snooped by the
       link-down walk within 4,096 + 2M + 32K cycles
     - ``four_socket/lost_home_upgrade_walk``, ``four_socket/lost_home_upgrade_walk_2``,
       ``four_socket/lost_home_upgrade_walk_3``, ``four_socket/escalated_upgrade_walk``,
       ``four_socket/upgrade_timeout_walk``, ``four_socket/lost_home_upgrade_random``,
       ``four_socket/lost_home_upgrade_random_3``
   * - an upgrade from S failed by a home that has lost the other sharer, and an upgrade filled with
       poisoned data, each leaving the copy covered by its snoop filter and the directory
     - ``four_socket/upgrade_error_lost_sharer``, ``four_socket/poison_upgrade_cover``
   * - a broadcast count lowered once for each broadcast snoop that finds its line, with two holders
       of one lost line, and a directory count left alone by the answers of the home's own clusters
     - ``engine/bcast_two``, ``home/bcast_two_holders``, ``home/bcast_local_answer``,
       ``four_socket/sf_count_two_holders``, ``four_socket/dir_count_two_holders``,
       ``four_socket/dir_count_home_clusters``
   * - a read that has snooped a cluster whole, parks, and is woken after another read of its line
       gave the line to that cluster and lost its entry there
     - ``engine/bcast_park``, ``slice_small/random_bcast_153``
   * - a request whose lookup is in flight when the last busy way of its set is freed, and which
       then parks
     - ``slice_small/random_bcast_115``, ``slice_small/random_bcast_221``
   * - a request decided into the wait snoop phase in the cycle in which the home snoop of its line
       ends, which must look up again at once. The bound check ``kmr_ltt_chk.a_wait_snoop_has_snoop``
       fails in any test where a request in that phase has no home snoop of its line in the table.
       The race depends on timing, and no engine test is known to reach it on the present RTL. With
       the retry of such a decision removed, seeds 1000 to 1100 of ``random``, ``random_2``,
       ``hot``, ``hot_2``, ``hot_stall``, ``two_lines`` and of ``random`` with 8 lines and a snoop
       rate of 60 passed the check
     - every test that contains ``kmr_ltt``, and ``engine/random_1014``, which does not reach the
       race on the present RTL
   * - an armed snoop filter error taken by a rewrite of the broadcast way
     - ``engine_lookup/inject_bcast``
   * - each directory error logged once with its line and set, an armed error next to a lookup of
       its set, and POISON from a cluster or a link with the line of the receiving transaction
     - ``dir/busy_once``, ``dir/inject_same_cycle``, ``dir/inject_rewrite``, ``dir/inject_unread``,
       ``home/ue_own_line``, ``engine/poison_line``, ``home/poison_line``, ``top_ras/poison``,
       ``four_socket/dir_ue_log_line``, ``four_socket/poison_log_line``,
       ``four_socket/dir_errors_logged_once``, ``four_socket/poison_remote_home``
   * - every protocol error of a cluster port counted, twelve in one cycle included
     - ``port/protocol_burst``, ``top_ras/protocol``
   * - two directory entries of one set in error before any read of it (two single-bit errors, two
       uncorrectable ones with one sometimes held by the home tracker, or one of each), counted
       once each over three reads of the set
     - ``dir/ce_pair``, ``dir/ue_pair``, ``dir/ce_ue``, ``home/count_ways``, ``home/count_lost``
   * - every entry in error counted when one set read finds two, and every protocol error of a slice
       counted when checks of one unit find several in one cycle, up to 320 events of a class in one
       cycle at the RAS unit
     - ``engine/count_ways``, ``home/count_ways``, ``home/count_lost``, ``engine/count_protocol``,
       ``home/count_protocol``, ``remote/protocol``, ``remote/protocol_together``,
       ``slice_small/count_protocol``, ``top_ras/ways``
   * - answers and data beats for home tracker entries that are not in use, a late CompAck of an
       ended read included, each counted as a protocol error and dropped
     - ``home/count_idle``
   * - races that meet at the home tracker, each on one directed line: an Evict that arrives after
       the home's snoop removed its socket, a socket's Evict followed by its own RdUnique of the
       line, a WriteBack ahead of another socket's read with the write response held back, and a
       read that arrives while its line is back-invalidated for a directory victim
     - ``home/stale_evict``, ``home/evict_then_read``, ``home/writeback_then_read``,
       ``home/victim_then_request``
   * - an uncorrectable error written into a directory way that a home transaction holds, found by a
       read of another line of the set, logged once and freed without a broadcast count, and the
       holder's entry written whole at its end
     - ``home/ue_held_way``
   * - two errors placed in one directory set, or in one set index of two clusters, with no read
       between them, counted exactly twice over later reads of the set
     - ``four_socket/dir_ce_two_in_set``, ``four_socket/dir_ue_two_in_set``,
       ``four_socket/sf_ce_two_clusters``, ``four_socket/sf_ue_two_clusters``
   * - the REQ credit of an Evict returned only once its Comp has left
     - ``engine/evict_done``, ``port/evict_credit``
   * - a NAK whose error episode ends before it leaves, and NAKs outside the replay window
     - ``link/late_nak``, ``link/nak_window``
   * - an end that receives no INIT_ACK, which comes up on the first other flit of its partner
     - ``link/init_ack_lost``
   * - SCRUB written while scrub reads fall due, and a message withdrawn at a slice when its link goes
       down
     - ``engine_lookup/scrub_change``, ``slice_small/link_drop``
   * - chained reads of a home line whose holders evict at once, against the completion bound, and an
       escalated ReadShared sent as RdUnique when a request is queued behind it, with a second read
       swept across the send
     - ``four_socket/home_line_evict_chain``, ``four_socket/escalation_upgrade``,
       ``four_socket/escalation_queue_edge``
   * - an escalated ReadShared sent as RdUnique for a request queued behind it through a home
       snoop, and sent as RdShared again when its only successor is contained
     - ``engine/unique_snoop``, ``engine/contain_successor``
   * - a new request at every cycle offset across the end of a home snoop of its line, whose
       decision must show the snoop's effect
     - ``engine/straddle_unique``, ``engine/straddle_shared``
   * - a home SnpUnique at every cycle offset around the last invalidation answer of an escalated
       ReadUnique, which passes the read and must not snoop the invalidated core again
     - ``engine/straddle_inval``
   * - a slice's writeback buffer full of another home's lines while that home snoops lines being
       written back, against the completion bound
     - ``four_socket/wb_full_home_snoops``
   * - reset in mid-traffic and an access in the first cycle after it, at the cluster port (with
       transfers and credits driven during reset), the link, the memory adapter and the register port
     - ``port/reset``, ``link/partner_reset``, ``link/reset_both``, ``mem/reset``,
       ``mem/reset_busy``, ``ras/reset``
   * - register header against the section Registers, every register read and written through its
       offsets and field macros
     - ``ras/header`` (the C file ``dv/unit/ras/tb_ras_header.c`` includes ``sw/kmr_regs.h`` and
       returns its macros over DPI)

Race classes
------------

Each race of the section Races of Kenmare-SCB Interface is covered by a directed case file
(``case_*`` tests, described in ``dv/tests/cases``) or by a crossing sweep (``race_*`` tests). A sweep
offers two operations on a fresh line at every offset from -40 to 40 cycles of each other after a
setup, so the crossing moves one cycle at a time through every phase of the first operation. It
reports how often the two requests overlapped at the ports and which was answered first, and fails
when they never overlapped.

The forward races and the snoop filter eviction races need the crossing within a window of a few
cycles, which fixed offsets miss. They first measure their timing on idle lines: the SnpFwd and
CompAck cycles of the forward, the arrival of the home snoop at the socket, or the back-invalidation
of a victim. Each offset then aims the crossing event at one cycle, from four cycles before to four
cycles after that window at the ports, with snoop answers taking a fixed three cycles so that the
timing repeats, and the inclusion check runs after every offset. The eviction races keep every other
way of the set busy with escalated upgrades, so that the victim is known. Such a test fails when no
offset crossed, and a forward race also fails when a snoop of the line reaches the socket between the
SnpFwd and the CompAck. Every four-socket test also prints how often each race class below was
seen at the cluster ports, memory ports and links, and a ``race_*`` test fails when its own class was
never seen. The classes are inferred from the messages within fixed windows, so the counts are
approximate.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - race class
     - tests
   * - forward in flight inside a cluster when the home invalidates the socket
     - ``race_forward_m_vs_home``, ``race_forward_e_vs_home``, ``race_forward_s_vs_home_inv``,
       ``case_sys_forward_vs_home_inv``
   * - cross-cluster read in flight when the home invalidates or asks for the line shared
     - ``race_cross_cluster_vs_home``, ``race_cross_cluster_vs_home_shared``,
       ``case_sys_two_clusters_remote``
   * - dirty WriteBack crossing a home snoop, before WbGo, between WbGo and the data and after it
     - ``race_writeback_vs_home_read``, ``race_writeback_vs_remote_store``,
       ``two_socket/snoop_in_wbgo_window``, ``case_sys_dirty_wb_vs_home_snoop``,
       ``case_model_writeback_crosses_snoop``
   * - Evict of the socket's last copy against another socket's read
     - ``race_evict_vs_remote_read``, ``case_sys_evict_after_snoop``
   * - upgrade from S crossing an invalidation from the home
     - ``race_upgrade_vs_home_inv``, ``case_sys_upgrade_vs_home_snoop``
   * - snoop filter eviction of a line being forwarded or written back
     - ``case_sys_sf_evict_vs_forward``, ``case_sys_home_snoop_vs_sf_evict``,
       ``two_socket/dirty_evict_vs_snoop_full``
   * - directory eviction while a request for the line is outstanding
     - ``case_sys_dir_evict_vs_request``
   * - request behind a socket WriteBack, and the memory write response before a read
     - ``case_sys_request_behind_wb``, ``case_model_home_write_response``,
       ``two_socket/writeback_then_read_slow_bresp``
   * - snoop passing chained and parked requests, victims chosen in one cycle
     - ``case_model_snoop_passes_chained``, ``case_model_victim_same_cycle_search``,
       ``case_model_broadcast_way_release``

Coverage
========

``make coverage`` builds every unit testbench of ``dv/unit`` and the reduced four-socket system again
in ``build/coverage``, with Verilator line and user coverage (``--coverage-line --coverage-user``). It
runs every unit test and the four-socket tests named in ``dv/sys/four_socket/coverage_tests``, each on
the seed of its ``tests`` file, and merges the data of all tests with ``verilator_coverage``. The
four-socket list (error_storm, mem_error_count, retrain_fail_shared_owned, stalled_core_contained and
parked_alias_crossed) reaches every race class and every error class at the top level, and keeps the
target to about 40 minutes where the whole suite would take several hours. The two-socket system
and the shipped four-socket configuration are not part of it. ``dv/coverage.vlt`` turns line coverage
off in the testbench and checker files, so only the RTL is instrumented, while cover properties and
covergroups are counted wherever they are. The
system build takes its main program from ``dv/sys/common/kmr_sys_coverage_main.cpp``, which writes
the data before the final blocks run. The final block of each Verilator hierarchical block deletes
its model, so the main program that ``--main`` generates would read freed counters.

Verilator places its points after elaboration, in procedural code and in conditional operators.
Code in a generate branch that no build elaborates has no point, and neither has a continuous
assignment without a conditional operator, so neither is counted. Every count is taken per source
file over all builds and instances:

* A line is hit when a block or branch arm that contains it has run, or for an arm without
  statements, when that arm has been taken. This is the line count of the lcov output of
  ``verilator_coverage``.
* A branch is one arm of an ``if``, ``case`` or conditional operator, and it is hit when that arm has
  been taken.
* A cover property is named by its checker module and label (``kmr_link_ctrl_chk.c_retrain_ok``), and
  a covergroup bin by its covergroup and bin.

The target passes when all of the following hold:

* at least 90% of the RTL lines and 90% of the RTL branches are hit, over all units together and
  after exclusions,
* every cover property and covergroup bin in ``dv`` is hit,
* every test of the run passes or is listed in ``dv/known_failures``, and every test wrote its data,
* every line of the merged data is parsed, every RTL source is built by a testbench of the run or
  excluded whole, and every exclusion takes at least one line, branch or file.

The figures of each unit (the folder under ``rtl``) are printed beside the totals but are not judged.
The report is written to ``build/coverage/report.txt``, and ``dv/bin/coverage --report`` merges and
reports the data of the last run again. ``make coverage UNITS=link`` runs one testbench, and its report
then fails on every RTL source that the link testbench does not build.

Exclusions
----------

Each line of ``dv/coverage_exclusions`` names a file pattern, the lines it takes (``all``, one line or
a range) and the reason. The report prints every exclusion with the lines, branches and files that it
took.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - excluded
     - reason
   * - ``rtl/macros/*.v``
     - simulation models of the ASAP7 SRAM macros, which synthesis takes as black boxes
   * - ``rtl/include/kmr_ram_macros.vh`` and the functions of ``kmr_secded_enc``,
       ``kmr_secded_dec``, ``kmr_crc32``, ``kmr_crc32_pipe``, ``kmr_rr_arb`` and ``kmr_link_rx``
       that compute masks, widths and positions
     - constant functions, called only in localparam and port width expressions, which Verilator
       evaluates during elaboration, so their points are never reached
   * - the default arm of the log word case in ``kmr_ras.v``
     - its two-bit select has an arm for each of its four values

Cover points
------------

The cover points of the test plan are listed below. Every other cover property of the bound checkers
is reported and judged in the same way.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - cover point
     - hit when
   * - ``race_class_cg`` bins ``forward``, ``cross_cluster``, ``writeback``, ``evict``, ``upgrade``,
       ``sf_evict``, ``dir_evict``, ``behind_writeback``, ``passing``
     - the race counter of the four-socket testbench sees the race class of the same row of Race
       classes
   * - ``kmr_top_events_chk.c_class_*``, one for each of the twelve error classes (``sf_ce``,
       ``sf_ue``, ``dir_ce``, ``dir_ue``, ``link_replay``, ``link_retrain``, ``link_down``,
       ``protocol``, ``timeout``, ``mem``, ``poison``, ``contain``)
     - an event of the class reaches the RAS unit
   * - ``kmr_link_rx_chk.c_crc_error``, ``c_gap``, ``c_episode_end``
     - a flit is dropped for its CRC, a good flit out of sequence opens an error episode, and the
       episode ends with the expected flit
   * - ``kmr_link_tx_chk.c_nak``, ``c_nak_withdrawn``, ``c_replay``
     - a NAK is sent, a NAK is withdrawn because its episode ended, and a replayed flit is sent
   * - ``kmr_link_replay_chk.c_nak_replay``, ``c_timeout_replay``, ``c_nak_ignored``,
       ``c_replay_done``
     - a replay starts on a NAK and on the replay timeout, a NAK outside the window is ignored, and a
       replay ends
   * - ``kmr_link_replay_chk.c_retrain``, ``c_fail``, ``kmr_link_ctrl_chk.c_retrain``
     - the ninth count starts a retrain, and a second retrain before ACK advances takes the link down
   * - ``kmr_link_ctrl_chk.c_retrain_ok``, ``kmr_link_replay_chk.c_resume``
     - a retrain succeeds and the link resumes by replaying from the oldest unacknowledged flit
   * - ``kmr_link_ctrl_chk.c_retrain_failed``, ``c_retrain_timeout``, ``c_partner_reset``,
       ``c_contain``
     - the link goes down after a failed retrain, a retrain timeout, an INIT from a reset partner and
       containment by the bridge
   * - ``kmr_top_contain_chk.c_by_init``, ``c_by_timeout``, ``c_layer_down``
     - a link is contained after the initialization limit, a timeout and a link layer gone down
   * - ``kmr_home_walk_chk.c_done``
     - the home's clean-up walk after HOLD ends

Results
-------

The figures below were measured by ``make coverage`` on commit dbb15ff, with the exclusions of commit
f722831 and ``RUN_JOBS=3``, on the 8-core development machine at a load of about 20 from other work
and with the compiler cache of an earlier coverage run. It took 2,322 s, of which the four-socket build took 201 s to convert and
1,611 s to compile. Of its 364 tests, 361 passed and 3 failed as listed in ``dv/known_failures``.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - unit
     - lines hit
     - branches hit
     - excluded lines and branches
   * - common
     - 159 of 159
     - 63 of 63
     - 115 and 10
   * - dir
     - 539 of 539
     - 126 of 126
     - none
   * - engine
     - 2,034 of 2,038
     - 700 of 703
     - none
   * - home
     - 592 of 592
     - 270 of 272
     - none
   * - include
     - 26 of 26
     - none
     - 55 and 35
   * - link
     - 528 of 528
     - 226 of 226
     - 10 and 2
   * - macros
     - none
     - none
     - 80 and 44
   * - mem
     - 97 of 97
     - 25 of 25
     - none
   * - port
     - 329 of 329
     - 107 of 107
     - none
   * - ras
     - 266 of 266
     - 62 of 62
     - 1 and 1
   * - remote
     - 344 of 344
     - 120 of 120
     - none
   * - sf
     - 147 of 147
     - 34 of 34
     - none
   * - slice
     - 51 of 51
     - 35 of 35
     - none
   * - top
     - 232 of 232
     - 35 of 35
     - none
   * - total
     - 5,344 of 5,348 (99.9%)
     - 1,803 of 1,808 (99.7%)
     -

Of the 160 cover points, 156 were hit, among them every race class, every error class and every link
recovery step of the table above. The target fails on the four that were missed:

* ``kmr_hazard_cam_chk.c_head_before_chain``, an eviction's head entry and a request of the same line
  inserted into the hazard CAM in one cycle while the line has an entry. The three branch arms of
  ``kmr_hazard_cam.v`` that the run missed belong to the same case.
* ``kmr_home_walk_chk.c_clean_waits``, a clean-up walk entry that waits for a free reserved home entry.
* ``kmr_link_switch_vc_chk.c_dropped``, a message offered to a link that is down.
* ``kmr_sf_lookup_walk_chk.c_later_full``, the link-down walk's queue of sets to visit again full.

The other two missed branch arms are a TO_SNOOP of zero in ``kmr_home.v`` and a home line data input
held back in ``kmr_home_data.v``.

An earlier run of every unit test and 31 of the 90 four-socket tests, stopped after 1 hour and 45
minutes, gave the same line and branch figures and hit no further cover point. The whole four-socket
suite with coverage would take about 3.5 hours on this machine, which is why the target runs the
short list.

Running
=======

``dv/bin/run two_socket four_socket`` builds both systems and runs their ``tests`` files, and
``RUN_TESTS=<name>`` selects single tests.
