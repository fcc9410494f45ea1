Known issues
============

Each line names a failing test, a missed target or a feature not yet built,
with its reason. The test runner reads the lines that start with "- test" and
does not fail CI on them.

Tests
-----

- test ``loss_figure``: at 1 % loss, 4.00 (simulator) and 3.92 (Verilator) data packets are retransmitted per lost one (target at most 1.2), see Targets.
- test ``reset_stale_flush``: a QP in ERROR whose 16 fetched WQEs wait for CQE write IDs is reset, and the 7 FLUSH CQEs not yet written when the RESET is taken (MSN 9 to 15) are never posted. The test expects all 16, because the specification says every WQE fetched in ERROR completes with FLUSH, while the rule for QP_MODIFY to RESET covers only WQE bursts that are out at the command. The specification does not yet say which holds. No completion of the old incarnation reached the new one.

Targets
-------

- Figure 2 is missed. ``make test ONLY=loss_figure`` measured 4.00 in the simulator and 3.92 in
  Verilator retransmitted data packets per lost one (target at most 1.2), with goodput
  at 100 % and 99.94 % of the loss-free round (target at least 85 %). This is the
  second attempt, after the timeout was changed to resend only the PSNs
  outstanding when the QP's timer last started (11.06 before). Nearly every
  resend still comes from a timeout: with the reorder gap the figure's
  reordering needs (43 PSNs), the loss decision almost never fires, and late
  timeouts still find 4 to 16 PSNs of a QP unSACKed after a whole timeout,
  for a reason not found.
- Timing at 384 MHz is not yet measured on this revision. The last complete
  ``make synth`` run, on the design before the scheduler's QP-order release
  was redesigned, measured a worst slack of -131.9 ps and 128 failing
  endpoints of 572,688, all in the release's tail and predecessor registers,
  with every other unit meeting the clock (the closest were the path
  selector's QP table write at 98.8 ps and the retransmission tracker's second
  stage at 102.0 ps), and synthesis's own estimate of the layout missed the
  clock by 249 ps. That run reported 3,798 RAM macros, 251,402 flops and
  1,214,260 um2 of cell area, 1,031,708 um2 of it in macros. The release now
  applies each pick to the slot list one cycle later, from a register. Its
  packet unit synthesized alone at full size (``jsl_tx_sched_pkt`` with the TX
  buffer, in a flat wrapper) meets the clock in synthesis's estimate of the
  layout by 52 ps, at a port path that the port budget makes look worse than
  it is, and its worst path between registers has 125.8 ps of slack (the
  payload port choice of the TX buffer). ``make synth`` on this revision was
  started twice and did not finish. The first run was stopped after a minute
  of synthesis to take the RAM mapping in, and the second ended after 27
  minutes of synthesis, still in its logic optimization, on a machine at a
  load of about 100. The whole design's slack, failing endpoints, cell area,
  flop count, macro count and longest path per unit are therefore not
  measured. This is the third attempt at
  the clock.
- The scheduler reaches 0.911 packets per cycle in Verilator and 0.905 in the
  simulator at the test's seed (``make test ONLY=tx_sched_rate``), against
  the specification's 0.9. Other seeds gave 0.886 to 0.905 in the simulator,
  because each QP has eight send records, each held about 75 cycles.
- Coverage runs in CI from the test run itself, with the testbench, the tests,
  the proof checkers and the RAM macro models left uninstrumented. Its figures
  on the whole suite are in the README. With two compiler jobs on a loaded
  machine, the instrumented top-level build took 34 minutes against 22 plain,
  and ``goodput`` took 4 % more processor time.

- On the revision with the registered release pick and the single-port MR
  and peer tables, the simulator passes ``tx_sched``, ``tx_sched_init`` and
  ``tx_sched_rate`` (0.906, 0.888 and 0.905 packets per cycle), ``place``,
  ``place_init``, ``tx_build``, ``tx_build_init``, ``loss_macros`` and
  ``goodput`` (97.48 % of 400 Gb/s), and
  the scheduler's unit test passes with seeds 1 and 2 on this design merged
  with the scheduler's restart work, whose checker asserts the QP-order
  release. The protection check's proof reaches both cover points, and its
  bounded check had reached step 11 of 12 without a failure when it was
  stopped. The Verilator runs of these tests, ``goodput_macros`` in both
  simulators, ``make lint`` and ``make synth`` did not finish on this
  revision, so the Verilator and macro-form goodput figures are from the
  revision before. Synthesized alone, the protection check meets the clock in
  synthesis's estimate of the layout by 12 ps, and the new path from the MR
  write register's hit flag has 34.5 ps.
- The last CI run on a clean clone was made before the responder's read-job
  queue fix. After the fix, ``make lint`` and the tests ``read_retire_many``,
  ``retx``, ``tx_sched``, ``tx_sched_init``, ``tx_sched_rate``,
  ``read_jobs_resend``, ``read_retire_ack``, ``fail_read_unanswered``,
  ``read_both_ways`` and ``goodput`` were run in both simulators and pass,
  and the whole suite was not run again. Synthesis was not run on this
  revision, so the timing and area figures above are from the revision
  before it.

Features not yet built
----------------------

- A restart command (QP_CREATE, QP_DESTROY or QP_MODIFY to RESET) waits in
  the scheduler until the QP's WQE bursts are back, so it can take the host's
  read latency, and later commands and doorbells wait behind it.
- Packets decided before a move to ERROR that are still queued when a later
  QP_MODIFY to RESET is taken would leave with the old generation. This was
  found by reasoning and not seen in a test.
- A send chunk given back at RESET or CREATE can be granted again while the
  completion tracker still reads the counters of a late FLUSH of the old
  incarnation. This was found by reasoning and not seen in a test.
- A stale FLUSH retirement after RESET is tested only in the scheduler's unit
  test, because from the top it can arrive only within about ten cycles of
  the RESET.
- The per-QP flag that spreads a failed WQE burst to later bursts is tested
  with one failing QP at a time only.
- A chunk grant to a QP direction that took an unowned chunk while its join
  to the waiter queue was on the way is still held for 2 ms. This was found
  by reasoning and not seen in a test.
- The responder's runnable read-job queue holds one entry per record of the
  pool, so it never fills. No assertion checks that bound, because each
  record is assumed to enter the queue at most once between its allocation
  and its release. A QP taken to RESET or RTR clears its read-job slots in the
  scheduler without returning their records, which could leak records. This
  was found by reasoning and is not tested.
- Other units that hold the verdict broadcast were not checked for a drain
  that depends on the context pipeline, the fault found in the read-job queue.
- The retransmission tracker's commands and Read retirements go ahead of
  expiries, ACKs and sent packets, which take turns. A sent packet taken
  within three cycles was not checked again at the top level under a mass
  timeout.
- A refusal remembered from a NACK that a later ACK overtook can resend a PSN
  that the peer accepted in the meantime. The resend counts once in
  ``RETX_NACK``, and the stale-NACK case has no unit test scenario.
- While ``CTRL.enable`` is clear, NACKs and ECN echoes that find the ACK
  generator's output queue full are discarded and counted under
  ``ACK_FULL`` (37). After a discarded fatal NACK the peer reaches its retry
  limit with RETRY status instead of the NACK's status. A NACK or echo taken
  in the cycle of the write that sets ``CTRL.enable`` can still be discarded.
- An old-generation hardware error event is discarded as it arrives, which
  the ``csr`` unit test shows. ``hwerr_generation`` passes on the design
  before and after that change, so the top-level test does not reach the
  fault.
- No tail-loss probe: a loss at the tail of a QP's sequence waits for a full
  timeout (``tail_loss`` checks this rule).
- A timeout counts a PSN as outstanding from the scheduler's decision, not
  from the wire, and a loss just above the timer's mark waits up to two
  timeouts.
- While a peer keeps refusing, refused resends take every expiry, so a lost
  PSN that no SACK reveals waits until the refusals stop. With the
  scoreboard pool empty, a QP keeps only its last refused PSN, which is
  resent at expiry even when it has been SACKed, and a QP with only refused
  PSNs takes a scoreboard.
- A loss is charged to the path of the PSN's first transmission, even when
  the lost copy was a resend on another path.
- An ECN echo ACK that arrives behind ``una`` fails the ACK window check and
  raises no rate hook event.
- The context pipeline arbiter can starve an internal source whose QP
  alternates with another source's. This was found by reasoning and is not
  proved.
- ``CQ_FULL`` (counter 55) has no source.
- The bitmap pool cannot be exhausted at full size, because every QP that
  holds a bitmap also holds a counter chunk and both pools have 512 entries,
  so ``BMP_POOL`` is only reachable at reduced sizes.
- In the simulator, the ``cmpl`` unit test once measured a send CQE latency
  of 55 cycles during its full-CQ phase when its random stream was shifted.
  A traced rerun passed and the cause was not found.
- The RAM macro form runs in ``goodput_macros`` and ``loss_macros``. The MR
  table and the builder's peer table moved to single-port RAMs (32 and 4
  macros instead of 384 and 32), so the wrappers' tiling of the elaborated
  design gives 3,450 macros against 3,830 by the same rules before. This count
  is computed, not yet read from a ``make synth`` run. The rest stays on
  register files, still many for a layout: the other tables are read and
  written in one cycle by their read-modify-write pipelines or take their
  writes as events that cannot wait, and none of them was banked. The
  single-port RAMs take about 25 % more area per bit than the register files.
- While an MR write waits for a cycle in which the check pipeline does not
  read the MR table, a second ``MR_WRITE`` is held, so under a check in every
  cycle it waits as long. No test presents two MR writes under such a load.
- The scheduler's wake queue, chunk waiters, tag ring and QP-order release
  carry no assertions yet, and its unit test reads scheduler internals by
  hierarchical name.
- Formal proofs of the completion tracker, the retransmission tracker and the
  context pipeline as a whole are not written. ``make formal`` proves the
  protection check (12 cycles), the PSN tracker (28 cycles) and the context
  pipeline's arbiter (unbounded).
- A test that stops before its end leaves no coverage data, so the coverage
  report leaves out by name the tests listed here as failing in Verilator.
- Mutant row 32 (the egress beat queue's full check) survives the
  ``tx_build`` unit test, including long MAC stalls with every source busy,
  and is waived. This is a gap in the test, not a proof that the line is
  safe.
- The review of the last architecture changes was made by reading the RTL,
  and most of its findings are open (see the Design review document).
- ``make pnr`` is not set up: no layout, no equivalence check of a netlist
  and no netlist simulation from an unknown state.
- The steering bit cannot be set below 12.
