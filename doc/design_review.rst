Design review
=============

Before any RTL was written, the plan was read by reviewers who had no part in
it, with only the requirements and the plan in hand. They worked concrete cases
through it (operations on the same state, full queues, errors and resets in
mid-operation) and recomputed its budgets. A second reading of the plan later
added five cases. Every case below held for the plan as it then stood.

The last column names the test or run that shows the fixed behaviour. Its
status at this landing is in the Known issues document where the test fails
or is not written.

Findings of the first review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A Write runs past its region. Its PSN is committed and acknowledged
       before placement refuses it, so the requester posts success and the
       responder's counter never fills.
     - critical
     - Every check, protection included, is decided before the modify stage
       commits. A refused packet commits nothing, gets a fatal NACK naming its
       PSN, and both QPs go to ERROR.
     - unit test ``qp_ctx`` (check order, nothing committed on a refusal);
       top-level ``send_overrun`` and ``read_resp_overrun``
   * - Reads in both directions on one QP pair, each behind Writes, deadlock
       because each READ_RESP needs a send window slot that the peer holds.
     - critical
     - READ_RESP packets are outside the message window. A READ_REQ takes a
       read job record (pool of 512, at most 4 per QP) before commit, freed on
       acknowledgment in any order.
     - top-level ``read_both_ways``
   * - Write(X) then Read(X) on one QP: the READ_REQ arrives first, or the
       Write's data is still on its way to memory, and the Read returns stale
       bytes.
     - critical
     - A read job becomes runnable only when its READ_REQ retires, in MSN order
       behind every earlier message's write responses.
     - top-level ``read_after_write``; model ``retry_base`` (making the job
       runnable at acceptance gives a counterexample)
   * - The ACK of a READ_REQ is lost after its READ_RESP completed. The Read
       retires, its SMT record is freed, and the timeout cannot rebuild the
       request.
     - critical
     - A Read is done only when its READ_RESP bytes are all written and its
       READ_REQ PSN is acknowledged.
     - unit test ``cmpl`` (a Read retires only with both); top-level ``loss``
   * - A sender stopped by message credit with nothing unacknowledged loses
       the one ACK that moves the credit, and neither side has a trigger left.
     - critical
     - With work, no credit and nothing unacknowledged, the timer stays armed
       and its expiry sends ACK_REQ. The peer's answer resets the retry count,
       so only unanswered ACK_REQs lead to the retry limit.
     - unit test ``retx`` (credit recovery); model ``retry_credit`` (without
       the rule it deadlocks)
   * - A path-mask change through a modify bumps the generation of a live QP,
       so every packet from the peer is dropped and both sides time out.
     - critical
     - Create, modify and destroy bump the generation by exactly one and return
       it. Attribute updates are a separate command that keeps it, and so does
       a move to ERROR by the hardware.
     - unit test ``csr`` (generation of every command); top-level ``recreate``
   * - Send prefetch on 512 QPs takes every counter chunk on both nodes, so no
       first packet finds a receive chunk.
     - critical
     - A send allocation may not take the free list below the receive reserve.
       A resource NACK makes the sender retry at the next timeout without
       counting a retry.
     - unit test ``cmpl`` (reserve); top-level ``chunk_reserve_sends`` (512
       QPs running Sends both ways)
   * - An 8 KB SEND to 4 KB receive slots writes over the next slot, and an
       oversized READ_RESP writes beside the Read's buffer.
     - critical
     - SEND offset plus payload and the message length must fit the slot.
       READ_RESP offset plus payload must fit the Read, and its message length
       must equal the Read's. Each has a drop cause and a fatal NACK.
     - unit tests ``qp_ctx`` and ``place``; top-level ``send_overrun`` and
       ``read_resp_overrun``
   * - 64 one-beat payload bursts hold every write ID of a host port for the
       1 us latency, and a CQE waits about 300 cycles.
     - major
     - Each host port keeps write IDs for CQEs.
     - unit test ``axi_port``; top-level ``cqe_latency_storm``
   * - 64 QPs that start at the same PSN put every packet of a round on one
       path.
     - major
     - The path comes from the low PSN bits XOR a hash of the QPN.
     - unit test ``path_sel`` (spread); top-level ``goodput_same_psn`` and
       ``path_stride`` (64 QPs at strides 1, 32, 33 and 64)
   * - Message m+1's last write response arrives thousands of cycles before
       message m's, so its CQE cannot follow within 48 cycles.
     - critical as written
     - The CQE's W beat is accepted within 48 cycles of the message's last
       write response, or of the earlier message's CQE where the in-order rule
       holds it. At most one payload burst of 16 beats is committed ahead of a
       waiting CQE.
     - unit tests ``cmpl`` and ``axi_port``; top-level ``cqe_latency`` and
       ``cqe_latency_storm``
   * - After backoff to 512 us, progress resets the timeout to 4 us while the
       QP's single timer entry sits 512 slots ahead.
     - minor
     - Doubly linked slot lists, so a deadline that moves either way is
       re-linked in one step.
     - unit test ``retx`` (deadline moved earlier and later)
   * - With one-packet messages the credit lets a sender run only 8 messages
       past a hole, so a reorder gap above 7 never declares loss.
     - minor
     - The loss decision counts time, not PSNs. The responder NACKs the
       oldest hole once it has been overtaken for the QP's reorder time plus
       one tick, and a probe of the ACK generator's hole timer decides when
       no later packet comes.
     - unit tests ``rx_psn`` and ``qp_ctx`` (hole age, probe), ``ack_gen``
       (hole timer armed for a waiting hole) and ``retx`` (one resend per
       gap NACK); top-level ``gap_nack_tail``, ``gap_nack_single`` and
       ``gap_nack_late``; pipeline model ``pipe_loss`` (a hole NACKed once,
       never before R + 1 ticks and at the first check after)
   * - While a hole waited for its GAP NACK, its QP was probed through the
       context pipeline every ``ACK_DELAY``, 0.67 operations per cycle with
       512 bitmaps holding holes.
     - major
     - Each verdict gives the ticks left until its hole is old, and the ACK
       generator's hole timer probes once when they have passed. A hole
       costs one probe, and one more when ``c`` moves on to a further hole
       before it.
     - unit tests ``ack_gen`` (one probe for a waiting hole, two when ``c``
       moves on) and ``qp_ctx`` (ticks left); checker assertion
       ``a_hole_probe_bound``; pipeline model ``pipe_loss`` (hole probed
       more than once); top-level ``goodput_black_hole``
   * - The retransmission figure holds only if the first timeout comes after
       SACK-driven recovery.
     - note
     - The initial timeout is a QP attribute, and the figure's run states the
       value it uses.
     - top-level ``loss_figure``, which runs at the specification's 100 us

Cases of the second reading
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A READ_RESP is resent after its Read completed and its read tag was
       freed. The protection check refuses the tag before the PSN is seen as a
       duplicate, and a healthy QP goes to ERROR. The same holds for a
       repeated Write after its key was invalidated, and a repeated SEND.
     - critical
     - The PSN class is decided right after the state, generation and source
       checks. Duplicates and out-of-window PSNs skip every later check.
     - unit test ``qp_ctx`` (duplicate after the key was revoked); top-level
       ``late_duplicate``; model ``retry_base`` (the reversed order gives a
       counterexample)
   * - A key is invalidated, or a QP destroyed or flushed, while accepted
       writes still wait in the RX buffer or at the host, and the old payload
       later lands in memory given to someone else.
     - critical
     - MR_WRITE, QP_DESTROY and QP_ERROR report done only after every
       placement burst accepted before them has its write response, and
       flush CQEs wait for the same responses.
     - unit tests ``place`` (commands while writes are outstanding) and
       ``cmpl`` (flush held while placement is busy); top-level
       ``fail_flush_slow``
   * - A responder fails after acknowledging a READ_REQ, or a QP without
       credit faces a peer in ERROR. The requester has no timer armed, or its
       ACK_REQs are never answered and never counted, and it hangs.
     - critical
     - A failed read response moves the responder QP to ERROR. The requester
       keeps its timer armed while a Read is incomplete or credit is missing,
       and counts an unanswered ACK_REQ as a retry.
     - model ``retry_fail`` (without the rule it deadlocks); unit test
       ``retx`` (Read and credit waits to the retry limit); top-level
       ``fail_resp_read``, ``fail_read_unanswered``, ``fail_peer_gone`` and
       ``fail_blackhole``
   * - A CQ of 256 entries that software does not drain receives 300
       WRITE_IMM completions, and the last 44 overwrite unread entries.
     - critical
     - A consumer-index doorbell per CQ. While a CQ is full, the retirement of
       messages that need a CQE there is held, with their credit, without
       blocking other CQs.
     - unit test ``cmpl`` (a full CQ holds only its own QPs)
   * - Busy QPs never empty their message windows, so they keep their counter
       chunks and 300 QPs starve the rest, with retries that are never
       counted.
     - major
     - Holders stop opening messages while the pool is empty, and freed chunks
       go first to the QPs that waited longest, through a waiter queue per
       direction with one pending bit per QP.
     - unit tests ``cmpl`` (waiter order, reserve, grant expiry),
       ``qp_ctx`` (held chunks, refusals reported, credit kept while short)
       and ``tx_sched`` (holders open nothing while the pool is short);
       top-level ``chunk_fair_writes`` and ``chunk_reserve_sends``

Review of the later changes
---------------------------

Four changes went into the design after the second reading: the refused-PSN
scoreboard of the retransmission tracker, the counter-chunk waiter queues, the
lossless hardware error queues and the scheduler's retirement path. They were
reviewed from the RTL against the specification, reading in full
``jsl_retx.sv``, ``jsl_retx_win.sv``, ``jsl_retx_pkg.sv``, ``jsl_retx_pool.sv``,
``jsl_retx_rtq.sv``, ``jsl_retx_chk.sv``, ``jsl_cmpl_pool.sv``,
``jsl_csr_err.sv``, ``jsl_csr_cmd.sv``, ``jsl_tx_sched_engine.sv``,
``jsl_tx_sched_rdyq.sv``, ``jsl_tx_sched_jobs.sv`` and ``jsl_ram_fifo.sv``, and
the parts of the other files of those units that the cases run through. No
simulation was run for the review. The scheduler was restructured after it, so
its rows below were checked against the new code only where the last column
says so.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A WQE fetch is outstanding when software moves the QP to ERROR or
       destroys it. The fetched WQEs open with the old generation, the
       completion window drops them, and they never get a CQE. The send
       chunk is never returned.
     - critical
     - While a QP flushes, the completion window takes opens of the previous
       generation and completes them with FLUSH. Restarts are taken only with
       no burst out, the QP fetching and sending nothing meanwhile, and
       QP_DESTROY flushes the send window as ERROR does.
     - top-level ``flush_fetching``, ``reset_fetching``; unit test
       ``tx_sched``
   * - The Read retirement queue of the retransmission tracker (8 entries)
       has no back-pressure, and its drain waits for the timer wheel. Small
       Reads on many QPs can overrun it, and a lost retirement keeps the
       QP's timer armed for its life.
     - major
     - Back-pressure to the completion tracker, which is held while the
       queue of 8 is full.
     - unit test ``retx`` (retirement burst); top-level ``read_retire_many``
   * - Timer expiries go ahead of ACKs and sent packets for every QP, so a
       mass timeout stalls sent packets and, through the full ACK queue, the
       receive pipeline.
     - major
     - Expiries, ACKs and sent packets take turns, and an expiry goes first
       only against an ACK of its own QP.
     - unit test ``retx`` (mass expiry), assertions ``a_exp_turn``,
       ``a_ack_turn`` and ``a_sent_turn``; top-level ``mass_timeout``
   * - A chunk pool waiter that is reset or destroyed keeps its queue entry
       and is later granted a chunk it never takes, which holds the pool
       short for 2 ms.
     - major
     - QP_CREATE, QP_DESTROY and QP_MODIFY to RESET take the QP out of both
       waiter queues, a move to ERROR out of the receive queue. A held grant
       passes on at once, a queued place is marked stale and skipped at the
       head, and wants wait for the next command.
     - unit test ``cmpl`` (cancelled waiters and grants), assertions
       ``a_rx_cancel_owner`` and ``a_tx_cancel_owner``
   * - The scheduler's retirement filter compares the MSN alone, so a FLUSH
       retirement of an old incarnation that arrives after RESET matches.
     - major
     - The generation of the QP's last restart is kept beside the retirement
       MSN, and older retirements are ignored.
     - unit test ``tx_sched`` (an MSN-only filter fails it); top-level
       ``reset_stale_flush`` does not reach it
   * - Timer relinks take priority over the wheel's walk, which caps intake
       on many lightly loaded QPs and delays timeouts.
     - minor
     - The walk takes the idle cycle after each relink.
     - unit test ``retx``
   * - A refused PSN kept without a scoreboard is resent at expiry even when
       it has been SACKed, and a QP with only refused PSNs takes a
       scoreboard.
     - minor
     - Open.
     - none
   * - Send chunk waiters are queued again at every decision and take slots
       from holders during a shortage.
     - minor
     - QPs that wait for a send chunk are kept off the ready queue.
     - unit test ``tx_sched``
   * - An old-generation hardware error event can replace the waiting event
       of a recreated QP, which then stays in RTS.
     - minor
     - Each error queue keeps a copy of the QP generations and discards an
       event of another generation as it arrives.
     - unit test ``csr`` (old-generation phase); top-level
       ``hwerr_generation`` only on a copy without the scheduler's restart
       marks (see the rows on that test below)
   * - The context pipeline takes a receive chunk without comparing the
       pool's owner, which breaks grant order once receive windows wait.
     - note
     - A chunk is taken only when it is unowned or held for that QP.
     - unit test ``qp_ctx`` (held chunks and refusals)
   * - Packets decided before a move to ERROR and still queued when a later
       QP_MODIFY to RESET, QP_CREATE or QP_DESTROY is taken leave with the
       old generation once the RESET clears the QP's halt.
     - major
     - A restart marks every packet of the QP in the scheduler's job queue,
       path stages and slots, and marked packets are dropped at the output
       like those of a QP in ERROR.
     - unit test ``tx_sched`` (reset with packets behind a stalled builder;
       29 old packets leave without the marks)
   * - A QP taken to RESET or RTR clears its read-job slots without returning
       their records.
     - note
     - None needed. Only RTS adds a job to a slot, a move to ERROR or a
       destroy returns every job before the command is done, and RESET, RTR
       and CREATE are taken only from ERROR, RESET and NONE, so the slots are
       empty there. Assertions check this, the record pool's conservation
       and the runnable queue's bound.
     - assertions ``a_slots_empty_at_clear``, ``a_job_pool``,
       ``a_run_bound``; top-level ``read_jobs_reset``
   * - A send chunk given back at RESET or CREATE is granted again while the
       completion tracker still has CQEs of the old incarnation to build from
       its counters.
     - major
     - Send frees that arrive while a restart is presented to or runs in the
       tracker stay at the tail of the pool's send list until the tracker's
       command is done. A RESET is done there only once the CQEs retired
       before it are written.
     - unit test ``cmpl`` (RESET behind stalled CQE writes), assertion
       ``a_send_read_holder``, which fails there without the fence
   * - A send chunk grant to a QP that took an unowned chunk while its want
       was on its way to the waiter queue is never taken and holds the pool
       for 2 ms.
     - major
     - A QP with a want that may still be queued takes only a grant of its
       own, and the owner of a new grant is woken ahead of the chunk waiters.
     - unit test ``tx_sched`` (chunk freed while a want is on its way; the
       grant is not taken in 2,000 cycles without the fix)
   * - FLUSH CQEs of WQEs fetched in ERROR that are not written at a RESET
       were expected by the test and dropped by the design, and the RESET
       could be reported done before CQEs retired ahead of it were written.
     - minor
     - The specification now says a RESET discards the completions not
       written, and the tracker reports a RESET done after the CQEs retired
       before it are written.
     - top-level ``reset_stale_flush`` (posted FLUSH CQEs form an MSN prefix
       written before the RESET is done); a window that keeps its open
       messages through RESET fails it

Faults found by the tests
-------------------------

These faults were found by the top-level and unit tests while the changes
above were built and fixed, and each fix was run in the test named.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A Read open at a software flush completes OK when its last write
       response arrives during the settle wait.
     - major
     - The QP's send window retires nothing from the moment the flushing
       command is taken until its flush runs.
     - top-level ``fail_flush_slow``
   * - QP_INFO shows a hardware ERROR before QP_ERR is recorded.
     - minor
     - The QP table takes ERROR when the hardware error run finishes.
     - top-level ``fail_axi_place_p0``, unit test ``csr``
   * - ``rx_tready`` is high during the init sweep after reset.
     - minor
     - The MAC receive port opens with STATUS[0].
     - top-level ``fail_reset_one``, ``reset``
   * - A loss is charged under the wrong usable set and strikes healthy
       paths.
     - major
     - The epoch of a PSN is exact by forwarding, a loss after two changes of
       the set strikes nothing, and the probe scan drops the older set.
     - unit test ``path_sel``; top-level ``path_exclude``
   * - A timeout resends the whole window, most of it only late.
     - major
     - A timeout resends only the PSNs outstanding when the timer last
       started.
     - unit test ``retx`` (timeout age); top-level ``nack_lost_timeout``,
       ``loss_figure``
   * - The RAM macro form is not simulated, and the TX buffer's 4,096 tiles
       cannot be placed.
     - major
     - Narrow arrays are folded into one tile row and written through the
       bit mask, and the TX buffer takes 512 tiles.
     - top-level ``goodput_macros``, ``loss_macros``
   * - A send-chunk holder that gives back its chunk while the pool is short,
       with WQEs left to fetch, is parked with nothing to wake it.
     - critical
     - The QP is queued again and joins the waiter queue.
     - top-level ``mass_timeout``
   * - While ``CTRL.enable`` is clear, a NACK or CE echo with no room in the
       ACK generator's output queue holds the verdict broadcast, so commands,
       RQ doorbells and receive retirements wait for enable.
     - critical
     - While disabled, such a packet is dropped, counted as ``ACK_FULL``, and
       leaves an owed ACK for the timer.
     - unit test ``ack_gen`` (disabled phase); top-level ``enable_hold``
   * - A RESOURCE or RNR NACK that a later ACK overtakes loses its refusal, so
       the PSN waits for a timeout and counts a retry.
     - major
     - The refused PSN is kept although the NACK is dropped as
       ``ACK_WINDOW``.
     - top-level ``read_jobs_resend``
   * - A failed WQE burst is spread to later bursts through a list of four
       QPs, which five failing QPs overrun.
     - minor
     - One failure flag per QP, cleared at a restart.
     - unit test ``tx_sched`` (one failing QP)
   * - The responder's runnable read-job queue (32) holds the verdicts when
       nearly full, which stops the job returns that the scheduler needs
       before it starts a run, so a burst of READ_REQ retirements stalls the
       receive side for good and the requester's Reads end in RETRY.
     - critical
     - A RAM queue as deep as the record pool (512), one entry per record,
       with no hold after initialisation.
     - top-level ``read_retire_many``
   * - A READ_REQ accepted in the cycles around a move of its QP to ERROR
       never retires, because the completion tracker drops the QP's open
       receive messages, so its read job record is lost to the pool. After
       16 rounds of resets two records were missing and B refused two of 512
       concurrent READ_REQs. The pool count assertion counted such a record
       as held.
     - major
     - The scheduler writes each accepted record into a table by QP and
       receive MSN lane and marks it waiting until its retirement. A restart
       reads the eight lanes of the QP and returns every record still
       waiting, and the command is done only after the last lane. A
       retirement runs a job only for a waiting record of the same QP and
       lane. The checker asserts that a QP owes no accepted and unretired
       record when its restart is done.
     - top-level ``read_jobs_reset`` (without the return, two records were
       lost at seed 3 in the simulator); unit test ``tx_sched`` (restart with
       two Reads unretired, 14 of 16 records back without the return);
       assertion ``a_job_restart_owes``
   * - The completion tracker's counter stage raised its host error event
       from the stage-1 event register, which has no reset, without the
       stage's valid bit. The synthesized netlist started from x raised an
       unknown event in the first cycle after reset, and the command
       engine's state and both AR valids turned unknown. The RTL from x hid
       it, because an if statement on an unknown condition takes its else
       branch.
     - major
     - The event valid takes the stage's valid bit.
     - ``make netlist`` (netlist from x, every control output checked); not
       caught by a test in CI
   * - ``make synth`` missed 384 MHz by 267 ps in the scheduler's QP-order
       release, from the slot released in the last cycle through the pick to
       the next pick, the failed flag of the picked slot and the descriptor
       RAM's read address. The pick was a priority chain over the 64 slots,
       and its index also selected the failed flag and addressed the RAM in
       its own cycle.
     - major
     - The pick is a round-robin arbiter of prefix ORs whose inputs come from
       registers through the follower's index compare. Its one-hot grant and
       index are registered, and the next cycle clears the slot, frees the
       follower, reads the failed flag and reads the descriptor, which enters
       the output queue one cycle later. A slot's payload counts as in from
       its arrival counts, a cycle before the last beat is written, so the
       release takes no longer than before. The tail search ORs its single
       hit into the index. The checker asserts a one-hot grant that matches its
       index, the round-robin mask, one tail per QP, links only to a pending
       slot of the same QP, and room in the output queue.
     - unit tests ``tx_sched``, ``tx_sched_init`` and ``tx_sched_rate``
       (on copies, a pick without the predecessor's wait fails
       ``a_release_qp_order`` and one without the last pick's mask fails
       ``a_release_held``); top-level ``read_jobs_reset``,
       ``read_jobs_resend``, ``read_retire_many``, ``recreate``, ``goodput``
       and ``loss_figure``; ``make synth`` (+130.8 ps before placement) and
       synthesis of the packet unit and the scheduler alone (figures in the
       Known issues document)
   * - The scheduler sent 0.876 to 0.909 packets per cycle over ten QPs at
       seeds 1 to 6 in the simulator, against the specification's 0.9. WQE
       bursts were opened in request order, so a burst with a long host
       latency held back the bursts of every other QP, and in about one
       cycle in ten no QP had a loaded record to send.
     - major
     - A burst takes any free tag, and the bursts of different QPs are read
       in the order their beats come in. A burst waits only for the earlier
       burst of its own QP, and the beat pick is registered before the store
       read. The checker asserts at most two bursts per QP, a pick only of a
       held and unread tag, and the order within a QP. The rate is still
       below 0.9 at seeds 1 and 6 in Verilator (Limitations in the
       specification).
     - unit tests ``tx_sched_rate`` and ``tx_sched_rate_2`` to
       ``tx_sched_rate_6``; ``tx_sched`` and ``tx_sched_init``
   * - In the first version of that change a burst taken in the cycle the
       last beat of its QP's earlier burst was picked still waited for it,
       and the QP hung. The test for the pick in that cycle read the pick
       before it was computed in the same block.
     - major
     - The wait is decided in a block of its own after the pick.
     - unit test ``tx_sched_rate`` (watchdog at seed 1 in the simulator)

Review of the loss decision on time
-----------------------------------

The loss decision on time was read by a reviewer who had no part in it, with
only the specification and the change in hand. The reviewer worked a loss at
the tail, a lost NACK racing the timeout, a resend overtaken by the original,
PSN and tick wrap, a recreated QP with old frames in the fabric, several holes
at once, refusals and Read responses, and the choice of the reorder time.
Nothing found leads to a duplicate acceptance, a wrong completion or data in
the wrong incarnation.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The specification cleared the NACKed flag only when ``c`` moved to a
       further hole. After a NACKed hole is repaired and the bitmap freed, a
       later gap of the QP would find the flag still set and never be NACKed.
     - major
     - Wording. The flag is cleared when a gap opens, with the bitmap and by
       the QP commands, which is what the design does.
     - unit tests ``rx_psn`` and ``qp_ctx`` (second gap after a repaired
       one); top-level ``loss_figure`` (every loss repaired by a NACK, no
       timeout); pipeline model ``pipe_loss``
   * - The resend cursor had no stated modular order and was not said to
       follow ``una``, so a cursor far behind, or a window across zero, could
       make a NACK look stale.
     - major
     - Wording. The cursor stays in ``[una, next]``, is raised to ``una``,
       moves only on a resend, and is compared as an offset from ``una``, as
       the design keeps it.
     - unit test ``retx`` (NACK across PSN wrap); top-level ``psn_wrap_loss``
   * - Several holes of one QP are NACKed one after another, each a reorder
       time and a round trip after the one before, because the tick is taken
       again when ``c`` moves on.
     - major
     - None in this revision. A second tick for the highest PSN seen when the
       first was taken would let a hole already overtaken then be NACKed at
       once. Listed in the known issues.
     - top-level ``loss_figure`` (figure met with serial repair)
   * - A reorder time above the sender's timeout lets every loss go to the
       timeout, and the specification gave no upper bound.
     - major
     - The specification states that ``R + 1`` microseconds, one ACK delay
       and the round trip must stay below ``T0``, that software sets both,
       and that ``R`` belongs to the receive direction.
     - not tested beyond the figure's own choice of ``R`` and ``T0``
   * - A QP keeps probing every ``ACK_DELAY`` while a hole waits. With many
       QPs holding holes under spraying, probes can take a large share of
       the context pipeline's operations.
     - major
     - None in this revision. A wake-up per hole at its deadline would bound
       the load. The specification now says that a probe of a young hole
       sends nothing unless an ACK is owed. Listed in the known issues.
     - top-level ``goodput`` and ``loss_figure`` (64 QPs, reordering 128
       deep, figures met)
   * - The section on a lost NACK against the timeout held only when the
       expiry resends unacknowledged PSNs.
     - minor
     - Wording for an expiry that resends refused PSNs or reaches the retry
       limit.
     - top-level ``nack_lost_timeout`` and ``nack_at_timeout``
   * - With the bitmap pool empty, PSNs after a lost one are refused, no gap
       opens, and each expiry resends only the refused PSNs without a retry,
       so the lost PSN waits until a bitmap is free when a resend arrives.
       This was in the design before the change.
     - major
     - None in this revision. An expiry with refused PSNs could also resend
       ``una`` when it is neither SACKed nor refused. Listed in the known
       issues.
     - not tested at full size, where the pool cannot be exhausted (see the
       known issues)
   * - The context pipeline's arbiter moves its round-robin pointer past an
       internal source that is held by its own QP, and a waiting packet wins
       each free cycle, so a source whose QP alternates with another
       source's or with packets on that QP can wait for ever.
     - major
     - The pointer rests on the first valid source until that source is
       granted. Nothing else enters the QP of that source or of a waiting
       packet, and where the two meet on one QP they take turns. A packet
       waits at most 4 cycles and an internal operation at most 5 per
       source.
     - formal job ``qp_ctx_arb`` (three and five sources);
       ``qp_ctx_arb_props``; unit checker of ``qp_ctx``
   * - ``CQ_FULL`` (counter 55) has no source.
     - minor
     - The completion window counts a retirement once, in the pass that
       starts its wait for room in its CQ, through a counter source of its
       own.
     - top-level ``cq_full_count``; unit test ``cmpl`` (full-CQ phases)
   * - A verdict sink that waits, through another queue, for an operation
       that must pass the context pipeline stops the pipeline for good, as
       the responder's read-job queue did.
     - critical
     - No other sink waits so. What each sink waits for while it holds is
       listed in the Architecture notes (Verdict sinks). This was checked by
       reading the RTL.
     - top-level ``bcast_fill``, ``bcast_fill_place_port``,
       ``bcast_fill_cmpl``, ``bcast_fill_ack``, ``bcast_fill_retx`` and
       ``bcast_fill_path`` (each sink that can hold)
   * - ``hwerr_generation`` does not reach the generation filter of the
       hardware error queue: the engine takes the live event at once, so the
       scheduler halts the QP before the old read fails.
     - minor
     - A destroy of another QP that waits for its slow WQE fetch keeps the
       engine busy while the live event waits and the old events arrive.
       On a copy without the filter the test still passes, so the fault is
       reached by the unit test only (see the known issues).
     - unit test ``csr`` (old-generation event); top-level
       ``hwerr_generation``
   * - ``hwerr_generation`` met neither its own premise nor the filter. The
       scheduler hands fetched WQE bursts on in issue order, so the live
       QP's failed fetch waited behind the helper's slow burst and reached
       the engine only at cycle 37,849, when the destroy was nearly done. A
       single waiting event also moves at once to the queue's output stage,
       where no later event can replace it. The old read errors raised no
       event at all.
     - minor
     - The test holds the engine with an MR_WRITE that waits for a slow
       placement write, and a failed fetch of the helper QP fills the output
       stage first, so the live event waits in the queue from cycle 25,225
       while the old reads fail. No source raises an event of an old
       generation behind one of the current generation (Architecture notes,
       Hardware error order, from reading the sources), so the filter is
       kept as a guard. On a copy without the filter and the scheduler's
       restart marks the test fails, with the QP left in RTS.
     - top-level ``hwerr_generation``; testbench checker
       ``jsl_tb_err_order`` in every top-level test; unit test ``csr``
   * - Every ``CQ_DB`` write replays the whole wait queue of the completion
       window, and replays take every other window slot from acknowledgments
       and byte counts. While a CQ is full, the doorbells of the other CQs
       keep its held retirements cycling, and a receive CQE on another CQ
       took 49 cycles in the unit test (doorbell on every cycle beside two
       full CQs, seed 15), above the specification's 48.
     - major
     - A flag per CQ marks a held retirement, and only a doorbell of a
       flagged CQ replays the wait queue. The flag is read one cycle after
       the doorbell, so a retirement held on the old consumer index in the
       doorbell's cycle is replayed too.
     - unit test ``cmpl`` (doorbell storm phase, 20 seeds in the simulator,
       with one latency failure in another phase, see Known issues)
   * - Rechecks of the completion window, each of which retires the next
       message of a QP, had every issue slot ahead of counter events and
       acknowledgments. While the retirement chains of other QPs ran, a
       message that became done waited in the counter pipeline's event
       queue, and a send CQE took 53 cycles in the unit test (seed 16 in the
       simulator), above the specification's 48. Putting every new event
       ahead of the rechecks instead slowed chains of messages without a
       CQE, whose successors count from the start of the chain, and gave up
       to 57 cycles.
     - major
     - Rechecks wait in two queues. One queued after a retirement without a
       CQE goes ahead of new events, because its successor's count has
       already started. One queued after a CQE goes behind them and takes
       every third slot it competes for, because its successor's count
       starts at that CQE's write. The specification now lists the waits
       that the 48 cycles leave out and where the count starts behind a
       message without a CQE.
     - unit test ``cmpl``, seeds 1 to 20 in both simulators and 1 to 100 in
       the simulator; top-level ``cqe_latency``, seeds 1 to 20 (figures in
       the Verification notes)
   * - ``bcast_fill_cmpl`` held B's CQE writes behind zero-length
       WRITE_IMMs from A, which cannot fill the completion tracker's verdict
       queue. A receive retirement without one of the eight event credits
       waits in the window's wait queue, so held receive CQEs never stop the
       window, and the tracker held only while opens came faster than the
       window took them (29 cycles at seed 1 in the simulator).
     - minor
     - None in the RTL. The test holds both write channels of B, sends 24
       zero-length WRITE_IMMs from B, whose send retirements fill the
       retirement queue behind their CQE writes, and then the WRITE_IMMs
       from A. It fails unless B takes frames while the tracker holds. The
       Architecture notes say which held CQE writes stop the window.
     - top-level ``bcast_fill_cmpl`` (held for 30,157 cycles in the
       simulator and 30,166 in Verilator at seed 1)
   * - With every payload on pages of B's host port 1 and B's port 0, which
       carried only CQE writes, held for 30,000 cycles, B's placement held
       the verdict broadcast for 8,391 cycles. Placement looked as if it
       waited on port 0, which the Architecture notes do not list.
     - minor
     - None in the RTL. A traced run showed placement waiting for payload
       write IDs of port 1 (none free in 7,063 of 8,012 waiting cycles), and
       the same run with port 0 free held for 9,066 cycles against 8,988.
       A burst waits only for its own port. Placement also waits for the
       completion tracker to take its byte counts, at most 64 bursts per
       lane, which the Architecture notes did not list and now do, with the
       write ID bound at a small MTU.
     - top-level ``bcast_fill_place_port`` (held for 8,988 cycles in the
       simulator and 7,170 in Verilator at seed 1)

Review of the hole timer and the MR write
-----------------------------------------

Two changes were read by a reviewer who had no part in them, with only the
specification and the change in hand: the hole timer, which probes a waiting
hole once instead of every ``ACK_DELAY``, and a bounded wait for an MR write
under a check in every cycle. The reviewer worked cases cycle by cycle from
the text, with nothing simulated. The MR write was then rebuilt so that the
entry is written in the read cycle of the command's own pipeline slot, which
leaves no wait and no hold, and the findings on it were answered by that
design. Two faults of the existing design were found at the same time, one by
reading the RTL and one by a new top-level test, and are at the end of the
table.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The ACK generator adds the ticks left to its own tick when the verdict
       reaches it, so a tick that passes between the two makes the timer due
       one tick late. With ``R = 9`` and an ``ACK_DELAY`` that is not a whole
       number of ticks the NACK came about 365 cycles after the stated bound.
     - critical as written
     - The specification states that the timer can be due one tick after the
       hole is old, and the bound is ``(R + 2) * US_CYCLES + ACK_DELAY`` plus
       the listed waits. The design is unchanged.
     - checker assertion ``a_hole_probe_bound``; top-level
       ``hole_probe_load`` (longest NACK wait 6,994 cycles at ``R = 16`` in
       the simulator)
   * - A command that meets an armed hole timer leaves it armed. When the QP
       is recreated with a smaller ``R`` and opens a gap before the old entry
       is due, the new hole is not probed until the old ``R`` has passed, so
       its loss falls to the sender's timeout.
     - critical as written
     - None yet. The NACK of the first hole after a restart can come by the
       old ``R``. The loss is still repaired, by the timeout, as a retry.
     - listed in the Known issues document; no test
   * - A hole timer queue with one pop and one push per cycle could starve
       the arming pushes or hold the verdicts when more entries are armed
       than ``ACK_DELAY`` cycles can bring round.
     - critical as written
     - The RTL puts an arming push ahead of an entry sent round, and the armed
       flag keeps one entry per QP in a queue of the QP count, so the queue
       never fills and never holds a verdict. With more armed entries than
       ``ACK_DELAY`` an entry comes round once per armed entry, and the NACK
       bound now counts that.
     - checker of the ACK generator (timer queue count); unit test
       ``ack_gen``
   * - The stated pipeline share at 512 waiting holes is too low when ``c``
       moves on halfway through each hole's wait.
     - major
     - The specification states the share for holes that stay at ``c``, twice
       that when ``c`` moves on first, and never more than ``512 /
       ACK_DELAY``.
     - top-level ``hole_probe_load`` (0.99 probes per hole, at most 1)
   * - A QP_MODIFY from RTR to RTS keeps the receive window but the
       specification clears the hole tick, so the hole could be NACKed early
       or never.
     - major
     - Not answered in this change. Listed in the Known issues document.
     - no test
   * - The compare of the due tick at the 16-bit wrap was not given.
     - major
     - The specification states ``(tick - due) mod 2^16 < 2^15``, which is
       the RTL's compare.
     - reading of the RTL (``jsl_ack_gen``); no test runs a hole across the
       wrap
   * - The NACK bound left out the wait behind other due hole probes, and did
       not say what a due entry does when the probe stream is full.
     - major
     - A due entry waits at the head of its queue and is not sent round
       again, and the bound counts the arbiter wait of each probe due before
       it.
     - top-level ``hole_probe_load``
   * - The ACK generator's tick count was in step with the pipeline's only by
       assumption.
     - major
     - Both counters follow the same rule from the same register and reset,
       which the specification now states.
     - reading of the RTL (``jsl_qp_ctx``, ``jsl_ack_gen``)
   * - The hole timer queue was missing from the banked-queue table and from
       the verdict sink table.
     - minor
     - Both tables name it.
     - Architecture notes
   * - The cycle in which placement raised its hold for an MR write was
       ambiguous, so the bound read 16 or 17 cycles.
     - major
     - No hold is left. The entry is written in the read cycle of the
       MR_WRITE's own slot, which the context pipeline marks with a
       ``CHK_MR_WRITE`` check request.
     - unit test ``place`` (24 MR writes under a check in every cycle, no
       lost check cycle)
   * - The bound rested on the pipeline answering a hold in the next cycle,
       which the verdict broadcast interface does not promise. A pipeline
       that ignored a one-cycle hold left the MR write waiting for ever.
     - critical as written
     - As above, no hold is needed.
     - unit test ``place``; top-level ``mr_write_load``
   * - An MR_WRITE could meet the MR table's sweep after reset, and either
       wait for the whole sweep or be overwritten by it.
     - major
     - Placement takes no command until its sweep is done, and the sweep
       holds the pipeline, so no MR_WRITE slot can reach the check before it.
       The register notes say ``busy`` stays set until then.
     - checker assertion ``a_mr_take_swept``
   * - Where placement takes an MR_WRITE was not defined, so a packet just
       ahead of the command could see the new entry.
     - major
     - The take is the cycle the MR_WRITE's slot reaches the check.
     - unit test ``place``
   * - Placement served the new entry from the cycle it took the command at
       its command port, while the pipeline granted the command's slot in
       that cycle or later, so packets ahead of the slot were checked against
       the new entry. Found by reading the RTL.
     - major
     - As above. Checks ahead of the slot see the old entry and checks behind
       it the new one.
     - unit test ``place`` (fails on the previous RTL); top-level
       ``mr_write_load``
   * - Under receive load a Write refused by a PROT NACK now and then
       completed with FLUSH. The QP's error event went to the command engine
       at once, while the acknowledgment with the NACK's status waited in
       the tracker's queue, so the flush reached the completion tracker
       first.
     - critical
     - The error event rides in the acknowledgment queue behind the
       acknowledgments of its operation and is raised when the last of them
       is taken. The same holds for the RETRY run at the retry limit.
     - top-level ``prot_nack_status`` (3 of 64 ended FLUSH before the fix in
       the simulator) and ``mr_write_args``

Faults seen at the ports
------------------------

These faults were seen at the ports of ``jsl_top`` under legal input, each
against a rule of the interface specification. Each is mended at its cause
and has a test that fails on the RTL before the mend.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A reset in mid-traffic: in its first cycle ``rx_tready``, a W channel
       valid in a burst and ``tx_tvalid`` in a frame were still high, and
       ``bready`` and ``rready`` stayed high through the reset, so a
       handshake could complete at the edge that resets the logic.
     - major
     - Every valid and ready output is gated with ``rst_n`` at the top.
     - top-level ``reset_outputs``; checker ``jsl_top_chk``
   * - ``rx_tuser`` high on a beat before the last dropped the frame as
       ``MAC_ERR``.
     - major
     - The MAC error is taken from the last beat only.
     - top-level ``mac_user_last``; unit test ``rx_parse``
   * - A command that waited in the engine behind a hardware QP_ERROR took
       arguments rewritten after its ``CMD`` write, so a QP got another
       command's peer.
     - critical
     - The arguments are taken with the ``CMD`` write.
     - top-level ``cmd_args_held``; unit test ``csr``; checker assertion
       ``a_cmd_args_at_write``
   * - At reduced table sizes CQ_WRITE, MR_WRITE and PEER_WRITE one past the
       last entry answered result 0, and the CQ_WRITE replaced CQ 0.
     - critical
     - The index field of every table command is checked against the build's
       table size.
     - top-level ``cmd_index_range``; unit test ``csr``; checker assertion
       ``a_cmd_index_fits``
   * - At reduced table sizes QP_CREATE and QP_MODIFY took a peer, send_cq
       or recv_cq one past the last entry with result 0. The units index
       their tables with the low bits, so a QP with recv_cq 8 of 8 CQs wrote
       its receive CQEs into CQ 0.
     - critical
     - The peer and CQ arguments of QP_CREATE and QP_MODIFY are checked
       against the build's table sizes with the QPN, for result 3.
     - top-level ``qp_arg_range``; unit test ``csr``; checker assertion
       ``a_cmd_index_fits``
   * - At reduced table sizes a doorbell for a QP or CQ beyond its table
       reached the entry of its low bits. An SQ_DB for QPN 16 of 16 QPs rang
       QP 0, and a CQ_DB for CQ 8 of 8 CQs set CQ 0's consumer index and
       armed it.
     - critical
     - The register file drops a doorbell whose QPN or CQ is at or beyond
       the build's table size before it is queued.
     - top-level ``db_index_range``; unit test ``csr``; checker assertions
       ``a_sq_db_fits``, ``a_rq_db_fits`` and ``a_cq_db_fits``
   * - With ``RX_RESERVE`` at or above the pool, a send QP still got a chunk
       from the pool's output register and a receive window was refused. A
       reserve wider than the pool's count was cut to its width.
     - major
     - A send chunk is given only while the chunks not given out, the output
       registers included, are above the whole reserve value.
     - top-level ``rx_reserve_full``, ``rx_reserve_517`` and
       ``rx_reserve_reduced``; unit test ``cmpl``; checker assertion
       ``a_tx_reserve``
   * - A one-packet message drew two ACKs, one for the flag at its verdict
       and one at its retirement for the credit.
     - major
     - A QP counts spare ACKs, one per accepted packet but the first of its
       message, whose ACK is left to the retirement. The count and the flag
       send an ACK only from a spare (Interface specification, Reliability).
     - top-level ``ack_per_packet``; unit test ``ack_gen``; checker
       assertion ``a_ack_allowance``
   * - Ten QPs of one-packet messages sent 0.277 packets per cycle at the top
       level, against the 0.9 of the specification, because the completion
       window and the retransmission window each take one event per cycle
       and each message or packet needs two there.
     - major
     - The completion window takes send opens on a lane of their own. The
       retransmission window is unchanged, so the rate is 0.451 and stays a
       miss (Known issues).
     - top-level ``small_msg_rate`` (listed as failing)
   * - A forged plain ACK 2^20 ahead of a true one of its QP, in the frame
       before or after it, was merged with it in the tracker's ACK queue, so
       the true ACK was dropped with it or discarded as stale, and QPs timed
       out with nothing lost.
     - major
     - Only a plain ACK in reach of a table of recently sent QPs merges, and
       a merge needs both a PSN and a credit at or after the entry's
       (Interface specification, Tracker event rate).
     - top-level ``forged_ack_after``, ``forged_ack_before``, their reduced
       forms and ``forge_ack_busy``; unit test ``retx``; checker assertion
       ``a_ack_merged_window``; retry model ``fault_merge_unreached``
   * - With 48 to 64 QPs of one-packet messages, runs of eight sent packets
       took as many window operations as single ACKs, the scheduler sent
       ahead of the ACKs the tracker took back, and ACK frames were dropped
       for lack of receive buffer (``NO_BUF``).
     - major
     - ACKs and sent runs are picked by a balance of ACK operations and sent
       packets, the sent stream is held at the balance's bottom while ACKs
       wait, and the timer wheel links lazily so that its link queue no
       longer holds the window.
     - top-level ``ack_load_48``, ``ack_load_64``, ``ack_load_reduced``;
       unit test ``retx``

Review of the ACK rule, the completion lanes and the chunk grants
-----------------------------------------------------------------

Three changes were read by a reviewer who had no part in them, with only the
interface specification, the architecture notes and the change in hand: the
ACK rule that leaves a message's first ACK to its retirement, the completion
window's lane for send opens, and the chunk grants with the reserve compared
at its whole width. The reviewer found that a send open and an acknowledgment
of one QP cannot meet in a cycle, and that a requester stopped by credit
always gets a trigger. The findings and what became of them:

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - One-packet messages every 1.9 us to a QP without spare ACKs whose
       retirements are held: the ACK timer started again at every expiry
       because a packet had come since it started, so the first ACK left
       after 16 us, past the requester's ``T0`` of 8 us, and a healthy path
       took a timeout strike.
     - major
     - The timer starts again at most once, so every accepted packet is
       acknowledged within two ``ACK_DELAY`` periods (Reliability).
     - unit test ``ack_gen`` (directed case, fails on the earlier RTL)
   * - A hole filled 1 us after it opened on a QP without spares: the ACK
       timer stayed held until the hole timer's probe, 11 to 13 us later,
       and that probe sent nothing.
     - major
     - The timer is held back only by a verdict whose hole still waits, and
       the first verdict that leaves none starts it.
     - unit test ``ack_gen`` (directed case, fails on the earlier RTL)
   * - The sentence that a one-packet message is answered once held only
       for a QP without spare ACKs.
     - minor
     - The specification says so.
     - top-level ``ack_per_packet``
   * - With ``ACK_DELAY`` below 8 a packet can cost three tracker events,
       against the Tracker event rate figures.
     - minor
     - The figures are stated for ``ACK_DELAY`` of 8 or more.
     - none (a statement of the specification)
   * - Receive windows that hold the free count at ``RX_RESERVE`` take over
       each send waiter's grant in turn, and each waiter rejoins at the
       tail, so no send waiter is served while the churn lasts.
     - major
     - Not mended. The waiting bound is stated only while no grant is taken
       over, and the case is listed in the Known issues document.
     - none
   * - ``RX_RESERVE`` at or above the pool: a send QP without a chunk is
       refused for ever and its WQEs never complete.
     - minor
     - The specification requires software to keep the reserve below the
       pool size.
     - top-level ``rx_reserve_full`` (no send chunk given)
   * - One grant per direction at a time: many receive waiters whose peers
       resend only at long timeouts keep the pool short for many timeouts
       while chunks are free.
     - minor
     - Not mended, listed in the Known issues document.
     - none
   * - A payload read that fails after the message's open: the window's
       events as described carry no failure status, so the message would
       retire with FLUSH.
     - minor
     - No change. The tests below see LOCAL_HOST. How the status reaches
       the completion tracker was not traced against the specification.
     - top-level ``fail_axi_req_read_p0`` and ``fail_axi_req_read_p1``
       (LOCAL_HOST expected and seen)
   * - On a QP without spares a lost GAP NACK leaves the packets behind the
       hole without SACK, so the timeout resends all of them.
     - minor
     - Not mended, listed in the Known issues document.
     - none
   * - Whether the QP commands clear the spare count was not stated.
     - note
     - The four QP commands clear it (Reliability).
     - none (a statement of the specification)
   * - What a send open does when the recheck queue is full, and whether a
       waiting command holds the open lane, is not stated.
     - note
     - Not answered, listed in the Known issues document.
     - none
   * - CQE slots of a shared CQ are not in MSN order, and ``STEER_BIT``
       writes below 12 were not covered.
     - note
     - The slot is the CQE's place in the CQ's completion order, and
       software writes 12 to 63.
     - none (statements of the specification)

Review of the tracker's intake merging
--------------------------------------

The sent runs and the merged ACKs at the retransmission tracker's intake were
read by a reviewer who had no part in them, with only the interface
specification, the architecture notes and the change in hand. The reviewer
worked merges against NACKs, credits, generations and restarts, runs at the
window edge and the 8-message limit, full queues and timeouts after a run,
and found the merge rules, the window-edge and message limits, the generation
checks and the exact counters other than ``ACK_WINDOW`` sound. The findings
and what became of them:

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - A burst of Read retirements holds the tracker while a run waits in
       the sent queue. A NACK PROT for a PSN of the run is then taken first,
       finds ``next`` short of it and is dropped, so the QP ends with RETRY
       where one packet at a time would post REMOTE_PROT.
     - major
     - An ACK waits while the sent queue holds an entry of its QP that was
       queued before it. A sent event still held in the scheduler's stream
       by a full sent queue is not waited for (Known issues).
     - unit ``retx`` (ACK behind a queued run, folded ACK inheriting the
       wait)
   * - ``ACK_WINDOW`` loses the count of a late plain ACK that a later one
       merges into, and a stale discard of a dead generation counts.
     - major
     - Stale discards are counted in the entry and added when the window
       takes it for a live QP. A late plain ACK that a later one merges into
       is taken with it and not counted, which the specification now states
       (Tracker event rate).
     - unit ``retx`` (stale counts, dead QP); top-level ``small_msg_mix``
       (bounds)
   * - A plain ACK meets its entry as the entry leaves the queue, so the
       rule read literally loses the newer ACK.
     - minor
     - The ACK takes a new entry.
     - unit ``retx`` (ACK meeting its leaving entry)
   * - A plain ACK merges into an entry ahead of a queued NACK, SACK or echo
       of its QP and jumps it.
     - minor
     - Any ACK of the QP that is not plain closes its open entry, so merges
       go only into the youngest entry.
     - unit ``retx`` (ACK bursts with NACKs, SACKs and echoes)
   * - "The newer of the two credits" read as the later arrival lets credit
       move back.
     - minor
     - The newer in sequence order (modulo 2^24) is kept. Assertions check
       that neither the queued nor the window's credit moves back.
     - unit ``retx`` (credits out of order across a merge)
   * - The meaning of a run of read responses was the one of a message run.
     - minor
     - Stated for read responses alone, with an assertion that such a run
       writes no message slot.
     - unit ``retx`` (read response runs)
   * - A run taken while the timer is armed with nothing outstanding leaves
       an empty mark, so the next expiry resends nothing.
     - minor
     - No change. The mark is at least one PSN, so ``una`` is always resent
       (Timeouts), as before the change.
     - unit ``retx`` (timeout after a run)
   * - Above about 32 busy QPs the 16-entry sent queue rarely holds two
       events of one QP, so the merge bound falls toward one packet every two
       cycles.
     - minor
     - Stated in the specification (Tracker event rate). Not mended.
     - none
   * - Whether a resend is discarded while the sent queue is full, and what
       "merging does not change when the tracker holds the verdict stream"
       means.
     - note
     - Reworded.
     - none (statements of the specification)


Review of the reach table, the balance and the lazy wheel
---------------------------------------------------------

Three changes to the retransmission tracker were read by a reviewer who had
no part in them, with only the interface specification, the architecture
notes and the change in hand: the reach table that limits merging in the ACK
queue, the balance that picks between ACKs and sent runs, and the timer wheel
that holds a QP at a slot no later than its deadline. The reviewer worked
forged ACKs before and after true ones, generation changes, table evictions,
PSN wrap, full queues, floods of ACKs, stale and lazy expiries, the Lost NACK
order and resets, and could not make an ACK outside ``[una, next]`` change
what another ACK does. The findings and what became of them:

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - Two QPs time out in one slot and no ACK or sent run arrives. The text
       took an expiry only after an ACK or run, so the second expiry waited
       forever, and an expiry beside its own ACK deadlocked against the Lost
       NACK order.
     - major
     - The admission already took an expiry at once when nothing else can be
       taken. The text now says so.
     - unit ``retx`` (expiries alone, an expiry beside its own ACK)
   * - With the walk 16 slots behind, a deadline 1,000 slots ahead aliases a
       slot just behind the walk on the 1,024-slot wheel, is placed at the
       front of the walk and counts as reached, so the QP times out about
       1 ms early.
     - major
     - Slots are counted with a lap bit over the wheel index. A deadline is
       reached only when it is not ahead of the clock, and a link goes to
       the front of the walk only when its slot is not ahead of the walk.
     - unit ``retx`` (lagging walk, held expiry with a 1,000 us timeout)
   * - The interface left the wheel alone on a later deadline where the
       architecture moves a linked slot the clock has passed, and Timeouts
       still took expiries in turn.
     - minor
     - Both texts now agree, and Timeouts counts lazy expiries among the
       timers that expire together.
     - text only
   * - The stated bounds of the balance were short (23 packets beyond the ACK
       operations, 27 operations with expiries), and a CE-marked message
       draws two ACK entries per packet, so the ACK queue can still fill.
     - minor
     - The figures are corrected and the ECN limit is stated (Known issues).
     - text only
   * - The count rules said every ACK has its effect alone and every drop
       is counted, against the stated exception for a plain ACK behind
       ``una`` merged into a later one, and a fourth stale ACK had two rules.
     - minor
     - Reliability and Drop causes name the exception, and the fourth stale
       ACK's entry is not open.
     - ``forge_ack_busy`` (bounds of ``ACK_WINDOW``)
   * - The cycle in which an ACK reads the reach table was not given, and
       with more than 16 QPs sending in turn no ACK is ever in reach.
     - minor
     - Both are stated under Tracker event rate.
     - ``ack_load_48``, ``ack_load_64`` (no merge at 48 and 64 QPs)

The probe of the reduced build's ACK load after these fixes found the ACK at
the head waiting for its own sent run while runs took the cycles, so the ACK
queue reached its hold. The sent stream is now held while the balance is at
its bottom and four or more ACKs wait (unit ``retx``, ``ack_load_reduced``).

A scheduler that takes its send records when a message opens, with WQEs
fetched ahead, was read in the same way. That review found four major faults
(shared burst tags held by waiting WQEs, opens during a pool shortage, a
second burst opening ahead of the first, and the generation of WQEs opened
after a move to ERROR), so the change was not taken into the design (Known
issues).

Review of the ACK queue's pacing and the path selector's set write
------------------------------------------------------------------

Two changes were read by a reviewer with only the specification and the
change: the pacing of the sent stream by the ACK queue's fill, and the
path selector's new set taking effect in its write cycle. Every row below is
open unless its fix says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 28 8 36 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The completion tracker holds the batch queue, so no ACK operation is
       taken. The hold is lifted the cycle after, first sends go on, and
       their ACKs take the ACK queue to its verdict hold with the stream
       open.
     - major
     - Not fixed in the RTL. The Tracker event rate text now says that any
       full result queue lifts the holds (Known issues).
     - none yet (a unit case with the batch output held)
   * - One peer QP floods SACK ACKs or echoes. The ACK queue stays at 12 or
       more and the result queues have room, so no first send of any QP is
       taken while the flood lasts.
     - major
     - Not fixed. The flood bound of Tracker event rate now applies only
       while fewer than 12 ACKs wait (Known issues).
     - none yet (a top-level flood of SACK ACKs on one QP)
   * - The ACK queue's fill moves between 9 and 10, so the credit refills
       and a first send passes after one ACK operation.
     - minor
     - The text states that the credit refills whenever fewer than 10 wait.
     - ``ecn_ack_load_48``, ``ecn_ack_half`` (no drop at full size)
   * - ACKs of packets already sent, GAP NACKs and the answers to resends
       take ACK entries without credit, so the queue still reaches its
       verdict hold.
     - minor
     - Stated under Tracker event rate. ``ecn_ack_half_reduced`` drops one
       ACK frame in Verilator (Known issues).
     - ``ecn_ack_half_reduced``
   * - Which holds the result queues lift, and whether a resend at the head
       waits, was not stated.
     - minor
     - Every hold is lifted, as stated. Resends are held with the stream.
     - unit ``retx`` (``test_echo_load``)
   * - The architecture's older paragraph still described the forward of
       lookups in the write cycle.
     - minor
     - Rewritten to the epoch of the newest first transmission.
     - document only
   * - A resend looked up just before the set write would build the epoch.
     - minor
     - None needed. Only first transmissions build the epoch and count
       toward the scan's 256, now stated in the Architecture notes.
     - unit ``path_sel``
   * - The order of the set write and the excluding event on the rate hook
       is not given.
     - minor
     - Not changed. The set is written no later than the event is
       presented, and the text does not say so yet.
     - ``path_exclude``

