==============
Model Checking
==============

The coherence protocol of Kenmare-SCB and the lookup pipeline of one coherence engine slice are
written as two Murphi models and checked with rumur before their RTL. The message model
``model/kmr_protocol.m`` holds the hierarchical protocol across two sockets at the level of
messages. The pipeline model ``model/kmr_slice_pipeline.m`` holds one slice cycle by cycle, with its
tables. Each model states its properties as invariants and assertions, and a message or response
that the receiving state does not expect fails an assertion. ``make model`` runs both.

Running the models
==================

Each model is translated and compiled with the commands below, which are those of ``make model``.
The verifier prints ``No error found`` when the whole state space has been explored without a
violation, and otherwise prints the trace of the first violation and exits with a non-zero status.

.. code-block:: sh

   rumur --output build/model/kmr_protocol.c model/kmr_protocol.m
   cc -O2 -mcx16 -o build/model/kmr_protocol build/model/kmr_protocol.c -lpthread
   build/model/kmr_protocol

rumur's default deadlock check is kept, so a state in which no rule changes the state is an error.
The generated verifier uses one thread per hardware thread of the machine that ran rumur.

Message model
=============

Contents
--------

The model holds one line, homed at socket 0, and two sockets, each with ``CLUSTERS`` clusters of
``CORES`` cores. Socket 0 serves its own cores through its home tracker and socket 1 reaches it over
the link, so each socket plays one side of the protocol. The model holds the following state.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - level
     - model state
   * - core
     - MESI state and a data value, one outstanding request
   * - cluster
     - the snoop filter entry of the line, with presence vector and socket-level state (I, S, O)
   * - slice
     - the local transaction, the home snoop and the snoop filter eviction of the line, the
       writeback buffer entry and the kept line
   * - home
     - directory entry (no remote holder, shared or owned by socket 1), home tracker, memory and
       one open memory write

The cluster port carries ReadShared, ReadUnique, WriteBack and Evict, the five snoops, SnpResp,
SnpRespData, SnpRespFwded, CompAck, WbGo, WbData (possibly cancelled), Comp (the dataless grant of E
and the completion of Evict) and fills in S, E or M. Each port channel holds one message per core,
and channels are not ordered against each other. The socket link carries the link messages except
Comp in four virtual channels, each a FIFO of ``DEPTH`` messages per direction.

A core drops its line in the step in which it sends Evict, as the cluster port specifies, and answers
every later snoop of the line with SnpResp I until its Comp arrives. A snoop that the port sent before
that Comp reaches the core first. The presence bit stays until the slice takes the Evict, so a
forward, SnpShared or SnpUnique can reach a core that no longer holds the line. The read then decides
again from the holders left in the socket and escalates when none is left. The escalation can reach
the home while the directory still lists the socket, even as owner, and the home serves it without
snooping the requester.

A read that ends while a request of its line waits in its socket keeps its line, when its
requester was filled with clean data from a grant or through the bridge. A read whose forwarding
or data target answers as evicting, and which would otherwise decide again, may instead be filled
from the kept line in S for a ReadShared and in E for a ReadUnique, and both choices are explored.
The kept line is given up at the end of a WriteBack, of a read that received dirty data through the
bridge, of an eviction that found dirty data, and of any operation that leaves no request waiting,
and when a home snoop starts. Another read that keeps its line replaces it.

At socket 0, which homes the line, a read that finds no holder in the socket is filled from the
kept line instead of escalating, in M from a dirty one, in E from a clean one kept while the socket
held O, and in S (ReadShared only) from one kept while it held S. A WriteBack whose core still held
the line, with a request waiting in the socket, keeps its dirty line in place of the writeback
buffer. A dirty kept line is the socket's only copy. It is given up only to the read that it fills
or to the home snoop that it answers, which then carries its data.

The data value of every copy, in caches, messages, buffers and memory, only tells the latest version
from an older one. A store marks every other copy as older, so an older copy that is read or written
back is found at once.

Clusters and cores are scalarsets, and rumur's symmetry reduction treats states that differ only by
a permutation of clusters, or of cores, as one. A permutation applies to both sockets at once.
Fields of idle messages, transactions and entries are undefined, so they do not multiply the states.

The snoop filter of a cluster is one way for the line. A capacity eviction is modelled as the victim
choice of a request for a line of another set, which may take the way whenever the line has no
operation in progress, and the directory entry may be evicted in the same way whenever the home
tracker is idle.

Properties
----------

The invariant ``coherence`` is checked in every state. Its assertions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - assertion
     - meaning
   * - single writer or multiple readers
     - a core holding E or M is the only core of any socket with a readable copy
   * - every readable copy holds the latest value
     - every read returns the value of the last store in coherence order
   * - dirty data has one holder and the latest value is never lost
     - at most one dirty copy exists, it is fresh, and memory or its open write is fresh when none
       does
   * - every cached copy is covered by its snoop filter
     - a readable copy has its presence bit, or an eviction in progress holds it
   * - every presence bit names a copy, a response in flight, a fill in progress or an Evict
     - a presence bit without a copy belongs to a core whose Evict the slice has not yet taken
   * - socket-level state agrees across the snoop filters
     - every entry of a line in one socket has the same I, S or O
   * - E and M only in a socket that holds O
     - as stated by the architecture
   * - every remote socket holding a line is in the directory
     - inclusion of sockets in the home directory
   * - a remote owner is the directory's owner
     - a socket with O entries, or with a live socket writeback, is the directory owner
   * - the home holds O only while no remote socket holds the line
     - the home socket's own O state agrees with its directory

Assertions in the rules also fail when a core without an outstanding Evict is snooped while it holds
no copy, when a socket escalates a ReadShared while one of its cores holds a readable copy, and when
a kept line that fills a read is older than the last store.

Progress is checked through the deadlock check. New requests and evictions may stop at
any step and resume only when no request, message, transaction or memory write is in flight. A
transaction that cannot finish without help from later requests therefore leaves a state with no
enabled rule. With requests stopped every rule consumes a message or moves a transaction on, so
such a wait cannot hide in a cycle of states.

The checks were shown to fail on four seeded faults, each found within a minute with one core per
cluster: a home snoop that passes a core WriteBack between WbGo and its data, a home tracker that
ends before its memory write response, a socket in O that answers SnpShared without snooping its
single holder, and a home snoop that passes a cross-cluster read.
Two faults seeded in the kept line were found with two clusters of two cores: a kept line that is
replaced by a later keep but never given up, found in 52 s by the assertion on kept lines, and a
ReadShared filled from the kept line in E, found in 16 s by the invariant that E and M occur only in
a socket that holds O.

Checked configuration
---------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - constant or rule
     - checked value
   * - sockets and lines
     - two sockets, one line homed at socket 0
   * - ``CLUSTERS``, ``CORES``
     - two clusters of two cores per socket, eight cores in all
   * - ``DEPTH``
     - three messages per virtual channel and direction
   * - ``ACTIVE_LIMIT``
     - a core issues a request, and a snoop filter or directory eviction starts, only while fewer
       than two operations are in flight. Open core requests, engine transactions left after their
       core has finished, snoop filter evictions, writeback buffer entries, posted socket Evicts and
       the home tracker transaction each count, the last beside the request it serves. An issued
       request may still wait any number of steps before its lookup, so the bound limits when
       operations start, not how their messages interleave.
   * - snoop filter eviction
     - may start in any cluster whose entry holds the line while the line has no operation in its
       socket
   * - directory eviction
     - may start whenever the directory lists socket 1 and the home tracker is idle

An earlier version of the file, in which a core kept its line until the Comp of its Evict, was also
run with other constants, by editing them, to reach races of more operations than the bound above
allows. None of these runs found a violation. The runs used four threads on a machine shared with
other jobs, whose load stayed between 10 and 22.

.. list-table::
   :header-rows: 1
   :widths: 44 18 18 20

   * - configuration
     - states
     - time
     - result
   * - two cores per cluster, ``ACTIVE_LIMIT`` 3
     - 10,890,000
     - 900 s
     - stopped, no violation
   * - one core per cluster, ``ACTIVE_LIMIT`` 3
     - 321,278
     - 25 s
     - complete, no violation
   * - one core per cluster, ``ACTIVE_LIMIT`` 4
     - 1,369,698
     - 102 s
     - complete, no violation
   * - one core per cluster, ``ACTIVE_LIMIT`` 5, ``DEPTH`` 4
     - 3,279,358
     - 307 s
     - complete, no violation

The three runs with one core per cluster were repeated with the version before the kept line, at a
load near 20, and found no violation. They explored 197,866 states in 14 s, 734,350 states in 58 s
and 1,641,302 states in 132 s, in the order of the table. The run with two cores per cluster and
``ACTIVE_LIMIT`` 3 was not repeated.

What the message model leaves out
---------------------------------

* A second line. Requests for other lines appear only as the snoop filter and directory evictions
  that they cause, so races between two lines in one set, and the home tracker queueing of
  different lines, are left to the pipeline model and the system tests.
* Races that need more than two operations in flight in the checked configuration, among them the
  fight of two clusters and a remote socket for one line, which needs three requests. The runs with
  one core per cluster reach them.
* A socket that is at once the home of one line and a requester of another. Socket 0 is only a
  home and socket 1 only a requester, and the two roles would share only trackers and links, which
  the model never fills.
* A full writeback buffer, snoop filter set, directory set or tracker. Every way is free or holds
  the line, so requests never park, and the variant of A4 of the design review with full trackers
  is not covered.
* Errors, poison, timeouts, containment, link replay and retraining, resets, ECC, scrubbing and the
  broadcast way.
* A RdShared from a socket that the directory still lists. A read that decides again after a stale
  presence bit always finds the Evict of that bit still queued in its socket, so it escalates as
  RdUnique. The RdShared case needs a lost snoop filter entry, which the model does not have, and is
  covered by the home unit tests.
* Delays of a CompAck from a core to its slice, and of the grants, snoops and snoop responses
  between the home tracker and the slice of its own socket. These are delivered at once.
* Fairness. The progress check asks that everything in flight can finish, not that every request
  is served under every schedule while others keep arriving.
* The chain of the hazard CAM for the kept line. The model cannot tell a request still in the port
  from one chained in the slice, so a read keeps its line whenever another request of the line
  waits in the socket, and an operation gives the kept line up only when none waits. An
  intra-cluster forward from M, whose data the engine never sees, does not give it up either. The
  kept line therefore lives at least as long as in the engine, and every fill taken from it is
  checked.

Pipeline model
==============

Contents
--------

The model holds one snoop filter set of two ways in one cluster, three lines that alias into it,
two cores with one request each, and one home snoop at a time. One rule firing is one clock cycle.
The six stages are those of the architecture's budget: CAM search, SRAM read, ECC correction, tag
compare, decision and write back. A lookup enters the CAM search stage only when no other lookup of
the set is past its CAM search and the update path holds no write of the set, which is the same-set
hold of the slice. The exception is a request whose line already has a chain. Its lookup enters past
the hold, as in the slice (Kenmare-SCB Architecture, section Snoop filter update path), and its
search chains it, so it leaves the pipeline at once. At most one lookup that decides is therefore in
flight.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - table
     - model state
   * - pipeline
     - one operation per stage, with its write-back flag
   * - hazard CAM and local transaction table
     - per line, the chain of requests, snoop and eviction in arrival order, and per core its
       request with its state (queued in the port, chained, woken, looking up, local-only,
       escalated, parked, broadcasting)
   * - snoop filter set
     - two ways with tag and presence vector, or a broadcast mark, and the count of lost lines
   * - evictions
     - the presence vector of each victim under back-invalidation
   * - update path
     - up to two writes, from completions and from decisions at write back, each leaving in a
       cycle in which the lookup does not read the bank
   * - cores
     - a ghost of the lines each core holds

The CAM search of a cycle and the decision of the same cycle both see the tables as they were at
the start of the cycle, so a CAM entry written by one search is seen by the next cycle's search.
Because of the hold, the set a decision sees is the array's content, and the model keeps it as the
set's state. The victim is any way whose line has no CAM entry, which leaves out the busy ways of
active operations and the lines of waiting, parked and woken requests and of evictions. Snoops
enter the pipeline ahead of requests. Completions of local-only and escalated requests, of snoops
and of back-invalidations come from the environment at any cycle, except that a grant never passes
a home snoop of its line, which the home sent first. A completion write is taken only while the
update path keeps a slot for the lookup in flight, as the slice reserves one. While fewer than two
lines are lost, an uncorrectable error may hit the entry of an idle line. The lost entry becomes the
broadcast way with count 1, or is freed and adds one to the count of the set's broadcast way. A
broadcast snoop or the broadcast of an Evict that finds its line lowers the count by one, and the
way is freed at zero.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - property
     - meaning
   * - no two ways hold one tag
     - invariant
   * - every held line is tracked by the set or an eviction
     - invariant against the ghost, with a broadcast way covering every line without a valid way
   * - lost lines within the broadcast count
     - invariant that the lines covered only by the broadcast way are no more than its count, and
       that the set has a broadcast way exactly while the count is above zero
   * - an active request keeps the way of its own line
     - invariant on local-only and escalated requests, which with one way per line keeps two
       active operations off one way
   * - update path overflow, broadcast count below zero
     - assertions on the update path and on every decrement
   * - request decided out of arrival order
     - assertion that a request decides only at the head of its chain
   * - snoop decided behind another operation, or beside a local-only request
     - assertions on the chain at a snoop's decision
   * - snoop missed a line that a core holds
     - assertion on a snoop that finds no entry and no broadcast way
   * - deadlock
     - arrivals may stop at any cycle and resume only when nothing is in flight, so an operation
       that cannot finish without later arrivals leaves a state in which no rule changes anything

What the pipeline model leaves out
----------------------------------

* More than one set, cluster or bank, and port ingress, routing and egress.
* The forwarding network itself. Every decision takes the youngest image, as the architecture
  states, and the model checks what the tables and timing do on top of that.
* Livelock. A request that is woken and parks again forever is not reported.
* The early wake of a chained read while the read ahead waits for its CompAck. The model wakes a
  chained request only when the operation ahead has ended.
* Single-bit errors and the scrubber, more than two lost lines at once, and an uncorrectable error
  in the broadcast way itself.
* The time between an error and the rewrite that counts it. The model counts a lost entry at once,
  and the slice at the next rewrite of the set, before which no lookup of the set issues.
* The limit on eviction entries, the round-robin victim pointer (any idle way may be the victim)
  and the oldest-first order of wake-ups.
* More than one cluster. The lines of parked requests lock their entries in other clusters, and
  two clusters whose sets are full of each other's parked lines wait for each other. The model
  cannot reach this case.

Decided rules
=============

The architecture leaves the following open. Each rule below is the one the models check.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - rule
     - reason
   * - A read whose forwarding target, or whose SnpShared or SnpUnique target, answers SnpResp I
       decides again from the holders left in the socket, and escalates when none is left.
     - A core drops the line as it sends Evict, so its presence bit can name no copy until the
       slice takes the Evict.
   * - A snoop answered from I is a protocol error unless the core has an Evict outstanding.
     - Catches any other slip in the presence vectors.
   * - A socket that escalates with no holder left sets its socket-level state to I.
     - It holds no copy, so it does not hold the line in O, whatever the directory still lists.
   * - The home serves a RdShared or RdUnique from a socket it still lists, even as owner, as if
       the socket were not listed. It never snoops the requester for its own read, and the grant
       rewrites the entry.
     - The request shows that the socket holds no copy the home needs. Dirty data leaves a
       socket only by WriteBack or a snoop answer, so memory is current.
   * - A home snoop waits for a local-only transaction, for the invalidations of an escalated
       ReadUnique, for the back-invalidation of an eviction, and for a core WriteBack from WbGo
       until its data has arrived. It passes an escalated request that waits for its grant.
     - B2 and A4 of the design review. The snoop then finds the data in a core, in the
       eviction's hand-off or in the writeback buffer.
   * - A snoop passes chained and parked requests, goes ahead of them in the chain, and they look
       up again behind it.
     - B3 of the design review and the pipeline counterexample below. A request that has not
       looked up holds nothing the snoop needs.
   * - An escalated ReadUnique invalidates the other local holders at once, and the requester
       keeps its S copy until its fill.
     - The fill in E follows every invalidation (A3 of the design review), and the requester
       may read meanwhile.
   * - Every link grant carries data. The link Comp is left to error completions.
     - A requester socket may lose its copies to the escalation's invalidations or to a passing
       home snoop before the grant.
   * - A socket sends RdUnique for a ReadShared when another core of the socket has sent a request
       for the line that has not yet been decided.
     - The model does not tell a request still in the port from one chained in the slice, so both
       count as queued behind the escalation.
   * - The home serves a RdShared of socket 1 as RdUnique while its own slice's escalation of the
       line waits, and its own ReadShared escalation as ReadUnique while a RdShared or RdUnique of
       socket 1 is anywhere in the link's REQ channel.
     - The request of the other side is waiting at the home in both cases, and the order between
       them is free.
   * - A socket answers a home snoop with SnpRespData only when the data is dirty.
     - Clean data is already in memory.
   * - The home writes dirty snoop data to memory and grants clean data, so a socket granted O
       fills E.
     - Link Data carries no dirty state.
   * - The home keeps a line blocked until the write response of every memory write of the line,
       in addition to the CompAck.
     - B1 of the design review. AXI does not order a read behind an open write.
   * - A writeback of the home's own line (core WriteBack or eviction of its dirty copy) waits in
       the writeback buffer for the home tracker. A local snoop takes the data from there, and the
       home tracker takes the writeback before any later local request of the line.
     - The loss of B2 of the design review on the home side, and the arrival order of the slice's
       chain.
   * - The home answers RdShared with O only when neither its own clusters nor another socket hold
       the line, and downgrades its own clusters with a local SnpShared first.
     - O for a home line means no remote holder, and the home's own copies must stay consistent.
   * - A socket in O answers SnpShared from its one holder, or with SnpResp S when several cores
       hold the line.
     - Copies held by more than one core are clean.
   * - An entry allocated for an escalated request stays, with an empty presence vector, until
       the fill, even when a passing snoop removes every other copy.
     - The fill needs its way.
   * - A fill granted O goes to the requester in E when it is the only holder, a read served from
       dirty data in M, and a forwarded ReadUnique in M from M and in E otherwise.
     - As the architecture states for each case, with E only under O.
   * - The victim of an allocation is never a line with a CAM entry or the line under CAM search
       in the same cycle. This includes the lines of parked, waiting and woken requests and of
       evictions, which hold no way of that cluster.
     - Pipeline counterexample below. An eviction beside another operation of its line would
       break the chain order of the CAM.
   * - A lookup issues only when no other lookup of its set is between SRAM read and build and the
       update path holds no write of its set.
     - The decision then sees the array's content, with no forwarding of pending writes.
   * - A chained request leaves the pipeline at its CAM search and enters again when it is woken
       at the head of its chain.
     - It holds no stage while it waits, as requests never hold the pipeline.
   * - A parked request is woken by a release (the end of an operation that holds a way, or of an
       eviction) in the cycle of its park decision or later.
     - The release and the park decision of one cycle both see the tables at its start, so the
       wake-up must reach a request that parks in that cycle.
   * - The update path writes one queued write per read-modify-write, in a bank that the lookup
       does not read in that cycle, and a completion write is taken only while a slot stays free
       for every lookup in flight.
     - Banks are single-port without a write mask. Without the reserved slot the model found the
       queue full when a decision's write arrived.
   * - A lost entry is freed and counted by the set's broadcast way, or becomes it, and the count
       moves only by increments and decrements in queue order.
     - A count written as a value could lose a concurrent change. A set has at most one broadcast
       way.
   * - An eviction's chain entry is written by the decision that picks the victim.
     - A snoop of the victim that searches later waits for the back-invalidation.
   * - An Evict that misses every valid way of a set with a broadcast way broadcasts its line, as a
       read or snoop that misses there does, and the broadcast way is released only when a core
       answers with the line.
     - B4 of the design review. The slice cannot tell the lost line from one a snoop has
       removed. The review's set-wide snoop is not used, because a core cannot find every line of
       a set without walking its cache.

Counterexamples
===============

Every trace below was found with the rule as the specification then stated it, and the rule in
the second column removed it. The first two message model traces were found with one cluster of one
core per socket, where they are shortest, and the third with two clusters of one core. The third was
found by a copy of the model in which a snoop that meets an eviction is answered as the rule then
stated, and the checked model follows the corrected rule. The fourth was found with two clusters of
one core, in the model whose cores drop the line with Evict, by the home's earlier assertion that a
RdUnique never comes from the socket that the directory lists as owner. Each trace is a directed
case for the system testbench.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - trace
     - rule
     - case file
   * - Message model. A core of socket 0 takes H1 in E and stores. Its read of H0 needs the one
       snoop filter way, so H1 is evicted and socket 0 writes it back. The home writes the data to
       memory and retires the WriteBack at once, and the read of a core of socket 1, waiting
       behind it, is served from memory before the write lands. An earlier run found the same
       loss through the dirty data of a directory eviction.
     - the home keeps a line blocked until its write responses (B1)
     - ``model_home_write_response.txt``
   * - Message model. A core of socket 1 holds H0 in M and sends WriteBack, and its slice sends
       WbGo. A read by socket 0 makes the home snoop socket 1, and the snoop passes the writeback,
       finds no holder and answers SnpResp I. Socket 0 gets stale memory data.
     - a core WriteBack is local-only from WbGo until its data arrives (B2)
     - ``model_writeback_crosses_snoop.txt``
   * - Message model. A core of socket 0 reads H0 alone and gets E, and a core of the other cluster
       reads it across clusters, so both hold S under O. A RdUnique of socket 1 makes the home snoop
       its own clusters while the snoop filter evicts the entry of the second cluster. The snoop
       waits for the back-invalidation and is answered with I because the evicted copy was clean.
       Socket 1 is granted O while the first cluster still holds S.
     - a home snoop that meets a snoop filter eviction snoops the holders left in the other
       clusters
     - ``model_snoop_meets_shared_evict.txt``
   * - Message model. A core of socket 1 reads H0 alone and gets E under O. A core of the other
       cluster sends ReadUnique, and its slice sends SnpUnique to the holder. The holder sends Evict
       before the snoop arrives and answers SnpResp I, so the read has no data, decides again with
       no holder left and escalates RdUnique while the home still lists socket 1 as owner.
     - the home serves a read from a socket that it still lists as if the socket were not listed
     - not yet written, the home unit test ``owner_read_unique`` covers the home's side
   * - Pipeline model. Core 1 reads B and escalates, and core 0 reads B a cycle later and is
       chained. A home snoop of B waits behind the chained read, the chained read waits for the
       escalated one, and its grant waits for the snoop.
     - a snoop passes chained and parked requests
     - ``model_snoop_passes_chained.txt``
   * - Pipeline model. A read of A picks B as victim in the cycle in which a home snoop of B does
       its CAM search. The search saw B idle, so the snoop goes on beside B's eviction, finds no
       entry at its decision and answers that no core holds B while core 1 still does.
     - the victim is never the line under CAM search in the same cycle
     - ``model_victim_same_cycle_search.txt``
   * - Pipeline model. Core 0 holds B and core 1 holds C. Core 1 sends Evict of C, and a home snoop
       of C removes C first. Core 0 reads A into the freed way. An uncorrectable error turns B's
       entry into a broadcast way. The Evict of C misses every valid way and releases the broadcast
       way, and B is then tracked by nothing while core 0 holds it.
     - an Evict that misses beside a broadcast way releases it only when its broadcast finds the
       line (B4)
     - ``model_broadcast_way_release.txt``
   * - Pipeline model. Cores 1 and 0 read B and C of one set in consecutive cycles and both
       escalate into free ways. A home snoop of A then looks the set up while both fills arrive,
       and the two fill writes and the second allocation write overflow an update path that
       keeps no slot for the lookups in flight.
     - a completion write is taken only while a slot stays free for every lookup in flight
     - ``model_update_path_room.txt``

Design review cases
===================

The cases of the second design review that concern the protocol were each either shown by a
counterexample or looked for in the models, with the result below.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - case
     - result
   * - B1
     - Shown by a counterexample in the message model, fixed, and checked again.
   * - B2
     - Shown by a counterexample in the message model, fixed, and checked again.
   * - B3
     - Not reached by the message model, which has one line and never fills a set. The same wait of
       a snoop behind a request that holds nothing deadlocked the pipeline model, and the rule that
       snoops pass requests that have not been decided is checked in both models.
   * - B4
     - Shown by a counterexample in the pipeline model, fixed, and checked again.
   * - B5
     - Not modelled. Neither model has resets or link failure.
   * - B6
     - The latency is not modelled. The two rules that remove the case, RdUnique for a ReadShared
       with requests queued behind it and O for a RdShared that finds another request waiting at
       the home, are in the message model and checked with two clusters per socket.

Directed case files
===================

Each counterexample is written to ``dv/tests/cases/model_<name>.txt`` for the system testbench. A
file has one command per line,

.. code-block:: text

   <delay_cycles> <socket> <cluster> <core> <op> <line>

where the delay counts cycles after the previous command, ``op`` is ``LD``, ``ST``, ``EVICT``
(Evict or WriteBack, as the core's state needs) or ``STALL_SNOOP``, and ``line`` is a symbolic
name (``H0`` and ``H1`` for lines homed at sockets 0 and 1, ``A0`` upwards for lines that share one
snoop filter set, or a line address in hexadecimal). A ``#`` starts a comment, which describes the
race, and the file ends with one ``# expect:`` line.

Results
=======

Both models find no error in the checked configuration. The figures are those of ``make model`` on
commit 3caa177, on an eight-core machine shared with other jobs at a load average of about 12, so the
times are longer than on an idle machine. The message model had 2,826,591 states before the kept line
of the home socket and 1,345,667 before the kept line. Run alone with two threads at a load between
17 and 24, the current message model took 1,841 s, which is past the 300 s limit that ``make model``
sets, so the target can fail on a heavily loaded machine.

.. list-table::
   :header-rows: 1
   :widths: 30 22 24 24

   * - model
     - states
     - rules fired
     - time
   * - ``kmr_protocol``
     - 2,888,341
     - 12,052,810
     - 228 s
   * - ``kmr_slice_pipeline``
     - 700,425
     - 6,700,459
     - 57 s

A state of the message model takes 85 bytes and one of the pipeline model 21 bytes.
