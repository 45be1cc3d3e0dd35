# Kenmare-SCB

Kenmare-SCB is the coherence bridge of one socket in a four-socket, 32-core server processor. It keeps
the socket's four clusters of eight cores coherent with each other and with the other three sockets,
through a snoop filter per cluster, a sparse directory for the lines this socket homes, home and
remote trackers, three CRC-protected socket links and two AXI4 memory ports. The RTL is Verilog-2005
on one 533 MHz clock, and the testbench is SystemVerilog with a C reference model over DPI, run in
Verilator 5.052.

The block is not complete. The units listed as built below exist with their own tests. The coherence
engine decision, the home and remote trackers and the top level `kmr_top` do not exist yet, so no
request travels through a bridge and no system test runs.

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
   |  decision, transaction table            (not built)    |
   |  home tracker, directory                (dir built)    |   kmr_dir
   |  remote tracker, writeback buffer, snoop handler       |   (not built)
   |  data buffer                                           |   kmr_dbuf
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
| `doc/` | `interface.rst` (ports, messages, registers and races), `architecture.rst`, `design_review.rst` |
| `formal/` | SymbiYosys proofs |
| `syn/` | synthesis and layout configuration for the OpenROAD flow with ASAP7 |
| `sw/kmr_regs.h` | register header for software |

## Features built and tested

| unit | module | what is built |
| --- | --- | --- |
| common library | `kmr_fifo`, `kmr_credit_tx`, `kmr_credit_rx`, `kmr_rr_arb`, `kmr_secded_enc`, `kmr_secded_dec`, `kmr_crc32`, `kmr_crc32_pipe`, `kmr_ram_sp`, `kmr_ram_1r1w` | FIFOs, credit counters, round-robin arbiter, SECDED, zlib-compatible CRC-32, RAM wrappers that map arrays over 4,096 bits to ASAP7 macros |
| link layer (x3) | `kmr_link` | four credited virtual channels, five-slot control flits and data flits with two slots, CRC-32, 8-bit sequence numbers, 256-flit go-back-N replay buffer with at most 255 outstanding, NAK and replay timeout, cumulative acknowledgement and credits in every flit, initialization handshake, retrain after eight replays without progress, link down and containment |
| cluster port (x4) | `kmr_port` | six credited channels, 64-entry request table, routing to slices without head-of-line blocking, per-channel arbitration of the slices, protocol error detection |
| snoop filter and directory storage | `kmr_set_array` | banked set-associative array with per-entry SECDED, staged whole-set writes, second read port for read-modify-writes, initialization sweep |
| directory | `kmr_dir` | per-way directory slice with lookup, victim choice, correction, broadcast-way recovery and walk |
| data buffer | `kmr_dbuf` | line buffers with per-beat poison, two writes and two reads per cycle |
| link switch | `kmr_link_switch` | per-link and per-VC arbitration of the four slices, routing of received messages to slices |
| memory adapter | `kmr_mem` | two AXI4 256-bit master ports, two-beat bursts, poison on RUSER and WUSER, error events |
| RAS unit | `kmr_ras` | APB4 register port, per-class error logs, interrupt, timeout configuration with the nesting check |

## Measured results

Every figure comes from the make target named beside it, at the seed in the test list.

| figure | target | result | make target |
| --- | --- | --- | --- |
| link throughput loss with one flit in 1,000 corrupted | at most 5% | 3.14% and 3.40% (two directions) | `make test UNITS=link` (test corrupt) |
| link data rate, both directions, with messages in the free slots | 0.5 lines per cycle | 0.500 lines per cycle | `make test UNITS=link` (test dat_rate) |
| memory adapter line rate per port | 0.5 read and 0.5 write lines per cycle | 0.500 and 0.500 | `make test UNITS=mem` (test rate) |
| data buffer beats per cycle | 2 writes and 2 reads | 1.998 writes, 2.000 reads | `make test UNITS=dbuf` (test rate) |
| snoop filter array lookups per cycle | 1 | 1.000 | `make test UNITS=set_array` (test rate) |
| worst setup slack after synthesis at 1,876 ps, slow corner | 0 or more | kmr_link +1,024 ps, kmr_mem +1,138 ps, kmr_port +763 ps, kmr_ras +708 ps, kmr_set_array +702 ps | `make synth UNIT=<unit>` |

Hold slack after synthesis is with ideal clocks and no wires, so it is not reported here.

Not yet measured, because the top level does not exist: the 14-cycle idle intra-cluster forward, the
90% snoop filter lookup rate per port, the 4,000-cycle completion bound and every system-level figure.

## Running

The test command is `make ci`, which `.ci/run` calls on a clean checkout after installing its Debian
packages. It runs these targets and ends with a line `N passed, M failed`.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every `rtl/kmr_*.f` build |
| `make elab` | Yosys reads every build and fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit test in `dv/unit/*/tests` (and system tests in `dv/sys/`), on fixed seeds, from random initial state, with assertions on; `make test UNITS="link port"` runs a subset |
| `make mutants` | the rows of `dv/mutants/mutants.tsv` for the units in `dv/mutants/enabled` |

Outside CI: `make model` runs the Murphi models in `model/` with rumur (none is in the repository yet, so it fails), `make formal` runs the SymbiYosys proofs,
and `make synth` and `make pnr` run the OpenROAD flow (see `syn/`).

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, rumur and the OpenROAD
flow scripts with the ASAP7 platform. Tests that call zlib over DPI need `zlib1g-dev`.

## Known issues

Each line is a missing feature, a missed or unmeasured target, a failing or weakened check, or a
weakness found while the units were built.

| issue | reason |
| --- | --- |
| `kmr_top`, the engine decision and transaction table, the home tracker, the remote tracker, the writeback buffer and the snoop handler are not built | the RTL of the protocol's decision waits for the Murphi models, which do not pass yet |
| `make model` does not pass | the two Murphi models did not yet finish within five minutes, so they are not in the repository |
| no system test exists and no request travels through a bridge | there is no top level |
| the 14-cycle forward, the 90% lookup rate per port, the 4,000-cycle bound and the system-level error tests are not measured | they need the top level |
| the link proof `make formal` (kmr_link_deliver) is bounded at depth 34 | it leaves out initialization, retrain, the SNP, RSP and DAT channels, backpressure and the real CRC, which the link testbench covers in simulation |
| the link test replay_limit reaches 255 unacknowledged flits only by rewriting ACK on the wire | the link credits let a real partner leave at most 192 flits unacknowledged |
| a link whose partner was reset never comes up and never goes down by itself | the bridge must contain it after the link initialization limit, which belongs to the top level |
| the link switch keeps one receive queue per link and channel | a slice that holds back REQ also holds that link's REQ for the other slices; SNP, RSP and DAT are not affected |
| the RAS unit takes one event per class per cycle and the memory adapter queues four per source | under error rates of 50% the adapter dropped 25% of its events (test mem error_storm allows it and prints the share), so COUNT undercounts then |
| the memory adapter assumes that memory is reset with the bridge | a response still outstanding across a reset of the bridge alone could reach a reused tag |
| a request id that the cluster reuses before the slice ends its transaction is held, as the specification allows | a real duplicate of a request already at its slice cannot be detected, and the protocol error carries no address |
| the set array error-injection test reaches the macro models by instance name | it stops compiling if the RAM wrapper picks another macro |
| mutants m003 and m011 are waived | both are argued equivalent from the code, not proved with eqy |
| the data buffer defaults to 224 lines where the architecture counts 192 | the slice sets the size when it is built |
| `make synth` fails on kmr_dbuf | the 16-slot write staging of `kmr_dbuf_copy` is 4,112 bits, which Yosys infers as a memory that the flow refuses; it must be written as separate registers |
| no unit has completed `make pnr` | kmr_mem reached global routing with positive setup and hold slack at both corners on estimated wires, and detailed routing ran out of memory at 11.8 GB; kmr_link, kmr_port and kmr_set_array exceed 40,000 cells and need reduced sizes, not yet chosen |
| the RAM wrapper keeps arrays of 4,096 bits or fewer in flops | the 64 x 64 RSP receive buffer of the link layer is 4,180 flops although a register-file macro fits it |
| `kmr_ram_sp` and `kmr_ram_1r1w` repeat the same constant functions that choose a macro | found by a duplicate search before landing and not yet moved into one shared file |
| testbench files of the link layer are not formatted by Verible | the formatter stops on a macro token in `tb_link.sv` |
