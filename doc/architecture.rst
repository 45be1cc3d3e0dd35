========================
Kenmare-SCB Architecture
========================

Kenmare-SCB is split into four address slices. Every operation on a line is handled by the slice that
the line's slice hash selects, and each slice owns one quarter of every snoop filter, of the directory
and of every tracker. The slice hash is the XOR of the twenty 2-bit groups of the line address, so
strided and page-aligned address streams spread evenly over the slices. Per-address ordering is
therefore local to a slice, and the four slices together make up to four snoop filter lookups per
cycle. Four cluster ports feed the slices through a crossbar, and the slices share the three link
layers, the memory adapter and the RAS unit. What the block shows at its ports is given in Kenmare-SCB
Interface, and this document describes how it is built.

::

        cluster 0        cluster 1        cluster 2        cluster 3
            |                |                |                |
     +------+-----+   +------+-----+   +------+-----+   +------+-----+
     | port 0     |   | port 1     |   | port 2     |   | port 3     |
     | req table  |   | req table  |   | req table  |   | req table  |
     +------+-----+   +------+-----+   +------+-----+   +------+-----+
            |                |                |                |
     +------+----------------+----------------+----------------+------+
     |          crossbar by slice hash, egress arbitration            |
     +------+----------------+----------------+----------------+------+
            |                |                |                |
     +------+-----+   +------+-----+   +------+-----+   +------+-----+
     | slice 0    |   | slice 1    |   | slice 2    |   | slice 3    |
     |  lookup    |   |            |   |            |   |            |
     |  CAM, LTT  |   |   (same)   |   |   (same)   |   |   (same)   |
     |  SF x 4    |   |            |   |            |   |            |
     |  update    |   |            |   |            |   |            |
     |  home trk  |   |            |   |            |   |            |
     |  directory |   |            |   |            |   |            |
     |  remote trk|   |            |   |            |   |            |
     |  wb buffer |   |            |   |            |   |            |
     |  data buf  |   |            |   |            |   |            |
     +--+-----+---+   +--+-----+---+   +--+-----+---+   +--+-----+---+
        |     |          |     |          |     |          |     |
     +--+-----+----------+-----+----------+-----+----------+-----+--+
     |   link crossbar (4 VCs)          |  memory adapter            |
     +----+-----------+-----------+-----+----+--------------+--------+
          |           |           |          |              |
       link 0      link 1      link 2     AXI 0          AXI 1
          |           |           |
        PHY 0       PHY 1       PHY 2          RAS unit: APB4, irq

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - unit
     - instances
     - content
   * - cluster port
     - 4
     - credit counters, a 64-entry request table, slice routing, arbitration of the slices' output
       onto the port
   * - coherence engine
     - 4 slices
     - lookup pipeline, hazard CAM, local transaction table (LTT) of 96 entries (64 request,
       16 snoop, 16 eviction), decision logic, update path, scrubber
   * - snoop filter
     - 4 clusters x 4 slices
     - 2,048 sets x 20 ways per cluster and slice in eight single-port banks, SECDED per entry
   * - directory
     - 4 slices
     - 4,096 sets x 16 ways per slice, SECDED per entry
   * - home tracker
     - 4 slices
     - 64 entries per slice, four of them kept for directory back-invalidations
   * - remote tracker
     - 4 slices
     - 48 entries per slice, each bound to the LTT request entry it serves
   * - writeback buffer
     - 4 slices
     - 32 lines per slice
   * - snoop handler
     - 4 slices
     - the 16 LTT snoop entries of the slice and the input arbitration of snoops from the three
       links and the local home tracker
   * - data buffer
     - 4 slices
     - 192 line buffers per slice in four banks with write staging
   * - link layer
     - 3
     - transmitter, receiver, 256-flit replay buffer, initialization and retrain control
   * - memory adapter
     - 1
     - two AXI4 master ports, each shared by two slices
   * - RAS unit
     - 1
     - registers, error logs, interrupt, timeout limits and their order check, containment state

Every entry that can receive data owns a line buffer statically: the 96 LTT entries, the 64 home
tracker entries and the 32 writeback buffer entries of a slice. A remote tracker entry writes its Data
into the buffer of its LTT request entry. Data therefore always has a place to land, and the RSP and
DAT channels always sink.

Cluster port
============

A port checks the credit of every incoming transfer, writes each request into a free entry of its
64-entry request table and routes it to its slice by the slice hash. The request table entry lives
until the transaction ends at the port, and freeing it returns the REQ credit. A request waits in the
table until its slice takes it into the lookup pipeline, so a slow slice never holds the pipeline of
another. RSP up and DAT up transfers are routed by the slice field of their snoop id, or through the
request table for CompAck and WbData, to the entry that waits for them. RSP up transfers wait in a
queue per slice, each deep enough for all the channel's credits, so a message for a slice that is
slow to take it never holds back those for the other slices. A slice takes one RSP up message per
cycle from the four ports, and a forwarded read brings two (the holder's answer and the requester's
CompAck), so a single queue, whose head waits for its slice, would hold each port well below the
lookup rate.

The request table also keeps, per id, whether the request is an Evict and its core, from the cycle in
which the port accepts the request until the slice signals its end. As a snoop answer enters the port,
the port replaces its CANCEL bit, which only WbData uses, with the OR of those flags for the answering
core (``KMR_CRSPU_EVICTING``), so the slice sees whether the core had an Evict outstanding when it
answered. An Evict accepted in the answer's own cycle counts. An id that is used again while its
earlier request is still at a slice takes the flag of the newer request, which is safe because the
core reuses the id of an Evict only after its Comp.

On the way out, each port channel has a round-robin arbiter over the four slices and a credit counter
for the cluster's credits. SNP, RSP down and DAT down have separate queues, and RSP down and DAT
down never wait for another channel. A snoop waits while an RSP down message to its core, offered by a
slice in an earlier cycle, has not left, so a core receives the Comp of its Evict before any later
snoop of the line. Every channel from a slice enters the port through a one-entry skid whose ready is
its empty entry alone, so that no ready depends on the arbitration of the same cycle. A message that
the arbiter does not take waits in the skid, and the slice's next message waits behind it. For each
slice and core the port registers how many waiting RSP down messages must leave up to the last one to
that core (at most two), and an arriving snoop records these counts and follows each slice until its
count is used up. Neither the skid nor the check adds a cycle to a message that has nothing to wait
for.
The DAT down arbiter keeps the channel for a slice from a beat 0 of that slice until its next beat,
whichever fill that beat belongs to. A slice that offers both beats of a fill in turn therefore sees
them leave back to back, and the other slices wait meanwhile. A slice that offers beat 0 of another
fill next interleaves its fills on the port, as the interface allows. A fill starts only when the port
holds two DAT down credits. Until the credit count has first reached two after reset, a single credit
is also used, provided that no credit return is in flight.

The port takes the cluster's bits of ``contain_core_mask`` as well. From the first cycle of a core's
bit, a snoop to that core that waits in a skid, or enters an empty one, is dropped there and never
reaches the arbiter, which is what Kenmare-SCB Interface (section Contained cores) requires of a snoop
that has not left the port. The engine has already made up its answer. RSP down messages to the core
still leave, because the interface gives a contained core its Comp with ERR and every grant decided
before it was contained, and because the REQ credit of an Evict or a failed WriteBack returns only
once its Comp has left. A fill to the core is not dropped either. The port registers the mask and
sends every beat 0 that leaves after the first cycle of the bit with ERR set, STATE I and POISON set,
together with its beat 1, which it recognises by a flag per request id. A fill whose beat 0 left
earlier is completed unchanged. The engine counts a fill as sent when it reads beat 0, so a fill that
it built as good, still in its fill queue or in the skid, becomes an error fill here.

Every output of the port reads idle in every cycle of ``rst``, the first included. The valids toward
the cluster and the slices, the credit returns, the slice readies and the protocol error are gated
with ``rst``, because their registers still hold the state from before the reset in its first cycle.
Transfers and credits that the cluster drives during reset are ignored and log no error.

Lookup pipeline
===============

Each slice starts one snoop filter lookup per cycle. A lookup reads the addressed set of all four
clusters' snoop filters at once, so it sees every holder of the line in the socket. Its sources, in
priority order, are home snoops from the snoop handler, the link-down walk, woken and repeated
requests, new requests and the scrubber. A scrub read that has waited 15 cycles moves up behind home
snoops. A new request is taken only when an LTT request entry is free.

Each port's REQ, RSP up and DAT up transfers enter the engine through a one-entry skid, whose ready is
its empty entry alone once the snoop filter arrays are initialized. A transfer that the engine does not
take in its own cycle waits there, and the port's next transfer waits behind it. The skid adds no cycle
to a transfer that is taken at once, and the readies toward the ports depend neither on the lookup's
issue decision nor on the event writes or ``contain_core_mask``.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - cycle
     - stage
     - work
   * - 1
     - port ingress
     - the REQ transfer is registered, the credit checked and the request table written
   * - 2
     - slice routing
     - slice hash, request offered to its slice
   * - 3
     - arbitration
     - one source chosen, LTT entry allocated
   * - 4
     - CAM search
     - line compared with every active operation of the slice, CAM entry written, SRAM read issued to
       bank ``set[2:0]`` of all four clusters
   * - 5
     - SRAM read
     - four sets of 880 bits read
   * - 6
     - ECC
     - 80 SECDED decoders correct or flag the entries
   * - 7
     - tag compare
     - per-way forwarding of pending updates, 80 tag compares, busy-way mask, broadcast ways and
       socket-level state
   * - 8
     - decision
     - the decision of Kenmare-SCB Interface, section Requests, victim choice, snoop targets
   * - 9
     - snoop build
     - LTT entry written with its pending snoops, snoop filter updates queued, each port's snoop
       picker chooses an entry and registers the message
   * - 10
     - port egress
     - SNP arbitration among the slices and the output register

An idle intra-cluster forward therefore issues its snoop 10 cycles after its request was on the port,
against the limit of 14. The four spare cycles leave room for a split of the decision or of the egress
arbitration if timing closure needs one. The decision is combinational on the lookup record, and the
snoop message leaves the slice from the register of its port's picker. The engine's own testbench
measures 8 cycles from the request offered to the slice to the snoop at the slice output, because the
lookup as built has a separate forwarding stage ahead of tag compare.

A CAM entry is written in the CAM search stage, so the search of the next lookup already sees it. A
lookup whose set is the same as that of the lookup one stage ahead of it is held for one cycle before
tag compare, together with the lookups behind it. It then compares against the older lookup's
committed ways, which the forwarding takes from the snoop build stage. Without the hold, two lookups
one cycle apart could both choose one free way of a full set. Lookups two or more cycles apart need no
hold, because the forwarding finds the older one's updates in the snoop build stage or in the update
queue.

When a link is contained, the link-down walk (``kmr_sf_lookup_walk``) removes from the snoop filters
of the slice every line homed at the socket behind it. Link k leads to home
``(socket + k + 1) mod 4``, and each rise of a ``link_down`` bit starts a pass over the 2,048 sets of
the slice from the set that the walk has reached. A rise during a pass starts it again with the larger
set of lost homes. A walk lookup goes first in any slot that follows a lookup of another source, so
the walk has at least every other slot under any load of home snoops. Otherwise walk lookups rank
below home snoops and a late scrub read and above requests, and after three walk lookups in a row an
offered request goes first, so that requests keep at least one slot in four against the walk.
A walk lookup reads one set of all four clusters and gives a record of kind 3, which belongs to no LTT
entry. In each cluster the record offers the lowest way in state S or O whose tag names a lost home
and which is readable, not busy and not the line of a CAM entry.

The engine decides nothing else for a walk record. When an eviction entry is free, it takes the way
offered in the lowest cluster and leaves the other offers to a later read of the set. The eviction
entry enters the line in the hazard CAM, where requests for it are chained behind the walk, and holds
the way busy. It sends SnpInv to every core of the offered presence vector, answers for contained
cores as for any snoop, and discards the data of every SnpRespData. When all answers are in, a dirty
answer is reported as lost data (POISON class, DETAIL 3), one direct update write frees the way, and
the entry ends. The walk sends no Evict, uses no writeback buffer entry and sends nothing over the
links.

A set is read again at once when its record took no way but offered one, which happens when no
eviction entry is free. It is read again after 16 cycles when its record took a way and lost ways are
left, and while its remaining lost ways are busy or their lines are in the CAM. The delay after a take
lets the write that frees the taken way usually reach the array first. A read of the set would
otherwise wait at issue for that write and hold every lookup behind it. Up to 32 sets wait out the
delay, and a set that finds that queue full is read again at once. A taken way is busy by the next
read of its set, so each lost way is taken once. A way that a walk entry has taken but not yet freed
still counts as lost, and the pass ends only when every set has been read with no lost way left.

Because one way is taken per record, a pass needs about 2,048 walk lookups plus one for each lost way
of the slice, W in the bound of Kenmare-SCB Interface, section Link down. That bound allows two cycles
for each of 2,048 + W lookups, and the walk has at least every other slot, so the bound holds for any
number of lost ways as long as the engine takes an offer with each record. The reads of one set are
also spaced by the delay after each take, so a set with K lost ways needs about 25K cycles from its
first read. The 32K term of the bound covers this for the set that the sweep reaches last. The 16
eviction entries keep up with one take in every other cycle while a walk entry lasts no more than 32
cycles. An entry lasts longer when the cluster answers its SnpInv slowly. Its offers are then left for
later reads of the set, and the walk runs at the pace of the answers.

A set with a broadcast way may hold lines of the lost home that no way names. Without their
addresses they cannot be snooped, so the walk leaves the broadcast way and its count unchanged, and
such a line stays in its core until the core evicts it.

Hazard CAM and transaction table
================================

The CAM holds the line address of every active LTT entry. A lookup that hits takes its place in the
chain of the line, behind the youngest operation on it, and an LTT entry records its successor. A
request that finds its line active is chained and does nothing until the operation ahead of it ends,
when it is woken and repeats its lookup. A chained read may instead repeat its lookup while the read
ahead of it waits for its CompAck (early wake, below).

An operation is local-only while it is in one of these phases, which finish with resources of the
socket alone:

* an intra-cluster forward, a cross-cluster read through the bridge or a dataless grant, from its
  decision to its end,
* the invalidation phase of an escalated ReadUnique, until every invalidation has been answered,
* an escalated request whose grant has arrived, until its CompAck,
* a core WriteBack, from its decision (and WbGo) until its WbData header and beats have arrived, and
  a cancelled WriteBack or one that keeps its line for the request behind it until it ends,
* an Evict, from its decision until it ends,
* the back-invalidation phase of a snoop filter eviction,
* the broadcast snoop of any operation.

A request is local-only only while it holds every resource it needs, which are its snoop filter way
and any eviction entry for its victim. A request that has escalated, that waits for a remote tracker
or writeback buffer entry, or that is parked for a way, is not local-only.

A home snoop joins the chain of its line at the tail. It waits while any operation ahead of it is
local-only, or is a request that has been woken and not yet decided. It passes every other operation
ahead of it, and in particular every escalated or parked request and every request chained behind one.
A socket that holds a line in O therefore serves every local request that was queued before a home
snoop, and a snoop never waits for anything that needs another socket. An escalated request takes its
final snoop filter state from its grant, and a passed request that repeats its lookup sees the snoop's
effect.

The LTT has 64 request entries, 16 snoop entries (the snoop handler) and 16 eviction entries per
slice, and a snoop id is ``{slice, LTT index}`` with request entries at 0 to 63, snoop entries at 64
to 79 and eviction entries at 80 to 95. Each entry holds the line, its kind and requester, its
phase, the way it uses in each cluster, the cores it waits for, its successor in the chain, the
nearest request ahead of it in the chain, its data buffer state and its timeout counter. A table per
port maps the request id to the request entry, so CompAck, WbData and their beats find their entry
without a search.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - phase
     - meaning
   * - lookup
     - the lookup is in the pipeline and the entry is not yet decided
   * - retry
     - the entry waits for a lookup slot to repeat its lookup
   * - chained
     - a new request behind another operation of its line, until the CAM wakes it
   * - wait snoop
     - a request that found a home snoop of its line in the slice, until that snoop ends
   * - parked
     - a request that needs a way of its set and cannot take one yet, until it is woken (see
       Victims, evictions and parking)
   * - snoop wait
     - a home snoop that found a local-only or undecided operation ahead of it
   * - active
     - the operation runs, with its pending messages, answers, data beats and grant as flags

A request that is decided while a home snoop of its line is in the slice waits for that snoop and
repeats its lookup when the snoop ends, unless three things hold: the request was chained ahead of the
snoop (it is not on its first lookup), the snoop has not started (it is still in its lookup or snoop
wait phase), and the socket can serve the request alone. The socket serves alone a ReadShared with
another holder in the socket, a ReadUnique while the socket holds the line in O, a read that is
filled from the kept line of its line (below), and an Evict or WriteBack after which a read of the
line was chained. An entry records such a read when the read's first lookup chains it anywhere
behind the entry. An Evict or WriteBack with no read behind it waits for the snoop as before, so
the snoop waits for it only on the way to a read that it will serve. Such a request is
decided as usual, and the snoop, which recorded it as ahead of it, waits for it like any other
local-only operation. The
snoop therefore passes only requests that need the home or that have not yet taken a way or sent a
snoop, and it never waits for a request that arrived after it. A home snoop records, at its decision,
the entries of its line that are ahead of it, and waits until none of them is local-only or
undecided. A chained request counts as undecided from the cycle in which the CAM wakes it. The snoop
then repeats its lookup. A home snoop whose lookup was in flight when another operation of its line
ended repeats its lookup too, because the tag compare may have missed that operation's last snoop
filter writes, unless an operation ahead of it is still local-only or undecided, in which case it
waits for that operation first.

A request that is not on its first lookup also repeats its lookup when a home snoop of its line ends
while the lookup is in flight, from its arbitration to its decision. Such a request was chained ahead
of the snoop and passed by it, so the CAM does not order the two. Its lookup could otherwise read the
set before the snoop's last snoop filter writes and be decided after the snoop has ended, on holders
that the snoop has already removed. A first lookup needs no such rule. A new request that is
searched while the snoop is still in the CAM, including the cycle of its removal, is chained behind
it, and a snoop leaves the CAM only after its last write has reached the update path, where the
write holds every later lookup of its set at issue.

A request whose lookup finds broadcast ways snoops every core of those clusters and repeats its
lookup once the answers are in. It records the clusters that it has snooped whole, so that a cluster
that loses the line's entry to an uncorrectable error before the repeated lookup, and now shows only
a broadcast way, is snooped whole in another round. A request that parks forgets that record,
because it leaves the chain of its line, and the operations that pass it can give the line to a core
of a cluster that it has already snooped. A request therefore takes at most four broadcast rounds
between two parks.

An answer without HIT to a snoop that was not a broadcast snoop is a protocol error unless the port
marked its core as evicting. A read whose forwarding or data target answers in this way takes it as a
miss. The answer removes the core from its snoop filter entry like any answer with STATE I. Once
every other answer and data beat of the operation is in, the read is filled from the kept line of its
line when it recorded one (below). Otherwise it gives up its ways and repeats its lookup through the
retry phase. The repeated lookup forwards from another holder, reads through the bridge or escalates,
and the core's Evict, which is chained behind the read, then finds the core gone and sends no socket
Evict. When an invalidation of the same operation brought dirty data meanwhile, the read is filled
from that data instead.

A core may send Evict as soon as it has sent its CompAck, so the next request of the chain can find
its forwarding target gone. To serve that request without the home, a read that ends while a request
of its line is chained behind it keeps its line buffer when the buffer holds the clean line that its
requester received, from a grant or through the bridge. The entry leaves the CAM and wakes its
successor as usual, but it stays allocated as the kept line of its line and takes part in no
decision. A request that decides a forward or a read through the bridge records the kept line of its
line, and when its target answers as evicting it is filled from that buffer in the state that the
forward or read would have given. The copy is current because a core sends Evict only for a clean
line, and a written line is held in M, which passes only to another core in M or leaves the socket
through a WriteBack or a home snoop. A line has at most one kept line. It is given up when an
operation of its line other than a parked request ends with no request chained behind it, when
another read of the line keeps its own buffer, when a WriteBack or a read that received dirty data
ends, when a snoop answer or WbData brings dirty data of the line (the answer to an eviction's
back-invalidation included), and when a home snoop of the line is decided active. The answer rule
also covers a request whose own broadcast round takes dirty data, which decides again with its
dirty flag clear. A request chained behind a home snoop
therefore never uses a copy from before the snoop. A kept line that has been given up takes part in no
later decision, but its entry and buffer are freed only once no request that recorded it is still
allocated. A read whose target has yet to answer as evicting can outlast the end that gave up the
line, for instance the end of a contained core's read that completed at its decision.

A read of a line of this home that finds no holder in the socket is filled from the kept line of
its line instead of escalating, when the kept line's right allows it. The right is recorded with
the kept line: O when the line came with a grant of O or through the bridge while the socket held
the line in O, and S otherwise. A ReadUnique needs O and is filled in E, and a ReadShared is filled
in E under O and in S under S. The read takes a way in its cluster as an escalation would and writes
the state of the right into it. Lines of another home are left out, because the Evict of the last
holder has removed the socket from that home's directory.

A core WriteBack of a line of this home, whose core still holds the line when the WriteBack is
decided, keeps its dirty line when the data arrives while a request is chained behind it. It sends
nothing to the writeback buffer and ends as the kept line of its line, marked dirty, and its end
gives up any older kept line. The next read of the line finds no holder and is filled from the
dirty line in M, whatever its kind, and takes it over at its decision. A home snoop that is decided
while the dirty line is kept is answered from its buffer, as from a lendable WriteBack. The dirty
kept line is the socket's only copy, so it is given up only to the read or the home snoop that
takes it, never when the chain of its line runs dry, and its entry is freed once the taker has read
the buffer. A read of a contained core fails at its decision without taking the dirty line, which
then waits for the next read or home snoop of the line.

Answers, CompAck, WbData headers and grants change the entry directly. Each such event writes at
most one snoop filter entry, through a four-entry queue in front of the update path, which keeps the
entry that made each write. One operation ends per cycle, and only once none of its own writes waits
in the queue or is being made. Its writes have then reached the update path, where they hold the
lookup of a woken successor at issue. The update path takes no write of a set while a lookup of that
set is in its read or ECC stage, so a lookup that read the set before such a write still finds the
operation's ways busy when it asks for them in the next stage. Writes of other operations do not
hold the end, because under full load the queue is seldom empty and held ends would keep the
request entries busy until new requests wait for a free one. A lookup is not issued while a write
of its set waits in the queue.

A read wakes its successor early once it has every answer, data beat or grant that its completion
needs and owes nothing but the requester's CompAck. Its other snoop filter writes are then queued,
and the write of the CompAck is known in advance: the requester's presence bit in the read's own way,
or for an escalated read the whole entry with the requester alone in the granted state. The read asks
the CAM for its successor, one read per cycle, and a successor that is a chained ReadShared or
ReadUnique moves to the retry phase with that write and the read's index. Its lookup goes through the
pipeline as usual. A lookup that leaves the retry phase before the CompAck has arrived may read the
read's way without that write, so its decision applies the write to the record of the way, which gives
the same result whether or not the array already holds it. A lookup that leaves the retry phase later
reads the write from the array and does not apply it again, because the answers to the request's own
snoops may have changed the way since. When the record does not show the read's way, for
instance after an uncorrectable error, the request goes back to the chain and waits for the read to
end.

A successor decided in this way holds its snoops, completions, fill and made-up messages until the
CompAck of the read ahead has arrived, because no snoop may reach the requester before it and because
that CompAck's write must reach the update path ahead of every answer write of the successor. A
CompAck taken in the cycle of the CAM read or of the wake counts as arrived. The CAM read registers
it beside the read's index, so the successor does not lose it while it learns that index. It holds
its escalation and its end until the read ahead has ended, so the socket still escalates one request
of a line at a time. Until then the ways that it shares with the read ahead count as held by that
read alone. The busy flags of its decision, which keep an answer from freeing a way that another
operation holds, are clear, because the read ahead writes nothing after its CompAck. A home snoop
waits for the successor as for any request that is local-only or undecided. When the read ahead
ends, the successor takes that read's buffer as its kept line if the read keeps it, and drops a kept
line that the read's end gives up. Other requests, and a successor whose own decision comes after
the read has ended, are decided as before.

A successor whose forwarding target answers as evicting before the read ahead has ended has no kept
line to fill from yet. When it has recorded no kept line and no dirty data came with another answer,
it waits with every answer in until the read ahead ends. It then fills from the line that the read
keeps, in the state that the forward would have given, or repeats its lookup when the read keeps no
line or its end gives the kept line up. The repeated lookup therefore never runs while the read
ahead is open, and it finds the target gone from the array.

Every LTT entry that waits directly on a core has a core timeout (TO_CORE). It waits on a core for the
answer of a snoop already sent, for the beats that a SnpRespData announced, for the requester's
CompAck once its fill, Comp or forward has been delivered, and for the requester's WbData once WbGo
has left. The wait is counted in steps of 256 cycles against ceil(TO_CORE / 256) + 1 steps, and it
starts again from zero whenever an answer, data beat, CompAck or WbData header arrives for the entry.
An entry therefore expires between TO_CORE and TO_CORE + 512 cycles after its wait began. A limit of 0
turns the timeout off. On expiry the entry asks for one cycle for the containment of every core that
it still waits on (``m_contain_core``, bit ``8c + k``) and reports a TIMEOUT with level 0 (core), the
lowest of those cores and its line. The reports of the slice's entries are taken in round-robin order
and held until the slice takes them, after the reports of the home tracker and the remote side. The
entry then keeps waiting, and it expires only once in each wait.

A core whose bit is set in ``contain_core_mask`` (the CONTAIN_CORE register) is sent no more snoops.
The pending snoops of every entry lose the core, and the engine makes up each message that an entry
still needs from it, whether the snoop was sent or not. A snoop that is still held in the engine's
snoop register toward the port when the bit rises is withdrawn, and the register then stays empty for
one cycle so that the port's ordering state starts clean. Its answer is made up like any other. The
made-up messages are chosen round-robin among the entries and registered, and enter the RSP up and DAT
up paths of the slice in the next cycle, ahead of the cluster's own, one per cycle. The entries take
them as the core's. An entry whose message waits in that register is not chosen again until the
message has been taken. RSP up and DAT up transfers that a contained core still sends are taken and
dropped.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - owed by the contained core
     - made up by the engine
   * - snoop answer
     - SnpResp with STATE I, and HIT set unless the snoop is a broadcast snoop
   * - snoop answer, when the socket holds the line in O and the core is its only holder left in the
       socket
     - SnpRespData with DIRTY and HIT set, followed by two poisoned beats of zero data
   * - missing beats of a SnpRespData
     - poisoned beats of zero data
   * - WbData after WbGo
     - WbData with two poisoned beats of zero data, or cancelled when the lookup of the WriteBack
       found that the core no longer held the line
   * - CompAck
     - CompAck

A read whose data or forward was to come from a contained core completes with an error fill (ERR,
STATE I, both beats poisoned). When the made-up answer carries data, the poisoned line also goes home
as a WriteBack of the socket, in place of the dirty line that was lost. A home snoop passes the
poisoned data to the home in its answer, and an eviction drops the made-up line when its repeated
lookup finds other holders and otherwise writes it back. Every made-up dirty line that is sent home in
one of these ways, and every made-up WbData that is not cancelled, is reported as lost data (POISON
class, DETAIL 3) on ``m_lost_line``. A read from a contained core completes with an error fill at its
decision, without a snoop or a snoop filter write, and its CompAck is made up. A WriteBack or Evict
from a contained core completes with Comp, STATE I and ERR set, and a WriteBack receives no WbGo.

The decision checks containment of the requester before anything else, so a contained core's request
never waits behind other operations on its line or for a home snoop. A request that is already
waiting when its core is contained (chained, waiting for a snoop, or parked for a way) is decided
again at once and fails the same way. A read decided before its requester was contained completes
with an error fill if beat 0 of its fill has not yet left, and its CompAck is made up. A forward or a
dataless grant already sent is not taken back, and the contained core then counts as holding what
the read granted it. Beats still missing behind a SnpRespData or WbData header that the contained core
sent itself are made up as poisoned beats and reported as lost data, and later WbData beats of a
WriteBack are dropped once its header has been made up. An entry ends only after its TIMEOUT report
has been taken, so the reported line is always the entry's own.

Snoop filter update path
========================

The snoop filter SRAM has no write mask, so every change is a read-modify-write of a whole set. All
changes go through the update path of the slice as masked writes of one entry, each naming a cluster,
set and way and giving a mask and a value for the 37 data bits. Allocating a way writes every bit, and
setting or clearing presence bits or the socket-level state writes only those bits. The tag is always
written whole. The lookup queues the writes it decides in its snoop build stage, and completions,
snoop answers and grants queue theirs directly and never take a lookup slot.

Each cluster has a queue of 12 writes. A write stays in its slot until its set has been written back,
and a write waits for the older write of the same set, so the writes of one set reach the array in
queue order. Every cycle a write whose set has nothing older in flight is picked by a round-robin
arbiter, and a new write with nothing older of its set is picked in the cycle it arrives when no
queued write is eligible. The set of the picked write is read through the update port one cycle
later, in a bank other than the one the lookup uses in that cycle. Three cycles after the read, the
corrected set is registered together with the terms of the merge that depend on it (lost and
broadcast ways, the old count and the written entry). In the next cycle the write is applied and the
whole set goes to the set array, which generates the check bits and writes it back. A set array
whose write staging is full does not take the set, and the write is then read and merged again. The
update path reads one set per cycle and cluster, and one set is written at most once every six
cycles.

A lookup does not issue while a write of its set waits in the engine's four-entry event queue, is
queued or in flight in any cluster, or while another lookup of its set is between SRAM read and snoop
build. Lookups of one set are therefore at least seven cycles apart, and more when the earlier one
writes. Each of these holds is registered a cycle ahead for the set that the issue stage holds next,
and both the lookup that the stage keeps and the one that it would take are compared, so the issue
decision starts from flops alone. An event write pushed in the cycle of a lookup's CAM search is
therefore ordered after that lookup, as a write pushed one cycle later always is. A lookup is taken at
ingress at least a cycle before it issues, and every write pushed up to the cycle in which it was
taken holds it.

A direct write to a set waits while a lookup of that set issues or is in its SRAM read or ECC stage.
Because same-set lookups are seven cycles apart, lookups that keep coming on one set cannot hold the
write off. The direct port carries the head of the event queue, which already holds the lookups of its
set. The array read therefore gives every lookup the current entries: every write queued before the
cycle of its CAM search, and every direct write taken before its tag compare stage, has reached the
array. Neither a queue nor a build stage is forwarded to the compare stage, and a lookup needs no
busy-way bits beyond those the transaction table shows.

The first lookup of a request whose line is already in the hazard CAM is the exception. Its search
chains it behind the youngest operation of the line, and its decision uses none of its record and
writes no entry, so it is issued past every hold of its set. Every first lookup that its search
chains, whether or not it waited, is also left out of the holds that it would place on later lookups
and on a direct write of its set. Its record can therefore be older than writes that were pending,
and its build stage drops the write of no bits that a lookup queues after seeing an error. To keep the line compare off the issue path, the CAM registers which of its entries
matched the line of a lookup that waits at issue, and in the next cycle the lookup may pass the holds
when one of those entries is still valid. A CAM entry is written only while it is free, so such an
entry still holds the line, and the search then chains the lookup. A lookup therefore passes the holds
at the earliest in its second cycle at issue. When the requester has been contained meanwhile, the
decision completes the request at once, which writes no entry either. A new request that reaches the
slice while its line is being handed on therefore does not delay the lookup of the request woken for
the hand-off, and every lookup that decides still sees every older write.

A lookup is issued only when every queue has room for one write of each lookup between issue and
snoop build and for one direct write. The slot of a write holds a compressed mask of ten bits (the
tag, the eight presence bits and the state).

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - write
     - effect on the read set
   * - every bit
     - the way takes the value, even when it was uncorrectable
   * - some bits
     - applied to a readable way in state S or O, and dropped otherwise
   * - no bits, state value 3
     - a count write, which lowers the count of the broadcast way that the set had when read
   * - no bits, other value
     - none, the set is only rewritten (used after a lookup saw an error in the set)

Every read-modify-write also turns the uncorrectable ways of the set into lost lines, except a way
that the write replaces whole. When the set has a readable broadcast way, every lost way is freed and
the count rises by the number of lost ways. Otherwise the lowest lost way becomes the broadcast way,
with the number of lost ways as its count, and the other lost ways are freed. Three or more lost
ways in one rewrite take the count to 255, which keeps the count an upper bound with a two-bit
adder input. Lost lines are added before a count write is applied, a count stays at 255 once it has
reached it, and a broadcast way whose count falls to zero is freed. Counts therefore change only by
increments and decrements in the order of the queue, and no update can overwrite another's count.
A lost way that differs from the broadcast pattern (state 3, zero presence and tag bits 26:8) in at
most two bits may have been the broadcast way itself. When a set without a readable broadcast way has
such a lost way, the new broadcast way takes the count 255, so the set keeps broadcasting until reset.
The way of an active operation stays busy until the operation ends, even when an uncorrectable
error has freed it, so its later partial writes are dropped and never land on another line's entry.

The bank rule is that in every cycle the lookup reads bank ``set[2:0]`` of all four clusters and the
update path may use any other bank of any cluster, one access per bank and cycle. Eight banks
therefore give the update path seven accesses per cluster and cycle on average. Errors found by a
read-modify-write are reported once, in the cycle after the set array takes the set.

An error armed through INJECT is carried by the first write of the selected cluster that lands and
changes its way, as the merge stage sees it. The set array inverts the chosen bits of that way after
it has generated the check bits, so the error is stored as an array fault would be, and the next
read of the set finds it. The directory puts the error into the first marked update port write that
drains from its staging in the same way, and its repairs never take the error. A directory access
that forwarded the marked write from staging would see the entry without the error. While an error
is armed, the directory therefore takes a port write only after it has been offered for one cycle,
during which no lookup or walk is issued, and only when no access of the three cycles before can
forward it. No lookup or walk is issued while a marked write is staged, so the next read of its way
finds the error.

The directory keeps the set and way of up to four injected errors that no access has reported yet,
and drops each once an access reports its way. A port write of such a way, or of a marked write
still staged, is held, and the directory reads the set ahead of lookups and walks until the error is
reported, so no write erases an injected error unread. Each port write is compared with the kept
errors in the cycle before it is taken, so while any is kept a write takes two cycles. When four are
kept and another error is armed, the armed write waits and the set of the first kept error is read.

The scrubber is a lookup source that reads set ``i`` of all four clusters and the directory set ``i``
of its slice, for i stepping through every set, one read every SCRUB cycles. Its timer
(``kmr_scrub``) runs from one read falling due to the next, also while a read waits, and a second
counter marks the waiting read late after 15 cycles, which lets it pass requests. A lookup that sees a
corrected or uncorrectable entry in a cluster and writes nothing there queues a write of no bits, so
the update path rewrites the set, correcting single-bit errors and counting lost entries.

Victims, evictions and parking
==============================

A request that needs a snoop filter entry in its own cluster allocates the way in its decision stage,
before it escalates. It takes the lowest-numbered invalid way that is not busy. Otherwise the victim
is the first valid way at or after the round-robin pointer of the slice that is neither busy nor the
broadcast way, and the pointer steps once per lookup. The way of every active operation is marked
busy through the LTT. The decision stage then probes the hazard CAM with the victim's line, and a
victim whose line has any CAM entry (a request that waits or is woken, a snoop or an eviction)
is refused, so the request finds no way and parks. A new line whose CAM search is in the
cycle of the probe is not yet in the CAM, and it is placed behind the eviction entry that the build
stage writes a cycle later.

A request that needs a way in its own cluster parks when it finds no way that it can take, when its
victim needs an eviction entry and none is free, or when older requests already wait for a way of the
same set in the same cluster. Waiting requests are served oldest first per set and cluster. A request
counts as waiting from its first park until one of its lookups decides anything else. At that first
park it records which requests were already waiting, and each of them leaves the record when it stops
waiting, so the age of a request survives every repeated park. A request that has not parked before
parks behind every waiting request of its set and cluster, and a waiting request parks again while any
request of its record still waits. A request whose lookup decides anything else in the meantime, for
instance to wait for a home snoop of its line, stops waiting and loses its age.

Every parked request of a set, in any cluster, is woken and repeats its lookup when one of the
following happens:

* an operation that held a way of the set ends,
* a waiting request of the set decides anything but a park, usually because it has taken its way,
* a request parks behind older ones although the set had a way for it.

A request that parked while its set offered a victim is also woken when any eviction entry is
freed. Woken requests repeat their lookups in any order, and the younger ones park again behind
the oldest, which takes the way.

A request whose lookup is in flight when one of these wakes happens for its set repeats its lookup
as soon as it parks, because the wake has already passed it.

A parked request gives up its hazard CAM entry through the end arbiter, so its line's entries in the
other clusters can be chosen as victims while it waits. When it repeats its lookup it inserts itself
again at the tail of its line, behind any eviction of the line that started meanwhile. Two requests
of different clusters whose sets are full of each other's lines therefore never park for each other
for ever.

When the chosen way holds a line, the request also takes one of the slice's 16 eviction entries, which
starts an eviction transaction on the victim line. The eviction sends SnpInv to every holder of the
victim in that cluster and collects the answers, and the new request goes on without waiting for it.
When the victim has no other holder in the socket, the eviction then hands dirty data to the writeback
buffer, or queues an Evict for a clean line of another home, and ends. No Evict is queued while a
set of the victim line shows a broadcast way or an uncorrectable way in any cluster, because a lost
entry there may have covered the line. A home snoop that arrives after
the back-invalidation is answered from the eviction's buffer, and the eviction then ends without a
writeback.

The entry of a request that has escalated is kept while its presence vector is empty, for instance
after a home snoop has invalidated the requester's own copy, because the grant writes the final state
into it. A new way is written at the decision with the tag, an empty presence vector and state S, and
the requester's CompAck writes the final entry (presence of the requester only, and S or O as
granted). A home snoop does not free a way that another operation holds, and clears only presence bits
in it.

Home tracker and directory
==========================

The home tracker of a slice takes RdShared, RdUnique, WriteBack and Evict from the three links and,
over the loopback link, the escalations of its own slice and the writebacks of its own writeback
buffer. A request is registered, takes the lowest free entry and is searched in the home CAM, which
holds the line of every entry. A request whose line is present is linked behind the youngest entry of
the line and waits, so each line has one chain in arrival order and only its head is active. Sixty
entries serve requests, and four are kept for the back-invalidation of directory victims. A RdShared
is served as RdUnique when a read of another link was linked behind it before it became the head.
The request and answer registers and the opening after reset are in ``kmr_home_ingress``. Requests
wait in two registers there, so that the ready toward the links is a register and depends on neither
the table nor the link state. The table (``kmr_home_table``) allocates entries, links chains and
collects the per-entry reports, and each entry's transaction is one ``kmr_home_entry``. The entries
learn of a data beat from a link in the cycle after the line buffer has taken it, and the timeout and
lost-line reports leave the tracker through registers.

The directory is read by a pipeline of its own, one access per cycle and slice, with a fixed latency
of seven cycles from issue. Lookups are issued in the cycle the directory takes them. The clean-up
walk and the scrub reads have ports of their own. Either is issued at once when no lookup is
offered, and otherwise waits in a register of its port until it is due and one lookup has gone ahead
of it. A clean-up walk is due at once and goes ahead of a scrub read, and a scrub read is due once
it has waited 14 cycles. Every ready of the directory is a register or a function of registers, so
no ready depends on another port's valid in the same cycle. A read of a set with an unread injected
error (section Snoop filter update path) goes ahead of all of them. Walks and scrub reads return
with their own operation codes, so the home tracker finds the result of its clean-up walk by its
code. An access sees every update accepted up to three cycles after its own, and the repairs of
every older access. It needs no same-set hold, because a way handed out as a victim by one of the
three results before it is masked from its own victim choice. An access writes back every
corrected way of its set and turns every uncorrectable way into a lost line in one repair write,
with the broadcast way rules of the snoop filter (section Snoop filter update path), and it reports
every way in error. Each error of a set is therefore reported by the access that repairs it and by
no later one. A way that the home tracker holds is corrected in the same way, but an uncorrectable
one is freed and not counted, because its holder writes the whole entry when it ends. An error in a way that the port has
written since the access forwarded it is reported and left to that write, and the next access of the
set does not report it again. Each way is two 2,048 x 37 single-port arrays split on the top set
bit, so a write changes one way without a read-modify-write and a staged write can drain into the
half that the lookup is not reading. A transaction that must grant a line to another socket and
finds no entry allocates one, choosing an invalid way or a non-busy valid way that is not the
broadcast way. A valid victim is back-invalidated in a reserved entry, which sends SnpInv to its
sharers, writes any dirty data to memory and frees the way, and the transaction waits for that way.

The head issues its directory lookup through a round-robin arbiter that also carries the release
lookups, which lower a broadcast count. A scrub set waits in a register and is offered to the scrub
port of the directory, which gives it a slot as described above. Sets that the scrubber offers while
one waits are counted, and the sets above the one taken are read in turn until the count is zero, so
a pass reads every set. The result is decided in the cycle it returns. From then on the entry holds
the hit way, or the victim way of a remote read that misses, and reports it to the directory as busy
until its own directory write is accepted. A valid victim is taken only when a reserved entry is
free and no entry of the victim line is in the CAM. The reserved entry then heads the victim line's
chain, so later requests for that line wait behind it.

A remote read whose result finds every way of its set busy, or every way busy but the broadcast
way, parks in the way queue of the set. The broadcast way counts as taken because only a release
lookup frees it. The queue is a list through the waiting entries in the order in which they joined
it, with a head and a tail flag in each entry, so a set has a queue only while a read waits for one
of its ways. Only the head looks the directory up. It does so again when a directory write of the
end stream falls in its set, the write that ends a back-invalidation included, and when a release
lookup of its set is accepted. Both are registered and reach the head one cycle after the directory
accepts them. A head that takes a way hands the head to the next entry of the queue, which looks up
at once. While the queue holds an entry, no other read takes a way of the set, and a read that needs
one joins the tail even when its result offers a way, so the ways of a set are given in arrival
order. A head whose own lookup was in flight when a write or release lookup of its set was accepted
looks up again instead of parking, because its result may not include it. Every busy way is written
when the transaction that holds it ends, so a parked head is always woken. Any other refusal sends
the transaction back to look up at once: a victim whose line has an entry in the CAM, no free
reserved entry, a victim that names a lost socket, and a set with no candidate whose other ways are
claimed by the lookups ahead. None of these is sure to be followed by a write of the set, and most
last only until a lookup, a back-invalidation or a containment ends.

The active transaction decides as Kenmare-SCB Interface, section Home and requester protocol, gives.
The requester's own bit is masked from the snoop targets and from the sharers that set the granted
state, so a read from a socket that the entry still lists is served as for one it does not list. The
grant writes the requester back into the entry. The transaction sends snoops to other sockets over
the links and snoops its own clusters through the snoop handler of its slice. It reads memory when
no snoop brings dirty data, writes every dirty line it receives and sends the grant. Each entry keeps its own flags for the snoops still to send, the answers awaited, the
memory read and write, the grant, WbGo, WbData, CompAck and release lookups, and separate
round-robin arbiters serve the snoop, WbGo, memory read, memory write, grant and end streams, so the
transactions of many lines overlap. A transaction ends, and wakes the next transaction of the line,
only when it has the CompAck and the write response of every write it issued. Its end writes its
directory entry, and the successor is woken in the cycle in which the directory accepts that write,
so the successor's lookup sees it. A reserved entry always writes its way as free, and the
transaction that waits for the way writes its own entry only after that.

The 64 line buffers of the tracker are one data buffer with two write ports, for memory read data and
for link data, and two read ports, for grants and for memory writes. Memory read data has no ready,
so it passes a four-beat queue that holds it while the buffer stages writes. Grants and memory writes
are read into short output queues only when the queue has room for the whole line.

The home opens when its directory sweep has ended and every link reports up. When a link is
contained first, the home opens once every link is up or contained and HOLD has passed since the end
of the sweep. A link that is disabled through LINK_ENABLE must therefore be reported up to the home
tracker.

An entry that waits for a snoop answer, a CompAck or WbData from a link that is not contained has a
socket timeout (TO_SNOOP). The wait is counted in steps of 256 cycles against
ceil(TO_SNOOP / 256) + 1 steps and starts again from zero whenever a response or data beat arrives for
the entry, so an entry expires between TO_SNOOP and TO_SNOOP + 512 cycles after its wait began. A
limit of 0 turns the timeout off. On expiry the entry asks for one cycle for the containment of every
link it waits on and reports a TIMEOUT with level 1 (socket), the lowest of those links and its line.
The entry keeps waiting until the link is contained and then completes as for a lost socket.

When a link is contained, the home tracker takes and drops every request, response and data beat that
arrives from it. Its entries, their decisions and the walks see the containment a cycle after the
intake, because the link state reaches every entry. A transaction that still needs a snoop answer, CompAck or WbData from the lost socket
stops waiting for it and is marked failed. A failed read decides at once and sends an error grant,
which gives the requester no state, without waiting for the answers of live sockets. The entry itself
still waits for those answers, so that their data lands and the line stays blocked, and dirty data
that reaches it before or after the error grant goes to memory. Its end writes the directory entry
back as its lookup read it. Answers of live sockets therefore clear no sharer bit, and the lost socket
stays in the entry for the clean-up walk. A read whose grant has already left for the lost requester
is not failed. It stops waiting for the CompAck and records the grant, because the requester may have
written the line, and the clean-up walk then poisons it if the requester was made the owner. A read
that still waits for its memory data has sent no grant, so it fails. A contended RdShared for a line
that a lost socket holds in S is not turned into RdUnique, so it is granted S without a snoop of the
lost socket. A way whose entry names a lost sharer is not chosen as a victim, and the transaction
looks up again.

A back-invalidation that is under way when a sharer's link is contained fails in the same way. It
ends once the live sharers have answered, writes any dirty data to memory and leaves the victim's
entry as it was, so the way is not freed and the lost socket's copy stays covered by the entry. The
transaction that waited for the way then looks the directory up again for a way only. It keeps its
snoops, answers, data and grant, and it writes its own entry into the new way at its end, which it
reaches only after the new way is held.

Each contained link has its own HOLD counter, started when the link is contained. When HOLD has
passed, the clean-up walk (``kmr_home_walk``) reads every set of the slice through the walk port of
the directory, which takes it in turn with the lookups. For the first valid way of a set that names a
lost link, the walk starts a clean-up in a reserved entry. The clean-up joins the tail of its line's
chain like a request, so it waits only for the transactions of the line that arrived before it, and
when its turn comes it looks the line up and removes every lost link from the entry. When a lost
socket owned the line, the clean-up writes two poisoned beats to memory, reports the line as lost and
frees the way, and the line stays blocked behind it until the write response. While the walk waits
for a reserved entry, no new back-invalidation takes one. The walk runs one clean-up at a time and
reads the set again when it has ended, until no way of the set names a lost link of the pass. When
the last set is done, CLEANUP_DONE (``m_cleanup_done``) is set for every link of the pass. A link
whose HOLD passes during a pass is cleaned by the next pass.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - clean-up walk
     - cost
   * - set without a way to clean
     - 8 cycles, the seven-cycle directory latency and the issue, and one more when a lookup goes
       first
   * - pass over the 4,096 sets, not counting the waits for clean-ups
     - at most 12 cycles per set and per clean-up, about 33,000 cycles in all (8.0 to 8.2 cycles per
       set measured under traffic)
   * - wait for one clean-up
     - the time until a reserved entry is free, bounded by one back-invalidation, then until the
       transactions queued before it on its line have ended, then its own lookup and poisoned write

The walk therefore ends under constant traffic, because a clean-up waits only for transactions that
arrived before it, each of which ends within the socket timeout of the live sockets it waits on.

Remote tracker, writeback buffer and snoop handler
==================================================

Every escalated request takes a remote tracker entry in its slice, for a line of another home and
for a line of this socket alike. A slice has 48 entries, each bound to the LTT request entry that it
serves. The entry sends RdShared, or RdUnique for a ReadUnique or a ReadShared with requests queued
behind it, with SRC_TAG ``{slice, entry}``. Every LTT request entry counts the requests queued behind
it. A request that is chained counts toward its predecessor, or, when the predecessor is a home
snoop, toward the request that the snoop found nearest ahead of itself in the chain, which the snoop
keeps for that purpose. It counts until it ends, or until that request ends. The engine reads the
op from the count when the remote side takes the escalation, tells the remote side at once of a
request chained behind it afterwards, and tells it of any other change of the op one entry per
cycle. The remote side keeps the op in the tracker entry, and a RdShared whose entry holds RdUnique
when the message is first offered toward the link or the loopback is offered as RdUnique. A
line of home socket h goes to link k with ``(socket + k + 1) mod 4 = h``, and a line of this socket
goes to link 3, the slice's loopback to its own home tracker, so the home tracker sees its own
socket's requests as ordinary link messages. The two Data beats are passed on to the LTT as a grant
with the state and error of their data header, in the order they arrive, and land in the buffer of
the LTT entry, which fills the core once its invalidations are answered. After the core's CompAck
the entry sends CompAck to the home, with TAG set to the SRC_TAG of the Data, and is freed.

The remote side keeps a queue of unsent entries for each of links 0 to 2 and the loopback, deep
enough for every tracker and writeback buffer entry, so an escalation is taken as soon as a tracker
entry is free and a WriteBack line as soon as a writeback buffer entry is free. From there the
WriteBacks and reads of a home move into an eight-message queue of that home. Posted Evicts are
taken in every cycle into a second eight-message queue of their home, and an Evict that finds its
home's Evict queue full is dropped, which the home tolerates as a last copy that left without an
Evict. The Evicts of a home without REQ credit, such as one whose link retrains, therefore never
hold back those of another home. Each home has its own REQ stream out of the slice, through a
two-entry buffer, and the link switch carries the stream of slice s and link k on its input 3s + k,
so a link without REQ credit holds back only its own requests. The head of a home's Evict queue
leaves ahead of the head of its other queue, unless that head is already offered, and an offered
message stays offered until it is taken. Requests for one line keep their order, and a read never
passes an earlier WriteBack or Evict of its line. An Evict may pass a WriteBack or read of another
line to the same home. The queues of unsent entries of a home are cleared while its link is down.

The writeback buffer takes dirty lines from core WriteBacks and from evictions when the line leaves
the socket. It has 32 entries and a line buffer of its own with one line per entry. Beat 0 of a line
allocates an entry and queues WriteBack with SRC_TAG ``{slice, entry}``, and beat 1 follows into the
same entry. The entry holds the data until WbGo, whose TAG names it, and then sends WbData with TAG set
to the SRC_TAG of the WbGo. The CAM stage of the lookup searches the buffer by line, and an entry hits
while its data has neither gone to a snoop nor started toward the home. The buffer registers the
hits and answers in the next cycle, as of the cycle of the search, and the engine takes the answer
into the LTT entry then. A home snoop that hits is answered from the entry. The engine names the
entry, the link and both tags, and the remote side sends SnpRespData with STATE I and marks the
entry cancelled. Its WbData is then a single beat with CANCEL
set and zero data. An entry is freed when the last beat of its WbData leaves the remote side.

WbData and SnpRespData are read from the line buffer one message at a time, so the two beats of a
message leave the remote side back to back. A Data beat or WbGo that names no waiting entry, and a
CompAck from the engine for an entry without a grant, are taken, dropped and reported as a protocol
error.

No input of the remote side reaches one of its outputs in the same cycle, because each side of a
unit boundary has half of the cycle. Data beats enter through a two-entry queue and buffer snoops
through a skid, and both readies are registers. A CompAck is registered and applied in the next cycle, and it is taken only while the
CompAck queue toward the homes has a slot for it then. The writeback buffer is ready for a beat 0
while it has a free entry and no lost-line report waits, and that is also its room signal to the
engine, so a line offered with room is taken. TIMEOUT reports leave from a register, and
``link_down`` is registered, so the remote side acts on a change of a link's state one cycle after
the other units of the slice.

When the link to a home is down, a new escalation for it takes an entry but sends no request, and
every entry still waiting for Data from that home receives the missing beats as an error grant (STATE
I, ERR set, poisoned zero data). Error grants and good Data beats from other homes take turns, so
neither holds the other off. The core's CompAck then frees the entry without a CompAck to the home.
WriteBacks and Evicts for that home are taken and dropped. Writeback buffer entries of that home are
never launched toward it. They are freed, before or after WbGo, and the buffer search ignores them
from the moment the link is contained. An entry whose WbData is being read out is freed once its last
beat has left, and when that beat leaves after the loss the line is dropped like the others. Buffer
snoops that arrive from the down link are taken and dropped. Every dirty line dropped for the lost
home, from a WriteBack taken after the loss or from a freed entry, is reported as lost data (POISON
class, DETAIL 3). An entry whose data went to a snoop is freed without a report, because the line
reached the home with the snoop answer.

A remote tracker entry that waits for Data from a home behind a link, and a writeback buffer entry
that waits for WbGo from such a home, have a request timeout (TO_REQ). Entries bound for the loopback
have none. The wait is counted in steps of 256 cycles as in the home tracker, so an entry expires
between TO_REQ and TO_REQ + 512 cycles after its wait began. A remote tracker entry starts again from
zero with each Data beat. A limit of 0 turns the timeout off. On expiry the entry asks for one cycle
for the containment of its home's link and reports a TIMEOUT with level 2 (request), the link and the
line. The slice passes the home tracker's TIMEOUT and lost-line reports ahead of those of the remote
side. The entry keeps waiting until the link is contained and then completes as described above.

The snoop handler takes snoops from the three links and from the home tracker of its own slice, one at
a time per source, whenever an LTT snoop entry of the line's slice is free. Its lookups have the
highest priority. It snoops the holding cores, or answers from an eviction or the writeback buffer,
updates the snoop filter entries and answers with SnpResp or SnpRespData over the link or directly to
the local home tracker.

Inside a slice the engine, the remote side and the home tracker exchange link messages. On each VC
the sending units are merged by two round-robin arbiters, one toward the link switch and one toward
the loopback, each with its own two-entry buffer, so loopback traffic never waits for a link. The link
switch locks a link for the slice from beat 0 to beat 1 of a DAT message, and the slice has one DAT
stream toward it. The arbiter toward the link switch therefore keeps the whole link side, not only
one link, for the unit that sent beat 0 until that unit sends beat 1 on the same link. Other units
wait meanwhile, and a single beat with CANCEL set opens no pair. A unit that offers anything but the
beat 1 of its open message stalls the link side, so it must send the two beats of a message toward
the link switch back to back. Messages from the link switch
and from the loopback are merged again per receiving unit, each with its own buffer.

.. list-table::
   :header-rows: 1
   :widths: 12 28 30 30

   * - VC
     - sent by
     - received by the remote side
     - received by the home tracker or engine
   * - REQ
     - remote side
     - 
     - home tracker, every request
   * - SNP
     - home tracker
     - 
     - engine, every snoop
   * - RSP
     - remote side, engine, home tracker
     - WbGo
     - home tracker, CompAck and SnpResp
   * - DAT
     - remote side, engine, home tracker
     - Data
     - home tracker, SnpRespData and WbData

Data buffers
============

Each slice has three line buffers, one in each unit that receives data: 96 lines in the engine for
its LTT entries, 64 in the home tracker and 32 in the writeback buffer. A line is two beats, and a
beat is 256 data bits and a poison bit. The engine's and the home tracker's buffers accept two beat
writes and serve two beat reads per cycle, and a read returns its beat two cycles after it is issued.

The writeback buffer takes one beat write and one beat read per cycle. Its 64 beats lie in one
``kmr_ram_1r1w`` array of four fakeregfile_64x64 macros, with the poison bits in flops, and a
register behind the macros returns a beat two cycles after its read is issued, as in the other
buffers. The rest of this section describes the two larger buffers.

A buffer keeps two copies of its beats, one for each read port, and every write goes to both. Each
copy has four single-port banks, selected by the beat number and bit 0 of the line index, so the two
beats of a line never share a bank. A bank holds 48 beats in the engine's buffer and 32 in the home
tracker's. The data bits are placed in fakeram7_64x28 macros, ten per bank, and the poison bits
are kept in flops (``kmr_ram_1r1w``), which are read at the read's row and written at the staged
beat's row, so that the read address does not reach their write decode.

A read has priority over a write on its bank. Writes therefore enter a write staging register of 16
slots in each copy, shared by the four banks, and a bank takes one staged beat in every cycle in which
its copy's read does not use it. A write of a beat that is already staged replaces the staged one, and
a read of a staged beat is served from the staging register. Write ready falls while fewer than two
slots are free, which happens only when writes crowd into one bank that reads keep busy.

Arrays and SRAM macros
======================

Every array of more than 4,096 bits maps to ASAP7 fakeram macros through ``kmr_ram_sp``. The macros
are single-port and have no write mask.

.. list-table::
   :header-rows: 1
   :widths: 22 26 22 30

   * - array
     - organisation
     - macro
     - count
   * - snoop filter
     - 256 rows of one set (20 ways x 44 bits = 880 bits) per bank, 8 banks per cluster and slice
     - fakeram7_256x256, four side by side (144 bits unused)
     - 4 per bank, 512 in total
   * - directory
     - one macro column per way, 2,048 rows of one 37-bit entry, two macros per way (set bit 11)
     - fakeram7_2048x39 (2 bits unused)
     - 32 per slice, 128 in total
   * - replay buffer
     - 256 flits of 432 bits (payload and type)
     - fakeram7_256x256, two side by side
     - 2 per link, 6 in total
   * - data buffer
     - four banks of 96 beats of 256 bits
     - fakeram7_64x256, two per bank
     - 8 per slice, 32 in total

A snoop filter entry is a 27-bit tag, an 8-bit presence vector and a 2-bit socket-level state, with 7
check bits above them (44 bits). A snoop filter way whose state is I is free, and state 3 marks the
broadcast way. A directory entry is a 24-bit tag, a 3-bit sharer vector (bit k for the socket behind
link k), an owned bit and a 2-bit state, with 7 check bits (37 bits). When the owned bit is set,
exactly one sharer bit is set and that socket holds the line in O. State 0 is a free way, 1 a valid
entry and 3 the broadcast way. The request tables, CAMs, tracker state and the REQ and SNP receive
buffers of each link are flops. The RSP receive buffer of a link keeps each flit's messages in one row
of five lanes, each a fakeregfile_64x64, so that one flit writes up to five messages in one cycle.

Configurations
==============

The sizes of every slice are set in ``rtl/include/kmr_defs.vh``, and each width, index and entry field
position is derived from them. The shipped configuration is the default, and it is what ``make synth``
and ``make pnr`` build. A testbench selects the reduced configuration with the define ``KMR_SMALL``.
It shrinks the arrays and trackers of every slice so that full trackers, snoop filter evictions and
directory evictions occur within a few hundred requests, and so that the verilated model is several
times smaller.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - size per slice
     - shipped
     - ``KMR_SMALL``
   * - snoop filter sets per cluster
     - 2,048
     - 16
   * - snoop filter ways
     - 20
     - 4
   * - snoop filter banks per cluster
     - 8
     - 8
   * - snoop filter tag and entry with check bits
     - 27 and 44 bits
     - 34 and 51 bits
   * - directory sets
     - 4,096
     - 32
   * - directory ways
     - 16
     - 4
   * - directory tag and entry with check bits
     - 24 and 37 bits
     - 31 and 44 bits
   * - home tracker entries, of which kept for back-invalidations
     - 64, 4
     - 16, 4
   * - remote tracker entries
     - 48
     - 12
   * - writeback buffer entries
     - 32
     - 8
   * - LTT request, snoop (snoop handler) and eviction entries
     - 64, 16, 16
     - 16, 4, 4
   * - line buffers of the engine, home tracker and writeback buffer
     - 96, 64, 32
     - 24, 16, 8
   * - REQ credits of each cluster port
     - 64
     - 16

The set hash of both arrays is the XOR of three set-wide groups of the line address above the slice
bits, and the tag holds the remaining address bits (the home bits excepted for the directory). Tag,
set and slice therefore give the line back at either size. The message fields keep their widths (REQID,
SNPID, the link TAG and its entry field), and an index narrower than its field is zero-extended into
it. The request table of a cluster port keeps its 64 entries at both sizes, because it is indexed by
the 6-bit REQID, which the cluster may choose freely among its outstanding requests. Only the REQ
credits are reduced. Link credits, the replay buffer, the scrubber and the timeouts are the same in
both configurations. In the reduced configuration every array of a slice holds 4,096 bits or fewer,
so the RAM wrappers keep it in flops.

Link layer
==========

The transmitter keeps one queue per VC from the link crossbar and a credit counter per VC from the
partner's cumulative counts. Each cycle it builds one flit: a NAK when one is due, a flit from the
replay buffer while a replay runs, a DATA flit when a DAT beat and its credit are ready (adding up to
two REQ, SNP or RSP messages), a CTRL flit of up to five messages, or an IDLE flit. Sequenced flits
are written into the replay buffer before they are sent. SEQ comes from the replay buffer index, and
ACK, the four credit counts and the CRC are filled in as the flit leaves. The CRC is an XOR tree over
480 bits, which is split over two pipeline stages if timing needs it.

The receiver checks CRC and sequence number, takes ACK and credits from every good flit, unpacks the
slots of accepted flits into the VC receive buffers (32 REQ, 32 SNP and 64 RSP messages, 64 DAT beats)
and counts the slots freed when the bridge takes messages. It also runs the NAK and replay-timeout
logic, the retrain request and the initialization handshake.

With an 8-cycle PHY latency each way, a NAK round trip costs under 32 flit times. With one flit in
1,000 corrupted this loses about 3% of the link's throughput, against the limit of 5%. A data flit
carries two message slots and a control flit five, so reads in both directions, each needing its
request, a two-beat Data and a CompAck, fit in 0.5 lines per cycle per direction.

Memory adapter
==============

Each AXI port serves the home trackers of two slices (slice bit 0 equal to the port number). Reads and
writes have separate round-robin arbiters over the two slices, and the AXI ID is ``{slice, entry}``,
so the response is routed back by its ID without a table. Write data is read from the home tracker's
line buffer and read data is written into it. Poison travels per beat in RUSER and WUSER.

RREADY and BREADY are low during ``rst`` and high from the first cycle after it, so responses always
sink out of reset. The AXI valids are gated with ``rst``, because their registers still hold the
state from before the reset in its first cycle.

RAS unit
========

The RAS unit holds the registers of Kenmare-SCB Interface, section Registers. It takes one-cycle error
events from the slices, the ports, the links and the memory adapter, with their source fields, and
keeps the per-class logs, the interrupt status and the containment state. The timeout limits are
checked for their order when written. Each class carries a count of its events per cycle through two
register stages of adders, sums over groups of eight sources (four for SF_CE and SF_UE) and then the
class total, so every event is counted and the log sees it two cycles after it happened. The event of
the lowest-numbered source becomes the first if the log is empty. The memory adapter passes its counts
once per cycle and drops none.

A source can report several events of a class in one cycle. Each cluster of a slice reports the
number of snoop filter ways in error in one set read, and the directory the number of its entries,
with the set or line of the lowest-numbered way among them. A slice reports the number of its
protocol errors in the cycle, one for each check that found one, and registers the sum. The checks
are listed below. A class can therefore carry up to 320 events in a cycle (SF_CE or SF_UE with every
way of every cluster in error), and the event counts are 9 bits wide.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - unit
     - protocol checks, each counted on its own
   * - engine
     - a RSP up message with a bad opcode, slice or answer, and a home snoop with a bad opcode
   * - remote side
     - a Data beat that no tracker entry expects, a CompAck without a filled entry, an escalation
       for an active entry, a WbGo that no writeback waits for, and a snoop of a writeback that is
       not waiting
   * - home tracker
     - a bad request, a bad answer and a bad Data beat at the ingress, an overflow of the read data,
       grant data or write queue, an answer that its entry does not expect and data that its entry
       does not expect, an entry that is not in use included

The events reach the RAS unit through ``kmr_top_events``, which merges the sources of each class and
fills in their LOG_INFO fields. The classes with sources of several kinds take them in this order.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - class
     - sources, lowest-numbered first
   * - TIMEOUT
     - slices 0 to 3, each with its level and the core or link waited for
   * - POISON
     - the memory adapter, beats from the clusters taken by slices 0 to 3, beats from the links taken
       by slices 0 to 3, then data lost in slices 0 to 3
   * - CONTAIN
     - links 0 to 2, then core k of cluster c as source ``3 + 8c + k``

A poisoned beat from a link is reported by the unit of the slice that takes it. The remote side
reports poisoned Data and the home tracker poisoned SnpRespData and WbData, each with the link and the
line of the transaction that receives the beat. Beats of the home's own clusters, which come over the loopback link, were reported where they
entered the socket and are not reported again. The slice passes both units' beats of a cycle as one
source with a count of up to two.

A slice asks for a core to be contained with a one-cycle request, and the RAS unit sets and holds the
core's CONTAIN_CORE bit from the next cycle until ``rst``. The register leaves the unit as
``contain_core_mask``. ``kmr_top_events`` makes one CONTAIN event (DETAIL 0) for each core when its
bit rises, so a core asked for twice is logged once, and cores contained in the same cycle are all
counted. A link that a slice's timeout contains is marked BY_TIMEOUT in CONTAIN_LINK.

INJECT.ARM is given only to the slice named by SLICE, and the other fields go to every slice. The
arrays inject once for each rising edge of their ARM input, so that input is held low for the cycle
after an injection is reported, even when software writes ARM again in the cycle of the report. Such
a write then arms the next injection.

Flow control and deadlock
=========================

Every internal interface is valid and ready. Every channel of a cluster port and every VC of a link
has its own queue from the slices, so no channel waits behind another. The argument for each channel
follows.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - channel
     - why it always drains
   * - link RSP
     - WbGo, CompAck and SnpResp each name an entry that was allocated before the request or
       snoop that it answers was sent, and taking the message needs no further resource.
   * - link DAT
     - Data lands in the buffer of its LTT request entry, SnpRespData and WbData in the buffer of their
       home tracker entry. A memory write is issued from that buffer after the beat has been taken.
   * - link SNP
     - A snoop needs an LTT snoop entry, a lookup slot above every request, waits only for local-only
       operations, which finish with cluster SNP credits and sinking RSP and DAT, and answers on RSP or
       DAT. It never waits for a request, a tracker entry or another socket. The Evicts, WriteBacks
       and reads from a kept line that go ahead of it need only a Comp or WbGo on RSP down, the
       core's WbData, and a way or a fill from the bridge's own buffer. A read that finds no way
       parks, which the snoop passes.
   * - link REQ
     - A home transaction needs a home tracker entry, a directory way, a reserved entry when a victim
       must be back-invalidated, snoops (which drain), memory and the CompAck (which drains). Every
       one of these is released without any further request making progress. A read parked for a way
       waits for the reads ahead of it in its set's queue and for the transactions that hold ways of
       the set, each of which writes the directory when it ends. An Evict only updates the directory.
   * - cluster REQ
     - Requests wait in the request table for an LTT entry, a way, an eviction entry, a remote tracker
       entry or a writeback buffer entry. Each is released by operations that complete through the
       other channels, and parked requests never block snoops.
   * - cluster SNP
     - The cluster returns SNP credits without waiting on its own requests, and a core answers
       without waiting on its own requests.
   * - cluster RSP up, DAT up
     - Every answer, CompAck and WbData has an entry and a line buffer waiting for it, and the bridge
       returns the credit when it takes the transfer.
   * - cluster RSP down, DAT down
     - The cluster accepts every completion and fill and returns the credits on its own.

The reserved resources are the four home tracker entries per slice for directory back-invalidations,
the 16 LTT snoop entries and 16 eviction entries per slice, which requests cannot take, and the
writeback buffer, which remote tracker entries do not share. An eviction that holds the socket's last
copy of a dirty line and waits for a writeback buffer entry is not local-only, so a home snoop never
waits behind it.

Design decisions
================

The rules below close the cases found when the architecture was reviewed. They are specified in
Kenmare-SCB Interface.

* The home keeps a line blocked until the write response of every memory write it issued for the line,
  as well as the CompAck, so memory is never read before an earlier write has completed.
* A core WriteBack is local-only from WbGo until its data arrives, so a home snoop in that window
  waits and takes the data from the LTT entry's buffer. Once the data has arrived the WriteBack no
  longer waits on writeback buffer room: a home snoop takes the line from the LTT entry's buffer, or
  from the engine's outgoing WriteBack queue, where the line is then dropped. The engine offers a line
  to the remote side only while a writeback buffer entry is free, so an offer never waits on a home.
* A request parked for a way is not local-only, and home snoops pass it. Two sockets that each wait
  for ways in a set that the other's pending snoops would free therefore cannot block each other.
* A set has at most one broadcast way with a count of lost lines, released only by a broadcast snoop
  that finds a lost line or a WriteBack that brings one. An Evict of an untracked line broadcasts
  instead of releasing the way, so a stale Evict cannot uncover a line that is still cached.
* After a reset, the home tracker opens only when every link has come up or been disabled, or else
  HOLD after the sweep. A bridge reset alone therefore grants none of its lines until the other
  sockets have invalidated their copies. The lost dirty lines cannot be found, so the home memory of
  that socket is undefined until software rewrites it.
* The home answers RdShared with O, invalidating the other sockets, when another request for the line
  waits at the home, and a socket sends RdUnique for a ReadShared that has requests queued behind it.
  A burst of requests on one line then visits each socket once.

Completion bound
================

The bound of 4,000 cycles for a request with no injected faults is set by the worst line under
contention. It is computed from two figures: a local hand-off, the time from the end of one request in
a socket's chain to the end of the next, and a socket visit, the time the home takes to move the line
from one socket to the next. The environment assumed is that of Kenmare-SCB Interface, section
Performance.

.. list-table::
   :header-rows: 1
   :widths: 60 12 12

   * - local hand-off step
     - intra-cluster
     - cross-cluster
   * - CompAck ingress and routing to the slice
     - 2
     - 2
   * - CompAck taken, release of the successor decided early, snoop pick and port egress
     - 3
     - 3
   * - core answers, data to the requester (inside the cluster or up to the bridge)
     - 6
     - 5
   * - beat 1, ingress, routing and fill of two beats
     - 
     - 5
   * - requester CompAck
     - 2
     - 2
   * - two cycles of arbitration against other traffic
     - 2
     - 2
   * - total, at most
     - 15
     - 19

The table holds when the successor has been decided early, before the CompAck reaches the slice (see
Hazard CAM and transaction table). Its lookup starts when the read ahead has the data or grant for
its completion and takes about 10 cycles (CAM read and early wake 2, retry and issue 2, pipeline 6).
The CompAck arrives about 8 cycles after that point (fill of two beats 3, port egress 1, the core's
CompAck 2, ingress and routing 2), so the decision is ready at the CompAck or up to 2 cycles after
it, which then adds to the second row. The engine's own testbench measures 18 cycles for a
cross-cluster hand-off at the slice's ports, where the port's cycles are left out. A successor that
was chained only after the CompAck of the read ahead is woken when that read ends and takes the old
path of about 31 cycles: CompAck to the read's end 3, wake and retry 2, the wait for the CompAck's
snoop filter write 3, pipeline 6 and snoop 3, and the 14 cycles from the core's answer to the
CompAck. A new request of the line that arrives during a hand-off is chained by a lookup that skips
the same-set hold (see Snoop filter update path), so it does not delay the early lookup of the
successor.

A ReadUnique that must also invalidate other holders sends its invalidations together with the snoop
that fetches the data, so it needs no extra round trip. When the holder has sent Evict after its
CompAck, its answer without the line comes back within the same 4 cycles as a forward, and the request
is then filled from the line that the read before it kept (see Hazard CAM and transaction table). The
fill from the bridge takes the place of the forward and never needs the home. The read before it
has usually ended when the answer arrives, about 4 cycles after its CompAck. When its CompAck write
waits in the event queue, or an escalated read waits to pass its CompAck on to the home, the request
waits for the read's end and then fills from the kept line, so the hand-off grows by the cycles that
the read is held open past the answer. The case can occur once in each of the 8 socket visits on the
path of the last request, and the bound of 3,704 cycles below leaves 296 cycles to the limit, so it
holds while each such hand-off takes no more than 37 cycles longer than a local hand-off. A full
update queue in the read's cluster or a held ACK channel can hold the read open longer than that.

In the four-socket test all_cores_one_line, 467 of the 480 local hand-offs took 16 to 22 cycles from
CompAck to CompAck at the cluster ports, up to 3 cycles more than the table, and 13 took 28 to 31. No
socket visit had more than one of the slower hand-offs, which came third to fifth after the grant. In
the four-socket test store_loop_one_line, where every core stores again as soon as it has answered
the snoop that took its copy, one visit of 116 had two of them. A hand-off is therefore taken as 22
cycles, and two hand-offs in each visit as 31. In the engine test
handoff_loop, where every core asks for the line again as soon as it is snooped, all 255 hand-offs
take 18 cycles at the slice's ports.

.. list-table::
   :header-rows: 1
   :widths: 72 12

   * - socket visit step
     - cycles
   * - home transaction start, directory read, snoop sent
     - 8
   * - link to the previous owner (2 + 8 + 2)
     - 12
   * - snoop lookup at the previous owner
     - 10
   * - core snoop round trip there
     - 8
   * - SnpRespData back to the home, two data flits
     - 13
   * - Data to the next socket, two data flits
     - 13
   * - fill at the next socket, core CompAck, remote tracker
     - 14
   * - CompAck to the home
     - 12
   * - home end and start of the next transaction
     - 2
   * - total, when the memory write response is already back
     - 92

The memory write of the previous owner's dirty data starts when the SnpRespData reaches the home, 51
cycles into the visit. With a 60-cycle write response the line stays blocked until cycle 111, and the
next transaction starts at cycle 113. A visit is therefore taken as 115 cycles. The first visit of an
uncached line reads memory instead of snooping and is shorter, and so is a visit to the home's own
socket.

Every request on the line is served either by a visit (its grant) or by a hand-off inside its
socket, whether or not the holder before it keeps its copy. A visit ends at the home snoop of the
next socket's transaction, and every read of the visited socket that was looked up before that
snoop and that the socket can serve alone is served in the visit, including reads queued behind
the Evict or WriteBack of a core that gave the line up as soon as it had it (section Hazard CAM
and transaction table). At the home socket, where each core's WriteBack or Evict would otherwise
send the line home or leave no holder, the kept line carries the line from one read to the next. A socket escalates at most one request
per line at a time, so at most three other sockets' requests are ahead of it at the home. A request
that escalates itself therefore waits for at most four visits. A request chained behind its socket's
RdShared that was granted S must escalate again, and waits for at most three visits before that
RdShared, the RdShared itself, three more visits and its own, which is eight. With 128 requests in
all, the last request waits for at most ``8 x 115 + 104 x 22 + 16 x 31 = 920 + 2,288 + 496 = 3,704``
cycles, against the limit of 4,000.

The worst mix found for a single burst is this. All 128 cores request one line that no core holds. In
socket A, 32 cores send ReadShared, and in each of sockets B, C and D one core sends ReadShared and 31
send ReadUnique. If every RdShared were simply answered with S or O, A would be granted O and serve
its 31 other reads, B, C and D would each be granted S because A's copies are clean, and each would
need a second visit for its ReadUniques. That is 7 visits and 121 hand-offs,
``7 x 115 + 107 x 22 + 14 x 31 = 805 + 2,354 + 434 = 3,593`` cycles, and 3,838 cycles at 150 cycles a
visit.

With the two rules of the last design decision, the home grants O to B, C and D because other requests
wait, and each socket's chain is served in one visit. The mix then takes 4 visits and 124 hand-offs,
``4 x 115 + 116 x 22 + 8 x 31 = 460 + 2,552 + 248 = 3,260`` cycles, and 3,400 cycles at 150 cycles a
visit. The rules do not remove the eight-visit case, which needs the requests of a socket to arrive
just after its RdShared has left while no other request waits at the home. Its margin of 296 cycles
rests on the visit and hand-off figures above, and the rule of at most two slower hand-offs per visit
is measured, not derived. The bound also takes every hand-off as one read after another, with no
Evict or WriteBack between them. A home snoop waits for an Evict or WriteBack only when a read was
chained behind it. In the eight-visit case the requests of a socket are all queued before its
grant, because they arrive just after its RdShared has left, and a core sends its Evict or
WriteBack only after its own fill. Every Evict and WriteBack of the socket is therefore chained
behind all of its reads, no home snoop waits for one, and the 3,704 cycles hold. Where cores ask
again after giving the line up, as in a store loop, each Evict or WriteBack that lies between two
reads ahead of a home snoop adds one chain step of about 15 cycles to the visit. Those reads are
served in the visit instead of escalating again, and the bound for such loops is measured, not
derived. The system test that puts all 128 cores on
one line measures and reports the worst completion time, and so does the test in which the readers of
a line of the home socket send Evict after every CompAck while the other sockets keep requests for the
line at the home.
