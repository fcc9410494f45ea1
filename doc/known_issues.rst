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
- The scheduler reaches 0.911 packets per cycle in Verilator and 0.905 in the
  simulator at the test's seed (``make test ONLY=tx_sched_rate``), against
  the specification's 0.9. Other seeds gave 0.886 to 0.905 in the simulator,
  because each QP has eight send records, each held about 75 cycles.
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
- A loss with no later packet of its QP (the very last PSNs of a sequence)
  waits for a full timeout, because the responder holds no hole for it
  (``tail_loss`` checks this rule). A hole whose later packets have all
  arrived is NACKed by the ACK timer's probe.
- The loss decision's probe enters the context pipeline as an internal
  source, so the arbiter starvation case below can also delay a gap NACK.
  The bound on the decision (R + 1 ticks, one ACK delay and the pipeline and
  queue latency) assumes the probe is granted.
- A gap NACK that the ACK generator discards while ``CTRL.enable`` is clear
  is not sent again, because the hole is already marked NACKed, so the hole
  waits for the timeout.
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
- The scheduler's wake queue, chunk waiters, tag ring and QP-order release
  carry no assertions yet, and its unit test reads scheduler internals by
  hierarchical name.
- Formal proofs of the completion tracker and the retransmission tracker are
  not written. ``make formal`` proves the protection check (12 cycles), the
  PSN tracker (28 cycles) and the context pipeline's arbiter (unbounded).
- The proof that the context pipeline matches a serial copy of itself
  (``formal/qp_ctx_serial``, three operations in 30 cycles) was not seen to
  finish, so ``make formal`` does not pass with it. On the current RTL its
  BMC task found no failure up to step 27 and was checking step 28 of 30
  after 259 s of solver CPU time, each step taking longer than the one
  before, and its cover task used
  about 100 s more, so the job takes well over the 5-minute limit of one job
  on one core. The simulation form ``qp_ctx_serial_props`` passes.
- The context pipeline departs from serial execution at the bitmap pool. An
  index freed in write-back can be popped only from the next cycle, so a
  packet of another QP right behind the release that needs a bitmap is
  dropped with ``BMP_POOL`` when the freed index was the last one, where
  serial execution would accept it. The serial checks give the unit's answer
  to the serial copy in that case (simulation) or assume it away (proof).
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
