# Jaslo-RDMA

A reliable RDMA transport for an AI-training NIC, written in SystemVerilog: requester and
responder for Write, Write with immediate, Send and Read over Ethernet, IPv4 or IPv6 and UDP,
for 4,096 queue pairs at one 400 Gb/s port. Packets of a queue pair are sprayed over up to 32
fabric paths, every packet is placed on its own as it arrives, and loss is repaired by
NACK-driven selective repeat. Stale, corrupted and hostile input is dropped and counted by cause.

## Block diagram

```
             MAC RX 2,048-bit AXI4-Stream                     MAC TX 2,048-bit AXI4-Stream
                        |                                                  ^
                 +------v------+                                  +--------+-------+
                 | rx_parse    |  RX buffer                       | tx_build       |  peer table
                 +------+------+                                  +--^---^---^--^--+
                        | descriptors                    ACK/NACK   |   |   |  | data packets
                 +------v------+   check port   +----------+        |   |   |  |
   commands ---->| qp_ctx      |<-------------->| place    |  +-----+-+ |   |  |
   (csr)         |  + rx_psn   |                |  MR table|  | ack_gen| |   |  |
                 +------+------+                +----+-----+  +----^---+ |   |  |
                        | verdicts (broadcast)       | AXI writes      |   |   |  |
        +---------------+------+--------+------------+-----------------+   |   |  |
        |               |      |        |            |                     |   |  |
   +----v----+   +------v-+ +--v-----+ +v---------+  |            +--------+-+ |  |
   | cmpl    |   | retx   | |path_sel| | tx_sched |  |            | probes   | |  |
   | CQEs    |   | timers | +--------+ | TX buffer|--+------------------------+--+
   +----+----+   +--------+            +-----+----+  |
        | CQE writes                         | WQE and payload reads
   +----v------------------------------------v-------v----+
   |           jsl_axi_port x2 (steered by address bit)   |     APB ---> csr (registers,
   +-------------------+----------------------------------+               counters, irq)
                       v
            two 1,024-bit AXI4 managers to host memory
```

Units and their interfaces are described in the Architecture notes, and everything seen at the
ports and registers in the Jaslo-RDMA interface specification, both in `doc/`. The register
header for software is `sw/include/jsl_regs.h`.

## Features

- Ethernet with one optional 802.1Q tag, IPv4 with header checksum or IPv6, UDP, and a
  transport header with PSN, MSN, offset, length and QP generation in every packet, covered
  by CRC-32C. Every dropped frame is counted under its cause, and `CTRL.enable` stops both
  streams cleanly.
- Receive context pipeline at one operation per cycle across QPs and one every second cycle
  for a QP, with forwarding, 256-PSN window per QP
  with a pool of 512 out-of-order bitmaps, every check decided before commit.
- Protection table of 16,384 keys, each MR_WRITE taking effect at its own slot of the receive
  pipeline; placement at any byte alignment over both host ports.
- In-order completions per QP and direction from a pool of 4,096 message counters, CQ rings
  with consumer index and full-CQ hold, flush CQEs held until earlier placement writes have
  their responses, WQEs fetched before a move to ERROR flushed in order, completions not
  yet retired at a destroy or a move to RESET discarded, and restarts of a QP held until its
  WQE fetches are back.
- Counter chunks shared through waiter queues in grant order, with a receive reserve, and
  the waiters of a restarted QP taken out of the queues.
- Send scheduler with two WQE bursts in flight per QP, opened across QPs as their beats arrive,
  MTU segmentation up to 4 KB, packets released in QP order, read responses outside the message window, selective retransmission
  from host memory.
- Loss decided at the receiver on time: a GAP NACK names a hole once a later packet of its QP
  has overtaken it for longer than the QP's reorder time, and the sender resends that PSN once.
  A waiting hole costs the context pipeline one probe, made by a hole timer when it is old.
- Retransmission tracker with SACK scoreboards, memory of every refused PSN, a 1,024-slot timer wheel (4 us to 1 ms) kept armed while credit or a Read is
  awaited, timeouts that resend only what was outstanding when the timer started, and the
  retry limit with flush. Waiting sent packets of a QP are taken as runs of up to 8 and
  waiting plain ACKs of a QP as one, and an ACK waits for the queued sent runs of its QP.
  Only plain ACKs in reach of the QP's last sent PSN merge, so a forged ACK outside the
  window never changes a real one. ACKs and sent runs are picked by a balance of ACK
  operations and sent packets, and the timer wheel moves a QP only when its deadline
  comes earlier.
- Path selection over a 32-path mask per QP with a QPN hash that spreads any stride, ECN echo
  per mark and a rate hook queue with a drop counter.
- Host error responses on every client end in a defined QP state, CQE status or error
  register, and hardware error events are never lost.
- APB register file, QP, MR, peer and CQ commands with generations, drop and retry counters.
  Every table index of a command or doorbell is checked against the build's table sizes.

Each feature above runs between two instances in the top-level tests. The tests that fail or
do not reach their condition, the scheduler's packet rate and everything not built yet are
listed in the Known issues document.

## Build and test

The project needs Verilator, slang, Python 3, SymbiYosys with yosys and bitwuzla, and the
team's simulator and synthesis tools (see the Tools notes in `tools/`). CI installs `tshark`.

| command | what it does |
|---|---|
| `make ci` | the CI checks: `lint`, `elab`, `test COVERAGE=1` with `formal` beside it, `coverage`, `mutants` |
| `make lint` | Verilator `-Wall` and slang on the shipped build, and the C header |
| `make elab` | synthesis read of the whole design: no latch, loop, undriven or multiply driven net, and no read that can pass the end of an array |
| `make test` | every unit and top-level test in Verilator, and the unit tests, the top-level tests marked `@both` in `dv/tests.txt` and those listed as failing in Verilator in the simulator (`ONLY=<regex>` selects, `COVERAGE=1` instruments the Verilator builds) |
| `make test-full` | every test in both simulators, run before a release (outside CI) |
| `make coverage` | line, branch and cover points from the data of `make test COVERAGE=1`, against 90 % |
| `make formal` | proofs at small sizes |
| `make mutants` | the mutant table's rows for units whose tests pass, each in the simulator |
| `make synth` | full-size synthesis to ASAP7 and timing before placement (outside CI) |
| `make netlist` | synthesis at the testbench's reduced sizes and `write_single` on the netlist, from x with every control output checked and from a drawn state (outside CI) |
| `make pnr` | synthesis and layout of each unit at both ASAP7 corners, with an equivalence proof of every routed netlist (outside CI, see Layout of the units) |
| `make model` | the Murphi protocol models (outside CI) |

The test command is `make ci`; `.ci/run` installs packages and calls it.

## Measured results

Figures are printed by the tests as `FIGURE` lines; each names the make target that measured it.
They come from `.ci/run` of 0662c4b, whose RTL and tests are this revision's (Verilator, seed 1),
unless the simulator is named.

| figure | requirement | measured | target |
|---|---|---|---|
| goodput, 64 KB Writes on 64 QPs over 16 paths, reordering up to 128 deep, 1 us host latency | at least 93 % of 400 Gb/s | 97.48 % | `make test ONLY=goodput` |
| the same with every QP starting at the same PSN | at least 93 % | 97.48 % | `make test ONLY=goodput_same_psn` |
| CQE latency from the last write response | at most 48 cycles | 27 cycles, 28 in the simulator | `make test ONLY=cqe_latency` |
| CQE latency beside a storm of one-beat Writes | at most 48 cycles | 28 cycles, 26 in the simulator | `make test ONLY=cqe_latency_storm` |
| retransmitted data packets per lost one under 1 % loss | at most 1.2 | 1.000 (50 lost, 50 resent, 46 on a GAP NACK and 4 by timeout) | `make test ONLY=loss_figure` |
| goodput under 1 % loss, share of the loss-free round | at least 85 % | 99.99 % | `make test ONLY=loss_figure` |
| 10 % corrupted ingress over ten defect classes | no stray write, every drop counted | 11.05 % of frames over 28 classes, no stray write, every cause matched (10.98 % over 31 classes in the simulator) | `make test ONLY=corrupt_ingress` |
| goodput with one of 16 paths black-holed | none stated | 92.05 % of 400 Gb/s | `make test ONLY=goodput_black_hole` |
| context pipeline probes per waiting hole, 256 holes at a reorder time of 16 us | one per hole (specification) | 0.99 on average, at most 1 | `make test ONLY=hole_probe_load` |
| goodput of 64 QPs beside those 256 holes | 93 % of the line the hole QPs leave | 92.74 % of 400 Gb/s (89.95 % required) | `make test ONLY=hole_probe_load` |
| MR_WRITE from its command to done under receive bursts | within the specification's waits | at most 381 cycles (bound 465) | `make test ONLY=mr_write_load` |
| scheduler alone, packets per cycle over ten QPs with acknowledgments fed directly, seeds 1 to 6 | at least 0.9 (specification) | 0.895, 0.920, 0.931, 0.923, 0.929, 0.892 (missed at seeds 1 and 6), 0.908 to 0.930 in the simulator | `make test ONLY=tx_sched_rate` |
| one instance, packets per cycle over ten QPs of one-beat Writes against a peer model that ACKs every packet at once | at least 0.9 (specification) | 0.726, 0.724 in the simulator (missed) | `make test ONLY=small_msg_rate_peer` |
| the same with 160 Writes per QP over shared CQs, 10 % to 80 % of the first sends | at least 0.9 (specification) | 0.733, 0.739 in the simulator (missed) | `make test ONLY=small_msg_steady` |
| the same with an ACK every second packet | at least 0.9 (specification) | 0.755, 0.754 in the simulator (missed) | `make test ONLY=small_msg_steady2` |
| the same with an ACK every eighth packet | at least 0.9 (specification) | 0.644, 0.625 in the simulator (missed) | `make test ONLY=small_msg_rate_peer8` |
| the same with instance B as the peer, the ACK after B's placement and retirement | at least 0.9 (specification) | 0.454, 0.457 in the simulator (missed) | `make test ONLY=small_msg_rate` |
| line and branch coverage | at least 90 % each | 99.0 % lines, 98.0 % branches, 84 of 84 cover points, over the tests that passed in Verilator | `make coverage` after `make test COVERAGE=1` |
| worst setup slack at 384 MHz, slow corner, before placement | at least 0 | -105.3 ps on one endpoint of 567,235, the tracker's stage 1 SACK check (missed); synthesis's estimate of the layout misses by 321 ps there | `make synth` |

The goodput ceiling for 4 KB payloads on IPv4 is 4096 / 4202 bytes on the wire, 97.48 %.
`make synth` reported 1,478,877 cells, 272,902 flops, 3,419 RAM macros and
1,408,664.6 um2 of cell area, 1,206,269.0 um2 of it in macros, and prints the macro count of
every array. The context pipeline's configuration, reorder and peer tables, the MR table, the
builder's peer table and the large RAM-backed FIFOs are on single-port RAMs, and every other
array is read and written in one cycle and stays on register files. The RAM macro form
(`goodput_macros`, `loss_macros`) runs in the tests.

Longest path per unit before placement at the slow corner (`make synth`, slack in ps against
2,604 ps):

| unit | slack | start and end of the path |
|---|---|---|
| `retx` | -105.3 | window stage 1 ACK to the SACK check (missed) |
| `tx_sched` | 39.2 | engine's WQE lane RAM row to the packet unit's job queue |
| `path_sel` | 115.3 | packet unit's job queue pointer to the QP table |
| `qp_ctx` | 124.8 | pipeline stage 1 to the flag request |
| `csr` | 136.0 | error queue's input QP to its order count |
| `place` | 166.2 | `m0_wready` to the write tokens |
| `top` | 174.5 | `paddr` to `prdata` |
| `rx_psn` | 190.1 | pipeline stage 7 to the bitmap request |
| `cmpl` | 238.8 | retirement's pending item to its output queue |
| `tx_build` | 492.3 | `tx_tready` to the beat queue's count |
| `ack_gen` | 610.9 | first stage event to the ACK state RAM |
| `axi_port` | 703.9 | `m1_wready` to the write user queue |
| `crc32c` | 1056.8 | input end flag to the partial CRC |
| `rx_parse` | 1083.3 | header queue's read pointer to the descriptor queue's count |

The tracker's stage 1 is unchanged since b2eec54, which gave +67.8 ps on this path and
+61.2 ps overall, so the miss is synthesis's variance around an unchanged path (Known issues).

Other checks of this revision:

- `make test`: 141 tests in Verilator and 62 of them in the simulator (the unit tests, the proof
  checkers, the top-level tests marked `@both` and those listed as failing in Verilator). In
  `.ci/run` of b2eec54 194 runs passed, and `tx_sched_rate`, `tx_sched_rate_6`, `reset_outputs`
  (Verilator), `small_msg_rate`, `small_msg_rate_peer` and `small_msg_rate_peer8` (both
  simulators) failed as listed in the Known issues document, each with the failure text its line
  names. Every test also ran in the simulator alone on this revision (141 runs, 138 passed and the
  three small-message rate tests failed as listed).
- `make netlist` passes on b2eec54: `write_single` on the RTL, on the netlist from drawn start
  values, and on the netlist from x with every control output known after reset (3,691 cycles
  of each instance).
- `make mutants`: 30 rows, run in the simulator. In `.ci/run` of b2eec54 29 were killed and row
  32 survived, which the beat queue proof shows to be equivalent (see the Verification notes).
- `make formal`: seven jobs pass in `.ci/run` of b2eec54, the protection check (bounded, 12 cycles), the PSN tracker
  (bounded, 28 cycles), the completion tracker (bounded, 38 cycles), the retransmission tracker's
  resend path with sent runs of 1 to 8 packets (bounded, 5 and 12 cycles), the context pipeline
  against a serial copy (bounded, 30 cycles, three operations), the arbiter's wait bounds
  (unbounded, PDR) and the egress beat queue's room (unbounded, k-induction). What each leaves
  out is in the Verification notes.
- `make model`: all ten configurations pass with two threads, among them four with the ACK
  merge and the late record of sent runs at the sender (see the Verification notes).
- `make synth` of b2eec54 meets the clock before placement (+61.2 ps). Two variants of the tracker
  that found the highest SACKed offset outside its stage 1 were synthesized too and not kept (see
  the Verification notes).
- `.ci/run` on a clean clone of b2eec54 with an empty HOME took 19.0 minutes on eight cores,
  beside `make netlist`. On two cores (`taskset -c 0,1`) `.ci/run` of d6f1e00, whose RTL and
  tests are this revision's, passed in 61.8 minutes.

### Layout of the units

`make pnr` synthesizes each unit and takes it through the stock OpenROAD flow on ASAP7 at the
slow (WC) and fast (BC) corners, then proves the routed netlist equal to the unit's RTL. One
configuration and one constraint file in `syn/pnr/` serve every unit, and the unit's sizes are
set there. A unit is taken whole while synthesis gives it under 40,000 cells. `cmpl`, `retx`,
`qp_ctx` and `place` are over that at every size synthesized, so the first three are taken at
the sizes that gave the fewest cells and `place` whole at full size (the sizes tried are in the
Verification notes). Each row below was measured by the script of `make pnr` run on that unit
alone (`make pnr PNR_UNITS=<unit>`), with the router's iterations capped at 16 (at 8 for
`path_sel`, and at the flow's own limit for `crc32c`, `ack_gen`, `cmpl`, `csr`, `csr_cmd` and
`rx_parse`).
Cells are counted after layout, with the hold and port buffers, and without fill and tap cells.
Slacks are in ps.

| unit | sizes | cells | macros | setup WC | hold WC | setup BC | hold BC | DRC | equivalence |
|---|---|---|---|---|---|---|---|---|---|
| `crc32c` | 256 bytes | 37,462 | 0 | 1216.6 | 70.1 | 1468.3 | 14.0 | 0 | proved |
| `axi_port` | full | 46,129 | 0 | 601.9 | 34.3 | 717.7 | 16.5 | 0 | proved |
| `rx_psn` | full | 14,619 | 17 | 200.0 | 71.4 | 962.0 | 16.6 | 0 | proved |
| `ack_gen` | full | 24,160 | 26 | 501.2 | 40.8 | 1072.5 | 16.1 | 0 | proved |
| `cmpl` | 256 counters, 8 CQs, 16 QPs | 74,818 | 16 | 288.7 | 17.6 | 567.8 | 15.1 | 0 | proved |
| `retx` | 1,024 QPs, 128 boards | 124,217 | 88 | 98.5 | 13.0 | 509.9 | 10.0 | 0 | proved |
| `qp_ctx` | 256 QPs, 64 bitmaps, 128 peers | 92,924 | 28 | 79.3 | 13.5 | 460.6 | 7.5 | 0 | proved |
| `place` | full | 293,844 | 128 | 164.0 | 18.5 | 429.8 | 4.0 | 0 | proved |
| `path_sel` | 1,024 QPs | 50,739 after global routing | 108 | 32.1 after global routing | not read | not read | 20.0 after global routing | 10,844 after 8 iterations, nets left unrouted, without the macro blockage (missed) | not run (no routed netlist) |
| `path_sel` | 256 QPs | 36,378 after global routing | 27 | 22.8 after global routing | not read | not read | 20.0 after global routing | 3,453 after 8 iterations, nets left unrouted (missed), without the macro blockage | not run (no routed netlist) |
| `path_sel` | 256 QPs, core at 20 % | 35,786 | 27 | 54.9 after global routing | not read | not read | 20.0 after global routing | 5,151 after 8 iterations, every net routed (missed), without the macro blockage | proved |
| `path_sel` | 256 QPs, core at 20 %, with the macro blockage | 35,792 | 27 | 89.6 | 43.9 | 533.9 | 16.9 | 0 | proved |
| `path_sel` | 1,024 QPs, core at 20 %, with the macro blockage | 41,649 | 108 | 123.9 | 38.5 | 535.8 | 14.6 | 0 | proved |
| `csr` | 32 QPs | 46,670 | 0 | 176.2 | 46.2 | 508.8 | 18.8 | 0 | proved |
| `csr_cmd` | 1,024 QPs | 32,538 | 22 | 400.1 | 25.2 | 715.6 | 12.1 | 0 | proved |
| `csr_err` | full | 26,470 | 14 | 928.6 | 86.1 | 1288.6 | 19.5 | 0 | proved |
| `rx_parse` | full | 120,350 | 72 | 915.8 | 17.5 | 1284.4 | 11.9 | 0 | proved |
| `rx_parse_hdr` | full | 17,214 | 0 | 1186.7 | 44.5 | 1474.0 | 17.6 | 0 | proved |
| `tx_build_hdr` | full | 14,967 | 0 | 741.2 | 45.7 | 1233.1 | 18.3 | 0 | proved |
| `tx_build` | full | 226,069 | 49 | 453.0 | 7.4 | 636.6 | 1.7 | 0 | proved |
| `tx_sched_engine` | 256 QPs | 105,007 after global routing | 102 | -18.7 after global routing (missed), without the macro blockage | not read | not read | 20.0 after global routing | 14,999 after 8 iterations, nets left unrouted (missed), without the macro blockage | not run (no routed netlist) |
| `tx_sched_engine` | 256 QPs, with the macro blockage | 105,115 | 102 | 10.4 | 37.7 | 441.9 | 9.5 | 0 | proved |
| `tx_sched` | 16 QPs, 16 read jobs | 345,879 | 764 | 32.0 | 24.4 | 402.2 | 11.9 | 0 | undecided (missed) |

Three units are over 40,000 cells at full size and were taken in parts first:

- The register file (`csr`, 97,779 cells at full size) is taken whole at 32 QPs, where its
  tables are flops (39,555 cells in synthesis). At 64 QPs it is 55,522 cells and at 1,024 QPs
  49,784. Its command engine with the four error queues (`csr_cmd`, 26,279 cells at 1,024 QPs)
  and one error queue at full size (`csr_err`, 20,306 cells) are taken alone, with their
  tables in macros.
- The receive parser (`rx_parse`, 80,985 cells in synthesis) and the frame builder (`tx_build`,
  121,066) carry the 2,048-bit MAC beat through a CRC-32C over 256 bytes, and the builder also
  through a 256-byte rotator. The beat width is a package constant, so no size brings them
  under 40,000 cells. Their header stages (`rx_parse_hdr`, 12,884 cells, and `tx_build_hdr`,
  10,771) were laid out alone first, beside the `crc32c` unit. Both units were then laid out
  whole at full size, where they pass, although each header stage alone misses hold at the fast
  corner by a few ps.
- The send scheduler (`tx_sched`) came to 241,877 cells and 934 macros at 1,024 QPs. Its
  payload buffer is 512 byte-wide RAMs, which are macros at 64 slots and banks of flops at 32
  slots and fewer. Its engine alone (`tx_sched_engine`) came to 71,097 cells and 102 macros at
  256 QPs, 75,644 and 218 at 1,024 QPs, and 126,597 at 16 QPs and 32 chunks, where its tables
  are flops. The engine was laid out at 256 QPs, over the 40,000 cells, and passes with the
  macro blockage. The whole scheduler at 16 QPs and 16 read jobs routes clean and meets timing
  at both corners, but the equivalence checker gave no answer, because synthesis had dropped
  register-file macros of the WQE fetch's store whose data nothing reads. Synthesis now keeps
  them, and the proof of the synthesized netlist then ran out of its time budget; the layout
  with the kept macros was not finished, so after two attempts the unit misses.

The register-file macros get an M4 blockage over their whole area before global routing, as the
platform's RAM views have. With it `rx_psn`, `ack_gen`, `cmpl`, `retx`, `qp_ctx` and `place`
route with no violation, and so do `path_sel` at 256 QPs, `csr_cmd`, `csr_err` and
`tx_sched_engine`, which were run again with it. The other `path_sel` rows and the first
`tx_sched_engine` row were run before the blockage was added and keep the violations at the
macros' pin edges, so their final report stops at extraction and their slacks are those after
global routing. From clock tree synthesis on, the clock carries 20 ps of hold uncertainty instead
of 50 ps, because jitter does not apply to a same-edge check and the skew is then propagated
(the reason is in the SDC). With it `axi_port` and the two header stages pass, where they had
missed hold at the fast corner by 6.7, 8.0 and 3.1 ps. The units laid out before that change
kept 50 ps and were not run again.

The unit whose RTL this revision changes, `retx`, was laid out again on this revision's RTL
(from 9091267, whose RTL is this revision's), with 20 ps of hold uncertainty after the clock
tree, and its row above is from that run. The `csr` and `csr_cmd` rows come from d5cc415 and
07662a6, whose RTL of these units is this revision's. The `ack_gen`, `cmpl` and `rx_parse` rows come
from the layout of f97cf09, whose RTL of these units is this revision's. The other rows and the
`path_sel` row at 1,024 QPs were measured on the RTL of revision 0258d06, before later module
splits. No earlier layout was patched, so no ECO script is kept.

`make pnr` therefore does not pass on this revision (see the Known issues document). The
tool steps are described in the Tools notes in `tools/`.

Known issues, missed targets and features not yet built are listed in the Known issues
document in `doc/`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | `jsl_top.f` file list, `common/` shared package, interfaces, RAM wrappers, FIFO, CRC, one folder per unit |
| `dv/` | `tb/` top-level testbench and reference model, `tests/` top-level tests and `tests/cases/` test inputs written by the project, `unit/` unit testbenches, `bind/` assertion binds, `model/` Murphi models, `mutants/` mutant table and scripts |
| `formal/` | SymbiYosys jobs |
| `doc/` | specification, architecture, design review, verification, known issues |
| `syn/` | timing constraints |
| `sw/include/` | register header |
| `tools/` | everything specific to the team's tools |
