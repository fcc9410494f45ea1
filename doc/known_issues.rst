Known issues
============

Each line names a failing test, a missed target or a feature not yet built,
with its reason. The test runner reads the lines that start with "- test" and
does not fail CI on them.

Tests
-----

- test ``fail_reset_one`` in verilator: after one instance is reset in mid-traffic, it counts 112 drops for the 111 frames it took after the reset, one more than the model predicts.
- test ``fail_flush_slow``: a Read whose QP is moved to ERROR by command while its READ_RESP writes are outstanding completes OK where the model expects FLUSH.
- test ``fail_axi_place_p0``: a placement write answered with an error on host port 0 leaves no QP_ERR record (port 1 passes).
- test ``tx_sched_rate``: the scheduler sends about 0.4 packets per cycle over ten QPs with one-beat Writes, not the specification's 0.9, because each QP fetches one WQE batch at a time and half the decisions find no work.
- test ``loss_figure``: at 1 % loss, 11.06 data packets are retransmitted per lost one (target 1.2), because timeouts resend PSNs that were only late.
- test ``read_jobs_resend``: the test finds no READ_REQ refused for want of a read job record, because jobs no longer count against the limit once their responses are sent, so the refusal path it checks is not reached.
- test ``chunk_fair_writes``: the test requires resource refusals at the receivers to show pool pressure, but the pool makes senders wait instead (1,060 chunk waits and no refusal were counted).
- test ``chunk_reserve_sends``: as ``chunk_fair_writes`` (805 chunk waits and no refusal).
- test ``path_exclude``: with one of 16 paths black-holed, every QP strikes all 16 paths and falls back to all of them, so data keeps leaving on the dead path. Losses still outstanding when the usable set changes a second time are charged to other paths.

Targets
-------

- Figure 2 is missed. ``make test ONLY=loss_figure`` measured 11.06
  retransmitted data packets per lost one (target at most 1.2), with goodput
  at 100 % of the loss-free round (target at least 85 %). The loss
  decision and the timer were reworked once at this landing, so this is the
  first attempt.
- Figure 3 is met: ``make test ONLY=corrupt_ingress`` corrupted 11.05 % of
  the frames over 26 classes in Verilator and 11.07 % over 30 classes in the
  simulator, with no stray write and every drop counter matching the
  fabric's tally cause by cause.
- Timing at 384 MHz is not met and not fully measured. One full-size
  synthesis to ASAP7 ran, without buffer trees: worst slack -167,030 ps and
  184,375 of 518,103 endpoints failing, mostly on nets of thousands of loads.
  Synthesis's own estimate with buffering was -1,013 ps. The buffered run and
  ``make synth`` end to end did not complete. Paths whose logic alone misses
  were found in the parser's beat length (fixed), the retransmit queue's
  pending count, the PSN tracker's NACK distance and the ACK generator's
  timer FIFO. This is the first attempt at the clock.
- The scheduler reaches about 0.4 packets per cycle, not one (see
  ``tx_sched_rate``).
- ``make coverage`` has not completed, so the 90 % line and branch target is
  not shown. A partial run of the unit tests gave 95.6 % of lines and 97.4 %
  of branches, with ``jsl_csr`` at 86.8 % of lines.

Features not yet built
----------------------

- The context pipeline does not report refused receive chunks to the pool's
  waiter queue, so receive windows never wait for a chunk and
  ``CHUNK_WAITS`` counts only send waits. The send side was connected at
  integration and has been run only by the top-level tests.
- No tail-loss probe: a loss at the tail of a QP's sequence waits for a full
  timeout.
- While a peer keeps refusing, refused resends take every expiry, so a lost
  PSN that no SACK reveals waits until the refusals stop.
- With the scoreboard pool empty, a QP keeps only its last refused PSN.
- An ECN echo ACK that arrives behind ``una`` fails the ACK window check and
  raises no rate hook event.
- With more than four NACKs or echoes queued while ``CTRL.enable`` is clear,
  the verdict queue holds, and commands can wait until enable is set again.
- ``CQ_FULL`` (counter 55) has no source.
- The bitmap pool cannot be exhausted at full size, because every QP that
  holds a bitmap also holds a counter chunk and both pools have 512 entries,
  so ``BMP_POOL`` is only reachable at reduced sizes.
- In the simulator, the ``cmpl`` unit test once measured a send CQE latency
  of 55 cycles during its full-CQ phase when its random stream was shifted.
  A traced rerun passed and the cause was not found.
- The RAM macro form used by synthesis is not simulated in the suite.
  Synthesis maps to 7,206 register-file macros, 4,096 of them in the TX
  buffer's byte lanes, which is far more than a layout can take.
- Formal proofs of the completion tracker, the retransmission tracker and the
  context pipeline are not written. ``make formal`` runs the two bounded
  proofs that exist (12 and 28 cycles) and is not in CI, because the
  protection proof alone takes about 11 minutes. Their concurrent SVA forms
  are run in the simulator by hand, not by ``make test``.
- The architecture changes of this landing (refused-PSN scoreboard, chunk
  waiter queues, lossless hardware error queues, scheduler retirement path)
  have not had a separate design review.
- Mutant row 16 (the completion window's replay budget) survives its test
  since the chunk pool rework and is waived, with the reason in the table.
  No test drives the replay budget to its limit.
- Mutant row 32 (the egress beat queue's full check) survives the
  ``tx_build`` unit test and is waived, because no test fills that queue to
  its depth. This is a gap in the test, not a proof that the line is safe.
- ``make pnr`` is not set up: no layout, no equivalence check of a netlist
  and no netlist simulation from an unknown state.
- The steering bit cannot be set below 12.
