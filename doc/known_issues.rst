Known issues
============

Each entry names a failing test, a missed target or a feature not yet built,
with its reason. A failing test has one line under Tests, which names the
test, the simulator and a text from its failure message::

  - test ``name`` in verilator, failing with ``text``: reason

The other simulator is named ``simulator`` in such a line.

The test runner takes the first failure report of the test's log as its
message (a testbench's ``FAIL`` or ``ERROR`` line, or the simulator's error or
fatal line). It reports the failure as known and does not fail CI on it only
when that message contains the text, so any other failure of the test fails
CI. A line that starts with "- test" in another form stops the runner. In CI a
top-level test listed for Verilator also runs in the other simulator, whether
or not it is marked ``@both``.

Tests
-----

- test ``tx_sched_rate`` in verilator, failing with ``the scheduler sends fewer than 0.90 packets per cycle``: the scheduler's packet rate at seed 1 is 0.895 packets per cycle in Verilator, against the specification's 0.9, see Targets.
- test ``tx_sched_rate_6`` in verilator, failing with ``the scheduler sends fewer than 0.90 packets per cycle``: the scheduler's packet rate at seed 6 is 0.892 packets per cycle in Verilator, against the specification's 0.9, see Targets.
- test ``small_msg_rate`` in verilator, failing with ``packets per cycle, at least 0.9 required``: ten QPs of one-beat Writes with instance B as the peer send 0.457 first packets per cycle at seed 1 in the simulator, against the specification's 0.9, because each QP holds eight send records and eight messages of credit over a loop of about 160 cycles through B's placement and retirement, see Targets.
- test ``small_msg_rate`` in simulator, failing with ``packets per cycle, at least 0.9 required``: as in Verilator.
- test ``small_msg_rate_peer`` in simulator, failing with ``packets per cycle, at least 0.9 required``: against a peer model that ACKs every data packet at once with the credit of a responder that retired it, A sends 0.712 first packets per cycle at seed 1 against the specification's 0.9, because the tracker's window needs 1.4 operations per packet at this load and each QP's eight send records are held for about 110 cycles, see Targets.
- test ``small_msg_rate_peer8`` in simulator, failing with ``packets per cycle, at least 0.9 required``: with an ACK for every eighth packet of each QP, A sends 0.625 first packets per cycle at seed 1 against the specification's 0.9, because each ACK comes as the QP's credit of eight messages runs out, so every QP stops for a round trip per eight messages, see Targets.
- test ``small_msg_rate_peer`` in verilator, failing with ``packets per cycle, at least 0.9 required``: 0.713 first packets per cycle at seed 1, for the reasons given for the simulator.
- test ``small_msg_rate_peer8`` in verilator, failing with ``packets per cycle, at least 0.9 required``: 0.644 first packets per cycle at seed 1, for the reasons given for the simulator.
- test ``small_msg_steady`` in simulator, failing with ``packets per cycle, at least 0.9 required``: ten QPs of 160 one-beat Writes over two shared CQs a side against the peer model send 0.744 first packets per cycle from the 10 % to the 80 % mark at seed 1, against the specification's 0.9, for the reasons given for small_msg_rate_peer.
- test ``small_msg_steady`` in verilator, failing with ``packets per cycle, at least 0.9 required``: 0.737 first packets per cycle at seed 1.
- test ``small_msg_steady2`` in simulator, failing with ``packets per cycle, at least 0.9 required``: as small_msg_steady with an ACK for every second packet, 0.749 first packets per cycle at seed 1.
- test ``small_msg_steady2`` in verilator, failing with ``packets per cycle, at least 0.9 required``: 0.744 first packets per cycle at seed 1.
- test ``ecn_ack_half_reduced`` in verilator, failing with ``DROP_NO_BUF counted``: at the reduced sizes, with half of the one-beat Writes of ten QPs CE-marked, the ACKs of packets sent before the ACK queue's hold of the sent stream still fill the queue past its verdict hold, and the receive buffer drops one ACK frame at seed 1 (none in the simulator), see Open faults and limits.
- test ``reset_outputs`` in verilator, failing with ``in the access phase of the first APB read after reset``: in Verilator the test's own waits before the first APB read after a reset end early, so at the falling edge where it samples ``pready`` it still sees ``rst_n`` and ``psel`` low. This is a fault of the test, not traced further; the simulator runs the whole test in CI and it passes there.

Targets
-------

- Figure 2 is met. With the loss decided on time and the testbench's
  transmit MAC held to the line rate, ``make test ONLY=loss_figure`` at seed
  1 measured 1.000 retransmitted data packets per lost one in Verilator in
  ``.ci/run`` of b2eec54 (50 lost, 50 resent, 46 on a GAP NACK and 4 by
  timeout), against at most 1.2, and goodput at 99.99 % of the loss-free
  round (at least 85 %). The simulator measured the same ratio on an earlier
  revision (35 lost, 35 resent). The earlier figures (4.00 and 3.92) came from
  the count-based decision with an unpaced transmit MAC, whose fabric queue
  spread one-way delays over 171 us, above the 100 us timeout.
- With one of 16 paths black-holed, ``make test ONLY=goodput_black_hole``
  measured 92.05 % of 400 Gb/s in Verilator in ``.ci/run`` of b2eec54,
  where the count-based decision gave 97.48 %. No figure is required for this case. Each QP has several
  holes at once on the dead path, which the loss decision on time NACKs one
  after another (see Open faults and limits).
- The packet unit (``jsl_tx_sched_pkt``) and the scheduler
  (``jsl_tx_sched``) were also synthesized alone at full size through flat
  wrappers that are not kept in the project, as the Tools notes describe,
  and the router timed each netlist before placement with the constraints
  of ``make synth``.
  The table gives the worst slack in ps.

  =================================  ===========  ===========
  Figure                             before       after
  =================================  ===========  ===========
  packet unit, before placement      -175.5       +475.5
  packet unit, between registers     -175.5       +502.7
  packet unit, layout estimate       +0           +34
  packet unit, estimate, registers   +15.0        +91.0
  scheduler, before placement        -67.2        +48.1
  scheduler, between registers       -67.2        +306.6
  scheduler, layout estimate         -374         -260
  scheduler, estimate, registers     -48.1        +3.6
  =================================  ===========  ===========

  Before the change both failing paths between registers were those of the
  whole design: from ``released_slot`` to ``out_failed`` and
  ``released_slot`` in the packet unit, and to ``turn`` in the scheduler.
  After it the latest path between registers of the packet unit runs from
  the released slot's index through the follower's compare and the arbiter
  to the round-robin mask. Synthesis trades spare time for area, so this
  slack moved between +65 ps and +503 ps over runs of small changes. The
  scheduler's layout estimate still misses the clock on paths from port to
  port (from ``cmd`` before and from ``ackinfo`` after, both to ``qp_err``),
  which have 886 ps alone. Its latest path between registers in the
  estimate runs from the engine's decision stage to the packet unit's job
  queue, on logic that the change did not touch, and it met the clock by
  3.6 ps here and missed it by 40.5 ps in a run before the arrival counts
  were taken. Registering the job at the queue's input only moved that path
  to the new register (-60.7 ps) and lowered the packet rate, so it was not
  kept.
- On an earlier revision, before the rebuilt release, blocks were also
  synthesized alone at full size (see the Tools notes): those with plain
  ports, and the context pipeline and the builder's frame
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
  ports, parser and the scheduler's engine, fetch and jobs were not
  synthesized alone.
- The single-port RAMs and banks cut the macro count but not the macro area.
  ASAP7's register files hold a bit in less area (275 um2 for 8,192 bits)
  than its single-port RAMs (3,354 um2 for 79,872 bits), and narrow arrays
  fill the 39-bit word of the 2048 x 39 shape poorly. By the wrappers'
  tiling rules the macros took 1,139,926 um2 before the scheduler's read job
  lane tables were added, against 1,044,000 um2 before the context
  pipeline's tables and the FIFOs moved. ``make synth`` of an earlier
  revision reported 1,155,428.0 um2 in 3,279 macros, and of b2eec54
  1,206,269.0 um2 in 3,419 macros, whose growth was not traced by array.
  Only the ACK timer queue is smaller in banks (6,708 um2 against 8,806).
- The scheduler's packet rate over seeds 1 to 6: ``make test
  ONLY=tx_sched_rate`` measured 0.895, 0.920, 0.931, 0.923, 0.929 and 0.892
  packets per cycle in Verilator and 0.917, 0.908, 0.930, 0.923, 0.923 and
  0.921 in the simulator, against the specification's 0.9 (the six rows
  ``tx_sched_rate`` and ``tx_sched_rate_2`` to ``tx_sched_rate_6``). WQE
  bursts of different QPs now open as their beats arrive. Before, one slow
  burst held back every later burst, and the rate was 0.876 to 0.909 in the
  simulator. A fetch decided beside the send pipeline, with its own queue and
  arbiter, gave 0.853 to 0.891 and was not kept, because the decisions it
  freed became idle cycles in which every QP waited for a WQE fetch. Seeds 7
  to 12, outside the suite, gave 0.834 to 0.935, and at the lowest seed QPs
  spent 175 decisions polling for a send chunk (14 QPs over 10 chunks). This
  was the second attempt at the rate.
- The send rate of one instance with one-packet messages is missed. The
  tracker's window took one event per cycle, and a one-packet message needs
  two (its sent event and its ACK). The window now takes runs of sent
  packets and merged plain ACKs of one QP as one operation (Interface
  specification, Tracker event rate). Against a peer model that ACKs every
  packet at once with full credit (``make test ONLY=small_msg_rate_peer``,
  seed 1, in the simulator) A now sends 0.712 first packets per cycle, where
  it sent 0.501 before. A trace of that run found two limits at about the
  same figure. The window takes an operation in 98 % of the cycles that have
  work and needs 1.40 operations per packet (1.29 packets per run and 1.61
  ACKs per ACK operation), which caps it at 0.716. Each QP's eight send
  records are held for about 102 cycles from the WQE fetch to the release
  and are fetched again about 8 cycles later, so 80 records give 0.73. A
  model of a second window lane for sent runs reached 0.743 and 0.748 (seeds
  1 and 2), and 16 QPs, which take the records out of the way, gave 0.750,
  so 0.9 needs both a window that takes a sent run and an ACK in one cycle
  and a record loop under 89 cycles, and the scheduler is next (0.808 with
  both models, while the scheduler alone reaches 0.908 to 0.930). Merging
  into the sent queue's head and preferring ACKs in the window each gave
  about 0.01 more and were not kept. With instance B as the peer
  (``make test ONLY=small_msg_rate``) the rate is 0.457, because the loop
  also runs through B's placement write and retirement, about 160 cycles,
  and removing the window's limit in a scratch copy did not move it. With an
  ACK every eighth packet (``small_msg_rate_peer8``) it is 0.625, because the
  ACK comes as the QP's eight messages of credit run out. The eight records
  and the eight messages of credit per QP are the specification's message
  window, so the rate needs a change of the architecture. The completion
  lane and the study of the tracker's window were the first two attempts
  and the intake merging the third, so the figure stays a miss.
- The fourth attempt at that rate lifted the window's own limits and
  shortened the record loop in a copy. Links of the timer wheel are now
  taken lazily and ACKs and sent runs are picked by a balance, so the timer
  link queue no longer holds the window, yet ``small_msg_rate_peer`` moved
  only from 0.712 to 0.724 in the simulator, and ``small_msg_steady`` (ten
  QPs of 160 Writes over shared CQs, 10 % to 80 % of the first sends) gives
  0.739, and 0.756 with an ACK every second packet (``small_msg_steady2``).
  A scheduler that takes a send record when a message opens, with WQEs
  fetched up to 16 ahead per QP, cut the loop from about 111 to about 95
  cycles and gave 0.833 in ``small_msg_rate_peer`` and 0.960 to 0.967 in
  ``tx_sched_rate``, with every scheduler and completion test passing. Its
  review found four major faults in it (the shared burst tags held by WQEs
  that wait for records can stall every QP's fetch and a restart, WQEs
  fetched ahead open during a pool shortage, a second burst can open ahead
  of the first one's last WQE, and WQEs opened after a move to ERROR carry
  no stated generation), so it was not taken into the design. The rest of
  the loop lies in the frame builder (19 cycles) and the receive parse and
  context pipeline (21 to 27), so 0.9 needs that change mended and cuts
  there. The figure stays listed as a miss. No new attempt was made on this
  revision, and the pacing of the sent stream by the ACK queue moved
  ``small_msg_steady`` from 0.739 to 0.730 in the simulator.

Open faults and limits
----------------------

- An ACK waits for the sent runs of its QP in the tracker's sent queue, but
  not for a sent event that a full sent queue holds in the scheduler's
  stream. Such an ACK has its PSN beyond ``next`` and is dropped
  (``ACK_WINDOW``), and the messages it covers wait for a later ACK or the
  timeout. It needs the stream held for longer than a round trip. The sent
  queue held at most 9 of its 16 entries in ``small_msg_rate_peer``, but the
  ACK queue's hold of the stream lasted up to 55 cycles in ``ecn_ack_half``,
  and a probe saw up to 13 ACKs arrive ahead of their packet's sent event in
  one run. In every run the sent run was taken before its ACK, so none was
  dropped.
- ``ACK_WINDOW`` does not count a plain ACK behind ``una`` that a later plain
  ACK of its QP merges into at the tracker's intake (a later PSN and a credit
  at or after its own). The count is a lower bound under reordering, and
  ``small_msg_mix`` checks it between bounds.
- The reach table in front of the ACK queue holds 16 QPs. With more QPs
  sending in turn it replaces every entry before its ACKs return, so no ACK
  merges (``ack_load_48`` and ``ack_load_64`` send 0.500 packets per cycle).
- Any full result queue of the tracker lifts the sent stream's holds in the
  next cycle, not only the resend queue that drains through the scheduler.
  While the completion tracker holds the batch queue, first sends go on and
  their ACKs can take the ACK queue to its verdict hold with the stream open.
  This was found by review and not tested.
- A peer QP that floods SACK ACKs or ECN echoes keeps 12 or more ACKs
  waiting, and the sent stream is then held for every QP while the flood
  lasts, where before the receive pipeline was held instead. This was found
  by review and not tested.
- The ACK queue paces the sent stream from 10 waiting ACKs and holds it from
  12, but the ACKs of packets already sent still arrive. With CE marks on a
  fifth or half of the packets (the ``ecn_ack_*`` rows) the queue peaked at 16
  to 19 entries, past the fill of 14 at which it holds the verdict stream.
  No frame was dropped in the simulator, but in Verilator
  ``ecn_ack_half_reduced`` dropped one ACK frame (``NO_BUF``) and fails.
  Pacing from 8 ACKs kept the same peaks and cut ``small_msg_steady`` to
  0.718 in the simulator.
- The sent stream is held while the balance is at its bottom and four or more
  ACKs wait. In ``ack_load_reduced`` the ACK queue still peaked at 17
  entries, three past the fill at which it holds the verdict stream, so the
  margin to a receive buffer drop is small. Holding whenever the balance is
  below zero kept it lower but cut ``small_msg_steady`` to 0.563.
- The lazy timer wheel costs a busy QP one extra expiry operation per timeout
  period. With thousands of busy QPs at a 4 us timeout these expiries alone
  exceed the tracker's share for expiries, and timeouts then end later than
  the 64 cycles that few expiring timers give. No test runs that load.
- The Verilator build of the tracker's unit testbench takes long, because its
  main initial block becomes one coroutine of about 835,000 lines of C++. It
  exceeded a 25-minute limit twice on a loaded machine, though it builds
  within the runner's limit in ``.ci/run``.
- The intake merges only while two events of a QP wait at once. With many
  more busy QPs than the 16 sent entries and 32 ACK entries, a QP rarely has
  two, and the tracker's bound falls toward one packet every two cycles.
  Only ten and twelve QPs were measured.
- An ACK at the head of the tracker's ACK queue that waits for its QP's
  sent runs holds the ACKs of every QP behind it. The wait ends within the
  16 sent entries, and ``small_msg_rate_peer`` counted 200 such cycles in
  2,274.
- The generation filter of the hardware error queue is not reached from the
  ports, because no source raises an event of an old generation behind one of
  the current generation (Architecture notes, Hardware error order). This was
  found by reading every source and by traced runs, not by a proof, and the
  completion tracker's case rests on rates. ``hwerr_generation`` holds the
  engine with an MR_WRITE that waits for a slow placement write. The live QP's
  event waits in the engine's queue for the scheduler from cycle 25,225,
  behind the helper QP's own, while the old read errors come back at cycles
  34,790 and 34,791 (``make test-full ONLY=hwerr_generation``, seed 1, in the
  simulator, with the arrivals printed from a scratch copy of the RTL). The
  scheduler drops those failed packets by its restart marks and raises no
  event, so on a copy of the RTL without the filter the test still passes,
  while the ``csr`` unit test fails. On a copy without the filter and without
  the restart marks, the old event of the live QP arrives at cycle 34,834
  while the live event waits, replaces it, and the test fails because the QP
  stays in RTS. The filter is kept as a guard, and the checker
  ``jsl_tb_err_order`` fails any top-level test in which an old event follows
  a current one from the same source.
- At a 256-byte MTU placement cannot take the line rate. Each packet is one
  write burst, and a manager's 56 payload write IDs carry at most 56 bursts
  per host latency (384 cycles in the testbench), about 37 bytes per cycle
  against 130. In ``bcast_fill_place_port`` (``make test-full
  ONLY=bcast_fill_place_port``, seed 1, in the simulator), with every
  payload on port 1, B's placement held the verdict broadcast for 8,988
  cycles, and port 1 had no free payload ID in 7,063 of the 8,012 cycles in
  which placement waited for it. The same run with port 0 free, outside the
  suite, held for 9,066 cycles, so the hold does not come from the CQE writes
  held on port 0.
- Holes of one QP are NACKed one after another. The tick of the next hole is
  taken only when the cumulative point reaches it, so a QP with several holes
  gets one GAP NACK per reorder time plus round trip.
- A QP command that meets an armed hole timer leaves it armed. A QP recreated
  with a smaller reorder time that opens a gap before the old entry is due
  has its first hole probed only at the old due tick, so that loss is
  repaired by the sender's timeout, as a retry (Design review, review of the
  hole timer). A QP_ATTR that lowers the reorder time likewise leaves an
  armed timer due by the old value, as the specification states, even when
  its hole has since been filled. Until then a new hole of the QP is NACKed
  only when a later packet of the QP arrives, so the last holes of a burst
  wait for the sender's timeout. ``path_exclude`` lowers the reorder time
  after its loss-free round and waits out the old one before the path goes
  down.
- A QP_MODIFY from RTR to RTS keeps the receive window, while the
  specification clears the hole tick at every QP_MODIFY. A hole open at that
  move may be NACKed early, which costs a spurious resend. This was found by
  review and neither traced in the RTL nor tested.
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
- A one-packet message starts the responder's ACK timer while its ACK waits
  for the retirement, so such traffic costs the context pipeline one ACK
  timer probe per ``ACK_DELAY`` and QP, and a second one when every
  unacknowledged packet came after the timer started. In the simulator at
  seed 1 ``mr_write_done_max`` of ``mr_write_load`` rose from 339 to 345 cycles
  (bound 465) and ``cqe_latency_max`` from 26 to 27 cycles.
- On a QP without spare ACKs, the packets behind a waiting hole are left to
  its GAP NACK, and the ACK timer does not run meanwhile. When that NACK is
  lost, none of those packets was SACKed, so the requester's timeout resends
  all of them and not only the lost PSN. The figure tests lose data packets
  only and do not cover this case.
- ``mr_write_load`` thins the load QPs' ACKs in the fabric, which it no
  longer needs now that a one-packet Write draws one ACK. Without the
  thinning it passes in the simulator at seed 1 with no ``NO_BUF`` drop at
  either instance. What a requester does after it drops a fatal NACK for
  lack of receive buffer room was not traced.
- A send waiter whose chunk grant a receive window takes over at the
  reserve rejoins its queue at the tail, so while receive windows keep the
  free count at ``RX_RESERVE`` the send waiters are never served. The bound
  on how long a refused QP waits holds only while no grant is taken over.
- One grant per direction is held for a waiter at a time, and chunks freed
  meanwhile stay free, so with many receive waiters whose peers resend only
  at long timeouts the shortage, with its frozen credit and held send
  messages, can last for many timeouts while chunks are free.
- A recheck queue of four entries takes the send opens that reach a
  flushing completion window. What an open does when that queue is full,
  and whether a waiting command holds the open lane, is not stated in the
  specification and was not tested at its limit.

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
- The pipeline Murphi model checks the hole tick and NACKed flag with one QP
  (``pipe_loss``). Its two-QP configuration (``pipe_base``) runs without
  ticks, probes or refused PSNs, so forwarding of these fields between QPs is
  covered only by the serial comparison in simulation. The model keeps the
  tick as an age, so the wrap of the 16-bit tick is not modelled.
- ``make model`` was timed only at load averages of 4 to 27. Its longest
  configuration, ``retry_merge_recreate``, has twice the states of
  ``retry_recreate``. It took 154 s of the 300 s limit at a load of 4 to 11
  and 182 s at 12 to 18. ``retry_recreate`` took 228 s at a load of 22 to 25,
  so ``retry_merge_recreate`` is likely to pass the limit at that load.
  At a load average of about 35, with packed states and eight threads,
  ``retry_recreate`` was stopped by the limit at 2.98 million of its 3.23
  million states.
- The RAM macro form runs in ``goodput_macros`` and ``loss_macros``, which
  passed in Verilator in ``.ci/run`` of b2eec54.
  With the context pipeline's configuration, reorder and peer tables on
  single-port RAMs and the large RAM-backed FIFOs in two single-port banks
  (see the Architecture notes), ``make synth`` of b2eec54 reports 3,419
  macros, which include the 65 of the scheduler's read job lane and owner
  tables. The other tables are read and written in one cycle, and none of
  them was banked.
- The register-file macros route clean only under an M4 blockage that the
  layout adds to their views. The platform's ``fakeregfile`` views put a
  signal pin on every third M4 track of the pin edge and block M4 only from
  100 nm inside that edge, and the macro's own M4 power stripes end 24 nm
  beyond the pins, under M4's end-to-end spacing of 40 nm. The router took
  every pin beside a stripe as a spacing fault, which left 1,426 violations
  in ``rx_psn`` and 4,472 in ``ack_gen`` on the revision before. A second run
  of ``rx_psn`` with a 6 um macro halo instead of 2 um kept 1,457 after 16
  iterations, 1,129 of them at pins beside a stripe and 272 at other pins.
  The ``fakeram7`` views have the same pins and stripes under an M4 blockage
  of the whole macro, and the router reaches their pins through it with no
  violation, so the layout gives the register-file masters the same blockage
  before global routing (see the Verification notes, Layout). With it
  ``rx_psn``, ``ack_gen`` and ``cmpl`` route with no violation. The spacing
  between pin and stripe in the view is unchanged, and the views have no
  layout of their own (``GDS_ALLOW_EMPTY``), so no check beyond the
  router's sees it. ``path_sel`` at 256 QPs with the core at 20 %
  utilization, the register file's command engine (``csr_cmd``, 1,024 QPs)
  and one hardware error queue (``csr_err``, full size) were run again with
  the blockage, after runs without it had left 5,151, 713 and 1,319
  violations, and now pass (``make pnr PNR_UNITS=path_sel``, and likewise).
  Every unit of ``make pnr`` now routes with the blockage and no violation.
- From clock tree synthesis on, the layout's clock carries 20 ps of hold
  uncertainty instead of 50 ps, the one constraint change allowed for the
  hold misses at the ports, because jitter does not apply to a same-edge check
  and the skew is then propagated. With 50 ps ``axi_port`` and the header
  stages ``rx_parse_hdr`` and ``tx_build_hdr`` had missed hold at the fast
  corner by 6.7, 8.0 and 3.1 ps. Every unit of ``make pnr`` is laid out with
  20 ps.
- ``cmpl``, ``retx``, ``qp_ctx`` and ``place`` are laid out over 40,000
  cells, because no size synthesized brought them under it, and none of them
  is split yet (see the Verification notes, Layout). Below some size their
  tables fall under the macro threshold and become flops, and their fixed
  queues stay. ``cmpl`` at 256 counters, 8 CQs and 16 QPs has 53,467 cells in
  synthesis and ``retx`` at 1,024 QPs and 128 boards has 84,843. ``qp_ctx``
  at 256 QPs, 64 bitmaps and 128 peers has 55,172, about as many as at full
  size (54,389), but 28 macros instead of 385. ``place`` has 169,631 at full
  size and 172,619 at 16 MRs, because its two write lanes do not depend on
  the MR count, and it is laid out whole at full size. All four pass in
  ``make pnr``.
- The top's own logic outside the units (the APB read multiplexer of the
  register file's port and the wiring between the units) is not laid out
  alone. ``make synth`` times it at full size before placement (+355.1 ps).
- The send scheduler is not proved equal to its RTL after layout, so
  ``make pnr`` fails. At 16 QPs and 16 read jobs it routes with no violation
  and meets timing (47.0 ps setup at WC, 14.7 ps hold at BC), and its
  synthesized netlist was proved in about 25 minutes, but the proof of the
  routed netlist in ``make pnr`` ended without an answer after 33 minutes
  ("no relation between the registers was found"). The disk was full during
  that run, and this was not traced further.
- Plain ``make pnr`` of this revision stopped six small units
  (``csr``, ``csr_cmd``, ``crc32c``, ``ack_gen``, ``csr_err``, ``rx_psn``)
  for lack of disk space; they passed with the same script and settings on
  the revision before.
- The review of the architecture changes before this revision was made by
  reading the RTL, and its findings marked open stay open (see the Design review
  document).
- The drop cause ``BMP_POOL`` and an expiry meeting a GAP NACK of its QP in
  the same cycle are reached only by the unit tests (``qp_ctx``, ``retx``),
  because no top-level test fills the 512 bitmaps past their last or aims a
  NACK at the expiry's cycle.
- A test that stops before its end leaves no coverage data, so the coverage
  report leaves out by name the tests listed here as failing in Verilator.
