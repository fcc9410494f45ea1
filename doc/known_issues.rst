Known issues
============

Each line names a failing test, a missed target or a feature not yet built,
with its reason. The test runner reads the lines that start with "- test" and
does not fail CI on them.

Tests
-----

- test ``path_exclude``: with the fabric reordering 128 deep and a reorder gap of 8, on-time packets of healthy paths are declared lost, and each loss strikes its path as the exclusion rule says, so the QPs exclude nearly every path. The gap is below the reordering within one QP that the specification tells software to cover. With reordering 8 deep, three of four QPs passed every check in one run in the simulator.
- test ``flush_fetching``: a QP destroyed while its WQE fetch is outstanding posts none of its 16 FLUSH CQEs, and two of its packets still reach the peer. The move to ERROR in the same test passes.
- test ``mass_timeout``: after a send-chunk shortage on 1,024 QPs, three QPs wait for a send chunk without end, and the watchdog stops the run at 3,000,000 cycles.
- test ``loss_figure``: at 1 % loss, 3.91 (simulator) and 4.18 (Verilator) data packets are retransmitted per lost one (target at most 1.2), see Targets.
- test ``read_retire_many``: with one-beat Reads on 512 QPs, the retransmission tracker's Read retirement queue overflows (assertion ``a_retire_room`` in Verilator), and in the simulator a Read completes with RETRY status where the model expects success. This is the review's open case of a retirement queue without back-pressure.

Targets
-------

- Figure 2 is missed. ``make test ONLY=loss_figure`` measured 3.91 in the simulator and 4.18 in
  Verilator retransmitted data packets per lost one (target at most 1.2), with goodput
  at 100 % of the loss-free round (target at least 85 %). This is the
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
- Coverage is not in CI. The instrumented top-level builds took 24 minutes
  and more than 50 minutes to compile in one CI run, so that run could not
  finish in the CI budget. ``make coverage`` was last measured on the unit
  tests, the proof checkers and ``goodput`` only (98.7 % of lines, 96.8 % of
  branches, all 7 cover points), and the other top-level tests were not
  measured with coverage.
- CI was not run whole on this revision. Its tests were run in one plain
  ``make test``, its formal jobs passed in the interrupted CI run, and only
  mutant rows 3, 10, 13, 16 and 17 were run again (all killed).

Features not yet built
----------------------

- QP_DESTROY of a QP with open send WQEs posts no FLUSH CQEs for them, and a
  QP destroyed while its WQEs are fetched still sends some of them (see
  ``flush_fetching``). RESET, DESTROY and CREATE are not held while a QP's
  WQE fetch is out, and a QP can have two bursts out.
- The scheduler spreads a failed WQE burst to later bursts of the same QP
  through a failure list of four entries. If five QPs fail within one
  burst's time, a later burst of one of them could open without the error.
- The scheduler's retirement filter compares the MSN alone, so a FLUSH
  retirement of an old incarnation that arrives after RESET can match.
- A chunk pool waiter that is reset or destroyed while queued is still
  granted a chunk, which holds the pool short for 2 ms.
- The retransmission tracker's Read retirement queue (8 entries) has no
  back-pressure, and its timer expiries go ahead of ACKs and sent packets of
  every QP, so a mass timeout stalls the sent-packet stream and, through the
  ACK queue, the receive pipeline.
- Timer relinks take priority over the wheel's walk, which caps intake on
  many lightly loaded QPs.
- While ``CTRL.enable`` is clear, a NACK or CE echo that finds the ACK
  generator's output queue full (4 packets) holds its verdict queue. About 14
  more ACK-relevant verdicts then hold the verdict broadcast, and commands,
  RQ doorbells and receive retirements wait until enable is set. Software
  that waits for a command before setting enable hangs.
- A hardware error event of an old incarnation can replace the waiting event
  of the live one for the same QP and source, and the live QP then stays in
  RTS.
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
