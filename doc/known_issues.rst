Known issues
============

Each line names a failing test, a missed target or a feature not yet built,
with its reason. The test runner reads the lines that start with "- test" and
does not fail CI on them.

Tests
-----

- test ``bcast_fill_cmpl``: the completion tracker of B never held the verdict broadcast in the simulator at seed 1 on the merged revision, where it held for 20 cycles before the completion window's recheck queues were split. The 2,048 zero-length WRITE_IMMs behind held CQE writes no longer fill its queue, so the test does not reach its condition. A stimulus that fills the queue is not found yet.
- test ``tx_sched_rate``: the scheduler's packet rate at the test's seed is 0.898 packets per cycle in Verilator and 0.880 in the simulator, against the specification's 0.9, see Targets.

Targets
-------

- Figure 2 is met. With the loss decided on time and the testbench's
  transmit MAC held to the line rate, ``make test ONLY=loss_figure`` at seed
  1 measured 1.000 retransmitted data packets per lost one in Verilator in
  ``.ci/run`` of this revision (45 lost, 45 resent, every one on a GAP NACK),
  against at most 1.2, and goodput at 100.00 % of the loss-free round (at
  least 85 %). The simulator measured the same ratio on an earlier
  revision (35 lost, 35 resent). The earlier figures (4.00 and 3.92) came from
  the count-based decision with an unpaced transmit MAC, whose fabric queue
  spread one-way delays over 171 us, above the 100 us timeout.
- With one of 16 paths black-holed, ``make test ONLY=goodput_black_hole``
  measured 92.99 % of 400 Gb/s in Verilator, where the count-based decision
  gave 97.48 %. No figure is required for this case. Each QP has several
  holes at once on the dead path, which the loss decision on time NACKs one
  after another (see Open faults and limits).
- Timing at 384 MHz is missed. ``make synth`` on this revision, with the
  read job return merged, measured a worst slack of -267.4 ps before
  placement with 16 failing endpoints of 553,966, every one in the
  scheduler's packet unit: from the released slot register through the
  QP-order release to ``out_failed``, ``turn`` and ``released_slot``
  (48 cells of and-or logic), and 13 endpoints at the descriptor RAM's read
  address (-74.7 ps). Synthesis's own estimate of the layout missed the
  clock by 411 ps. Every other unit meets the clock before placement, the
  closest being the retransmission window (+171.6 ps) and the top's APB read
  path (+180.0 ps). The run reported 1,427,729 cells, 267,911 flops, 3,279
  RAM macros and 1,350,975.6 um2 of cell area, of which 1,155,428.0 um2 in
  macros. Synthesis took 5 minutes and timing 1 minute on a machine that ran
  CI beside it. Before the release was redesigned, ``make synth`` measured
  -131.9 ps with 128 failing endpoints in the release's tail and predecessor
  registers and missed the layout estimate by 249 ps, which stays the best
  whole-design figure. The registered pick moved the failing path from the
  predecessor clear to the slot released a cycle later, so the redesign did
  not close it. This is the fourth attempt at the clock.
- Blocks were also synthesized alone at full size before the whole run
  finished (see the Tools notes):
  those with plain ports, and the context pipeline and the builder's frame
  assembler through flat wrappers that are not kept in the project. A third
  of the period goes to the world at every port, so a path from port to port
  has 886 ps. In synthesis's estimate of the layout these miss the clock,
  each on such a path: the scheduler's decision (``jsl_tx_sched_decide``,
  -316 ps, 1,119 ps from ``op_psn`` to ``pkt_new``), its ready queues (-166
  ps), the completion window (-26 ps) and the retransmission window (-3 ps).
  Every other block meets it: the context pipeline with its arbiter, tables
  and PSN tracker (+41 ps, and +38 ps before the single-port tables), the
  completion counters (+15 ps on a path of 2.5 ns between registers, -94 ps
  before repair), the completion pool (+11 ps) and return (+36 ps), the
  retransmit queue (+3 ps), the command engine (+26 ps), the hardware error
  queue (+175 ps), the frame assembler (+1 ps, from ``start_en``, which is a
  register bit in the design) and seven more by 196 ps or more. Before
  repair the context pipeline's worst path runs from a source's valid
  through the arbiter to a RAM address (-458 ps, and -602 ps before the
  single-port tables). The placement, path selector, ACK generator, host
  ports, parser and the scheduler's engine, packet unit, fetch and jobs were
  not synthesized alone.
- The single-port RAMs and banks cut the macro count but not the macro area.
  ASAP7's register files hold a bit in less area (275 um2 for 8,192 bits)
  than its single-port RAMs (3,354 um2 for 79,872 bits), and narrow arrays
  fill the 39-bit word of the 2048 x 39 shape poorly. By the wrappers'
  tiling rules the macros took 1,139,926 um2 before the scheduler's read job
  lane tables were added, against 1,044,000 um2 before the context
  pipeline's tables and the FIFOs moved. ``make synth`` of this revision
  reports 1,155,428.0 um2 in 3,279 macros.
  Only the ACK timer queue is smaller in banks (6,708 um2 against 8,806).
- The scheduler's packet rate at the unit test's seed: ``make test
  ONLY=tx_sched_rate`` measured 0.898 packets per cycle in Verilator and
  0.880 in the simulator, against the specification's 0.9. Before a restart
  waited for the return of its read job records the figures were 0.889 and
  0.876, and the change moved only the test's random stream, as the rate
  phase has no Reads. Seeds 1 to 6 gave 0.876 to 0.907 in the simulator
  before. In the simulator's run a decision was issued in every one of the
  1,137 cycles, and 133 decisions sent no packet. Of these, 100 were QPs
  polling for a send chunk, because the phase runs 14 QPs over 10 chunks and
  the waiter queue holds 8. On a copy with a 16-entry waiter queue the polls
  went away, but their decisions became fetches of QPs with nothing loaded
  (52) and idle cycles (20), and the rate rose only to 0.901. A waiter queue
  with one entry per QP gave 0.891. Neither was taken, as both stay inside
  the spread of the seeds. The supply of loaded send records is the limit,
  because a QP that has sent everything it holds spends a decision of its
  own on each WQE fetch. Raising the rate needs the fetch decided beside the
  pipeline.
- CI time. ``.ci/run`` on a clean clone of this revision took 2,209 s (37
  minutes) on six cores (``taskset -c 2-7``), while the two-core run below
  used the other two and synthesis's timing ran for its first minute, against
  the half hour it aims at. It was not run on eight idle cores. The longest
  step was the protection check's bounded proof, which ended 9 minutes after
  the tests. On two cores (``taskset -c 0,1``) ``.ci/run`` of an earlier
  revision, with the first pass of the build changes (instrumented eval code
  at ``-O1``, proof checkers in their unit builds), took 5,854 s (97.6
  minutes), within the 100 minutes allowed but with little margin. The later
  changes (unit builds at ``-O0``, 16 compile groups for the top-level
  builds, replayed cover traces) and the tests added since were not measured
  on two cores. Their test step counted 129.3 processor minutes against
  133.5 (see the Verification notes, CI time).

Open faults and limits
----------------------

- ``hwerr_generation`` now keeps the command engine busy with a destroy that
  waits for a slow WQE fetch, so the live QP's fetch error waits in the engine
  from cycle 23,730 to 37,867 while the two old read errors come back at
  cycles 34,672 and 34,676 (``make test-full ONLY=hwerr_generation``, seed 1,
  in the simulator). On a copy of the RTL whose filter keeps every event, the
  test still passes in the simulator, so it does not reach the filter, while
  the ``csr`` unit test fails on that copy. The old read errors of the test
  are most likely dropped with their packets in the scheduler before any
  event is raised, so the filter may be unreachable from the ports. This was
  not shown by a proof or a traced run.
- The completion tracker held the verdict broadcast for only 20 cycles in
  ``bcast_fill_cmpl`` (``make test-full ONLY=bcast_fill_cmpl``, seed 1, in the
  simulator), although B's CQE writes waited 30,000 cycles behind 2,048
  zero-length WRITE_IMMs. A run of the same test with B's write channel left
  free, outside the suite, held for 815 cycles, so the queue is filled by the
  rate of the zero-length messages and not by the held CQE writes. That the
  tracker never waits on the context pipeline still rests mostly on reading.
- In a scratch run outside the suite (64 QPs at MTU 256, each sending eight
  WRITE_IMMs of 1,024 bytes from A, every payload on a page of B's host port
  1, B's port 0 holding its write channel for 30,000 cycles, seed 1), B's
  placement held the verdict broadcast for 8,391 cycles, although port 0
  carried only CQE writes and the Architecture notes say that placement
  waits only for host write IDs and write responses. Not traced.
- Holes of one QP are NACKed one after another. The tick of the next hole is
  taken only when the cumulative point reaches it, so a QP with several holes
  gets one GAP NACK per reorder time plus round trip.
- A QP probes itself through the context pipeline every ``ACK_DELAY`` while
  a hole waits for its NACK. With many QPs holding holes under spraying,
  these probes take a share of the pipeline's operations that is not bounded
  apart from the number of bitmaps.
- With the bitmap pool empty, the PSNs after a lost one are refused, no gap
  opens, and each expiry resends only the refused PSNs without a retry, so the
  lost PSN waits until a bitmap is free when a resend arrives. At full size the
  pool cannot be exhausted, because every QP that holds a bitmap also holds a
  counter chunk and both pools have 512 entries, so ``BMP_POOL`` is reachable
  at reduced sizes only.
- A loss with no later packet of its QP (the last PSNs of a sequence) waits
  for a full timeout, because the receiver holds no hole for it
  (``tail_loss`` checks this rule).
- A GAP NACK that the ACK generator discards while ``CTRL.enable`` is clear is
  not sent again, because its hole is already marked NACKed, so the hole
  waits for the timeout. After a discarded fatal NACK the peer reaches its
  retry limit with RETRY status instead of the NACK's status.
- The context pipeline departs from serial execution at the bitmap pool. An
  index freed in write-back can be popped only from the next cycle, so a
  packet of another QP right behind the release that needs the last bitmap is
  dropped with ``BMP_POOL`` where serial execution would accept it.
- A restart command (QP_CREATE, QP_DESTROY or QP_MODIFY to RESET) waits in the
  scheduler until the QP's WQE bursts are back, so it can take the host's read
  latency, and later commands and doorbells wait behind it.
- Send frees that arrive while a restart runs in the completion tracker wait
  in the pool until the tracker's command is done, whatever their QP. The
  checker's chunk holder assertion covers the counter reads of send CQEs only.
- A stale FLUSH retirement after RESET is tested only in the scheduler's unit
  test, because from the top it can arrive only within about ten cycles of the
  RESET.
- The per-QP flag that spreads a failed WQE burst to later bursts is tested
  with one failing QP at a time only.
- A refusal remembered from a NACK that a later ACK overtook can resend a PSN
  that the peer accepted in the meantime. The resend counts once in
  ``RETX_NACK``, and the stale-NACK case has no unit test scenario.
- While a peer keeps refusing, refused resends take every expiry, so a lost
  PSN that no NACK reveals waits until the refusals stop. With the scoreboard
  pool empty, a QP keeps only its last refused PSN, which is resent at expiry
  even when it has been SACKed, and a QP with only refused PSNs takes a
  scoreboard.
- A timeout counts a PSN as outstanding from the scheduler's decision, not
  from the wire, and a loss just above the timer's mark waits up to two
  timeouts.
- A loss is charged to the path of the PSN's first transmission, even when the
  lost copy was a resend on another path.
- While an MR write waits for a cycle in which the check pipeline does not
  read the MR table, a second ``MR_WRITE`` is held, so under a check in every
  cycle it waits as long. No test presents two MR writes under such a load.
- The steering bit cannot be set below 12.

Verification not complete
-------------------------

- The 48-cycle CQE latency bound is shown in simulation only, on the streams
  of the ``cmpl`` unit test and the top-level ``cqe_latency`` tests (see the
  Verification notes). No proof or analysis bounds it when the windows of
  many QPs become ready at once.
- The completion tracker's proof (``formal/cmpl``) is bounded at 38 cycles,
  which reach a second posting but no FLUSH posting and no posting after a
  restart, so those paths are checked in simulation only.
- The proof that the context pipeline matches a serial copy of itself
  (``formal/qp_ctx_serial``, three operations in 30 cycles) passes, but took
  343 s of process time for its check and 641 s for its cover task on a loaded
  machine, over the five minutes a job is given.
- The retransmission tracker's resend bound is proved only with at most one
  resend request ahead and from the window's take of an expiry. Deeper resend
  queues are checked only by the bound checker in the unit testbench.
- The pipeline Murphi model does not carry the hole tick and NACKed flag of
  the loss decision on time. Their forwarding is covered by the serial
  comparison in simulation, where the tick is replayed, and not by the model
  or the proof, where the tick does not turn.
- The retry model's recreate configuration took 505 s with four threads on a
  machine loaded far past its cores, over ``make model``'s 300 s limit, and was
  not timed again on an idle machine.
- The RAM macro form runs in ``goodput_macros`` and ``loss_macros``, which
  passed in Verilator in ``.ci/run`` of this revision, and in the simulator
  on the revision before the scheduler's read job return.
  With the context pipeline's configuration, reorder and peer tables on
  single-port RAMs and the large RAM-backed FIFOs in two single-port banks
  (see the Architecture notes), ``make synth`` reports 3,279 macros, which
  include the 65 of the scheduler's read job lane and owner tables. The
  other tables are read and written in one cycle, and none of them was
  banked.
- ``make pnr`` does not pass. Units with RAM macros leave router DRC
  violations around the ``fakeregfile`` macros, every one of them within
  2.5 um of a macro, on M4 and M5. The platform's views put a signal pin on every M4
  track of the pin edge, and the macro's own M4 power stripes end 24 nm
  beyond the pins of their rows, under M4's end-to-end spacing of 40 nm, so a
  wire into such a pin cannot be clean. Of the 1,426 violations left in
  ``rx_psn``, 828 lie at pins in power stripe rows, 123 at other pins and 475
  elsewhere around the macros. ``rx_psn`` at full size (17 macros) met timing after
  global routing (worst setup slack 179.9 ps at WC, worst hold slack 20.0 ps
  at BC) and kept 1,426 violations after 16 router iterations. A first run had
  reached 1,239 after 12 iterations. On the same global route, a router run
  with vias kept in pins up to M3 came to the default's count after three
  iterations (1,593), and one with wires allowed off the tracks to about the
  same after two (1,931 against 1,918). With shorts left, the final report's
  extraction refuses the layout, so the final report has no
  figures and the summary fails these units for a missing report. The routed
  netlist of ``rx_psn``, written before the extraction, was proved equal to
  its RTL. ``ack_gen`` at full size (57 macros) met timing after global
  routing (worst setup slack 684.5 ps at WC, worst hold slack 20.1 ps at BC),
  kept 4,472 violations after 8 router iterations and has its routed netlist
  proved. ``path_sel`` at 1,024 QPs (108 macros) met timing after global
  routing (worst setup slack 32.1 ps at WC, worst hold slack 20.0 ps at BC),
  but the router left nets unrouted and 10,844 violations after 8 iterations,
  so the flow stopped there with no netlist to prove. At 256 QPs (27 macros)
  with the same floorplan it met timing after global routing (22.8 ps at WC,
  20.0 ps at BC) and again left nets unrouted, with 3,453 violations after 8
  iterations and more nets than tracks between the macros. With the core at
  20 % utilization instead of 40 % every net was routed, timing after global
  routing was 54.9 ps at WC and 20.0 ps at BC, 5,151 violations were left
  after 8 iterations, most on M4 and at least 5,138 of them within 2.5 um
  of a macro, and the routed netlist was proved. It was not tried at its
  full size of 4,096 QPs (432 macros). The units without macros route clean
  (see the Verification notes, Layout).
- ``axi_port`` misses hold at the fast corner by 6.7 ps (``make pnr
  PNR_UNITS=axi_port``), from an input port (``pay_wr_w``) to the payload
  write register slice. Its wide data ports feed registers with no logic
  between, and with a minimum input delay of 20 ps, 50 ps of clock
  uncertainty and the skew to the reference flop of the port delays, each
  such path needs some 70 ps of delay. A second run with a hold margin of
  50 ps instead of 20 ps found 13,545 endpoints short of that margin, stopped
  at the hold repair's limit of 9,068 buffers and ended at -10.3 ps, so the
  first figure stands. Setup is met at both corners, the route is clean and
  the routed netlist is proved.
- The header stages of the receive parser and the frame builder miss hold
  at the fast corner, ``rx_parse_hdr`` by 8.0 ps and ``tx_build_hdr`` by
  3.1 ps (``make pnr PNR_UNITS=rx_parse_hdr`` and ``tx_build_hdr``). The
  worst path of ``rx_parse_hdr`` runs between two header pipeline stages
  through one inverter and one AO32 gate. Hold was repaired to 20 ps on the
  global route and was lost in detailed routing. A second run of each with
  a hold margin of 50 ps found 3,500 to 4,600 endpoints short of that margin,
  stopped at the hold repair's buffer limit and ended at -11.4 ps and
  -14.9 ps. A third run with 30 ps stopped at the same limit and ended at
  -10.6 ps and -10.0 ps, so the first figures stand. Setup is met at both
  corners, the routes are clean and the routed netlists are proved.
- The register file command engine (``csr_cmd`` at 1,024 QPs, 22 macros)
  and one hardware error queue (``csr_err`` at full size, 14 macros) meet
  timing after global routing (worst setup slack 364.4 ps and 917.2 ps at
  WC, worst hold slack 20.0 ps and 20.1 ps at BC) and leave the macro pin
  violations described above, 713 after 8 router iterations and 1,319 after
  12, almost all on M4. Every one of the 713 and at least 1,307 of the 1,319
  lie within 2.5 um of a macro. Both routed netlists are proved. The
  register file whole at 32 QPs (``csr``) passes.
- ``make pnr`` does not lay out the whole receive parser, frame builder or
  send scheduler. ``rx_parse`` (80,985 cells) and ``tx_build`` (121,066)
  carry the 2,048-bit MAC beat through a CRC-32C over 256 bytes and, in the
  builder, a 256-byte rotator. The beat width is a package constant, so no
  size brings them under 40,000 cells, and only their header stages and the
  ``crc32c`` unit are laid out. ``tx_sched`` came to 241,877 cells and 934
  macros at 1,024 QPs, and its engine alone to 71,097 cells at 256 QPs and
  126,597 at 16 QPs and 32 chunks. Synthesis's estimate of the layout of
  that engine at 256 QPs misses the clock by 218 ps, on the path from the
  read row register of a lane PSN table (``g_lane[0].u_psn``) to the packet
  output (``pkt``). ``make pnr PNR_UNITS=tx_sched_engine`` at 256 QPs (102
  macros, 105,007 cells after global routing) missed setup on that path by
  18.7 ps at WC after global routing, behind a clock tree of 628 ps to the
  register, held hold at BC (20.0 ps) and left nets unrouted and 14,999
  violations after 8 router iterations, so there is no routed netlist to
  prove. A second attempt was not made. ``cmpl``, ``retx``, ``place`` and ``qp_ctx``
  have no flat wrapper and no entry in the layout configuration yet, so
  ``make pnr`` fails on them.
- The review of the architecture changes before this revision was made by
  reading the RTL, and its findings marked open stay open (see the Design review
  document).
- A test that stops before its end leaves no coverage data, so the coverage
  report leaves out by name the tests listed here as failing in Verilator.
