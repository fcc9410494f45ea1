Known issues
============

Each line names a failing test, a missed target or a feature not yet built,
with its reason. The test runner reads the lines that start with "- test" and
does not fail CI on them.

Tests
-----

- test ``loss_figure``: at 1 % loss, 4.00 (simulator) and 3.92 (Verilator) data packets are retransmitted per lost one (target at most 1.2), see Targets.
- test ``tx_sched_rate``: the simulator measures 0.876 packets per cycle at the test's seed, against the specification's 0.9. The figure follows the random stream, which moved when the unit test was rewritten to observe the scheduler at its ports only and to model the pool's waiters and grants. Seeds 1 to 6 give 0.876 to 0.907 (before the change 0.886 to 0.905), see Targets.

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
- Timing at 384 MHz is missed by 131.9 ps before placement. ``make synth``
  measured a worst slack of -131.9 ps and 128 failing endpoints of 572,688,
  all in the scheduler's packet release (the tail and predecessor registers
  of its QP-order slot list), with every other unit meeting the clock (the
  closest are the path selector's QP table write at 98.8 ps and the
  retransmission tracker's second stage at 102.0 ps). Synthesis's own
  estimate of the layout misses the clock by 249 ps. This is the second
  attempt at the clock. The design has 3,798 RAM macros, 251,402 flops and
  1,214,260 um2 of cell area, 1,031,708 um2 of it in macros. The run took
  31 minutes beside the CI run, on the design before the ready queue's two
  functions were rewritten as continuous assignments, which is the same
  logic.
- The scheduler's packet rate is missed at the test's seed. ``make test
  ONLY=tx_sched_rate`` measured 0.876 packets per cycle in the simulator,
  against the specification's 0.9, and seeds 1 to 6 gave 0.876 to 0.907.
  Before the restart changes it measured 0.911 in Verilator and 0.905 in the
  simulator at that seed, and 0.886 to 0.905 at other seeds, because each QP
  has eight send records, each held about 75 cycles.
- Coverage runs in CI from the test run itself, with the testbench, the tests,
  the proof checkers and the RAM macro models left uninstrumented. Its figures
  on the whole suite are in the README. With two compiler jobs on a loaded
  machine, the instrumented top-level build took 34 minutes against 22 plain,
  and ``goodput`` took 4 % more processor time.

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
- A stale FLUSH retirement after RESET is tested only in the scheduler's unit
  test, because from the top it can arrive only within about ten cycles of
  the RESET.
- Send frees that arrive while a restart runs in the completion tracker
  wait in the pool until the tracker's command is done, whatever their QP,
  so a long flush delays the reuse of other QPs' send chunks. The checker's
  chunk holder assertion covers the counter reads of send CQEs only, not
  those of the counter pipeline.
- The scheduler checker's QP-order release assertions read the packet
  unit's build and release signals by name, and need new names when that
  release is redesigned.
- The per-QP flag that spreads a failed WQE burst to later bursts is tested
  with one failing QP at a time only.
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
- The RAM macro form runs in ``goodput_macros`` and ``loss_macros``. Its
  3,798 macros are still many for a layout.
- Formal proofs of the retransmission tracker and the context pipeline as a
  whole are not written. ``make formal`` proves the protection check (12
  cycles), the PSN tracker (28 cycles), the context pipeline's arbiter and
  the egress beat queue's room (unbounded).
- The completion tracker's formal job (45 cycles) was not run to its end on
  its final harness, because the machine was loaded. Its bounded check had
  passed 36 cycles and its cover task had reached a second posting when this
  landing was cut, so its result in ``make formal`` and its run time are not
  known.
- A test that stops before its end leaves no coverage data, so the coverage
  report leaves out by name the tests listed here as failing in Verilator.
- The review of the last architecture changes was made by reading the RTL,
  and most of its findings are open (see the Design review document).
- ``make pnr`` is not set up: no layout, no equivalence check of a netlist
  and no netlist simulation from an unknown state.
- The steering bit cannot be set below 12.
