# Kenmare-SCB

Kenmare-SCB is the coherence bridge of one socket in a four-socket, 32-core server processor. It keeps
the socket's four clusters of eight cores coherent with each other and with the other three sockets,
through a snoop filter per cluster, a sparse directory for the lines this socket homes, home and
remote trackers, three CRC-protected socket links and two AXI4 memory ports. The RTL is Verilog-2005
on one 533 MHz clock, and the testbench is SystemVerilog with a C reference model over DPI, run in
Verilator 5.052.

The block is not complete. Every unit of the top level `kmr_top` exists, passes lint and elaboration
and passes its own tests, except the tests listed in `dv/known_failures`. Four `kmr_top` instances run
coherent traffic end to end in the four-socket system testbench, with assertions on, at the shipped
configuration (`dv/sys/four_socket_full`) and at a reduced configuration (`dv/sys/four_socket`, define
`KMR_SMALL`), and both run in `make test`. The idle intra-cluster forward and the directed cases and
races listed as passing below pass there. A core gives up a line when it sends Evict and answers a
later snoop of it as a miss, and the engine serves a read whose forward or snoop data meets such a
core from the holders left or the home. The features and checks still missing, and every test that
fails, are listed under Known issues.

```
             cluster 0..3 (REQ, SNP, RSP, DAT, credited)
                 |        |        |        |
            +---------+---------+---------+---------+
            | port 0  | port 1  | port 2  | port 3  |   kmr_port
            +---------+---------+---------+---------+
                 |  requests by slice hash, outputs arbitrated per channel
   +-------------+-------------+-------------+-------------+
   | slice 0     | slice 1     | slice 2     | slice 3     |
   |  hazard CAM, lookup pipeline over 4 snoop filters      |   kmr_sf_lookup, kmr_set_array
   |  decision, transaction table, snoop entries            |   kmr_engine
   |  home tracker, directory                               |   kmr_home, kmr_dir
   |  remote tracker, writeback buffer, request queues      |   kmr_remote
   |  line buffers of the engine, home and writeback buffer |   kmr_dbuf x3, kmr_slice
   +-------------+-------------+-------------+-------------+
          |                                       |
   +--------------+                        +-------------+
   | link switch  |  kmr_link_switch       | memory      |  kmr_mem
   +--------------+                        | adapter     |
     |    |    |                           +-------------+
  +----++----++----+                         |        |
  |link||link||link|  kmr_link x3          AXI4 0   AXI4 1
  +----++----++----+
     |    |    |                            RAS unit, APB4, irq   kmr_ras
   PHY  PHY  PHY
```

## Contents

| folder | what it holds |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one module per file, with `rtl/kmr_*.f` file lists (one per build) and `rtl/include/kmr_defs.vh` |
| `rtl/macros/` | simulation models of the ASAP7 SRAM macros, which synthesis treats as black boxes |
| `dv/` | unit testbenches (`dv/unit/`), bound assertion checkers (`dv/checkers/`), the C reference model (`dv/ref/`), system models (`dv/models/`), test inputs (`dv/tests/cases/`) and the mutant table (`dv/mutants/`) |
| `doc/` | `interface.rst` (ports, messages, registers and races), `architecture.rst`, `design_review.rst`, `model_checking.rst`, `verification.rst` |
| `model/` | Murphi models of the protocol and of the slice pipeline |
| `formal/` | SymbiYosys proofs |
| `syn/` | synthesis and layout configuration for the OpenROAD flow with ASAP7 |
| `sw/kmr_regs.h` | register header for software |

## Features built and tested

| unit | module | what is built |
| --- | --- | --- |
| configuration | `rtl/include/kmr_defs.vh` | every size of the bridge in one place, with widths, entry fields and set hashes derived from the counts; the shipped configuration by default and a reduced one for testbenches under the define `KMR_SMALL` (sizes in Kenmare-SCB Architecture, section Configurations) |
| common library | `kmr_fifo`, `kmr_credit_tx`, `kmr_credit_rx`, `kmr_rr_arb`, `kmr_secded_enc`, `kmr_secded_dec`, `kmr_crc32`, `kmr_crc32_pipe`, `kmr_ram_sp`, `kmr_ram_1r1w` | FIFOs, credit counters, round-robin arbiter, SECDED, zlib-compatible CRC-32, RAM wrappers that map arrays over 4,096 bits to ASAP7 macros |
| cluster port (x4) | `kmr_port` | six credited channels, 64-entry request table, routing to slices without head-of-line blocking, a one-entry skid on each slice channel, an RSP up queue per slice, per-channel arbitration of the slices, snoops held behind older RSP down messages to the same core, snoops to a contained core dropped and its waiting fills sent as error fills from the first cycle of its CONTAIN_CORE bit, protocol error detection that counts every error |
| lookup path (x4) | `kmr_sf_lookup` | hazard CAM, one lookup per cycle over the four clusters' snoop filter sets, SECDED correction, tag compare, victim choice that refuses lines with active operations, update path with a 12-write queue per cluster that holds lookups of sets with pending writes, every issue hold registered a cycle ahead (a request's first lookup that only chains is issued past that hold and the same-set hold), broadcast way with a count of lost lines, scrubber, the link-down walk that offers the ways of a lost home's lines, error injection through INJECT |
| snoop filter and directory storage | `kmr_set_array` | banked set-associative array with per-entry SECDED, staged whole-set writes, initialization sweep |
| engine (x4) | `kmr_engine` | transaction table of 64 request, 16 snoop and 16 eviction entries, the decision for ReadShared, ReadUnique, WriteBack and Evict (intra-cluster forward, cross-cluster read, invalidations before any forward or E/M grant, dataless grant, escalation), snoop filter evictions with back-invalidation, clean-victim Evict (none while another cluster may hold the line uncovered) and dirty-victim writeback, broadcast snooping of sets with a broadcast or uncorrectable way, parking oldest first per set that gives up the hazard CAM entry, home snoops with chaining and answers, the core timeout TO_CORE and contained cores, whose made-up answers carry data only when the snoop round began with them as the line's last holder, invalidation of a lost home's lines after link down and error fills for every new request to a lost home, a read's line kept for the request chained behind it when the hand-off target has evicted, and for a line of this home also filling a read that finds no holder, or kept dirty from a core's WriteBack for the read chained behind it, Evicts, WriteBacks and reads chained ahead of a home snoop served before it, the early wake of a read chained behind one that owes only its CompAck, port egress, 96 line buffers, a one-entry skid per port on REQ, RSP up and DAT up, so that the readies toward the ports are registers |
| home tracker (x4) | `kmr_home` | 64 entries with 4 kept for directory back-invalidations, home CAM with one chain per line, directory lookup and update, snoops to remote sockets and own clusters, memory reads and writes, line blocked until CompAck and write responses, opening after reset, TO_SNOOP timeout, error completions for a lost socket that leave the directory entry as read, the directory clean-up walk after HOLD with at most 12 cycles per set besides clean-ups, POISON of another socket's SnpRespData or WbData reported with the line of the home entry, 64 line buffers |
| directory (x4) | `kmr_dir` | per-way directory slice with lookup, victim choice, correction, broadcast-way recovery, walk and scrub ports of their own, and up to four injected errors kept until an access reports them, whose ways are read before they are written again |
| remote side (x4) | `kmr_remote` | 48 remote tracker entries, 32-line writeback buffer answering home snoops, posted Evicts in a queue of eight per home (an Evict for a full queue is dropped, which the home treats as a copy that left without Evict), one request queue per home, TO_REQ timeout, lost-line reports for a lost home |
| slice (x4) | `kmr_slice` | engine, remote side and home tracker, with the routing of their link streams and the loopback that serves this socket's own lines |
| data buffer | `kmr_dbuf` | line buffers with per-beat poison, two writes and two reads per cycle, size set per instance |
| link layer (x3) | `kmr_link` | four credited virtual channels, five-slot control flits and data flits with two slots, CRC-32, 8-bit sequence numbers, 256-flit go-back-N replay buffer, NAK and replay timeout (a NAK withdrawn when its episode ends before it leaves, a NAK outside the replay window ignored), cumulative acknowledgement and credits in every flit, initialization handshake, retrain after eight replays without progress, link down and containment |
| link switch | `kmr_link_switch` | a skid per slice stream (`kmr_skid` in its registered form), per-link and per-VC arbitration of the four slices, a request queue per link and slice |
| memory adapter | `kmr_mem` | two AXI4 256-bit master ports, two-beat bursts, poison on RUSER and WUSER, error events |
| RAS unit | `kmr_ras` | APB4 register port with its response gated by a registered access flag, per-class error logs, interrupt, timeout configuration with the nesting check, CONTAIN_CORE mask, INJECT per slice; `sw/kmr_regs.h` is checked by the test `ras/header` |
| top level | `kmr_top` | the units above, the error event merge that counts every event of a class (TIMEOUT and POISON from the slices, ports and links included, every way in error of one set read and every protocol check of a slice, POISON from a cluster or a link with the line of the receiving transaction, DIR_CE and DIR_UE each with its own line), link containment after the initialization limit or a slice's timeout, core containment from the slices' TO_CORE, ports idle in reset |

## Measured results

Every figure comes from the make target named beside it, at the seed in the test list.

| figure | target | result | make target |
| --- | --- | --- | --- |
| link throughput loss with one flit in 1,000 corrupted | at most 5% | 3.14% and 3.40% (two directions) | `make test UNITS=link` (test corrupt) |
| request throughput loss on four bridges with corrupted flits on every link, reduced configuration | at most 5% | 0.63% (0.8371 against 0.8424 requests per cycle, 476 of 894,216 flits corrupted, 36 of them second data beats) | `make test UNITS=four_socket` (test link_errors) |
| share of each link direction's sent flits lost and replayed, and request throughput loss against the same operations run clean, on four bridges with corrupted flits on every link, reduced configuration | at most 5% each | worst direction 3.94% (62 of 1,572 flits, pair 5 direction 0), requests 1.71% | `make test UNITS=four_socket` (test link_error_links) |
| link data rate, both directions, with messages in the free slots | 0.5 lines per cycle | 0.500 lines per cycle | `make test UNITS=link` (test dat_rate) |
| memory adapter line rate per port | 0.5 read and 0.5 write lines per cycle | 0.500 and 0.500 | `make test UNITS=mem` (test rate) |
| data buffer beats per cycle, 96, 64 and 32 lines | 2 writes and 2 reads | 1.9991, 1.9996 and 2.0000 writes, 2.000 reads | `make test UNITS=dbuf` (test rate) |
| snoop filter array lookups per cycle | 1 | 1.000 | `make test UNITS=set_array` (test rate) |
| lookups per cycle of one slice, conflict-free random requests with updates | 0.9 | 0.939 | `make test UNITS=engine_lookup` (test rate) |
| lookups per cycle of one slice, conflict-free forwarded reads and Evicts offered as the four cluster ports offer them | 0.9 | 0.971 | `make test UNITS=engine` (test rate) |
| cross-cluster hand-off, CompAck to CompAck at the slice's ports, every core storing to one line in a loop of eight stores | at most 25 cycles, and every store within 4,000 | 18 cycles for all 255 hand-offs, slowest store 568 cycles | `make test UNITS=engine` (test handoff_loop) |
| reads queued before a home snoop that the snoop passes, and the slowest read, when every core of one slice loops ReadUnique and then at once Evict or WriteBack on a line of this home while the testbench's home keeps other sockets' requests queued | none passed, every read within 4,000 cycles | none of 256 to 289 reads passed in each of seven runs, slowest read 884 cycles; on the RTL before the engine served these requests ahead of the snoop, visit_late, visit_late_2 and visit_alone failed with 21, 17 and 9 reads passed. The same stimulus through the slice and four-socket testbenches (home_store_loop) met the bound on that RTL too, so the misses of 4,100 to 5,600 cycles that were reported for it were not reproduced here | `make test UNITS=engine` (tests visit, visit_2, visit_late, visit_late_2, visit_alone, visit_clean, visit_clean_2) |
| slowest store and local hand-offs (CompAck to CompAck at the ports of one socket) when all 128 cores store four times each to one line in a loop, once for a line of each home, reduced configuration | every store within 4,000 cycles | slowest store 3,496 cycles of 2,048 on the `.ci/run` of commit f89686f (3,516 on that of commit d699f9a, where 1,846 of the 1,932 local hand-offs took 16 to 22 cycles and 86 took 28 to 31, in 29 socket visits per home, with two of them in one visit of the line homed at socket 3) | `make test UNITS=four_socket` (test store_loop_one_line) |
| slowest ReadUnique when every core of the home socket takes one of its lines with ReadUnique and gives it up by Evict or WriteBack as soon as it has sent CompAck, asking again when that is answered, while each other socket keeps a request for the line at the home, for 10,000 cycles | every request within 4,000 cycles | reduced configuration 1,838 and 1,850 cycles, shipped configuration 1,613 cycles, on the `.ci/run` of commit f89686f (1,907, 1,899 and 1,336 on the RTL before the engine served the requests queued before a home snoop); at the reduced size the slowest ReadUnique was sent with 31 others of its socket outstanding, all of which were filled during its wait | `make test UNITS=four_socket` (tests home_store_loop, home_store_loop_2), `make test UNITS=four_socket_full` (test home_store_loop) |
| hand-off to a target that had sent Evict (CompAck to CompAck at the ports of socket 0) while two cores per cluster take a line and evict it at once and 24 cores store in pairs to 12 lines of the same slice, alone, with the other sockets keeping requests for the line, and with the pairs across clusters, reduced configuration | the completion bound assumes at most 59 cycles (22 plus 37), and every request within 4,000 cycles | longest 47, 58 and 48 cycles (mean 28.1, 28.8 and 27.4) at 0.40, 0.41 and 0.35 RSP up messages per cycle on the slice; slowest request 414, 865 and 892 cycles | `make test UNITS=four_socket` (tests handoff_event_load, handoff_event_load_remote, handoff_event_load_cross) |
| slowest ReadUnique of the same home store loop at one slice, with the link side playing the other three sockets and answering in 2 to 4 cycles, for 10,000 cycles | every request within 4,000 cycles | reduced configuration 2,362 and 2,421 cycles, and 2,638 with messages of the link side taking 26 to 28 cycles and memory 10 to 60; shipped configuration 1,842 cycles. The cores of the home socket received about 1.2 fills for each grant to another socket (149 fills and 121 grants at seed 50) | `make test UNITS="slice_small slice"` (tests home_store_loop, home_store_loop_2, home_store_loop_far) |
| request on the slice's port to forwarded snoop, idle intra-cluster forward | 14 cycles from the cluster port, of which the port takes about 3 | 8 cycles at the slice | `make test UNITS=engine` (test latency) |
| request accepted at the cluster port to forwarded snoop issued, idle intra-cluster forward through `kmr_top` | at most 14 cycles | 12 cycles | `make test UNITS=two_socket` (test intra_cluster_forward) |
| request accepted at the cluster port to forwarded snoop issued, idle intra-cluster forward on each of four sockets, reduced configuration | at most 14 cycles | 11, 12, 11 and 12 cycles | `make test UNITS=four_socket` (test intra_cluster_forward) |
| snoop filter lookups per cycle at each cluster port of `kmr_top`, shipped configuration, conflict-free forwarded reads and Evicts on every port | at least 0.9 | 0.748 to 0.788 on the 16 ports, missed, see Known issues | `make test UNITS=four_socket_full` (test lookup_rate) |
| idle cross-cluster read and idle remote miss on every socket, reduced configuration, memory reads of 20 cycles and an 8-cycle PHY | for reference | snoop 11 cycles after the request and first fill beat after 22 (cross-cluster); first fill beat after 128 cycles on all 12 socket-to-home pairs (remote miss), measured on commit d20d8f7 (127 on older RTL; main at 1ef0562 was not measured) | `make test UNITS=four_socket` (test idle_latency) |
| remote line rate with every remote tracker in use, reduced configuration (48 trackers per socket) | 1.3 lines per cycle for 192 trackers | 0.338 lines per cycle on the remote side's final RTL of this landing | `make test UNITS=four_socket` (test remote_line_rate) |
| remote line rate with every remote tracker in use, shipped configuration (192 trackers per socket) | 1.3 lines per cycle | 1.203 lines per cycle (4,811 fills in 4,000 cycles) on the `.ci/run` of commit f89686f, and 1.018 on the RTL of commit 1ef0562 | `make test UNITS=four_socket_full` (test remote_line_rate) |
| requests looked up per cycle at SCRUB 1 with a request offered every cycle, one slice | scrub reads take at most one slot in 16 | 0.890, against 0.944 with scrubbing off; one directory pass in 8,241 cycles | `make test UNITS="engine_lookup home"` (tests scrub_starve) |
| link switch transfers per cycle | 1 | 1.000 | `make test UNITS=link_switch` (test rate) |
| RTL lines and branches hit, after the exclusions of `dv/coverage_exclusions`, and cover points hit, unit suites and the four-socket short list | 90% of lines and of branches, every cover point | 99.9% of lines (5,344 of 5,348) and 99.7% of branches (1,803 of 1,808). 156 of 160 cover points were hit, every race class and error class among them, and the four missed ones fail the target (see Known issues). 361 of the 364 tests passed and 3 are listed known failures. Commit dbb15ff, with the exclusions of f722831 | `make coverage` |
| link-down walk of one slice's snoop filters, quiet, under traffic, with a second link lost during the pass, with every way of 120 sets and of one to three clusters of 40 more lost under traffic, and the same quiet with a broadcast way kept in one cluster of each such set | within 4,096 + 2M + 32K cycles (13,142, 13,496, 16,172, 30,530 and 29,808 for the ways and copies held) | 3,682, 6,039, 9,425, 25,409 and 20,716 cycles | `make test UNITS=engine_lookup` (tests walk, walk_traffic, walk_two, walk_full, walk_bcast) |
| worst setup slack after synthesis at 1,876 ps, slow corner, with half the cycle on each side of a unit boundary and 75 ps of setup uncertainty | 0 or more | kmr_mem +513.4 ps, kmr_link +394.1 ps, kmr_link_switch +350.7 ps, kmr_ras +135.0 ps, kmr_dir +120.3 ps, kmr_remote +106.5 ps, kmr_home +92.3 ps, kmr_sf_update +76.9 ps, kmr_set_array +41.3 ps, kmr_dbuf +31.4 ps, kmr_port +23.7 ps; missed by kmr_sf_lookup -332.0 ps (commit e8ed6f4), kmr_engine -4,538.1 ps (commit e90457e) and kmr_slice -8,210.1 ps (see Known issues). The other units were run on their own branch's RTL during this or the previous landing, before the merges of the later changes listed under Known issues; kmr_mem, kmr_link, kmr_ras and kmr_set_array on earlier landings' RTL, kmr_dir on its RTL with the fix of review row D5, and kmr_home on its RTL with the broadcast way in the way queue and the protocol check of idle entries | `make synth UNIT=<unit>` |
| cells after synthesis, same runs | the update path of one slice at most 40,000 | kmr_sf_update 48,695 (missed; 44,659 before its merge was registered for timing, and 38,298 under the earlier port budgets of 0.2 of the cycle), kmr_dbuf 90,768 (80 macros), kmr_link_switch 63,384 (3 macros), kmr_home 268,904 (112 macros), kmr_remote 112,574 (4 macros), kmr_dir 30,398 (32 macros), kmr_link 56,396 (24 macros), kmr_set_array 69,941 (32 macros), kmr_mem 18,674 (4 macros), kmr_ras 11,195, kmr_port 79,971, kmr_sf_lookup 433,152 (128 macros, commit e8ed6f4), kmr_engine 1,198,069 (208 macros, on the RTL before the registered readies; the run on e90457e has no count), kmr_slice 1,525,553 (324 macros) | `make synth UNIT=<unit>` |

Hold slack after synthesis is with ideal clocks and no wires, so it is not reported here.

The 4,000-cycle completion bound is
checked in every four-socket test and missed in one of them, random_alias (see Known issues). On the
`.ci/run` of commit f89686f the slowest request of all_cores_one_line took 3,040 cycles, of
one_line_mixed 3,074, of store_loop_one_line 3,496, of writeback_loop_one_line (every core stores and
writes the line back at once) 3,024, of home_line_evict_chain (16 readers of a line homed at the
socket, whose holders evict at once, with every other socket keeping a request for it) 1,450 and of
wb_full_home_snoops (a slice's writeback buffer full of another home's lines while that home snoops
lines being written back) 688, all measured with `make test UNITS=four_socket`.

The reduced four-socket build was measured outside `make test` with the commands of `dv/bin/run`
(one conversion job, one compile job) under `/usr/bin/time -v`, on the 8-core development machine at a
load of 18 to 30 from other work. `--threads 2` gave no gain and, from the same seed, a different run
(1,364 against 1,355 fills in remote_line_rate), so the testbench depends on evaluation order and the
builds stay single-threaded.

| build | conversion | compile | peak memory of one process | simulated speed |
| --- | --- | --- | --- | --- |
| four sockets, reduced configuration, one thread | 138 s | 1,412 s (one job) | 0.49 GB conversion, 3.81 GB compile | 147 cycles per CPU-second, 139 per wall-second (remote_line_rate) |
| the same with `--threads 2` | 145 s | 1,292 s (one job) | 0.49 GB, 3.81 GB | 97 cycles per CPU-second, 114 per wall-second |
| four sockets, shipped configuration | 174 s | 977 s (four jobs) | 3.49 GB on an earlier build of the same structure | about 56 cycles per CPU-second in the race tests |

The main initial block of a system testbench becomes one C++ function of about 25 MB, because
Verilator inlines every task it calls, so `dv/bin/run` compiles that one file at -O0. The slice
testbench's block, about 15 MB, is compiled at -O0 for the same reason.

### Layout

`make pnr` takes one unit at a time through the stock OpenROAD flow with ASAP7, from the single
configuration `syn/config.mk` and the single constraint file `syn/constraint.sdc`, at 1,876 ps with
separate minimum and maximum delays on every port. Each side of a unit boundary takes half the cycle,
an output guarantees 37.5 ps of hold to its neighbour, and `rst` must arrive within a quarter of the
cycle, because every port is gated by it in the first reset cycle. The units run are those of
`PNR_UNITS` in `syn/syn.mk`. `make netlist` then simulates each unit's routed netlist in Icarus
Verilog 13 with the ASAP7 cell models from X, holding valid and ready inputs low and payload inputs at
X, and fails if a control output is X in the last reset cycle or in the 32 cycles after it. The
control outputs are listed in each testbench in `dv/netlist`.

| unit | cells, macros | core | routed, router DRC | setup WC, BC | hold WC, BC | run time, peak memory | netlist from X | make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| kmr_ras | 12,130, none | 70 um square, 44% | every net, 0 | +22.6 ps, +187.6 ps | +7.4 ps, +8.4 ps | 43 min, 4.5 GB | passes | `make pnr UNIT=kmr_ras` and `make netlist UNIT=kmr_ras` at commit 8a6cd97 |
| kmr_mem | 18,674 and 4 after synthesis | 105 um square, 46% | not routed | +3.1 ps at WC on global routing | repaired on global routing | 75 min until stopped, over 8.4 GB | passes on the synthesized netlist | `make pnr UNIT=kmr_mem` at commit 8a6cd97, `make netlist UNIT=kmr_mem` after `make synth UNIT=kmr_mem` |

Cells are counted after layout without fillers and tap cells. Run times are wall times on the shared
8-core machine, and the peak memory is that of detailed routing, the largest step. The router keeps
every worker of a checkerboard batch in memory until the batch ends, so its memory follows the core
area more than the thread count. The detailed routing of kmr_mem was killed twice by the kernel when
the machine ran out of memory, at 7.6 GB in its first iteration and at 8.4 GB in its second, so its
layout has not completed.

The other units were not taken through the flow. kmr_dir (30,398 cells and 32 macros after synthesis)
is the next below 40,000 cells and was not run for lack of time. kmr_dbuf, kmr_link_switch,
kmr_home, kmr_remote, kmr_link, kmr_set_array, kmr_port, kmr_sf_update, kmr_sf_lookup, kmr_engine and
kmr_slice are over 40,000 cells and need reduced sizes, which are not chosen, and kmr_top has not
been synthesized.

## Running

The test command is `make ci`, which `.ci/run` calls on a clean checkout after installing its Debian
packages. It runs the first five targets below and ends with a line `N passed, M failed`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every `rtl/kmr_*.f` build |
| `make elab` | Yosys reads every build and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit test in `dv/unit/*/tests` and the four-socket system tests in `dv/sys/four_socket` (reduced configuration) and `dv/sys/four_socket_full` (shipped configuration), on fixed seeds, from random initial state, with assertions on; `make test UNITS="link port"` runs a subset |
| `make formal` | the SymbiYosys proofs in `formal/` and the equivalence proofs of the waived mutants |
| `make mutants` | the rows of `dv/mutants/mutants.tsv` for the units in `dv/mutants/enabled` |
| `make coverage` | not part of `make ci`: builds every unit testbench and the reduced four-socket system again with Verilator line and user coverage in `build/coverage`, runs the unit tests and the four-socket tests listed in `dv/sys/four_socket/coverage_tests`, and fails when less than 90% of the RTL lines or branches are hit, a cover point is missed or a test fails (Kenmare-SCB Verification, section Coverage); `make coverage UNITS=link` runs one testbench |

Outside CI: `make test UNITS=two_socket` runs the two-socket system testbench, `dv/testbugs/run t001`
and `dv/testbugs/run t002` run the deliberate test bugs of `dv/testbugs`, `make model` runs
the Murphi models in `model/` with rumur, `make synth`
and `make pnr` run the OpenROAD flow (see `syn/`), and `make netlist` runs the reset check of the
gate netlists (see Layout under Measured results).

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, rumur and the OpenROAD
flow scripts with the ASAP7 platform. Tests that call zlib over DPI need `zlib1g-dev`.

## Known issues

Each line is a missing feature, a missed or unmeasured target, a failing or weakened check, or a
weakness found while the units were built.

| issue | reason |
| --- | --- |
| the completion bound is not derived for store loops in which cores give the line up at once | a home snoop now waits for an Evict or WriteBack ahead of it when a read was chained behind that Evict or WriteBack, and each such step adds about 15 cycles to the visit. A single burst has no such step, so its bound of 3,704 cycles stands, but for loops the bound rests on the measured runs (Kenmare-SCB Architecture, section Completion bound). In the reduced four-socket writeback_loop_one_line, where every core stores and writes back at once, the slowest request took 3,066 cycles on commit 04388be (3,076 on main before the change) |
| the eviction race that the message model found for the home socket's kept line has no engine test | an eviction that takes dirty data gives up the kept line, so that a read chained behind it cannot fill from an older clean copy; reaching it in the slice needs a request that parks and enters the CAM again behind the eviction while the kept line is held, which the engine testbench cannot yet set up |
| a dirty kept line can hold an LTT request entry until the line is used again | a WriteBack of a line of this home keeps its dirty line when a request is chained behind it, and when that request does not take the line (a contained core's request or a cancelled WriteBack), the line stays in its request entry until a read or home snoop of the line takes it |
| a four-socket system build takes about 20 minutes | conversion takes 2 to 6 minutes and the C++ compile 13 to 24 minutes on a loaded machine, and at about 140 (reduced) or 56 (shipped) simulated cycles per CPU-second a race sweep takes several minutes and the shipped-size ones up to 16; `--threads 2` was slower and not reproducible (see Measured results) |
| one four-socket test of each size fails | on the `.ci/run` of commit f89686f, 95 of the 96 reduced-size tests passed, among them every race, case, lone-reset, link, timeout, containment, poison, error-count, walk and array error test, all_cores_one_line, one_line_mixed, store_loop_one_line, writeback_loop_one_line, home_store_loop and the three handoff_event_load tests; random_alias misses the 4,000-cycle bound. At the shipped size intra_cluster_forward, random_hot64, race_forward_m_vs_home, home_store_loop and remote_line_rate pass and lookup_rate misses its target. Each failure is listed in `dv/known_failures` |
| four-socket random_alias misses the completion bound | not a hang: at the reduced configuration (seed 302) every line of the aliasing set is homed at socket 2 slice 1 and falls in one 4-way directory set. The home ends one transaction of the set per 48.5 cycles. Each remote read holds its way for 176 to 203 cycles on average from its directory result to its end (a hit about 140 until its grant, which waits for snoop answers from other sockets, and 63 more for the CompAck), the four ways are held 94% of the time, and a way passes to its next holder 12 cycles on average after the end write. The home's 12 request entries are all in use in 94% of the cycles, so a request takes 365 cycles on average from leaving its socket to a home tracker entry, and then waits 260 behind the transactions of its line. The home ended 4,237 transactions of the set for the 16,384 requests, the others being served inside the requesting socket, and requests wait 2,065 cycles on average at their port for a transaction table entry. With the check of the bound switched off, the 16,384 requests took 2,698 cycles on average and at most 6,873, and 1,022 took over 4,000. The first (socket 3 cluster 0 core 4, line 80bdca0017, 4,277 cycles) spent 1,960 at its port, 1,519 behind its socket's earlier requests of the line and 601 waiting for a home tracker entry. A hand-over without the 12 cycles would raise the set's rate by about 6% and more home tracker entries would only move the wait from the links into the table, so the test's load (16 requests per port on 8 lines of one directory set) is beyond what the bound allows. These figures come from `make test UNITS=four_socket` (test random_alias) on a copy of commit 62ec789 with trace prints added and the check of the bound switched off |
| a few hand-offs on one line still take about 30 cycles | a read that owes only its requester's CompAck wakes the request chained behind it, which looks up at once and decides with the CompAck's pending write applied, and a new request that only chains no longer delays that lookup (Kenmare-SCB Architecture, section Completion bound). In all_cores_one_line 457 of the 480 local hand-offs take 16 to 22 cycles at the cluster ports and 23 take 28 to 31, never more than one in a socket visit, third to fifth after the grant; why those are slower was not analysed. In the four-socket store loop store_loop_one_line one visit with the line homed at socket 3 had two of them, and the slowest store of the loop took 3,538 cycles. The completion bound counts two such hand-offs per visit (3,704 cycles) from these measurements, not from a derivation |
| the slice testbench draws its stimulus from `+verilator+seed`, not from `+seed` | its main initial block uses fork and disable fork, so Verilator gives it its own random generator, which `$urandom(seed)` does not reseed; `dv/bin/run` passes the same value to both, so runs repeat. A snoop filter eviction now sends no Evict while its line misses a broadcast or lost way in any cluster, after seeds 39 and 48 of random_bcast (now test lines, with seed 4) showed an Evict reaching its home while a core of a cluster with a lost entry held the line; random_bcast passes on seeds 1 to 60 |
| a contained core's late DAT up beats are dropped only while their operation is open | DAT up beats carry no core, so a beat that comes after its operation has ended can land in a reused entry. The engine tests contain_late_data and contain_late_wb and the four-socket test contained_late_beats see only that such beats are taken and their credits returned, because Kenmare-SCB Interface leaves a beat after the end of its operation undefined |
| the link-down walk leaves the lines that only a broadcast way's count covers | their addresses are not known, so no snoop can reach them, and a core may keep such a line of the lost home until it evicts it, as Kenmare-SCB Interface (section Link down) states |
| the walk bound with many lost ways is measured only against the engine stand-in of the lookup testbench | the bound assumes that a walk entry of the engine lasts no more than about 32 cycles, so that the 16 eviction entries take an offer with each record; in the tests walk_full and walk_bcast the stand-in takes only the lowest cluster's offer, as the engine does. At the system level the four-socket test lost_home_walk (sets with every way held and a broadcast way) ends its walk 354 cycles after the link goes down, against its bound of 4,652 |
| the stale read seen once under another random order of grants was not reproduced | the engine testbench can no longer reach that order; grant rates 30, 49, 51 and 70 pass, and so do about 300 runs of the slice tests random_snoop and random_snoop_hot at grant rates 30 to 70 at both sizes |
| a broadcast snoop could overtake an Evict's Comp and free the count of a lost dirty line | fixed in the cluster port, which holds a snoop behind an older RSP down message to the same core (port test rsp_order), and modelled in the slice testbench |
| a snoop answer from I counts as an Evict miss when the port holds an Evict of that core for any line | the port keeps one flag per core, not per line, because a line compare against every request table entry would be needed, so a core that answers from I while it has an Evict of another line outstanding is not reported as a protocol error (Kenmare-SCB Interface, section Snoops and answers). After such a miss the read repeats its lookup under the usual rules, so in a set with a broadcast way it may snoop all eight cores of a cluster again |
| a read was once filled from memory while another cluster's core held the line in M after an error lost a way between its broadcast snoop and its repeated lookup | the repeated lookup suppressed any second broadcast; each request now records the clusters it has snooped whole, and a cluster that shows only a broadcast way in a repeated lookup is snooped whole again (engine tests and reduced slice tests pass, random_bcast across seeds 1 to 12 except 4) |
| a repeated lookup that straddles the end of a home snoop of its line is repeated again, but no test reaches that path | a new request whose search meets the snoop in the hazard CAM is chained behind it, and the snoop leaves the CAM only once its event writes are queued, held at issue or staged, so a later read sees them (engine tests straddle_unique and straddle_shared, a request at every cycle offset across the snoop's end). A request that is not on its first lookup has no such cover, so it is flagged when a home snoop of its line ends during its lookup and then repeats its lookup instead of deciding. Reaching that window needs a parked request to leave the CAM just after the snoop's decision while the end arbiter is stalled, which no test does |
| the slice testbench reaches the snoop filter macros by hierarchical name to count lost lines, and runs each test on one seed | its link side now sends requests, WriteBacks, Evicts and snoop answers of the other three sockets, but random WriteBacks from them are covered only by the 40 directed rounds of peer_wb_snoop |
| the inclusion check fires only in the two-socket test bug run | test bug t002 (`dv/testbugs`, one presence-bit update dropped, applied to a copy) fails two_socket/case_pair_second_core_shared on the inclusion check at cycle 4,343, with nothing before it; its compile was finished by hand after `dv/testbugs/run` reached the 3,600 s compile limit on a loaded machine. Test bug t001 on four_socket_full/race_forward_m_vs_home is caught by the reference model first |
| the slice mutant rows run at the reduced size only | m031 to m033 name the reduced slice test random (`slice_small`), which kills all three: m031 fails at cycle 0 on a lost-line report, m032 on `a_home_dat` of `kmr_slice_chk` and m033 on `kmr_slice_out_chk`. The shipped-size slice build was not used for them, because each row rebuilds a whole slice |
| mutants m024 and m034 are waived as equivalent, and row m027 has left the table | m024 is proved by a SymbiYosys induction at depth 3 on a copy of `kmr_remote_wb` to which `dv/bin/mutant apply` has applied the row, against a model of the unmutated register, assuming the engine's stream rule (formal/mutants/m024.sby), which the engine checker asserts in simulation; m034 is proved by Yosys equivalence of every register and output (formal/mutants/m034.ys). Both proofs stop with an error when their row no longer matches its line. `make formal` runs them in `make ci`. The line of m027 in `kmr_remote_tracker.v` is gone, because its width is now derived from the entry count (INDEX_W), so the row, its waiver and its proof were removed; the same fault on the new line was proved equivalent by hand (7,608 of 7,608 equivalence cells) |
| `kmr_sf_lookup` misses 533 MHz by 332.0 ps at the slow corner, on paths that end at its readies or start at its direct port | `make synth UNIT=kmr_sf_lookup` on commit e8ed6f4 gave -332.0 ps with 433,152 cells and 128 macros, and +189.0 ps from register to register. The issue decision now starts from flops (the same-set hold and the hold for event queue writes are registered a cycle ahead), so no input and no set compare reaches the issue decision or an SRAM address, and the chaining lookup's AND-OR of registered CAM matches is within the register to register figure. The failing paths are the direct write's set and cluster to `s_upd_ready` (-332.0 ps), because a direct write waits only for lookups of its own set, the same inputs through that ready into the update queue's pick (-96.9 ps), and the offered snoop to `s_req_ready` (-169.4 ps), because snoops go first. From registers, the link-down walk's check that a set waiting for a later read is due (a subtraction of times in `kmr_sf_lookup_walk`) reaches `s_req_ready` (-101.4 ps) and `s_snp_ready` (-36.0 ps) through the walk's valid. Since commit 72a18fe that due flag is registered a cycle ahead, which has not been synthesized. Making them registers would change the contract of the direct port that the lookup testbench's model checks, and inside kmr_engine the direct port is driven from the event queue's registers. On the RTL before this change (commit 1ef0562) the same target gave -566.2 ps and 430,815 cells, with the direct write's set reaching the readies and the SRAM addresses through the issue decision |
| `kmr_engine` and `kmr_slice` miss 533 MHz by about 4.5 and 8 ns, and `kmr_top` has not been through `make synth` | synthesized module by module (`syn/config.mk`), `make synth UNIT=kmr_engine` on the RTL of commit e90457e gave a worst setup slack of -4,538.1 ps at the slow corner in 182 minutes on a loaded machine. Its timing step was stopped, to free memory on the shared machine, after the worst setup paths at the slow corner had been written, so that run has no cell count and no figures for the fast corner or by kind of path. The worst path is 57 logic levels long. It runs from an RSP up valid (`s_cl_rsp_valid`, half the cycle given to the input) through the skid and the RSP up arbiter of `kmr_engine_upstream`, the event path (`kmr_ltt_event`) and the end logic (`kmr_ltt_end`) of the transaction table into the chain state of the entries (`m_lead_valid`), and every one of the 20 worst endpoints lies on it. The readies toward the cluster ports are now registers (a skid per port on REQ, RSP up and DAT up), and the event writes no longer reach the lookup issue, whose holds are registered a cycle ahead, so the paths of the previous run no longer exist. That run (-5,964.9 ps) went from the made-up message register through the event path and the same-cycle set check of the event write to the issue decision and a snoop filter macro address, and from the RSP up and CONTAIN_CORE inputs to `s_cl_req_ready` (-5,940.3 ps). The path from an RSP up message through the event and end logic to the entry state is left, and it is longer than the cycle. kmr_slice gave -8,210.1 ps in 119 minutes at 8.75 GB on older engine RTL and was not run again. The transaction table is therefore not pipelined for 533 MHz. The Yosys elaboration of kmr_top alone takes about 11.5 GB, so it was not run on the shared machine |
| the kept line's later release is not timed and is tested only by one case | Kenmare-SCB Design Review row D7: a kept line was given up while a read still expected to fill from it, so a new request could reuse its buffer and the read fill its requester with another line's data (engine test contain_kept failed with line 1's data). A kept line that is given up is now freed a cycle later and only when no request entry records it as the source of its fill, which applies also when a home snoop takes the line or dirty data passes. The fix came after the `.ci/run` of this landing and was checked with the engine (all pass), reduced slice (41 of 41) and reduced four-socket suites (75 of 76 with link_error_links run on its present measure, random_alias as before); its in-use logic feeds the free decision combinationally and was not synthesized, and the test relies on the entry allocation reusing the freed entry |
| a request decided early whose forwarding target has sent Evict waits for the read ahead to end | Kenmare-SCB Design Review rows D6 and D8 are fixed. A repeated lookup taken after the CompAck of the read ahead reads that CompAck's write from the array instead of applying it again, so it does not forward from a core that has evicted, and the engine test contain_early_evict, which failed with an error fill of a clean line before that fix, passes. A request whose target answers as evicting while the read ahead is still open waits for that read to end and fills from the line that it keeps instead of escalating. The engine test handoff_early_evict, which failed with a second escalation of the line before that fix, passes with a hand-off of 32 cycles from CompAck to CompAck at the slice's ports while the ACK channel toward the home is held for 24 cycles, which keeps the escalated read ahead open. Such a hand-off still grows by every cycle that the read ahead is held open by its own CompAck write in the event queue or by its CompAck toward the home, and the completion bound allows it at most 37 cycles more than a local hand-off in each visit (Kenmare-SCB Architecture, section Completion bound), which the design does not enforce. The four-socket tests all_cores_one_line, one_line_mixed and race_forward_vs_evict passed on the RTL of that fix and were not run again after the end rule changed. The four-socket tests handoff_event_load, handoff_event_load_remote and handoff_event_load_cross load one slice with event writes up to its saturation (about 0.4 RSP up messages per cycle) and measure such hand-offs at 47, 58 and 48 cycles, and one run outside the list (seed 448 with +remote) had one of 60 cycles, one over the 59 that the bound allows |
| a home snoop can wait a few cycles for an unrelated request | a home snoop records the entries ahead of it at its decision without masking an entry that ends in the same cycle, so when that entry is allocated at once to a request of another line, the snoop also waits for that request's decision. Found by reading the transaction table while debugging the hang of engine test random_1014, not tested |
| the top-level lookup rate misses 0.9 | the shipped four-socket test lookup_rate gives 0.748 to 0.788 lookups per cycle on the 16 ports (0.508 to 0.566 before the end rule changed). An operation now ends once its own event writes have left the transaction table's event write queue, instead of waiting for an empty queue, and one slice makes 0.971 lookups per cycle for its four ports (engine test rate). The limit is now the RSP up path: a port moves 0.721 to 0.741 RSP up messages per cycle and has no RSP up credit in 17 to 51% of cycles, because every forwarded read brings two RSP up messages and each slice takes one per cycle for the four ports. Meeting the target probably needs more RSP up credits than the interface's 16 or a second RSP event per cycle in the slice. This is the third attempt at the target. The figure was measured before the parking fix of Kenmare-SCB Design Review row D12, which the test's conflict-free traffic does not reach |
| some checks were not run on this landing's final RTL | the `.ci/run` ran on commit f89686f. Two RTL changes came after it: the registered due flag of the link-down walk (`kmr_sf_lookup_walk`) and the retry of a wait-snoop decision whose snoop ends in the same cycle (`kmr_ltt_entry`). On the final RTL the engine, engine_lookup, slice_small and slice suites passed (195 of 195), and so did 17 reduced four-socket tests (intra_cluster_forward, random_hot64, all_cores_one_line, one_line_mixed, store_loop_one_line, writeback_loop_one_line, home_store_loop, home_store_loop_2, home_line_evict_chain, race_forward_m_vs_home, race_home_snoop_vs_sf_evict, retrain_fail_shared_owned, link_retrain_resume, lost_home_walk, lost_home_upgrade_walk, lost_home_upgrade_random and upgrade_timeout_walk); `make lint` (30 of 30) and `make elab` (15 of 15) passed on it, and the rest of the four-socket suites, formal and mutants were not rerun on it. `make model` passed on commit 3caa177. The two-socket suite was not run in this landing. `make synth` ran only on the branch RTL named with each figure, kmr_slice not at all |
| while an injected directory error is unread, each directory write takes two cycles | every write is compared with the kept errors first; at most four unread errors are kept |
| kmr_sf_update is over its cell limit | it meets 533 MHz (+76.9 ps) since its merge is registered (read set and merge terms, then apply) and its pending-write and room checks are registered a cycle ahead, but the register stage adds about 3,000 flops (48,695 cells against 40,000). A queue of 10 writes instead of 12 gives 44,696 cells but lowers the engine_lookup rate to 0.828. This is the second attempt at the limit; the best figure under `syn/constraint.sdc` that also meets timing is 48,695 |
| some files are longer than the 600-line split guideline | `kmr_ltt.v` (1,259 lines, of which about 110 are logic and the rest its ports, the wires between its parts and the connections of its 96 entries), `kmr_ltt_entry.v` (1,002, mostly ports), `kmr_engine.v` (792), `kmr_home.v` (741), `kmr_slice.v` (711), `kmr_engine_decide.v` (704), `kmr_sf_update_queue.v` (695), `kmr_home_entry.v` (654) and `kmr_remote_wb.v` (626). The transaction table and its entry were split along their functions into `kmr_ltt_decision`, `kmr_ltt_rsp`, `kmr_ltt_issue`, `kmr_ltt_end`, `kmr_ltt_streams`, `kmr_ltt_entry_round`, `kmr_ltt_entry_finish` and `kmr_ltt_entry_timeout`, each proved equivalent to the file before it with Yosys at the reduced configuration, and grew again with this landing's later changes |
| a duplicate search before landing (`duplicates --change`) found repeated code | folded so far: the at-most-two-bits function (`kmr_at_most_two`), the credit accounting of two port checkers (`kmr_port_up_chk`), the register port driver of the top_ras testbench (`kmr_apb_driver`), the timeout block of the remote tracker and writeback buffer (`kmr_remote_timeout`), the line of a directory entry from its tag and set (`rtl/include/kmr_dir_line.vh`), the per-entry containment OR of the transaction table and the home table (`kmr_or_merge`), the skid of the cluster port and the link switch buffer (`kmr_skid`, proved equal to the old buffer with SymbiYosys), the race sweeps of `tb_four_socket.sv` (one table, `race_plan`), the race counter's snoop answers, set-up sequences of `tb_home.sv` and `tb_slice.sv`, and the four-socket file lists (`tb_four_socket.f`). The RAS testbench keeps an APB driver of its own, because it holds PSEL between back-to-back transfers and resets the block in mid-transfer. Still repeated are blocks of the same shape in the transaction table and home tracker files and the port list of kmr_top in `kmr_sys_bridge` and in the AXI and APB models. The search of this landing (`duplicates --change --base 4b8af84`, 14 pairs, 13 by shape alone, 6 of those marked boilerplate) finds the 20-line set-up that the engine tests contain_early_evict and handoff_early_evict share in `tb_engine.sv`, and short blocks of one shape (a registered select, a property of the CAM proof and its checker), which were left as they are |
| a set whose free way or near-empty entry takes a double error can broadcast until reset | such a way is within two bits of the broadcast pattern and is taken as a lost broadcast way with the count 255 |
| a home that takes no request for long gathers the remote side's shared entries | each home has its own queue of eight Evicts, and an Evict for a full queue is dropped (remote tests evict_hold and evict_hold_2, four-socket test evict_retrain), but reads and WriteBacks wait in queues per home that share the remote tracker and writeback buffer entries, so a home that takes no request for long gathers them, which the remote test req_hold avoids by limiting its traffic to the held home |
| a link that holds 32 requests of one slice still stops that link | the link returns its credit when the link switch takes a message |
| the same-set hold spaces lookups of one set that decide at least 7 cycles apart | lookups of a set with a pending write wait for it, which the rate test shows costs 0.026 of the cycles at random addresses; a request's first lookup that only chains is issued past the hold |
| `kmr_home` has 268,904 cells after synthesis | far above the 40,000 cells at which `make pnr` must use reduced sizes, which are not yet chosen |
| the message model is checked with at most two operations in flight for two cores per cluster | races of three requests, such as two clusters and a remote socket on one line, are reached only with one core per cluster |
| `make model` can fail on a loaded machine | with the kept line of the home socket the message model has 2,888,341 states, and its verifier passes the 300 s limit of `make model` under a heavy load (1,841 s on two threads at a load of 17 to 24, run outside `make model`). On commit 3caa177, at a load of about 12, `make model` passed with the message model at 2,888,341 states in 228 s and the pipeline model at 700,425 states in 57 s |
| the link proof `make formal` (kmr_link_deliver) is bounded at depth 34 | it leaves out initialization, retrain, the SNP, RSP and DAT channels, backpressure and the real CRC, which the link testbench covers in simulation |
| the link test replay_limit reaches 255 unacknowledged flits only by rewriting ACK on the wire | the link credits let a real partner leave at most 192 flits unacknowledged |
| a link direction that stalls after an error shows only in the requests per cycle of all cores | link_error_links judges each direction by the share of its sent flits that are lost and replayed, and a stall in which the link sends nothing costs that share nothing. Each direction's flits delivered per cycle are reported against the clean phases but not checked, because they follow the traffic that the protocol puts on the link. With corruption switched off in a copy of the test, the phases that are normally corrupted still delivered up to 5.24% fewer flits per cycle on some direction than the clean ones (18 seeds). The replayed share varies with the number of flits corrupted in a run, and its worst direction was 2.77% to 4.64% on seven seeds |
| LINK_REPLAY counts every dropped flit, so its count depends on load | the receiver raises one event for each flit dropped for a bad CRC or an unexpected sequence number, and a corrupted flit at full load costs about 30 drops in the link test drop_count and about 5 in the four-socket test ras_logs_traffic, so at one corrupted flit in 1,000 on three links the 16-bit COUNT saturates after about 0.7 million cycles unless software clears the log. |
| a request id that the cluster reuses before the slice ends its transaction is held, as the specification allows | a real duplicate of a request already at its slice cannot be detected, and the protocol error carries no address |
| the set array error-injection test reaches the macro models by instance name | it stops compiling if the RAM wrapper picks another macro |
| mutants m003 and m011 are waived | both are argued equivalent from the code, not proved with eqy |
| only kmr_ras has completed `make pnr` | kmr_dir was not run for lack of time, the units over 40,000 cells need reduced sizes that are not chosen, and kmr_top has not been synthesized (see Layout under Measured results) |
| kmr_mem has not completed `make pnr` | its detailed routing on a 105 um core needs more than 8.4 GB, and the kernel killed it twice on the shared 24 GB machine. Setup (+3.1 ps at WC) and hold were met on global routing. A smaller core, at a higher utilization than the 40% of `syn/config.mk`, would need less, and was not tried |
| the REQ and SNP receive buffers of each link are kept in flops | the RAM wrappers keep arrays of 4,096 bits or fewer in flops, unless a caller of `kmr_ram_1r1w` lowers FLOP_BITS. Each of these buffers holds 32 messages of 64 bits in eight banks of four rows, so that one flit can write five messages to one channel, and no macro is that small. The writeback buffer data (four fakeregfile_64x64 per slice) and the RSP receive buffer (five fakeregfile_64x64 per link) are on register-file macros. |
| testbench files of the link layer are not formatted by Verible | the formatter stops on a macro token in `tb_link.sv` |
| the two-socket system testbench is not run by `make test` or CI | it runs only when named, to keep CI short. All 37 of its tests passed on this landing's final RTL (`make test UNITS=two_socket` on an idle machine, about 25 minutes with the build from the compiler cache), among them lone_reset_mid_traffic and retrain_fail_shared_owned, whose CLEANUP_DONE came 91,552 and 86,720 cycles after containment against limits of 148,736 and 145,344, and link_init_limit, which needs the 65,536-cycle initialization limit and a 4,096-set clean-up walk and took about 13 minutes here, against 2,484 s, over the 2,400 s limit of `dv/bin/run`, on a loaded machine before. On a loaded machine it can still reach that limit |
| coverage is not in CI | `make coverage` took 2,322 s (39 minutes) on commit dbb15ff with `RUN_JOBS=3` on the 8-core development machine at a load of about 20 from other work, the four-socket build alone 201 s of conversion and 1,611 s of compile, with the compiler cache of an earlier coverage run. With the whole four-socket suite instead of its short list it would take about 3.5 hours here, because 31 of the 90 tests ran in 1 hour 45 minutes before that run was stopped, and coverage and load together made each test take about twice its processor time. So the target runs the unit suites and the five four-socket tests of `dv/sys/four_socket/coverage_tests`, which together reach every race class and error class at the top level |
| `make coverage` fails on cover points that no test reaches | on commit dbb15ff four cover points are missed: `kmr_hazard_cam_chk.c_head_before_chain` (an eviction's head entry and a request of the same line inserted into the hazard CAM in one cycle while the line has an entry, whose three branch arms in `kmr_hazard_cam.v` are the engine's only misses), `kmr_home_walk_chk.c_clean_waits` (a clean-up walk entry that waits for a free reserved home entry), `kmr_link_switch_vc_chk.c_dropped` (a message offered to a link that is down) and `kmr_sf_lookup_walk_chk.c_later_full` (the link-down walk's queue of sets to visit again full). The other missed branch arms are a TO_SNOOP of zero in `kmr_home.v` and a home line data input held back in `kmr_home_data.v`. No test was written for them yet |
| the line figure of `make coverage` leaves out continuous assignments | Verilator places line points in procedural code and branch points on `if`, `case` and conditional operators, so an `assign` without a conditional operator is not measured, and the RTL has about 2,040 of them |
| system coverage builds take a main program of their own | with `--hierarchical`, the final block of each hierarchical block deletes its model, and the main program of Verilator 5.052's `--main` writes the coverage data after the final blocks, so every four-socket test read freed counters and ended with a segmentation fault and an empty data file. `dv/sys/common/kmr_sys_coverage_main.cpp` writes the data before the final blocks |
| the netlist test of `make pnr` has run on two units only | `make netlist` starts the routed netlist of kmr_ras and the synthesized netlist of kmr_mem from X in Icarus (see Layout under Measured results). No netlist of `kmr_top` exists, so the top-level test on a netlist has not run, and neither has the start from X of the whole bridge |
| a read's line kept for the request chained behind it is not in the pipeline model or the design review table | the message model now explores the fill from the kept line after a forward and after a read through the bridge and finds no error (doc/model_checking.rst); the argument that the copy is current is written in Kenmare-SCB Architecture, section Completion bound |
| no test reaches the exact cycle at which a request counts as queued behind an escalated ReadShared | Kenmare-SCB Interface, section Home and requester protocol, gives 10 cycles from REQ on an idle slice. The moment the message is offered is inside the slice, so the four-socket test escalation_queue_edge checks the two sides that the ports show: a second read 10 cycles before the first Data gives RdUnique, and one fewer than 10 cycles before the flit gives RdShared; the closest RdUnique came 25 to 26 cycles before the flit |
| an escalated ReadShared follows its queue with a delay | each request keeps the nearest request ahead of it in its chain, through home snoops too, and the escalation is sent as RdUnique while any request is queued behind it (engine tests unique_snoop and contain_successor, Kenmare-SCB Design Review row D3). The remote side learns one change of the queue per cycle, so under heavy contention the return from RdUnique to RdShared can come a few cycles late, and a chained request whose lead request ends and is reallocated to the same line between its lookup and its decision would count toward the new entry, which no test reaches |
| a NAK naming a flit beyond ACK+1 inside the window replays from the oldest unacknowledged flit | Kenmare-SCB Interface, section Errors and replay, asks for a replay from the named flit, but a partner that follows the specification always names ACK+1, which the link checker and testbench now assert, so the case cannot come from a conforming partner |
| CI time | the `.ci/run` of commit f89686f on a clean clone with an empty HOME ended "564 passed, 0 failed" in 6,835 s (lint 2,005 s, elab 2,307 s, formal 1,704 s, tests 6,625 s and mutants beside them, with 2 listed known failures) on the 8-core development machine while other work kept its load between 10 and 40, far over the aim of half an hour and close to the two-hour limit; the `.ci/run` of commit d699f9a took 2,894 s with little other load. This landing adds the shipped tests home_store_loop and remote_line_rate and eight reduced tests, whose time was not measured apart |
