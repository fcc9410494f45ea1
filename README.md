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
  operations and sent packets, the sent stream is paced by the fill of the ACK queue whatever
  the kind of the ACKs in it, and the timer wheel moves a QP only when its deadline comes
  earlier.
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
They come from `.ci/run` of b986f04, whose RTL and tests are this revision's (Verilator, seed 1),
unless the simulator is named.

| figure | requirement | measured | target |
|---|---|---|---|
| goodput, 64 KB Writes on 64 QPs over 16 paths, reordering up to 128 deep, 1 us host latency | at least 93 % of 400 Gb/s | 97.49 % | `make test ONLY=goodput` |
| the same with every QP starting at the same PSN | at least 93 % | 97.48 % | `make test ONLY=goodput_same_psn` |
| CQE latency from the last write response | at most 48 cycles | 27 cycles, 28 in the simulator | `make test ONLY=cqe_latency` |
| CQE latency beside a storm of one-beat Writes | at most 48 cycles | 28 cycles, 30 in the simulator | `make test ONLY=cqe_latency_storm` |
| retransmitted data packets per lost one under 1 % loss | at most 1.2 | 1.000 (50 lost, 50 resent, 48 on a GAP NACK and 2 by timeout) | `make test ONLY=loss_figure` |
| goodput under 1 % loss, share of the loss-free round | at least 85 % | 99.99 % | `make test ONLY=loss_figure` |
| 10 % corrupted ingress over ten defect classes | no stray write, every drop counted | 11.10 % of frames over 29 classes, no stray write, every cause matched (11.03 % over 30 classes in the simulator) | `make test ONLY=corrupt_ingress` |
| goodput with one of 16 paths black-holed | none stated | 93.19 % of 400 Gb/s | `make test ONLY=goodput_black_hole` |
| context pipeline probes per waiting hole, 256 holes at a reorder time of 16 us | one per hole (specification) | 0.98 on average, at most 1 | `make test ONLY=hole_probe_load` |
| goodput of 64 QPs beside those 256 holes | 93 % of the line the hole QPs leave | 92.18 % of 400 Gb/s (90.00 % required) | `make test ONLY=hole_probe_load` |
| MR_WRITE from its command to done under receive bursts | within the specification's waits | at most 372 cycles (bound 465) | `make test ONLY=mr_write_load` |
| scheduler alone, packets per cycle over ten QPs with acknowledgments fed directly, seeds 1 to 6 | at least 0.9 (specification) | 0.895, 0.920, 0.931, 0.923, 0.929, 0.892 (missed at seeds 1 and 6), 0.908 to 0.930 in the simulator | `make test ONLY=tx_sched_rate` |
| one instance, packets per cycle over ten QPs of one-beat Writes against a peer model that ACKs every packet at once | at least 0.9 (specification) | 0.726, 0.724 in the simulator (missed) | `make test ONLY=small_msg_rate_peer` |
| the same with 160 Writes per QP over shared CQs, 10 % to 80 % of the first sends | at least 0.9 (specification) | 0.733, 0.730 in the simulator (missed) | `make test ONLY=small_msg_steady` |
| the same with an ACK every second packet | at least 0.9 (specification) | 0.755, 0.754 in the simulator (missed) | `make test ONLY=small_msg_steady2` |
| the same with an ACK every eighth packet | at least 0.9 (specification) | 0.645, 0.625 in the simulator (missed) | `make test ONLY=small_msg_rate_peer8` |
| the same with instance B as the peer, the ACK after B's placement and retirement | at least 0.9 (specification) | 0.449, 0.447 in the simulator (missed) | `make test ONLY=small_msg_rate` |
| 48 QPs of one-beat Writes, one packet in five CE-marked, the peer answering a marked packet with an ECN echo beside its ACK | no frame dropped, no resend, one ECN event per echo (specification) | 286 events for 286 echoes, no drop, no timeout | `make test ONLY=ecn_ack_load_48` |
| ten QPs of 80 such Writes with half of the packets marked | as above | 399 events for 399 echoes, no drop, no timeout; at the reduced sizes one ACK frame dropped in Verilator (missed) | `make test ONLY=ecn_ack_half` |
| line and branch coverage | at least 90 % each | 99.0 % lines, 98.0 % branches, 84 of 84 cover points, over the tests that passed in Verilator | `make coverage` after `make test COVERAGE=1` |
| worst setup slack at 384 MHz, slow corner, before placement | at least 0 | +142.5 ps, no failing endpoint of 567,463; synthesis's estimate of the layout meets the clock by 1 ps | `make synth` |

The goodput ceiling for 4 KB payloads on IPv4 is 4096 / 4202 bytes on the wire, 97.48 %.
`make synth` reported 1,482,428 cells, 273,130 flops, 3,419 RAM macros and
1,408,450.4 um2 of cell area, 1,206,269.0 um2 of it in macros, and prints the macro count of
every array. The context pipeline's configuration, reorder and peer tables, the MR table, the
builder's peer table and the large RAM-backed FIFOs are on single-port RAMs, and every other
array is read and written in one cycle and stays on register files. The RAM macro form
(`goodput_macros`, `loss_macros`) runs in the tests.

Longest path per unit before placement at the slow corner (`make synth`, slack in ps against
2,604 ps):

| unit | slack | start and end of the path |
|---|---|---|
| `csr` | 142.5 | error queue's input QP to its order count |
| `retx` | 301.1 | retransmit queue's pending mask to its run entries |
| `tx_sched` | 332.1 | packet unit's released slot to the release order |
| `place` | 333.9 | protection's read table row to the end check |
| `top` | 355.1 | `paddr` to `prdata` |
| `qp_ctx` | 415.9 | scheduler's job operation count to the configuration RAM |
| `cmpl` | 430.7 | CQ producer index to the window RAM |
| `path_sel` | 479.3 | lookup RAM to the path response |
| `rx_psn` | 568.8 | pipeline stage 7 to the bitmap request |
| `tx_build` | 636.3 | `tx_tready` to the beat queue's count |
| `ack_gen` | 782.6 | hole timer queue's read pointer to its count |
| `axi_port` | 907.2 | `m0_wready` to the write order count |
| `crc32c` | 1072.9 | input end flag to the partial CRC |
| `rx_parse` | 1100.5 | header queue's read pointer to the descriptor queue's count |

Other checks of this revision:

- `make test`: in `.ci/run` of b986f04, 159 runs in Verilator and 78 in the simulator (the unit
  tests, the proof checkers, the top-level tests marked `@both` and those listed as failing in
  Verilator). 223 passed, and `tx_sched_rate`, `tx_sched_rate_6`, `reset_outputs` and
  `ecn_ack_half_reduced` (Verilator), and `small_msg_rate`, `small_msg_rate_peer`,
  `small_msg_rate_peer8`, `small_msg_steady` and `small_msg_steady2` (both simulators) failed as
  listed in the Known issues document, each with the failure text its line names.
- `make netlist` runs as the last step of `make pnr` (see Layout of the units).
- `make mutants`: 30 rows, run in the simulator. In `.ci/run` of b986f04 29 were killed and row
  32 survived, which the beat queue proof shows to be equivalent (see the Verification notes).
- `make formal`: seven jobs pass in `.ci/run` of b986f04, the protection check (bounded, 12 cycles), the PSN tracker
  (bounded, 28 cycles), the completion tracker (bounded, 38 cycles), the retransmission tracker's
  resend path with sent runs of 1 to 8 packets (bounded, 5 and 12 cycles), the context pipeline
  against a serial copy (bounded, 30 cycles, three operations), the arbiter's wait bounds
  (unbounded, PDR) and the egress beat queue's room (unbounded, k-induction). What each leaves
  out is in the Verification notes.
- `make model`: all ten configurations passed with two threads on an earlier revision, among
  them four with the ACK merge and the late record of sent runs at the sender (see the
  Verification notes). The retry protocol is unchanged since, and the models were not run on
  this revision.
- `make synth` of 1a8c026, whose RTL is this revision's, passes: the clock is met before
  placement by 142.5 ps (synthesis took 11 minutes with three threads beside layouts, timing
  1.5 minutes). The tracker's stage 1 now checks the SACK bitmap by blocks against the span, with
  no encoder chain, and the check has 1,104 ps of slack when the tracker is synthesized alone.
- `.ci/run` on a clean clone of b986f04 with an empty HOME passed in 36 minutes on eight cores,
  beside three layouts of `make pnr`. The two-core time was not measured on this revision, which
  adds five top-level tests; `.ci/run` of d6f1e00 took 61.8 minutes on two cores.

### Layout of the units

`make pnr` synthesizes each unit and takes it through the stock OpenROAD flow on ASAP7 at the
slow (WC) and fast (BC) corners at 384 MHz, then proves the routed netlist equal to the unit's
RTL, and finally runs `make netlist`. One configuration and one constraint file in `syn/pnr/`
serve every unit, and the unit's sizes are set there. Units run side by side, and the target
fails when any unit misses setup or hold at either corner, leaves a router DRC violation or an
open net, or is not proved. Every unit of `jsl_top` is laid out:

- Whole at full size, where synthesis gives it under 40,000 cells: `path_sel`, `ack_gen`,
  `axi_port`, `rx_psn` and one hardware error queue of the register file (`csr_err`).
- Whole at full size although over 40,000 cells: `place`, and `rx_parse` and `tx_build`, whose
  2,048-bit beat and CRC-32C do not shrink with any size. The CRC-32C over 256 bytes is also
  laid out alone (`crc32c`).
- At reduced sizes, because they are over 40,000 cells at full size: `cmpl`, `retx` and `qp_ctx`
  (with the PSN tracker) at the sizes that gave the fewest cells, the register file (`csr`) at
  32 QPs with its command engine and error queues alone at 1,024 QPs (`csr_cmd`), and the send
  scheduler (`tx_sched`) at 16 QPs and 16 read jobs with its engine alone at 256 QPs
  (`tx_sched_engine`).

The top's own logic outside the units (the APB read multiplexer and the wiring) is not laid out
alone. The rows below were measured by the script of `make pnr` on the RTL and configuration of
this revision, from the clock tree on with the skew bounded at 100 ps and 20 ps of hold
uncertainty (the reasons are in the SDC and the Tools notes). Cells are counted after layout,
without fill and tap cells. Slacks are in ps.

| unit | sizes | cells | macros | setup WC | hold WC | setup BC | hold BC | DRC | equivalence |
|---|---|---|---|---|---|---|---|---|---|
| `tx_sched` | 16 QPs, 16 read jobs | 292,405 | 772 | 47.0 | 20.3 | 416.6 | 14.7 | 0 | undecided (missed) |
| `place` | full | 215,644 | 128 | 403.2 | 16.7 | 617.6 | 7.8 | 0 | proved |
| `tx_build` | full | 160,974 | 49 | 458.9 | 15.0 | 639.4 | 7.2 | 0 | proved |
| `retx` | 1,024 QPs, 128 boards | 122,186 | 88 | 172.2 | 16.8 | 517.5 | 15.9 | 0 | proved |
| `rx_parse` | full | 122,130 | 72 | 925.3 | 15.1 | 1292.1 | 10.6 | 0 | proved |
| `path_sel` | full | 93,446 | 432 | 129.6 | 53.6 | 492.0 | 16.2 | 0 | proved |
| `tx_sched_engine` | 256 QPs | 84,959 | 102 | 63.9 | 52.3 | 443.5 | 17.7 | 0 | proved |
| `cmpl` | 256 counters, 8 CQs, 16 QPs | 71,498 | 16 | 298.2 | 31.7 | 575.2 | 14.4 | 0 | proved |
| `qp_ctx` | 256 QPs, 64 bitmaps, 128 peers | 71,032 | 28 | 82.4 | 23.1 | 463.6 | 8.1 | 0 | proved |
| `axi_port` | full | 47,250 | 0 | 587.8 | 41.6 | 711.8 | 19.3 | 0 | proved |
| `csr` * | 32 QPs | 46,670 | 0 | 176.2 | 46.2 | 508.8 | 18.8 | 0 | proved |
| `csr_cmd` * | 1,024 QPs | 32,573 | 22 | 409.2 | 41.0 | 717.4 | 16.2 | 0 | proved |
| `crc32c` * | 256 bytes | 30,362 | 0 | 1269.6 | 41.4 | 1496.7 | 18.5 | 0 | proved |
| `ack_gen` * | full | 21,403 | 26 | 624.1 | 38.6 | 1134.7 | 12.6 | 0 | proved |
| `csr_err` * | full | 22,177 | 14 | 1023.2 | 32.5 | 1338.1 | 15.0 | 0 | proved |
| `rx_psn` * | full | 13,015 | 17 | 244.2 | 32.1 | 982.9 | 16.5 | 0 | proved |

The scheduler is synthesized for the proof with the rewrites that are hardest to prove left out
(see the Tools notes), and the scheduler and the path selector place their macros with a 5 um
halo, because with 2 um the router found too few tracks between the macros and the die edge.
The rows come from plain `make pnr` on a clean clone of 6f4410c, whose RTL and layout settings
are this revision's (98 minutes on eight cores, three units at a time, beside `.ci/run`). The
disk filled during that run, and the six units marked * failed there for lack of space; their
rows come from the same script on a2e8148, whose RTL of these units and whose settings for them
are this revision's. `make netlist` passed in the same run (3,691 cycles out of reset of each
instance checked, none with an unknown control output). The scheduler routes clean and meets
timing, but its proof of the routed netlist ended without an answer after 33 minutes ("no
relation between the registers was found"), while the same synthesis's netlist was proved before
layout, so `make pnr` still fails (Known issues). No layout was patched, so no ECO script is kept.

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
