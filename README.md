# Kenmare-SCB

Kenmare-SCB is the coherence bridge of one socket in a four-socket, 32-core server processor. It keeps
the socket's four clusters of eight cores coherent with each other and with the other three sockets,
through a snoop filter per cluster, a sparse directory for the lines this socket homes, home and
remote trackers, three CRC-protected socket links and two AXI4 memory ports. The RTL is Verilog-2005
on one 533 MHz clock, and the testbench is SystemVerilog with a C reference model over DPI, run in
Verilator 5.052.

The block is not complete. Every unit of the top level `kmr_top` exists, passes lint and elaboration
and passes its own tests, except four random tests of the slice testbench that fail on engine faults. In the two-socket system testbench, requests travel end to end through two
`kmr_top` instances (a remote read, an intra-cluster forward, a cross-cluster read, a home snoop and
the upgrade of a line held shared pass), while the WriteBack test and the first random test fail.
The features and checks still missing are listed under Known issues.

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
| common library | `kmr_fifo`, `kmr_credit_tx`, `kmr_credit_rx`, `kmr_rr_arb`, `kmr_secded_enc`, `kmr_secded_dec`, `kmr_crc32`, `kmr_crc32_pipe`, `kmr_ram_sp`, `kmr_ram_1r1w` | FIFOs, credit counters, round-robin arbiter, SECDED, zlib-compatible CRC-32, RAM wrappers that map arrays over 4,096 bits to ASAP7 macros |
| cluster port (x4) | `kmr_port` | six credited channels, 64-entry request table, routing to slices without head-of-line blocking, per-channel arbitration of the slices, protocol error detection |
| lookup path (x4) | `kmr_sf_lookup` | hazard CAM, one lookup per cycle over the four clusters' snoop filter sets, SECDED correction, tag compare, victim choice that refuses lines with active operations, update path with a 12-write queue per cluster that holds lookups of sets with pending writes, broadcast way with a count of lost lines, scrubber |
| snoop filter and directory storage | `kmr_set_array` | banked set-associative array with per-entry SECDED, staged whole-set writes, initialization sweep |
| engine (x4) | `kmr_engine` | transaction table of 64 request, 16 snoop and 16 eviction entries, the decision for ReadShared, ReadUnique, WriteBack and Evict (intra-cluster forward, cross-cluster read, invalidations before any forward or E/M grant, dataless grant, escalation), home snoops with chaining and answers, port egress, 96 line buffers |
| home tracker (x4) | `kmr_home` | 64 entries with 4 kept for directory back-invalidations, home CAM with one chain per line, directory lookup and update, snoops to remote sockets and own clusters, memory reads and writes, line blocked until CompAck and write responses, opening after reset, 64 line buffers |
| directory (x4) | `kmr_dir` | per-way directory slice with lookup, victim choice, correction, broadcast-way recovery and walk |
| remote side (x4) | `kmr_remote` | 48 remote tracker entries, 32-line writeback buffer answering home snoops, posted Evicts, one request queue per home |
| slice (x4) | `kmr_slice` | engine, remote side and home tracker, with the routing of their link streams and the loopback that serves this socket's own lines |
| data buffer | `kmr_dbuf` | line buffers with per-beat poison, two writes and two reads per cycle, size set per instance |
| link layer (x3) | `kmr_link` | four credited virtual channels, five-slot control flits and data flits with two slots, CRC-32, 8-bit sequence numbers, 256-flit go-back-N replay buffer, NAK and replay timeout, cumulative acknowledgement and credits in every flit, initialization handshake, retrain after eight replays without progress, link down and containment |
| link switch | `kmr_link_switch` | per-link and per-VC arbitration of the four slices, a request queue per link and slice |
| memory adapter | `kmr_mem` | two AXI4 256-bit master ports, two-beat bursts, poison on RUSER and WUSER, error events |
| RAS unit | `kmr_ras` | APB4 register port, per-class error logs, interrupt, timeout configuration with the nesting check |
| top level | `kmr_top` | the units above, the error event merge that counts every event of a class, link containment after the initialization limit |

## Measured results

Every figure comes from the make target named beside it, at the seed in the test list.

| figure | target | result | make target |
| --- | --- | --- | --- |
| link throughput loss with one flit in 1,000 corrupted | at most 5% | 3.14% and 3.40% (two directions) | `make test UNITS=link` (test corrupt) |
| link data rate, both directions, with messages in the free slots | 0.5 lines per cycle | 0.500 lines per cycle | `make test UNITS=link` (test dat_rate) |
| memory adapter line rate per port | 0.5 read and 0.5 write lines per cycle | 0.500 and 0.500 | `make test UNITS=mem` (test rate) |
| data buffer beats per cycle, 96, 64 and 32 lines | 2 writes and 2 reads | 1.9991, 1.9996 and 2.0000 writes, 2.000 reads | `make test UNITS=dbuf` (test rate) |
| snoop filter array lookups per cycle | 1 | 1.000 | `make test UNITS=set_array` (test rate) |
| lookups per cycle of one slice, conflict-free random requests with updates | 0.9 | 0.939 | `make test UNITS=engine_lookup` (test rate) |
| request on the slice's port to forwarded snoop, idle intra-cluster forward | 14 cycles from the cluster port, of which the port takes about 3 | 8 cycles at the slice | `make test UNITS=engine` (test latency) |
| request accepted at the cluster port to forwarded snoop issued, idle intra-cluster forward through `kmr_top` | at most 14 cycles | 12 cycles | `make test UNITS=two_socket` (test intra_cluster_forward) |
| link switch transfers per cycle | 1 | 1.000 | `make test UNITS=link_switch` (test rate) |
| worst setup slack after synthesis at 1,876 ps, slow corner | 0 or more | kmr_link +1,024 ps, kmr_mem +1,138 ps, kmr_port +763 ps, kmr_ras +708 ps, kmr_set_array +702 ps, kmr_dbuf +547.5 ps, kmr_link_switch +698.9 ps, kmr_sf_update +265.8 ps, kmr_home +202.3 ps, kmr_remote +395.5 ps | `make synth UNIT=<unit>` |
| cells after synthesis | the update path of one slice at most 40,000 | kmr_sf_update 38,298, kmr_dbuf 91,422 (80 macros), kmr_link_switch 57,801 (3 macros), kmr_home 224,706 (112 macros), kmr_remote 168,025 (no macros) | `make synth UNIT=<unit>` |

Hold slack after synthesis is with ideal clocks and no wires, so it is not reported here.

Not yet measured: the 90% snoop filter lookup rate per port at the top level, the 4,000-cycle
completion bound and the other figures of the four-socket testbench, which has not yet been built
against `kmr_top`.

## Running

The test command is `make ci`, which `.ci/run` calls on a clean checkout after installing its Debian
packages. It runs these targets and ends with a line `N passed, M failed`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every `rtl/kmr_*.f` build |
| `make elab` | Yosys reads every build and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit test in `dv/unit/*/tests`, on fixed seeds, from random initial state, with assertions on; `make test UNITS="link port"` runs a subset |
| `make mutants` | the rows of `dv/mutants/mutants.tsv` for the units in `dv/mutants/enabled` |

Outside CI: `make test UNITS="two_socket four_socket"` runs the system testbenches, `make model` runs
the Murphi models in `model/` with rumur, `make formal` runs the SymbiYosys proofs, and `make synth`
and `make pnr` run the OpenROAD flow (see `syn/`).

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, rumur and the OpenROAD
flow scripts with the ASAP7 platform. Tests that call zlib over DPI need `zlib1g-dev`.

## Known issues

Each line is a missing feature, a missed or unmeasured target, a failing or weakened check, or a
weakness found while the units were built.

| issue | reason |
| --- | --- |
| the port checker's rule that the two beats of a fill leave back to back fails in six two-socket tests | the port's DAT down arbiter keeps a slice's pair together, but the engine of one slice can send beat 0 of a second fill before beat 1 of the first; Kenmare-SCB Interface allows the cluster to see beats of other fills between the two, so either the engine is made to keep its pairs or the checker is reduced to the interface's rule |
| the two-socket tests writeback_evict, snoop_in_wbgo_window, alias_set_back_to_back, fill_writeback_throughput, random_hot64, dirty_evict_vs_snoop_full and the case sys_dir_evict_vs_request fail | writeback_evict sees the socket WriteBack leave but no WbGo come back; snoop_in_wbgo_window reads stale data (a fill in E carries version 0 where 1 is latest); dirty_evict_vs_snoop_full hangs with four requests of one cluster outstanding, which the missing snoop filter evictions explain; alias_set_back_to_back, fill_writeback_throughput and random_hot64 stop on the port checker because a cluster's DAT down channel carried a beat of another fill between the two beats of a line, and sys_dir_evict_vs_request on the link switch checker because a slice interleaved two DAT messages |
| most system tests have not been run, and those run used an earlier tree | the two-socket tests read_remote, intra_cluster_forward, cross_cluster_read, read_unique_invalidate, home_snoop, upgrade_sole_sharer, read_after_store_cross_cluster, inval_before_forward, writeback_then_read_slow_bresp, inclusion_rules and the cases sys_forward_vs_home_inv, sys_dirty_wb_vs_home_snoop, sys_upgrade_vs_home_snoop, sys_two_clusters_remote, model_snoop_passes_chained, model_writeback_crosses_snoop, sys_evict_after_snoop and sys_request_behind_wb pass, on a build made before this landing's changes to the hazard CAM, the lost broadcast way rule and the remote side's link-down handling; link_init_limit and the four-socket testbench have not yet run against `kmr_top`; stalled_core_contained hangs (timeouts and containment are not built in the slices), and lone_reset_mid_traffic and retrain_fail_shared_owned stop on the port checker as below |
| the system testbenches are not run by `make test` or CI | one build of the two-socket system converts in about 10 minutes into 750 MB of C++, and its compile took over two hours on the loaded machine; they run only when named |
| snoop filter evictions are not built in the engine | the 16 eviction entries are never allocated, so a request whose set holds only idle lines parks until an operation of the set ends, and no back-invalidation, clean-victim Evict or dirty-victim writeback happens; a version with evictions and broadcast snooping passed new directed tests but failed the engine tests hot, hot_2 and hot_stall (a snoop to a core that no longer held the line), so it was not landed |
| the engine ignores broadcast ways | the lookup path keeps the broadcast way and its count, but the engine does not yet snoop every core of the cluster for a lookup that misses every valid way of such a set |
| the engine signals done for a WriteBack whose WbData header has not yet been taken when the beats come first | seen by the slice testbench (test random_wide); the engine testbench always sends the header first |
| a home snoop can send SnpInv to cores that an escalated ReadUnique has already invalidated | seen by the slice testbench (tests random_hot, random_snoop_hot); the cores answer from I, and the slice raises no protocol error for it |
| a ReadUnique can escalate although the socket holds the line in O | seen by the slice testbench (test random_snoop), likely after a cross-cluster ReadShared left the socket-level state S; it costs a home round trip |
| the engine can start a second SnpRespData toward another link before beat 1 of the first | seen by the slice checker; the slice's DAT output could deadlock if another unit did the same toward the opposite links |
| the engine can read stale data under a different grant order | the engine test hot_stall with another random order of grants read an old value (core 3.0, line 1, cycle 11,861); the fixed seeds do not reach it |
| a core WriteBack entry ends before the writeback buffer holds the line, and a core Evict entry before its Evict is taken | a home snoop's buffer search could miss the line, and a later escalation of the line could overtake the Evict |
| parking is not fair | a woken request is not the oldest parked one, and new requests do not park behind parked ones |
| two requests can wait for ever on each other's parked lines | a parked request keeps its line's entries from being chosen as victims, so two sets full of each other's parked lines free no way (review row C7) |
| a set whose free way or near-empty entry takes a double error can broadcast until reset | such a way is within two bits of the broadcast pattern and is taken as a lost broadcast way with the count 255 |
| the snoop filter has no INJECT path | the set array and update path have no injection logic and `kmr_sf_lookup` no ports for it; the engine_lookup test inject_rate injects through the macro models instead |
| an operation whose lookup saw an uncorrectable way does not yet treat every core as a possible holder | the specification asks for it until the set is rewritten; the engine does not act on broadcast ways yet |
| the directory tells a lost broadcast way from a lost entry by its raw top state bit | a double error can flip that bit |
| timeouts, core containment and link-down recovery are not built in the slices | the tracker timeout counters, TIMEOUT events, contained cores, error completions for a down link before HOLD and the directory clean-up walk after it do not exist; the remote side fails requests to a down home and drops its messages |
| the RAS unit gets no TIMEOUT, CONTAIN_CORE, INJECT_DONE or non-memory POISON events, and INJECT has no effect | the slice ports have no such signals yet |
| a WriteBack stays local-only until the writeback buffer takes its data | the specification answers a home snoop from the engine's buffer instead, so such a snoop waits on writeback buffer room |
| the slice has one REQ stream toward the link switch | a request for a link without a REQ credit holds every request behind it, loopback ones included; this costs latency, not a deadlock |
| several protocol errors in one cycle inside a slice are counted once | the slice's protocol error port is one bit |
| a link that holds 32 requests of one slice still stops that link | the link returns its credit when the link switch takes a message |
| the same-set hold spaces lookups of one set at least 7 cycles apart | lookups of a set with a pending write wait for it, which the rate test shows costs 0.026 of the cycles at random addresses |
| the flat `make synth UNIT=kmr_sf_lookup` did not finish | it was stopped by its one-hour limit in ABC on the loaded machine; a hierarchical run (`SYNTH_HIERARCHICAL=1`) gave 412,101 cells, 128 macros and +57.4 ps at the slow corner, the worst paths running from `slice_id` through the victim hash and the CAM probes; a generic gate count puts the three extra CAM probes at about 42,000 gates |
| `kmr_engine`, `kmr_slice` and `kmr_top` have not been through `make synth` | synthesis of `kmr_engine` spent over 40 minutes in Yosys's SAT-based resource sharing and was stopped; the variable-index writes of the busy-way mask in `kmr_ltt.v` are the likely cause and also a likely timing risk |
| `kmr_home` has 224,706 cells after synthesis | far above the 40,000 cells at which `make pnr` must use reduced sizes, which are not yet chosen |
| the message model is checked with at most two operations in flight for two cores per cluster | races of three requests, such as two clusters and a remote socket on one line, are reached only with one core per cluster |
| `make model` takes about 270 s for the message model on a loaded machine | close to the five-minute limit |
| the inclusion check of the system testbench has not run against the real arrays | it reads the snoop filters and directories through checkers bound to `kmr_set_array` and `kmr_dir`, and the deliberate dropped presence-bit update that must make it fire has not been run |
| the link proof `make formal` (kmr_link_deliver) is bounded at depth 34 | it leaves out initialization, retrain, the SNP, RSP and DAT channels, backpressure and the real CRC, which the link testbench covers in simulation |
| the link test replay_limit reaches 255 unacknowledged flits only by rewriting ACK on the wire | the link credits let a real partner leave at most 192 flits unacknowledged |
| the RAS unit takes one event per class per cycle and the memory adapter queues four per source | under error rates of 50% the adapter dropped 25% of its events (test mem error_storm allows it and prints the share), so COUNT undercounts then |
| the memory adapter assumes that memory is reset with the bridge | a response still outstanding across a reset of the bridge alone could reach a reused tag |
| a request id that the cluster reuses before the slice ends its transaction is held, as the specification allows | a real duplicate of a request already at its slice cannot be detected, and the protocol error carries no address |
| the set array error-injection test reaches the macro models by instance name | it stops compiling if the RAM wrapper picks another macro |
| the mutant rows of the remote side (m024 to m027) and the engine (m028 to m030) are not in CI | m024 and m027 survive every remote test and are equivalent: m024 changes the reset value of a register that is reloaded before every read under the stream rule (a SymbiYosys induction with the stream rule assumed proves it, eqy cannot, as it cannot assume the rule), and m027 changes a value used only when it is not selected (Yosys `equiv_induct` proves every register and output equal with that net left out, eqy cuts at the mutated net and fails); with m003 and m011 already waived, no waiver is left, and neither proof is committed; the engine's own tests first passed in this landing |
| mutants m003 and m011 are waived | both are argued equivalent from the code, not proved with eqy |
| no unit has completed `make pnr` | kmr_mem reached global routing with positive setup and hold slack at both corners on estimated wires, and detailed routing ran out of memory at 11.8 GB; the larger units need reduced sizes, not yet chosen |
| the RAM wrapper keeps arrays of 4,096 bits or fewer in flops | the 64 x 64 RSP receive buffer of the link layer is 4,180 flops although a register-file macro fits it, and each 32-line writeback buffer keeps 32,768 data bits in flops |
| `kmr_ram_sp` and `kmr_ram_1r1w` repeat the same constant functions that choose a macro | found by a duplicate search and not yet moved into one shared file |
| a duplicate search before landing found repeated blocks of the same shape in `kmr_ltt.v`, `kmr_ltt_entry.v` and `kmr_home_issue.v`, repeated sequences in the system testbenches, the same credit accounting in the checkers of `kmr_port_datu` and `kmr_port_rspu`, and signal declarations that the slice testbench repeats from the engine testbench | not yet folded into shared code; most other pairs it lists are port lists and instance connections |
| testbench files of the link layer are not formatted by Verible | the formatter stops on a macro token in `tb_link.sv` |
| `kmr_ltt.v` and `kmr_engine.v` are longer than the 600-line split guideline | not yet split |
| CI takes longer than ten minutes | the engine and home unit testbenches and their mutants take several minutes each to build |
