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

Every line has a home socket, and a line is named by its home, so each socket is the home of one
line and a requester of the other. The model holds the three state levels of the architecture.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - level
     - model state
   * - core
     - MESI state and a freshness flag per line, one outstanding request per core
   * - cluster
     - snoop filter set of ``WAYS`` ways with tag, presence vector and socket-level state (I, S, O),
       the local transaction per line, the home snoop and the eviction in progress per line, and
       the socket writeback buffer
   * - home
     - directory entry per line (no remote holder, shared or owned by the other socket), home
       tracker with its serialization per line, memory contents, and one open memory write

The cluster port carries ReadShared, ReadUnique, WriteBack and Evict, the five snoops, SnpResp,
SnpRespData, SnpRespFwded, CompAck, WbGo, WbData (possibly cancelled), Comp (the dataless grant of E
and the completion of Evict) and fills in S, E or M. Each port channel holds one message per core
and line, and channels are not ordered against each other. The socket link carries the link messages
except Comp in four virtual channels, each a FIFO of three messages per direction.

Data is tracked as a freshness flag on every copy, in caches, messages, buffers and memory. A store
marks every other copy stale, so a stale copy that is read or written back is found at once.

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
   * - every presence bit names a copy, a response in flight or a fill in progress
     - presence vectors are exact, so a forwarding snoop always finds its data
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

Progress is checked through the deadlock check. New requests and directory evictions may stop at
any step and resume only when no request, message, transaction or memory write is in flight. A
transaction that cannot finish without help from later requests therefore leaves a state with no
enabled rule. With requests stopped every rule consumes a message or moves a transaction on, so
such a wait cannot hide in a cycle of states. rumur's liveness check states the same property
directly, but its proof pass was on course to take ten times as long as the exploration.

Checked configuration
---------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - constant or rule
     - checked value
   * - sockets and lines
     - two sockets, two lines, each homed at one socket
   * - ``CLUSTERS``, ``CORES``
     - one cluster of two cores per socket
   * - ``WAYS``
     - one snoop filter way per cluster, so a cluster holds one of the two lines and a read of the
       other evicts it with back-invalidation
   * - ``DEPTH``
     - three messages per virtual channel and direction
   * - ``ACTIVE_LIMIT``
     - a core issues a request, and the home starts a directory eviction, only while fewer than
       two operations are in flight. Open core requests, engine transactions left after their core
       has finished, evictions, socket writebacks, posted socket Evicts and home tracker
       transactions each count, the last beside the request they serve. An issued request may
       still wait any number of steps before its lookup, so the bound limits when operations start,
       not how their messages interleave.
   * - directory eviction
     - may start whenever the line is idle at the home and the other socket has a transaction of
       the line in progress

The constants allow two clusters of two cores. Larger configurations did not finish in the time
allowed and were stopped, on a machine whose other jobs kept its load between 30 and 60.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - configuration
     - states when stopped
   * - two clusters of two cores, directory eviction at any idle moment, home reads and
       directory evictions not counted in the bound
     - 2,020,000 after 23 minutes
   * - two clusters of one core, or one cluster of two cores, otherwise as above
     - 4,900,000 after 48 minutes
   * - one cluster of two cores, directory eviction as checked, home reads not counted
     - 2,300,000 after 10 minutes

What the message model leaves out
---------------------------------

* Cross-cluster forwarding, and the agreement of socket-level state between clusters, are in the
  model but not reached in the checked configuration, which has one cluster per socket.
* Races that need more than two operations in flight, among them B3 of the design review,
  which needs four requests.
* Directory capacity, except as an eviction that starts while the other socket's transaction of
  the line is in progress.
* A full writeback buffer or tracker. The buffer has one entry per socket and line and is
  never full, so the variant of A4 of the design review with full trackers is not covered.
* Errors, poison, timeouts, containment, link replay and retraining, resets, ECC and scrubbing.
* Delays of a CompAck from a core to its slice, and of the grants, snoops and snoop responses
  between the home tracker and the slice of its own socket. These are delivered at once.
* Fairness. The progress check asks that everything in flight can finish, not that every request
  is served under every schedule while others keep arriving.

Pipeline model
==============

Contents
--------

The model holds one snoop filter set of two ways in one cluster, three lines that alias into it,
two cores with one request each, and one home snoop at a time. One rule firing is one clock cycle.
The six stages are those of the architecture's budget: CAM search, SRAM read, ECC correction, tag
compare, decision and write back.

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
     - two ways with tag and presence vector, or a broadcast mark after an uncorrectable error
   * - evictions
     - the presence vector of each victim under back-invalidation
   * - update path
     - one completion write waiting for a cycle in which the lookup does not use the bank
   * - cores
     - a ghost of the lines each core holds

The CAM search of a cycle and the decision of the same cycle both see the tables as they were at
the start of the cycle, so a CAM entry written by one search is seen by the next cycle's search.
The decision takes the youngest set image, from the SRAM, an older operation or the update path,
and the model keeps that youngest image as the set's state. Snoops enter the pipeline ahead of
requests. Completions of local-only and escalated requests, of snoops and of back-invalidations
come from the environment at any cycle, except that a grant never passes a home snoop of its line,
which the home sent first. One uncorrectable error may turn the entry of an idle line into a
broadcast way.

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
* Single-bit errors and the scrubber, and more than one uncorrectable error per run, so the count of
  lost lines of a broadcast way never exceeds one.
* The limit on eviction entries, the round-robin victim pointer (any idle way may be the victim)
  and the oldest-first order of wake-ups.
* The same-set hold and busy-way mask by which the slice gives a decision its youngest image. The
  model gives every decision that image directly.

Decided rules
=============

The architecture leaves the following open. Each rule below is the one the models check.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - rule
     - reason
   * - The bridge completes a cluster Evict with Comp, and the core keeps the clean line and
       answers snoops from it until then.
     - Presence vectors stay exact, so a forwarding snoop never reaches a core without the line
       and the slice needs no fallback for a failed forward.
   * - A snoop to a core without the line is a protocol error.
     - Follows from exact presence vectors, and catches any slip in them.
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
       in the same cycle.
     - Pipeline counterexample below.
   * - A chained request leaves the pipeline at its CAM search and enters again when it is woken
       at the head of its chain.
     - It holds no stage while it waits, as requests never hold the pipeline.
   * - A parked request is woken by a release (the end of an operation that holds a way, or of an
       eviction) in the cycle of its park decision or later.
     - The release and the park decision of one cycle both see the tables at its start, so the
       wake-up must reach a request that parks in that cycle.
   * - The update path writes one completion in a cycle in which neither the SRAM read nor the
       write back of the lookup uses the bank, and a completion waits while the write is pending.
     - Banks are single-port without a write mask.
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

Every trace below was found with the rule as the architecture states it, and the rule in the
second column removed it. The message model's traces were found with one core per socket, where
they are shortest. Each trace is a directed case for the system testbench.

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
     - Not reached by the message model, whose bound holds two operations while the case needs four
       requests. The same wait of a snoop behind a request that holds nothing deadlocked the
       pipeline model, and the rule that snoops pass parked and chained requests is checked in both
       models.
   * - B4
     - Shown by a counterexample in the pipeline model, fixed, and checked again.
   * - B5
     - Not modelled. Neither model has resets or link failure.
   * - B6
     - Not modelled. Neither model has the latency budget.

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

Both models pass ``make model``. The message model's figures are from that run, and the pipeline
model's from its final version, run afterwards with the same commands. Times are those the
verifiers report, on an eight-core machine whose other jobs kept the load average between 20 and 30,
so they are longer than on an idle machine. The processor time of each verifier is given as well.
Divided by the number of cores, it gives the time on an idle machine, about two minutes on two
cores for the message model.

.. list-table::
   :header-rows: 1
   :widths: 24 16 16 18 26

   * - model
     - states
     - rules fired
     - time
     - processor time
   * - ``kmr_protocol``
     - 1,496,497
     - 5,520,694
     - 165 s
     - 239 s
   * - ``kmr_slice_pipeline``
     - 719,398
     - 6,541,773
     - 34 s
     - 79 s

A state of the message model takes 101 bytes and one of the pipeline model 21 bytes. Translating
and compiling the message model took a further five minutes under that load, and the pipeline model
one minute.
