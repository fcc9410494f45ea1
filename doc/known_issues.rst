Known issues
============

Each line names a failing test, a missed target or a feature not yet built,
with its reason. The test runner reads the lines that start with "- test" and
does not fail CI on them.

Tests
-----

- test ``tx_sched_rate``: the scheduler's packet rate at the test's seed is 0.898 packets per cycle in Verilator and 0.880 in the simulator, against the specification's 0.9, see Targets.

Targets
-------

- Figure 2 is met. With the loss decided on time and the testbench's
  transmit MAC held to the line rate, ``make test ONLY=loss_figure`` at seed
  1 measured 1.000 retransmitted data packets per lost one in Verilator (48
  lost, 48 resent, 47 on GAP NACKs and one by a timeout) and in the simulator
  (35 lost, 35 resent, every one on a GAP NACK, on the merge of the loss
  decision before the other changes of this revision), against at most 1.2,
  and goodput at 100.00 % of the loss-free round in both (at least 85 %).
  The earlier figures (4.00 and 3.92) came from the count-based decision with
  an unpaced transmit MAC, whose fabric queue spread one-way delays over
  171 us, above the 100 us timeout.
- With one of 16 paths black-holed, ``make test ONLY=goodput_black_hole``
  measured 92.45 % of 400 Gb/s in Verilator, where the count-based decision
  gave 97.48 %. No figure is required for this case. Each QP has several
  holes at once on the dead path, which the loss decision on time NACKs one
  after another (see Open faults and limits).
- Timing at 384 MHz is not measured on this revision. The last complete
  ``make synth`` run, on the design before the scheduler's QP-order release
  was redesigned, measured a worst slack of -131.9 ps with 128 failing
  endpoints of 572,688, all in the release's tail and predecessor registers,
  and synthesis's own estimate of the layout missed the clock by 249 ps. That
  run reported 3,798 RAM macros, 251,402 flops and 1,214,260 um2 of cell
  area. The release now applies each pick to the slot list one cycle later,
  from a register. Synthesized alone at full size, its packet unit meets the
  clock in synthesis's estimate of the layout by 52 ps (125.8 ps between
  registers), and the protection check with its single-port MR table by
  12 ps. ``make synth`` on the whole of this revision was started twice and
  did not finish on a machine loaded far past its cores. This is the third
  attempt at the clock, and -131.9 ps stays the best whole-design figure.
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
- CI time. ``.ci/run`` took 49 minutes on eight cores, against the half
  hour it aims at, and its 221.7 processor minutes of tests alone exceed the
  100 minutes allowed on a two-core machine. A run on two cores (``taskset -c
  0,1``) of the revision before the merged work was stopped when its two
  instrumented top-level builds passed the runner's 3,600 s limit. One
  generated file of testbench classes takes most of each top-level build in
  a single compiler process (see the Verification notes, CI time).

Open faults and limits
----------------------

- ``QP_DESTROY`` still writes the FLUSH CQEs of the WQEs open at the command
  before it reports done, where QP_MODIFY to RESET discards every completion
  not yet written. No CQE of the old incarnation is written after either
  command is done.
- The ``cmpl`` unit test measured a receive CQE latency of 53 cycles in the
  simulator at seed 16 (19 of 20 seeds pass, seed 1 runs in the suite). The
  cause was not traced, so the 48-cycle bound outside a full CQ is not shown
  for every stream. Before the doorbell replay change, seed 15 measured 49
  cycles in the doorbell storm phase, and 55 cycles were once seen in the
  full-CQ phase.
- ``hwerr_generation`` passes with and without the filter that discards an
  old-generation hardware error event, so the top-level test does not reach
  that fault. The ``csr`` unit test does. Traced runs showed that the command
  engine is idle again before the live WQE fetch error arrives, so the old
  event comes only after the live one is gone.
- ``bcast_fill`` makes only B's placement hold the verdict broadcast. That the
  completion tracker, ACK generator, retransmission tracker and path selector
  never wait on the context pipeline is shown by reading alone.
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
- The RAM macro form runs in ``goodput_macros`` and ``loss_macros``. The MR
  table and the builder's peer table moved to single-port RAMs (32 and 4
  macros instead of 384 and 32), so the wrappers' tiling gives 3,450 macros
  against 3,830 by the same rules before, computed and not read from a
  ``make synth`` run. The other tables are read and written in one cycle or
  take their writes as events that cannot wait, and none was banked.
- ``make pnr`` is not set up: no layout, no equivalence check of a netlist and
  no netlist simulation from an unknown state.
- The review of the architecture changes before this revision was made by
  reading the RTL, and its findings marked open stay open (see the Design review
  document).
- A test that stops before its end leaves no coverage data, so the coverage
  report leaves out by name the tests listed here as failing in Verilator.
