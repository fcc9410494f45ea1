Verification
============

Formal proofs
-------------

We prove at small sizes the properties that simulation misses most easily. Each
proof is one SymbiYosys job in ``formal/<name>/``, with a harness module
(``jsl_<name>_formal.sv``) that instantiates the unit with reduced parameters,
constrains its inputs with assumptions and states the property as immediate
assertions. ``make formal`` runs every job and fails when any of them fails or
stays undecided. Its work folders go under ``$(OUT)/formal``.

Each harness tracks one table entry or one PSN at an index the solver picks
freely and then holds. A property shown for that index holds for every index,
so the harness needs no copy of the whole table.

The same properties are written as concurrent SVA in a checker module
(``jsl_<name>_props.sv``), attached by ``jsl_<name>_bind.sv`` in the same
folder. The checker is compiled with the unit's own testbench and its file
list, and run in the simulator. The protection checker keeps full reference
tables rather than one watched entry.

=================================================  ================  ===============  ==========================  ======  ===============
Property                                           Unit              Engine           Proof kind and depth        Result  Make target
=================================================  ================  ===============  ==========================  ======  ===============
An accepted request lies inside its key's region   ``jsl_place``     smtbmc bitwuzla  bounded, 12 cycles          pass    ``make formal``
and matches the key's tag and PD                   (protection)
No PSN is accepted twice in a generation, and the  ``jsl_rx_psn``    smtbmc bitwuzla  bounded, 28 cycles          pass    ``make formal``
cumulative point never moves backward
Each message posts exactly once, in MSN order,     ``jsl_cmpl``      smtbmc bitwuzla  bounded, 38 cycles,         pass    ``make formal``
after all its write responses                                                         2 QPs, 2 CQs, 2 chunks
An expiry queues every PSN it must resend, and a   ``jsl_retx``      smtbmc bitwuzla  bounded, expiry 5 cycles    pass    ``make formal``
queued PSN reaches the retransmit queue within     (window, resend   abc bmc3         from any window record,
the bound of the specification                     path)                              queue 12 cycles
The context pipeline matches serial execution      ``jsl_qp_ctx``    smtbmc bitwuzla  bounded, 30 cycles,         pass    ``make formal``
in every verdict, check request, pop and                                              3 operations, 2 QPs
write-back
The arbiter grants one operation per cycle, never  ``jsl_qp_ctx``    abc pdr          unbounded, PDR,             pass    ``make formal``
to the QP that entered the cycle before unless it  (arbiter)                          3 sources and 5 sources,
needs no slot, idles only without an eligible                                         4 QPs
request that needs a slot, a descriptor loses at
most two cycles and waits at most 4, and an
internal operation waits at most 5 cycles per
source
The frame assembly never offers a beat to a full   ``jsl_tx_build``  smtbmc bitwuzla  unbounded, k-induction      pass    ``make formal``
beat queue                                         (assembly)                         depth 6, full queue depth
=================================================  ================  ===============  ==========================  ======  ===============

``make ci`` runs ``make formal`` beside the tests. The arbiter job proves its
properties by property-directed reachability (abc pdr), once with three
sources (about 20 seconds) and once with the design's five (about 3 minutes
on a loaded machine), and runs its cover task with smtbmc. k-induction did
not close the wait bounds at depth 20, because a disabled cycle can repeat
any state. The harness lets an internal request be withdrawn but not changed
while it waits, counts waits in enabled cycles, and treats the operation that
entered the pipeline last as the previous cycle's grant, which is how the RTL
wires it. With the arbiter of the previous revision, which kept the
round-robin pointer moving past a source held by its QP, bounded model
checking finds an internal source waiting 16 cycles at step 17 with three
sources. With the same-QP hold taken out of a copy of the arbiter, the
ownership assertion fails at step 2.

Both bounded jobs also run a cover task that reaches the case the property
guards. For the protection check this is an accepted READ_RESP and an accepted
request of another kind on the watched entry, and for the PSN tracker a repeat of an accepted PSN that is
answered as a duplicate, and a commit that moves the cumulative point by more
than one.

Protection check
~~~~~~~~~~~~~~~~

The harness drives ``jsl_place_prot`` with a four-entry MR table. It keeps a
reference copy of one MR entry and one read placement entry, and passes each
request down a four-stage shadow pipeline with the entry it must be checked
against. For every response with ``ok`` set we assert the following:

- the key indexes an entry that exists in the reduced table,
- the entry is valid and its tag and PD equal the request's,
- the entry grants the right the kind needs (remote write for WRITE, remote read
  for READ_REQ, local write for SEND and READ_RESP),
- a READ_RESP names a live read placement entry, whose ``lkey`` is the key used,
- ``haddr`` is the request's address (the entry's ``va`` plus the offset for a
  READ_RESP),
- ``haddr`` is at least the region's base, and ``haddr + len`` is at most
  ``base + len`` of the region, computed without wrap.

An MR write is taken at the command port and held in the reference until a
request of kind ``CHK_MR_WRITE`` (the command's slot) comes, which is assumed
only while one is held and never in two cycles running. A request is checked
against the MR entry as the slots ahead of it left it, and against the read
placement table as written before its own cycle. The slot's own response is
not checked, and we assert that ``mr_busy`` follows the held write. Requests
are only issued once ``ready`` is set. With reset in the first cycle and four
sweep cycles, the 12-cycle depth leaves requests in three cycles and their
responses, with MR writes, slots and read table writes in any cycle.

PSN tracker
~~~~~~~~~~~

The harness runs ``jsl_rx_psn`` with an 8-packet window and four bitmaps, and
plays the context pipeline for one watched QP. It holds that QP's cumulative
point, highest PSN, bitmap index and NACK state, reads the bitmap ahead of each
update and writes back the result on commit. Another QP can issue an operation
in every free cycle, with any PSN and without a bitmap of its own, so it can
take bitmaps from the pool. A commit is only given for a new PSN while the pool
has a bitmap, as the context pipeline does. A release ends the generation, and
the next one starts from a new first PSN.

We assert that a result is never both new and a duplicate, that the watched
PSN is never new again once it was committed in the same generation, that a
commit moves the cumulative point forward by at most the window, and that a
result that is not new leaves the cumulative point where it was. At 28 cycles
the watched QP completes five operations after the pool sweep.

Retransmission tracker
~~~~~~~~~~~~~~~~~~~~~~

The specification bounds the time from a resend decision to the run on the
retransmit queue (Reliability, Timeouts). The job has two harnesses, because
the whole ``jsl_retx`` with two QPs, two scoreboards and an 8-slot wheel took
over three minutes for step 19 alone, while the first resend of an expiry
needs about 27 steps from reset. Its bitmaps keep 256 bits at every size,
because the window width is in the package types it shares with the verdict.

The expiry harness (``jsl_retx_expiry_formal``) runs the window pipeline
``jsl_retx_win`` with its two stages and the scoreboard pool with two QPs and without the init
sweep, so the window and scoreboard RAMs start from any contents. It offers
commands, ACK verdicts, sent packets and expiries of any QP and slot. Two
cycles after the window takes an expiry of the watched QP, the harness reads
the record that the expiry is applied to and works out from the expiry cases
whether the watched PSN is due: a remembered refused PSN while any is
remembered, and otherwise, below the retry limit, a PSN of ``[una, next)``
that was sent before the timer started and is not SACKed. We assert that the
resend request pushed in that cycle names a due PSN. The record is assumed to
span at most 256 PSNs and to hold a mark of at most 256, which the checker
asserts in simulation.

The queue harness (``jsl_retx_formal``) drives the resend queue of 8 requests
and the retransmit queue ``jsl_retx_rtq``, wired as in the tracker, with
requests of two QPs that span at most 8 PSNs. A loss request names one PSN
and a timeout request starts at ``una``, as the window makes them. The
scheduler takes every run, and the loss port is never closed to the runs for
two cycles in a row, which is how the tracker shares it with its window
events while the rate hook takes every event. For a request that names the
watched PSN we assert that a run covering it is offered within ``6 + 5k``
cycles, where ``k`` is the number of requests ahead of it, queued or being
cut. This is the specification's bound for requests of at most 4 runs. The
12-cycle depth reaches one request ahead, and the cover task reaches that
case and the bound itself with none ahead. The expiry harness checks the
decision of expiries taken in cycles 1 and 2, each from any record.

On the design before the loss decision on time was merged, the queue, expiry
and cover tasks passed. The expiry cover task reached both its covers in step
3, and that run was stopped while it wrote the traces. With the loss decision
on time merged, the queue, expiry and expiry cover tasks passed, and the cover
task reached its covers in steps 7 and 9. The machine ran far more jobs than
it has cores, and sby counted 94 s (queue), 79 s (expiry) and 60 s (cover)
of process time before the merge and 222 s (queue), 210 s (expiry), 112 s
(expiry cover) and 304 s (cover, most of it writing traces) after it. The
job's time on one idle core was not measured.

Context pipeline
~~~~~~~~~~~~~~~~

The harness compares ``jsl_qp_ctx`` with a serial copy of itself. Two
instances with two QPs, two peers, two bitmaps and an 8-PSN window take the
same list of three operations, chosen freely in the reset cycle from packets,
QP and peer commands, retirements, job returns, receive posts and probes.
Each operation is built from a few free bits (opcode, QP number in and out of
range, generation, a PSN within 8 of zero, MSN, offset, lengths, receive index,
source address, command state and first PSN, MTU, ring and slot sizes,
``max_rd`` and reorder time), and its other fields are zero. Copy A offers
each operation after its own gap of 0 to 7 idle cycles and takes it when its
arbiter allows, so every distance up to the pipeline depth is reached,
including the same-QP hold and the forwarding from write-back into every
earlier stage. Copy B takes each operation only after the previous one has
written back, on a fixed schedule, so it never forwards and never holds.

The port answers (protection check response, receive chunk and its owner,
``pool_short`` and the read job record) are chosen freely per pipeline entry,
and both copies hear the same answer in the modify cycle of the same entry.
For every entry that both copies have passed we assert that they gave the
same protection check request, the same chunk and read job pops, the same
write-back (context word and its QP, message table write, bitmap write and
free, chunk free, chunk want and QP error events) and the same verdict,
SACK included. ``jsl_qp_ctx`` takes its window as a parameter for this (the
parameter ``WINDOW``, with the package's ``WIN`` as default).

The pipeline departs from serial execution in two places by design:

* A bitmap index freed in write-back can be popped from the next cycle on, so
  an allocation right behind the release finds the pool empty where serial
  execution would not. The harness leaves this case out with an assumption on
  copy A.
* The age of a hole is counted in microsecond ticks, and B takes each
  operation later than A. The harness sets the tick length to 1,023 cycles,
  so the tick does not turn within the bound.

Registers without reset and RAM words start at zero in both copies, because
with independent start values every solver step was several times slower.
B takes an operation every eight cycles once the reset sweeps end, so its
third verdict falls inside the 30-cycle bound. The cover task reaches the
cycle after it, where both copies have given all three verdicts, at step 28
(it does not at a depth of 28).

Completion tracker
~~~~~~~~~~~~~~~~~~

The harness runs ``jsl_cmpl`` with two QPs, two CQs and sixteen counters (two
chunks), and plays the context pipeline, the scheduler, placement, software
and the command engine around it. It keeps, for each QP and direction, the
chunk it holds, the oldest MSN not yet posted, the next send MSN, and for each
of the eight window slots whether a message is open, how many bytes it still
waits for and whether it was acknowledged. The stimulus follows the
specification's rules:

- one command at a time, held until taken, and the next only after ``done``:
  CQ_WRITE, QP_CREATE, QP_MODIFY to ERROR or RESET, QP_ERROR and QP_DESTROY,
  in the order of the QP states, with the generation bumped as the
  specification gives it,
- receive opens through accepted verdicts with ``msg_open`` (any MSN in the
  window of eight above the oldest open one, in any order), send opens in MSN
  order, both only on a live QP with no command in progress, and both on the
  chunk the QP direction took from the pool,
- write responses (``bytes``) only for an open message, never more than it
  waits for, and only against a placement write issued while the QP was live
  and before the command was presented,
- acknowledgments for open send messages, once each,
- ``place_done`` only while a command is in progress and no placement write
  of its QP is outstanding,
- CQ doorbells that move the consumer index only over CQEs whose address was
  issued,
- a chunk returned when its window empties, and both of a QP's chunks returned
  at QP_CREATE and at QP_MODIFY to RESET.

One QP and direction is watched, chosen by the solver and then held. For
every posting of the watched QP and direction in its current incarnation (its
generation at most three above the one of its last restart) we assert that
it names the oldest open MSN, that this message was opened, that a posting
with status OK comes only once every byte is written back and, on the send
side, once it was acknowledged, and that any other posting is a send posting
of a QP that left the live state with no placement write outstanding. Because
the model tracks every slot, every MSN of the watched window is checked, not
one picked MSN. The first assertion makes each message post at most once and
in MSN order. That every message posts at least once is a liveness property
and not shown.

The cover task reaches a second posting of the watched QP and direction at
step 37, so the bound is 38 cycles. A FLUSH posting and a posting after a
restart from ERROR lie beyond it: neither was reached in the 37 steps the
cover task completed, and the check took more than five minutes for step 39
alone on a loaded machine. The FLUSH path and restarts are therefore in the
stimulus, but no posting of theirs is checked by the proof. The simulation checker checks them. A first version of the harness
left the watched QP and direction undriven. The synthesis read gave them a
constant undefined value, which disabled every assertion, so that version
passed 60 cycles and missed a planted fault while its covers stayed
unreached. They are now harness inputs.

Egress beat queue
~~~~~~~~~~~~~~~~~

The harness runs ``jsl_tx_build_asm`` at its full size, with the beat queue
32 deep and 2,048-bit beats, and leaves jobs, the enable, the TX buffer data
and the MAC ready free, so the result holds for any job stream and any
backpressure. We assert that the queue never sees a push while it is full.
Four helper assertions close the induction: the in-flight beat count equals
the beats of non-dropped tokens in the pipeline, the queue count plus the
in-flight count never exceeds the depth, the RAM count never exceeds the
depth, and the output buffer with its pending read holds at most two words.
The producer does not read the queue's ``push_ready``, so mutant row 32,
which changes only ``push_ready`` at a full queue, is equivalent. The cover
task, at a queue depth of eight (the assembly takes the depth as a parameter,
32 by default), reaches a full queue in step 13.

Each harness was also run once against a copy of its unit with a one-line
fault, to show that it can fail. The protection check with its base comparison
ignoring the low half failed the base assertion at cycle 9, and the PSN tracker
admitting a PSN whose bitmap bit is set failed the new-or-duplicate assertion
at cycle 13. The retransmit queue sending each run from its last PSN instead
of its first failed the queue bound at step 8. The context pipeline harness, run against a copy of
the arbiter without the same-QP hold (both eligibility checks without the
comparison with the last entry), failed the write-back assertion at step 19
(an earlier form of the harness, on the arbiter before its reservations for
the head source, failed the same assertion at step 18). The completion tracker's fault counts a
message done at its first write response instead of its last (the byte
compare in ``jsl_cmpl_cnt``). Its bounded check failed the bytes assertion at
step 36.

What the proofs leave out
-------------------------

==================  ==========================================================================================
Proof               Left out
==================  ==========================================================================================
Protection check    Responses beyond 12 cycles from reset. The rest of ``jsl_place`` (the command port that
                    writes the MR table, placement and the AXI write path). The read placement table keeps
                    its full 4,096 entries, because the unit sizes it from the package. The READ_RESP checks
                    of QP, generation, MSN and length against the read placement entry are not asserted.
PSN tracker         Behaviour beyond 28 cycles, so no PSN wrap and no full window of eight out-of-order
                    packets. Back-to-back operations of the watched QP, because the context pipeline forwards
                    that case itself. Other QPs holding bitmaps of their own. The SACK and NACK outputs. An
                    unbounded proof with abc pdr was tried and did not converge.
Completion tracker  Behaviour beyond 38 cycles from reset, of which the counter sweep takes 16, so at most a few
                    commands and some ten messages. No QP is refused a chunk, so the waiter queues, grants,
                    the shortage and ``CHUNK_WAITS`` are not reached, and a chunk is taken ahead of the open
                    that uses it. Write errors, refused READ_RESPs, fatal NACK statuses, failed payload reads
                    (``mark``), opens in ERROR and late opens of an earlier generation are not driven, and
                    QP_MODIFY to RTR or RTS and QP_ATTR are not issued. Write responses of an incarnation
                    after its restart are not modelled. Postings of an earlier incarnation are not checked.
                    The CQE content, the AXI write path, B responses, interrupts and the CQE latency bound
                    are not asserted. That every message posts at least once is not shown.
Beat queue          Only the room of the beat queue. The CRC queue's room, frame order and content, and the
                    rest of the egress builder (arbitration, header stages, job queue) are not covered.
Retransmission      The timer wheel, the ACK and expiry queues and the admission ahead of the window, so the
                    wait of an expiry before the window takes it is not bounded (commands and Read
                    retirements go first). The window's ACK path and the loss decision itself, whose
                    requests enter only as the queue harness's free input. More than one request ahead
                    of the watched one, which only simulation and the argument of the specification cover.
                    A scheduler that holds the retransmit queue. The record bounds the expiry harness
                    assumes. Unbounded proofs were not tried beyond a few minutes of abc pdr on the
                    queue harness, which did not converge.
Context pipeline    Behaviour beyond 30 cycles. Sequences longer than three operations, so no reuse of a freed
                    bitmap by a second allocation and no full message window. Three or more QPs, more than two peers and bitmaps. An allocation right
                    behind a release of the pool's last bitmap (assumed away). Time: the tick never turns, so
                    no hole ages and no gap NACK falls due. Power-up contents of registers without reset. Most
                    header and configuration fields are zero, addresses and keys included.
==================  ==========================================================================================

Simulation of the properties
----------------------------

Each checker is compiled with its unit's testbench, from a file list that adds
the checker and its bind file to the unit's own list. ``make test`` runs them
as ``place_prot_props``, ``rx_psn_props``, ``qp_ctx_arb_props``,
``retx_props``, ``cmpl_props``, ``tx_build_beatq_props`` and
``qp_ctx_serial_props`` in both simulators. Each checker prints how often
every property's antecedent held, and the runner fails a run that prints no
counts or a count of zero, so a bind that is not active cannot pass. With one
property inverted in the ``rx_psn`` checker, and with one antecedent disabled
in the ``place_prot`` checker, both simulators failed the run.

The serial checker holds its own instance of ``jsl_qp_ctx`` (copy B) and is
bound into ``tb_qp_ctx`` rather than into the unit. Its file list names the
unit's files and leaves out the unit's bound checkers, because a bind may not
place an instance below a bound instance. It records every operation the unit
grants with the port answers of its modify cycle, replays them to B one at a
time after each write-back, and asserts the same four comparisons as the
proof. B also takes the microsecond tick that the unit read in the same
entry's first modify cycle, and, where the unit found the bitmap pool empty
while an index was on its way back, that answer too (both by ``force`` on B).
Without the tick, an earlier run on the current RTL failed about 6,000
comparisons. With the seed 1 stimulus the simulator compared 5,041 entries,
3,207 of which entered the unit behind an operation of their own QP, and gave
B the unit's pool answer 4 times. With the same-QP hold taken out of a copy of the arbiter, the
simulator failed the write-back comparison at cycle 222 (and the unit test's
own model reported 16,874 mismatches).

The retransmission checker follows every resend request rather than one
watched PSN. It bounds each request by the runs of the requests queued ahead
of it, as the specification states the bound, and counts only cycles in which
the scheduler and the rate hook take. It also asserts the record bounds that
the expiry harness assumes. With the loss decision on time merged, its
antecedents held 108 times (record bounds), 110 (a request names a PSN), 78
(an expiry finds PSNs due), 117 (runs) and 335 (an open request) in the
simulator, and 110, 113, 80, 124 and 355 times in Verilator.

The completion checker keeps reference state for every counter and every QP
and direction of the testbench rather than one watched QP. At each posting of
a QP's current incarnation it asserts the next MSN, an open message of that
MSN, every byte written back and, for a send posting with OK, the
acknowledgment, unless the message failed (write error, refused READ_RESP,
fatal NACK or failed payload read). A flushed send posting that did not fail
must follow a ``place_done`` of the QP's last flushing command. With the
expected MSN advanced by two instead of one, the simulator failed
``a_send_order`` at the first send posting.

==================  ==================  ===============================================  ======
Checker             Testbench           Runs                                             Result
==================  ==================  ===============================================  ======
place_prot          ``tb_place``        the simulator, seed 1, and with random initial   pass
                                        state of ``jsl_place``; Verilator with
                                        ``--assert``
rx_psn              ``tb_rx_psn``       the simulator, seed 1, and with random initial   pass
                                        state of ``jsl_rx_psn``; Verilator with
                                        ``--assert``
qp_ctx_arb          ``tb_qp_ctx``       the simulator and Verilator, seed 1              pass
retx                ``tb_retx``         the simulator and Verilator, seed 1              pass
qp_ctx_serial       ``tb_qp_ctx``       the simulator and Verilator, seed 1              pass
cmpl                ``tb_cmpl``         the simulator and Verilator, seed 1              pass
tx_build_beatq      ``tb_tx_build``     the simulator and Verilator, seed 1              pass
==================  ==================  ===============================================  ======

The completion checker keeps reference state for every counter and every QP
and direction of the testbench rather than one watched QP. At each posting of
a QP's current incarnation it asserts the next MSN, an open message of that
MSN, every byte written back and, for a send posting with OK, the
acknowledgment, unless the message failed (write error, refused READ_RESP,
fatal NACK or failed payload read). A flushed send posting that did not fail
must follow a ``place_done`` of the QP's last flushing command. With the
expected MSN advanced by two instead of one, the simulator failed
``a_send_order`` at the first send posting.

Simulation
----------

Every test is self-checking and runs on fixed seeds with assertions on, in
Verilator and in the team's simulator. ``make test`` reads the list in
``dv/tests.txt``, builds each testbench once per simulator and runs its tests
in parallel. A test passes only when it exits cleanly and prints ``TEST
PASSED``. Tests marked ``@init`` also start the named module from a random
initial state.

In CI, Verilator runs every test with coverage, and the team's simulator runs
every unit test and proof checker and the top-level tests marked ``@both``:
the two reset tests from a random initial state, the CQE latency and
corrupted-ingress figures, the hostile frames and four short transfer tests.
A top-level test listed in the known issues as failing in Verilator runs in
the team's simulator as well, so every test can fail CI in one simulator.
``make test-full`` runs every test in both simulators and is run before a
release. A top-level Verilator build takes tens of minutes where the team's
simulator compiles the same testbench in under a minute, so the split keeps
CI within its time on a two-core machine while each test still runs once with
coverage. The runner prints the wall-clock and processor seconds of every
build and run, and the processor minutes of the whole run.

* Unit testbenches (``dv/unit/<unit>``) exist for every unit and the CRC
  engine. Each holds its own model of the unit written from the
  specification, drives backpressure on every port it has, resets in
  mid-traffic and makes an access in the first cycle after reset.
* ``tb_ram_fifo`` runs the RAM-backed FIFO in two banks (1,024 x 16) and on
  one two-port RAM (64 x 16) against a queue. Pushes and pops are random
  first, at a push rate that alternates so the queue fills and drains, and
  then come in every cycle for 2,000 cycles, in which at most two pops may be
  lost to the bank wait. With the bank wait taken out of a copy of the FIFO,
  the simulator failed ``a_bank_port`` and the data check at the first clash.
* ``tb_csr`` builds the register file with tables smaller than the full
  ones and of sizes that are not powers of two (1,000 MRs, 600 peers and 200
  CQs), and writes every table command at the last index of its table, at
  the two indexes after it and at the full size's last index. It does the
  same with the peer, send_cq and recv_cq of QP_CREATE, and gives a QP in
  RESET and one in RTR a QP_MODIFY whose peer or CQ is beyond its table.
  Random QP commands name entries inside the tables, except one in eight,
  which names an entry beyond one of them. About half of
  its commands have their arguments rewritten right after the ``CMD`` write, and
  five are held behind a hardware error run and one behind an older RQ
  doorbell while that happens. The checker asserts that every software
  command reaches the units with the arguments and index of its ``CMD``
  write, and that no index beyond its table reaches them. With the arguments
  read when the command starts, the simulator failed the command word check
  and ``a_cmd_args_at_write`` on each of the six held commands and on one
  random command that met a hardware error run. With the indexes checked
  against the full sizes, it failed ``a_cmd_index_fits`` at MR 1,000. With
  the QP arguments left unchecked, it reported result 0 for a QP_CREATE with
  peer 600 and failed ``a_cmd_index_fits`` there.
  Doorbells are written at the last QP and CQ of the tables, at the first
  index after them, one above it and at the field's top value, and random
  doorbells name an index beyond the table one time in eight. The model
  expects none of those beyond the tables to leave, and the writes around
  them must neither wait nor change the order of the others, while one
  written to a full queue must wait. With the doorbells queued unchecked,
  the simulator failed the test with ``unexpected sq_db``, ``unexpected
  op_rq`` and ``unexpected cq_db``.
* ``tb_place`` models the context pipeline's side of an MR_WRITE: the
  command's slot comes 2 to 8 cycles after placement takes the command, as a
  check request of kind ``CHK_MR_WRITE``, and the slot's verdict cycle six
  cycles later stays empty. The model switches the entry at the slot. Under a
  check in every cycle, 24 MR writes each put their slot between two checks
  of one write on the written key, and the check ahead must be refused
  (``KEY``) by the old entry while the one behind is accepted by the new one.
  No check cycle may be lost and placement may not hold the pipeline. The
  checker asserts that the entry is written exactly in the slot's read cycle
  and at no other time after the sweep, that a slot follows a taken
  MR_WRITE, that no MR_WRITE is taken during the sweep and that done comes
  only after the write. On a copy of the placement RTL that serves the entry
  from the command port, the simulator reported every MR_WRITE done before
  its slot and, with that check left out, failed the check ahead of the first
  slot under load, which was accepted by the new entry.
* The top-level testbench (``dv/tb``) joins two instances through a fabric
  model and checks every placed byte, every CQE and every drop counter
  against a transaction-level model of the transport and of host memory. Its
  tests are listed in the Top-level testbench notes.
* The hostile test sends 76 frames generated by ``dv/tests/cases/gen_frames.py``
  (with scapy) over 17 drop causes, checks each counter, and decodes the
  egress frames with tshark (``dv/tests/cases/check_pcap.sh``).
* The host port models can answer chosen bursts with SLVERR or DECERR, by
  address range or by count, and fail any byte written to a buffer after the
  CQE or destroy that released it. The failure tests run at 4 us timeouts and
  check every retry interval, the time to ERROR and the retry counters by
  cause.
* The fabric can fault single paths of either direction between a start and
  an end cycle (black hole, a fraction dropped, a fraction marked CE), and
  counts lost and retransmitted data packets as the specification defines
  them for the loss figure. The reference model knows the specification's
  path rule, so the path of every data packet is checked.
* The QP lifecycle tests restart QPs while a WQE fetch is held by the host
  port (``flush_fetching``, ``reset_fetching``), reset a QP in ERROR while its
  FLUSH CQEs wait for write IDs (``reset_stale_flush``), destroy a QP with
  Writes open while its FLUSH CQEs wait for write IDs and create it again
  (``destroy_stale_flush``), reset QPs with Reads waiting at the responder and
  then fill its read job pool (``read_jobs_reset``), and issue commands and
  doorbells while ``CTRL.enable`` is clear and the ACK output is full
  (``enable_hold``).
* ``hwerr_generation`` brings the old incarnation's host read errors of two
  QPs back while an MR_WRITE waits for a slow placement write of a helper
  QP, so the command engine stays busy. A failed WQE fetch of the helper
  fills the output stage of the scheduler's error queue, and then one of the
  two QPs has its own fetch error waiting in that queue and must reach ERROR
  with its own status. The other has Writes open and must stay in RTS. The
  scheduler drops the old failed packets by its restart marks and raises no
  event, so the test passes on a copy of the RTL without the error queue's
  generation filter. On a copy without the filter and without the restart
  marks, the old event replaces the waiting one and the test fails with the
  QP in RTS. With the marks removed and the filter kept, the test gets past
  that check and fails later on the other QP, which the late failure halts.
  Those copies ran without the checker below.
* A checker bound to every hardware error queue of the top-level testbench
  (``jsl_tb_err_order``) keeps its own copy of the engine's generations and
  fails the test when an event of another generation arrives after an event
  of the current one from the same source, for the same QP. The filter
  changes a run only in that order. At the end it prints how many
  events each queue took and how many were of an old generation. Bound to the
  ``csr`` unit testbench in a scratch copy, it failed that test at its first
  such event.
* A checker bound to ``jsl_top`` in the top-level builds asserts that every
  valid and ready output is low in every cycle in which ``rst_n`` is low. With
  the reset term taken out of ``m0_wvalid`` in a scratch copy, the ``reset``
  test failed in the simulator at power-up and at its reset in mid-traffic.
* ``cq_full_count`` returns a two-entry send CQ one entry at a time and
  checks ``CQ_FULL`` against the number of held retirements.
* ``mr_write_load`` rewrites MR entries at B while one-packet Writes from 32
  QPs, gathered in the fabric, reach B at a frame a cycle, so the protection
  check is read in nearly every cycle. Eight witness QPs write to the
  witnessed entry under its old and its new key, their frames let go around
  the command. Each witness packet is placed or refused, which tells whether
  it saw the old or the new entry, and every packet that saw the old entry
  must have reached B before every packet that saw the new one. The other
  entries are rewritten back to back with B's write responses slowed, so no
  receive message retires while the first command arrives. Later Writes under
  the new keys must be placed, and Writes under a stale key, beyond a shrunk
  region, without the remote write right and to an invalidated entry must be
  refused with nothing written. The test prints the longest time from the
  ``CMD`` write to the done status. ``mr_write_args`` rewrites the arguments
  of a running MR_WRITE, and ``prot_nack_status`` checks that a Write refused
  by a PROT NACK completes with REMOTE_PROT, both in load bursts.
* ``forged_causes``, ``no_buf_hold`` and ``restart_in_flight`` reach drop
  causes and retransmission states that no other test reached: a payload over
  the receiving QP's MTU, a message range, a message length and an opcode
  broken in the fabric, an MSN ahead of the message window, a full receive
  buffer while B's write channels are held, and a requester QP destroyed, or
  moved to ERROR and RESET, with its Writes unacknowledged.
* ``hole_probe_load`` keeps a hole open on each of 256 QPs, wave after wave,
  by dropping the first packet of every wave of three one-packet Writes in
  the fabric, while 64 QPs send 64 KB Writes at line rate. It counts B's ACK
  probes per hole on the ACK generator's probe stream (``jsl_tb_probe_count``)
  and measures the goodput of the 64 QPs against 93 % of the share of the
  line that the hole QPs' own frames leave them.

The runs below were made with the simulator at seed 1, on this revision's RTL
and on it with the MR write and hole timer changes merged.

=====================  ===============  =======  ===========================================
Test                   RTL              Result   Figures and notes
=====================  ===============  =======  ===========================================
``mr_write_load``      this revision    pass     ``mr_write_done_max`` 336 cycles (bound 465)
``mr_write_load``      both merged      pass     ``mr_write_done_max`` 345 cycles (bound 465),
                                                 frames reach B at one a cycle in each burst
``mr_write_args``      this revision    pass
``mr_write_args``      both merged      fail     the refused Write ends FLUSH, as in
                                                 ``prot_nack_status``; the entry itself is
                                                 right
``prot_nack_status``   this revision    fail     1 of 64 refused Writes ends FLUSH
``prot_nack_status``   both merged      fail     3 of 64 refused Writes end FLUSH
``hole_probe_load``    this revision    fail     8.74 probes per hole on average (at most 3
                                                 allowed), 91.18 % goodput with two Writes
                                                 per QP
``hole_probe_load``    both merged      pass     0.99 probes per hole on average, 1 at most
                                                 (at most 3 allowed), the longest wait for a
                                                 GAP NACK 6,994 cycles, 92.41 % goodput with
                                                 3.47 % of the line taken by the hole QPs
                                                 (at least 89.78 % required)
``forged_causes``      this revision    pass     each of the five causes counted once
``no_buf_hold``        this revision    pass     179 frames dropped NO_BUF
``restart_in_flight``  this revision    pass
``forged_causes``,     both merged      pass     the same counts
``no_buf_hold``,
``restart_in_flight``
=====================  ===============  =======  ===========================================

With the error event of the retransmission tracker held behind its
acknowledgments (Design review, review of the hole timer and the MR write),
``prot_nack_status`` passes in the simulator, where 3 of 64 refused Writes had
ended FLUSH before. In ``.ci/run`` of the integrated revision (14d33d1)
``prot_nack_status``, ``mr_write_args``, ``mr_write_load``,
``hole_probe_load``, ``no_buf_hold`` and ``restart_in_flight`` passed in
Verilator. ``forged_causes`` failed there: the forged second packet of the
OPCODE_ROLE Write overtook the first in the fabric, opened the message itself
as a well-formed WRITE_IMM, and was placed with its payload four bytes on,
which the reference did not predict. The hook now holds a forged later packet
for 4,096 cycles, so it meets an open message as the test intends.

``mr_write_load`` also passes without the MR write change, with the same
figure, because the receive pipeline of the top level leaves cycles without a
check (retirements and other internal operations), so the 16-cycle table wait
is shown only by the placement unit test.

* ``bcast_fill`` and ``bcast_fill_place_port`` run traffic to completion
  while B's placement holds the verdict broadcast, and ``bcast_fill_cmpl``,
  ``bcast_fill_ack``, ``bcast_fill_retx`` and ``bcast_fill_path`` do the same
  for the other sinks that can hold (the scheduler and the counters never
  do). Each prints how long every sink held and fails if its own sink never
  held. ``bcast_fill_cmpl`` and ``bcast_fill_place_port`` also count the
  frames that B takes while the sink holds, whose verdicts are still to be
  broadcast, and fail if there are none.

The holds of the sink each test fills, measured at seed 1 by ``make test-full
ONLY=bcast_fill`` (the simulator) and by a Verilator build of the same
testbench, were these. The other sinks that held are named for the simulator.

=========================  ==========================  =========  =========  =============================================
Test                       Sink filled                 Simulator  Verilator  Other sinks that held
=========================  ==========================  =========  =========  =============================================
``bcast_fill``             placement of B              5,398      5,433      none
``bcast_fill_place_port``  placement of B              8,988      7,170      retransmission of A 89
``bcast_fill_cmpl``        completion tracker of B     30,157     30,166     retransmission of A 8,107
``bcast_fill_ack``         ACK generator of B          28,774     28,774     retransmission of A 10,635, placement of B 430
``bcast_fill_retx``        retransmission of A         26,944     24,826     none
``bcast_fill_path``        path selector of B          23,205     23,188     retransmission of A 4,641, placement of B 395
=========================  ==========================  =========  =========  =============================================

B took 2,025 frames (the simulator) and 2,018 (Verilator) while its
completion tracker held in ``bcast_fill_cmpl``, and 1,140 and 891 while its
placement held in ``bcast_fill_place_port``. ``bcast_fill_cmpl`` also passed
at seeds 2 and 3 in the simulator, run outside the suite, holding for 30,099
and 30,147 cycles.

* ``corrupt_ingress`` corrupts about 11 % of the frames into both instances
  over 30 or more defect classes, from scapy-made outer frames, damaged
  copies of live frames and forged packets to single-use QPs, and matches
  every drop counter against the fabric's own tally cause by cause.
* ``cmd_args_held`` makes a QP_ERROR wait in A's command engine for a
  placement write that the host answers 1,500 cycles late, and writes a
  QP_MODIFY to RTS (four rounds) and an MR_WRITE (two rounds) behind it.
  Their arguments are rewritten as soon as ``CMD`` is written, and the QP
  must keep the peer QPN, and the MR entry the region, rights and tag, that
  were written first. A round in which ``busy`` has cleared before the
  rewrite shows nothing, so the test fails there too.
* ``cmd_index_range`` runs at the reduced sizes (build ``tb_reduced``) and
  writes CQ 8, MR entry 16 and peer 8. Each command must get result 3, and
  CQ 0, MR entry 0 and peer 0 must keep their entries, which the later CQEs
  of CQ 0, a Write under the key of entry 0 and A's egress frames show.
* ``qp_arg_range`` also runs at the reduced sizes. QP_CREATE, and QP_MODIFY
  to RTR and to RTS of a legal QP, carry recv_cq, send_cq or peer at the
  table size (8) or at the field's top value, one field at a time. Each must
  get result 3 and keep the state and generation that ``QP_INFO`` shows,
  also a QP_MODIFY of a QP in NONE, because the index check comes before
  the transition check (Results). A WRITE_IMM from B
  to the refused QP 5 must be dropped under ``QP_STATE`` with no other drop
  counter moving, and must write nothing into MR 0 or into the ring of A's
  CQ 0, which no QP names until the end. The legal QP 4 must take B's
  messages in RTR on its own receive CQ and answer over its own peer (IPv6
  with a tag), and a QP on CQ 7 and peer 7 must run both ways. Last, the
  first CQEs of a QP on CQ 0 must land from slot 0 on.
* We cannot see a send_cq that a refused QP_MODIFY might leave behind,
  because the legal QP_MODIFY after it loads the whole configuration again.
  The test checks that field by result and state only.
* ``db_index_range`` runs at the reduced sizes. A's QP 0 has an unrung
  WRITE, an empty receive ring and CQ 0 (16 entries, interrupt enabled, not
  armed) as its send CQ. A writes SQ_DB and RQ_DB for QPN 16 and 4095 and
  CQ_DB with arm set for CQ 8 and 255, with a consumer index 16 entries
  behind CQ 0's. QP 0 must send nothing for 4,000 cycles. After its own
  SQ_DB the WRITE's CQE must be written to CQ 0 without ``IRQ_STATUS[0]``.
  A CQ_DB of CQ 0 with arm set must then give a CQ event on the next CQE,
  and a SEND from B must land in the one receive slot that a legal RQ_DB
  posted.
* ``rx_reserve_full`` sets ``RX_RESERVE`` to the whole pool of 512 chunks
  (``rx_reserve_517`` to 517, ``rx_reserve_reduced`` to 37 over 32 chunks).
  QP 0 must wait with its Write while one receiver per chunk opens a window.
  B can hold fewer send chunks than A has receivers, so B's senders go in
  waves of 64, and each wave but the last is destroyed at B once both its
  packets have left. A's windows stay open until the held second packets go
  on.
* The ``cmpl`` unit test checks the CQE latency bound on every CQE outside
  a full CQ, and counts the cycles in which its host model holds ``awready``
  or ``wready`` low, which the specification leaves out. ``make test
  ONLY=cmpl`` runs it at seed 1. Its testbench was also run outside the
  runner at seeds 1 to 20 in both simulators and at seeds 1 to 100 in the
  simulator, and the top-level ``cqe_latency`` test at seeds 1 to 20 in the
  simulator only, because its Verilator build did not finish on the loaded
  machine. The worst latencies are in the table below. Before the recheck
  queues of the completion window were split, the same unit runs gave 43
  cycles in Verilator and 53 in the simulator (seed 16, a failure). The
  unit test also destroys a QP with done messages behind an open Read and a
  QP whose send CQ is full, and fails on any CQE of the QP written after
  the command is done.

=========================  ==========  ===========  ===================================
run                        Verilator   simulator    worst seed
=========================  ==========  ===========  ===================================
``cmpl``, seeds 1 to 20    33 cycles   33 cycles    15 (Verilator), 12 (simulator)
``cmpl``, seeds 1 to 100   not run     34 cycles    63
``cqe_latency``, 1 to 20   not run     30 cycles    10 and 16
=========================  ==========  ===========  ===================================

* ``reset_outputs``, ``mac_user_last``, ``ack_per_packet`` and
  ``small_msg_rate`` check four rules as seen at the ports. ``reset_outputs``
  resets both instances inside a payload burst's W beats, in the middle of a
  transmitted frame and at a random point, samples every valid and ready
  output on the falling edge of every reset cycle, and then checks an APB
  read and a MAC beat offered in the first cycle after reset.
  ``mac_user_last`` raises ``rx_tuser`` on every beat but the last, on none
  or on the last beat of one-packet Writes and reads ``MAC_ERR`` and
  ``RX_PKTS`` before the timeout resends the dropped frames.
  ``ack_per_packet`` sets the ACK request flag on every second packet in the
  fabric and counts the responder's ACKs, first for Writes 400 cycles apart
  and then for three times the message credit at once. ``small_msg_rate``
  measures first sends per cycle over the middle 80 % of 1,600 one-beat
  Writes on ten QPs, with a host that answers in 2 cycles, an unpaced
  transmit MAC and a fabric without delay, reordering or line limit, because
  146-byte frames at 0.9 a cycle are above the 400 Gb/s line.

``small_msg_rate_peer`` and ``small_msg_rate_peer8`` run the same load
against a peer that keeps up, so they measure the send rate of A alone. A
hook on the fabric takes every data packet of A off the wire, and B only
holds the other end of each connection. B must send nothing. The hook
answers every first send at once with an ACK from a responder that has
retired every message it accepted. The cumulative PSN is one past the
packet and the credit is the packet's MSN plus one, which is the oldest
receive message not yet retired. ``small_msg_rate_peer`` answers every
packet, and ``small_msg_rate_peer8`` every eighth first send of each QP and
its last. The ACKs are built from the frame format and take the fabric's
egress checks, and their ACK fields are read back at the offsets of the
opcode table. The tests check every send CQE of A through the model, the
number of ACKs, the last PSN and credit of each QP, that A resends nothing,
that ``TX_PKTS`` moves by the number of Writes, and that no drop counter
and none of ``RETX_NACK``, ``RETX_TIMEOUT``, ``TIMEOUTS`` or ``ACK_REQ``
moves at A.

We ran the three small-message tests in the simulator at seed 1 before the
tracker's intake merging, with its first form (sent runs and ACK merging)
and with the review's fixes (ACKs waiting for earlier sent runs, the head
never merged into). Every check other than the rate passed in each run of
the two peer tests. The peer tests were also run at seeds 2 and 3, and
their figures are within 0.008 of those at seed 1.

=========================  ==========  ==========  ================
Test                       before      first form  with the fixes
=========================  ==========  ==========  ================
``small_msg_rate``         0.451       0.450       0.457
``small_msg_rate_peer``    0.501       0.730       0.712
``small_msg_rate_peer8``   0.634       0.625       0.625
=========================  ==========  ==========  ================

The figures are first sends per cycle, against the 0.9 of Scheduling. With
an ACK every eighth packet the credit of eight messages runs out at each
ACK, so every QP stops until the ACK has been taken.

Two traces looked for the limits, with probes in the testbench that read
the design's signals, on scratch copies that were not kept. Before the
merging, with B as the peer, the window's limit was removed in a copy by a
second lane for sent packets beside it, and ``small_msg_rate`` stayed at
0.451. The loop of a message from its WQE fetch to the release of its send
record was 153 cycles unloaded and 168 under load (74 of them in B, from
the packet's arrival to B's ACK leaving its MAC), and 8.3 of the ten QPs
held all eight records on average, so 80 records held that rate. With the
fixes and the peer model, the window took an operation in 98 % of the
cycles that had work, with 1.29 packets per run and 1.61 ACKs per ACK
operation, and the record loop was 100 cycles (median, 113 at the 90th
percentile) plus about 8 cycles before the next fetch. A model of the
second lane in that copy gave 0.743 and 0.748 (seeds 1 and 2), and 16 QPs
gave 0.750, so both limits hold the figure at about 0.72. Merging into the
sent queue's head gave 0.730 over seeds 1 to 3 and a window that always
prefers ACKs 0.728, and neither was kept. The scheduler's unit test on
that revision gave 0.908 to 0.930 over seeds 1 to 6 in the simulator.

The four tests were run in the simulator on this revision at seeds 1 to 4.

====================  ======  ================================================
Test                  Result  Figures and notes
====================  ======  ================================================
``reset_outputs``     fail    ``rx_tready`` high in the first cycle of every
                              reset, ``tx_tvalid`` in the first cycle of a
                              reset in a frame, ``m0_wvalid`` in one inside a
                              payload burst, ``bready`` and ``rready`` in
                              every reset cycle
``mac_user_last``     fail    ``MAC_ERR`` 9 and ``RX_PKTS`` 3, against 3 and 9
``ack_per_packet``    fail    19 or 20 ACKs for 12 spaced Writes, 36 for 24
                              Writes beyond the credit, the credit delivered
                              without an ACK_REQ
``small_msg_rate``    fail    0.273 to 0.278 packets per cycle against 0.9,
                              two ACK frames from B per Write
====================  ======  ================================================

At seed 1 in Verilator ``reset_outputs`` stopped at its first reset, at
the check of the first APB read, because the falling edge it sampled still
showed ``rst_n`` and ``psel`` low. The test's waits run early in Verilator,
which is not yet mended. ``mac_user_last`` gave the same
counts, ``ack_per_packet`` 18 ACKs for the spaced Writes and
``small_msg_rate`` 0.274 packets per cycle.

Scratch copies of the tests passed on this revision with the early
``rx_tuser`` frames sent clean, with the reset verdict left out and with twice
the ACK bound, so the other checks of each test hold there.

Small messages under loss
-------------------------

``small_msg_mix`` loads twelve QP pairs in both directions at once with 100
messages each, posted before the doorbells. Most are one-packet Writes,
Writes with immediate and Sends of 1 to 256 bytes, with 4 % Reads of up to
4 KB and 1 % Writes of two packets. The host answers in 4 to 8 cycles, the
transmit MAC is not paced and the fabric has no line limit. It reorders
within four frames and 16 cycles of path jitter, loses 1 % of every frame
kind and marks 2 % CE. A second phase runs 40 messages each on twelve new
pairs without loss or marks. We check these rules in each phase:

* Every byte is placed and every CQE is right, through the reference model.
* At each receiver the drop counters account for every data copy beyond
  the one accepted. ``ACK_WINDOW`` is at most the ACKs that arrived behind a
  higher cumulative PSN and at least those of them with a NACK, a SACK
  bitmap or an ECN echo, because a late plain ACK that a later one merges
  into is taken with it and not counted.
* ``RETX_NACK`` plus ``RETX_TIMEOUT`` is at least the flagged resends that
  left the instance. ``RETX_NACK`` equals the LOSS events, plus at most the
  refusal NACKs that arrived, and the LOSS events are at most the GAP NACKs.
* ``TIMEOUTS`` equals the TIMEOUT events plus ``ACK_REQ``, ``ACK_REQ``
  equals the ACK_REQ frames sent and ``RATE_DROP`` stays at 0.
* Every CE mark on an accepted packet draws one echo on its QP and path, and
  every echo that arrives one ECN event.
* Without loss, no QP sends more ACKs than it accepted packets.
* Each phase ends within its bound. The tracker takes one event per cycle
  and the transmit MAC one beat, so an instance needs at most one cycle for
  each data packet it sends, each ACK it takes and each beat it sends. We
  add 8 cycles per packet of the largest QP, for the QP left alone at the
  end, and 4,000 cycles for the fetch, round trip and CQE of the last
  message. Under loss each frame lost on the worst QP adds two initial
  timeouts (20 us), for a resend that is lost as well.

Where ``NO_BUF`` counts at a receiver, it may have taken ACKs as well as data
copies, so the copies are only bounded and the ``ACK_WINDOW`` and echo counts
are not compared there. The exact counts held in both runs below, which had
no ``NO_BUF`` drop.

=========  =================  ==================  ==========================
seed       under loss         without loss        frames lost, resends
=========  =================  ==================  ==========================
1          13,412 of 119,685  2,276 of 7,055      40 lost, 17 resent
2          7,076 of 119,387   2,404 of 7,163      48 lost, 18 resent
=========  =================  ==================  ==========================

The table gives the cycles of each phase against its bound, in the simulator
on this revision. Each instance sent 0.21 to 0.22 data packets per cycle
without loss, so the tracker took about 0.43 events per cycle.

Netlist simulation
------------------

``make netlist`` (outside CI) synthesizes ``jsl_top`` to ASAP7 at reduced
table sizes and runs one top-level test, ``write_single``, on two instances of
the netlist in the simulator with the kit's cell models. The testbench takes
its sizes from ``dv/tb/jsl_tb_sizes_reduced.sv``, and synthesis reads the
top's parameter values from the same file, so the netlist and the reference
model always agree. RAMs of over 4,096 bits become register-file macros as in
``make synth`` and the rest become flops.

==================  ==========  ========
parameter           full size   reduced
==================  ==========  ========
``QP_NUM_P``        4,096       16
``BMP_NUM_P``       512         4
``MR_NUM_P``        16,384      16
``CNT_NUM_P``       4,096       256
``CQ_NUM_P``        256         8
``PEER_NUM_P``      1,024       8
``RDJOB_NUM_P``     512         16
``TXBUF_SLOTS_P``   64          64
``RXBUF_ROWS_P``    256         64
==================  ==========  ========

The TX buffer keeps its 64 slots. It is built from 512 byte-wide arrays, which
at 16 slots fall to 2,048 bits each and become flops, over a million of them,
where at 64 slots each is one macro. At the reduced sizes the driver writes
``RX_RESERVE`` to 4 chunks, because the reset value of 128 exceeds the pool.
Each instance of the netlist has 893,902 cells, of which 217,747 are flops and
1,001 are macros. Synthesis took 17 minutes on a machine loaded to 50 to 80 on
eight cores.

The test runs three times. The times are those of ``make netlist`` on the
revision before the scheduler's read job return was merged, with the compiled
netlist kept in the simulator's cache. Compiling it the first time took about
5 minutes more. Synthesis took 1,030 s in that run.

================================  ===================================  ======  =========
run                               start state                          result  wall time
================================  ===================================  ======  =========
RTL at the reduced sizes          x (four states)                      pass    13 s
netlist                           x (four states)                      pass    54 s
netlist                           every cell flop drawn (seed 1)       pass    49 s
================================  ===================================  ======  =========

The RTL run and the netlist run from x also check with ``+XCHECK`` that every
control output of both instances is 0 or 1 on every cycle from the first one
after reset to the end of the test. Reset is held for the testbench's 8
cycles from time 0, since the interface specification states no minimum.
The outputs are sampled on the falling clock edge.

* Checked on every cycle: ``rx_tready``, ``tx_tvalid``, ``mN_awvalid``,
  ``mN_wvalid``, ``mN_bready``, ``mN_arvalid``, ``mN_rready``, ``pready``,
  ``pslverr``, ``irq`` and ``rate_valid``.
* Checked while their valid is high: ``tx_tlast`` and ``tx_tkeep``, the AW
  and AR fields, ``mN_wlast`` and ``mN_wstrb``, ``rate_qpn``, ``rate_path``
  and ``rate_kind``, and ``prdata`` on a completed read.
* Not checked: the data buses (``tx_tdata``, ``mN_wdata``).

From a drawn state and from x the netlist completes the test in 3,199
cycles, as the RTL does, and from x every control output of both instances is
known on all 3,192 cycles after reset.

The first run from x failed. ``m0_arvalid`` and ``m1_arvalid`` turned
unknown 72 cycles after reset, and the driver read generation 0 back from the
create of QP 1. Printing the netlist's flops by name from a probe module
outside the project traced it to the completion tracker's counter stage.
Its host error event valid was decoded from the stage-1 event register, which
has no reset and keeps the last event, without the stage's valid bit, so an
empty stage could raise an unknown event. The command engine's error queue
took it in the first cycle after reset, and the unknown spread through the
engine's state to the send engine and the AR valids. The RTL run from x
missed it because an if statement with an unknown condition takes the else
branch. The event valid now takes the stage's valid bit, and the runs above
are from that RTL.

Coverage
--------

``make test COVERAGE=1`` builds the Verilator testbenches with line, branch
and user coverage and leaves one data file per test. ``make coverage`` then
only reads those files and reports each unit against 90 % of lines and
branches and the test plan's cover points (``dv/coverage.py``). It fails
below the target, on a line it cannot parse and on a test without data. A
test listed in the known issues as failing in Verilator is named and left
out, because a run that stops early leaves no data. Every exclusion is listed
with its reason in ``dv/coverage_exclude.txt``: the bound checkers, the CRC
constant functions, the command engine's transition functions (Verilator
never counts their return lines, although every QP command runs through
them) and the unreachable default of its state case.

``make ci`` runs ``make test COVERAGE=1`` and then ``make coverage``, so
every test runs once. The Verilator control file ``dv/coverage.vlt`` leaves
the testbenches, tests, bind files, proof checkers and RAM macro models
uninstrumented. The macro models stand in for hard macros that synthesis
takes from their libraries. The report also fails on a missed cover point and
on a checker cover statement absent from the data. The figures of the last
CI run are in the README.

Cover points
~~~~~~~~~~~~

Every corner case of the requirements and every error path has a concurrent
cover point in the checker of the unit that decides it, in a block at the end
of the checker. A point is named by its label, and ``make coverage`` prints
one line per point with its count, file, line and label. A cover statement
without a label fails the report, and so does a point that no test hit. Points
are matched to the data by file and label, so a line that moves does not lose
its count.

A point that no test of a revision reaches is left out only by a line
``file:label reason`` in ``dv/coverage_exclude.txt``. The report prints it as
excluded with its reason, and it fails once the point is hit or when the line
names no point, so the line is removed together with the test that reaches
it.

Each drop cause of the package's list has its own point where the cause is
decided, not at the counters, because the register file's unit test raises
every counter id itself.

=================================  ================  ===============================================
Point                              Checker           Hit when
=================================  ================  ===============================================
``c_psn_wrap_straddle``            context pipeline  a packet is taken ahead of the cumulative PSN
                                                     with its PSN wrapped past zero, with a bitmap
                                                     held
``c_retx_after_bitmap_freed``      context pipeline  a copy with the retransmission flag arrives
                                                     behind the cumulative PSN while its QP holds
                                                     no bitmap
``c_recreated_old_packet``         context pipeline  a packet of an older generation of a live QP is
                                                     dropped (``GEN``)
``c_last_packet_first``            context pipeline  the last packet of a multi-packet message is
                                                     the first of it to be taken
``c_nack_after_expiry``            retransmission    a GAP NACK names a PSN behind the cursor, so an
                                                     expiry has resent it already
``c_expiry_meets_nack``            retransmission    an expiry and a GAP NACK of the same QP are
                                                     offered in the same cycle
``c_retry_limit``                  retransmission    a QP reaches the retry limit (``RETRY``)
``c_scoreboard_pool_empty``        retransmission    no scoreboard is free
``c_reset_in_flight``              retransmission    QP_MODIFY to RESET of a QP whose send window
                                                     still has PSNs unacknowledged (RESET is taken
                                                     from ERROR only)
``c_destroy_in_flight``            retransmission    QP_DESTROY of a QP whose send window still has
                                                     PSNs unacknowledged
``c_bitmap_pool_empty``            PSN tracker       no receive bitmap is free
``c_counter_pool_empty``           completions       no counter chunk is free
``c_counter_wait``                 completions       a QP direction waits for a counter chunk
``c_cq_full``                      completions       a retirement is held by a full CQ
``c_flush_cqe``, ``c_retry_cqe``   completions       a CQE is written with status ``FLUSH`` or
                                                     ``RETRY``
``c_cqe_write_error_port<p>``      completions       a CQE write is answered with an error on host
                                                     port ``p``
``c_wqe_read_error_port<p>``       scheduler         a WQE read is answered with an error on host
                                                     port ``p``
``c_payload_read_error_port<p>``   scheduler         a payload read is answered with an error on
                                                     host port ``p``
``c_place_write_error_port<p>``    placement         a placement write is answered with an error on
                                                     host port ``p``
``c_mr_bounds_refused``            placement         the protection check refuses for bounds
``c_mr_rights_refused``            placement         the protection check refuses for access rights
``c_exclude``, ``c_reinstate``     path selector     a path is excluded, or reinstated
``c_drop_<cause>``                 parser (1 to 13,  a frame or packet is dropped with that cause,
                                   36), context      one point per cause
                                   pipeline (14 to
                                   32, 34, 35),
                                   retransmission
                                   (33), ACK
                                   generator (37)
=================================  ================  ===============================================

Layout
------

``make pnr`` takes the units through synthesis and the stock OpenROAD flow
for ASAP7 side by side, outside CI. One flow configuration
(``syn/pnr/config.mk``) and one constraint file (``syn/pnr/jsl_unit.sdc``)
serve every unit. ``UNIT`` chooses the top, the sources and the sizes, and
units with interface ports are laid out through a flat wrapper in
``syn/pnr/wrap``. Every unit is timed at the slow (WC) and fast (BC) corners
at 2,604 ps, with input and output delays of a third of the period as the
maximum and 20 ps as the minimum on every port. The port delays count from
the clock at one of the unit's own flops, because the neighbouring units see
the same kind of tree. The clock carries 50 ps of uncertainty for setup
throughout and for hold until clock tree synthesis. From there on hold has
20 ps (``syn/pnr/jsl_unit_cts.sdc``, read just before the tree is built),
because jitter does not apply to a same-edge check and the skew is then
propagated. The reset is left out of timing until the floorplan is
done and is timed from placement on, once its tree is built. The macros that
the netlist uses are read as ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``,
with a 2 um halo, and 5 um for the path selector and the scheduler, whose
macros otherwise left too few tracks to the die edge. The clock tree's skew
is bounded at 100 ps. Before global routing, a hook
(``syn/pnr/macro_pin_access.tcl``) gives the register-file macros an M4
blockage over their whole area, as the platform's RAM views have. Their own
views block M4 only from 100 nm inside the pin edge, and the router then took
every pin beside one of the macro's M4 power stripes as a spacing fault (see
the Known issues document). Units with thousands of port bits take a pin on
every track of the die edge.

The equivalence checker proves the routed netlist (``6_final.v``) of each
unit against its RTL at the same sizes, with the macros compared at their
pins. The final report writes that netlist before its extraction, so a
layout with shorts, which extraction refuses, is still proved. Only a proof
counts: a difference, a time-out or an error is a miss.
``syn/pnr_report.py`` then reads the flow's reports and prints one row per
unit, and fails on a missing report, a line it cannot parse, a negative
slack, a DRC violation, an open net or a missing proof. Units are listed
smallest first, and a unit over 40,000 cells is taken at reduced sizes or
split.

We synthesized ``cmpl``, ``retx``, ``qp_ctx`` and ``place`` at several sizes
with the synthesis step of the ``make pnr`` script before choosing their
sizes for layout. Every size stays over 40,000 cells. The smaller sizes put
tables under the macro threshold of 4,096 bits, so they become flops, and the
fixed queues remain: the ACK queue of ``retx`` and the row queues and 2,048-bit
windows of the two write lanes of ``place`` do not depend on any size
parameter. The sizes in bold are the ones laid out.

==========  ==========================================  ========  ======
Unit        Sizes                                       Cells     Macros
==========  ==========================================  ========  ======
``cmpl``    full                                        167,196   336
``cmpl``    1,024 counters, 64 CQs, 256 QPs             88,741    61
``cmpl``    **256 counters, 8 CQs, 16 QPs**             53,467    16
``retx``    full                                        91,865    347
``retx``    **1,024 QPs, 128 boards**                   84,843    88
``retx``    256 QPs, 64 boards, 256 timer slots         118,840   26
``retx``    16 QPs, 4 boards                            100,379   8
``retx``    16 QPs, 4 boards, 64 timer slots            102,126   7
``qp_ctx``  full                                        54,389    385
``qp_ctx``  **256 QPs, 64 bitmaps, 128 peers**          55,172    28
``qp_ctx``  16 QPs, 4 bitmaps, 8 peers                  72,336    1
``place``   **full**                                    169,631   128
``place``   16 MRs                                      172,619   96
==========  ==========================================  ========  ======

Units run on this revision, each with the script of ``make pnr`` and the
router's iterations capped at 16 to fit a shared machine (8 for
``path_sel``, and the flow's own limit for ``crc32c``):

====================  ============  =========================================
Unit                  Sizes         Result
====================  ============  =========================================
``crc32c``            256 bytes     passes: no DRC violation, no open net,
                                    slack positive at both corners, proved
``axi_port``          full          passes with the hold uncertainty of
                                    20 ps after the clock tree, and missed
                                    hold at BC by 6.7 ps at 50 ps
``rx_psn``            full          passes
``ack_gen``           full          passes
``cmpl``              reduced       passes
``retx``              reduced       passes
``qp_ctx``            reduced       passes with its own hold margin of 10
                                    ps, and missed hold at BC by 15.1 ps at
                                    the common 20 ps
``place``             full          passes
``path_sel``          1,024 QPs     without the macro blockage: timing met
                                    after global routing, nets left
                                    unrouted and 10,844 DRC violations after
                                    8 iterations, no routed netlist; with
                                    it and the core at 20 %: no DRC
                                    violation, no open net, slack positive
                                    at both corners, proof not ended
``path_sel``          full          35,384 cells and 432 macros in
                                    synthesis, layout not finished
``path_sel``          256 QPs       without the macro blockage: timing met
                                    after global routing, nets left unrouted
                                    and 3,453 DRC violations after 8
                                    iterations, no routed netlist
``path_sel``          256 QPs,      without the macro blockage: timing met
                      core at 20 %  after global routing, every net routed,
                                    5,151 DRC violations at the macro pins
                                    after 8 iterations, routed netlist
                                    proved; with it: passes
``csr``               32 QPs        passes
``csr_cmd``           1,024 QPs     without the macro blockage: timing met
                                    after global routing, 713 DRC violations
                                    at the macro pins after 8 iterations,
                                    routed netlist proved; with it: passes
``csr_err``           full          without the macro blockage: timing met
                                    after global routing, 1,319 DRC
                                    violations at the macro pins after 12
                                    iterations, routed netlist proved; with
                                    it: passes
``rx_parse_hdr``      full          passes with the hold uncertainty of
                                    20 ps after the clock tree, and missed
                                    hold at BC by 8.0 ps at 50 ps
``tx_build_hdr``      full          passes with the hold uncertainty of
                                    20 ps after the clock tree, and missed
                                    hold at BC by 3.1 ps at 50 ps
``rx_parse``          full          passes
``tx_build``          full          passes
``tx_sched_engine``   256 QPs       without the macro blockage: setup missed
                                    by 18.7 ps at WC after global routing,
                                    nets left unrouted and 14,999 DRC
                                    violations after 8 iterations, no routed
                                    netlist; with it: passes
``tx_sched``          16 QPs,       no DRC violation, no open net, slack
                      16 read jobs  positive at both corners, equivalence
                                    undecided (register-file macros of the
                                    fetch's store unmatched); with every
                                    macro kept in synthesis: proof of the
                                    synthesized netlist out of its budget,
                                    layout not finished
====================  ============  =========================================

To see the blockage alone, the router was run by hand on the global route
of an ``rx_psn`` run with a 6 um halo, once with the hook sourced first. It
left no violation after six iterations, where the flow's route of the same
global route without the hook had left 1,457 after 16. ``path_sel`` at 256
QPs with the core at 20 %, ``csr_cmd``, ``csr_err`` and ``tx_sched_engine``
were then run again with the blockage, each with the script of ``make pnr`` on that unit alone,
and each passed with no violation, every net routed, slack positive at both
corners and its routed netlist proved (figures in the README).
``path_sel`` at 1,024 QPs, with the core at 20 %, the blockage and the hold
uncertainty of 20 ps after the clock tree, routes with no violation and
meets timing at both corners (``UNIT_PARAMS_path_sel=QPS=1024`` in the
environment of the script, router iterations capped at 8), but the proof of
its routed netlist had not ended after 15 minutes of its 30-minute budget
when these notes were written. At its full 4,096 QPs it synthesizes to 35,384
cells with 432 register-file macros, and its layout was started but did not
finish in the time the shared machine left for it.
``make pnr PNR_UNITS=crc32c`` passed as a whole, with the same figures as
the script run before it. The register file is taken in three parts: whole
at 32 QPs (``csr``), its command engine with the error queues at 1,024 QPs
(``csr_cmd``) and one error queue at full size (``csr_err``). The receive
parser and the frame builder are over 80,000 cells at every size, because
the MAC beat is 2,048 bits wide, so their header stages were laid out alone
first, and then both units whole at full size, where they pass. The header
stages alone were run again with hold margins of 50 ps and 30 ps, where the hold repair stopped at its
buffer limit and they ended further from hold (-11.4 ps and -14.9 ps, then
-10.6 ps and -10.0 ps). All three misses were on short paths from input
ports to registers. With the hold uncertainty of 20 ps after the clock tree
and the common margin of 20 ps, ``axi_port`` and both header stages pass
with a worst hold slack of 16.5 to 18.3 ps at BC and fewer hold buffers than
before (figures in the README). The other units of the table were laid out
before that change, with 50 ps for hold throughout. The send scheduler is
over 240,000 cells at 1,024 QPs. Its engine is over 70,000 cells at every
size tried and passes at 256 QPs with the blockage. The whole scheduler at
16 QPs and 16 read jobs routes clean and meets timing, but its equivalence
proof is undecided. The macros that the checker left unmatched are 4 of the
16 register-file columns of each port of the WQE fetch's store
(``u_fetch.g_store``), whose data bits nothing downstream reads. Synthesis
dropped them, and the reference of the proof keeps every macro that the RTL
places. Synthesis now keeps such macros, so the synthesized netlist of the
scheduler holds the 772 macros of the reference. The proof of that netlist
against the RTL, run by hand with the job of the script and one thread on a
machine at a load of 50 to 60, named no unmatched object but ran out of its
wall budget at 1,800 s and again at 3,600 s. The layout with the kept
macros was stopped in global placement to free the machine for
``path_sel``, so no routed netlist of it was proved.
The units whose RTL changed for the faults seen at the ports and for the
completion window's open lane were laid out again, each with the script of
``make pnr`` on the unit alone, at the flow's own limit of router iterations,
on a machine shared with simulations: ``csr`` and ``csr_cmd`` (arguments
taken with the ``CMD`` write, table indexes against the build's sizes),
``rx_parse`` (MAC error from the last beat), ``cmpl`` (the receive reserve,
the open lane and its module split) and ``ack_gen`` (spare ACKs). Each
routed with no violation, met setup and hold at both corners and was proved
equal to its RTL (figures in the README). ``cmpl`` was also laid out before
the split of its window, with the same result within a few ps. ``ack_gen``
first missed setup by 2,551 ps and, after the timer changes, by 2,691 ps, on
the write mask of its state table: with the spare ACK count the row grew
from 21 to 30 bits, and the RAM wrapper folds such a row two QPs to a word
and drives each word's mask bits from one net, here 481 macro pins, which
the repair left unbuffered with a slew of about 2 ns. A run with a fanout
limit of 64 in the constraints made it worse (-7,444 ps, not kept). The
state row is now held in two RAMs of 15 bits, each folded four QPs to a
word, so each mask net drives 120 pins, and the unit passes with 501.2 ps of
setup slack. Synthesized alone at full size through its flat wrapper, the
completion tracker with the open lane (before its split) met the clock in
synthesis's estimate of the layout by 12 ps, from the window's stage-1
event to a CQ producer index.

The units whose RTL changed for the table index checks and the tracker's
intake merging were laid out again in the same way, on a machine shared
with simulations: ``csr_cmd`` (peer and CQ arguments of QP commands), ``csr``
(doorbells beyond the tables) and ``retx`` (sent queue, ACK queue with its
wait for earlier sent runs, runs in the window). Each routed with no
violation, met setup and hold at both corners and was proved equal to its
RTL (figures in the README). At the layout's full table sizes of ``csr``
and ``csr_cmd`` the new compares against the CQ and peer counts are
constant, so only the QP compare is in their netlists. ``retx`` at 1,024
QPs came to 120,174 cells after layout, against 141,589 in its layout on
0258d06, which had 50 ps of hold uncertainty after the clock tree. Where
the difference lies was not traced.

Layout runs of this revision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units were first laid out with the flow settings of the revision before,
except that the clock tree's skew was bounded. Without the bound the router's
tree builder had spread the scheduler's clock latencies from 804 to 1,216 ps
(412 ps of skew), and the unit missed setup by 160.2 ps on 557 writes of the
fetch serializer into the engine's lane RAMs, on its job queue entries and on
port paths. With the skew bounded at 100 ps the same netlist's tree spans 773 to 862 ps
and the unit meets setup by 62.7 ps (hold 15.0 ps). The twelve units whose
RTL this revision does not change then passed on the first run.

- ``tx_sched_engine`` at 256 QPs still missed setup by 13.6 ps at the slow
  corner on ``pkt[67]`` to ``pkt[79]``, from a lane PSN RAM read through the
  resend decision's subtract, shift, payload subtract and priority chain. The
  decision now evaluates the lanes and jobs in parallel with a one-hot pick and
  gets the payload and the last-packet test from compares of sums. The
  equivalence checker proved the new decision equal to the old one at 16 and
  256 QPs in both directions, and found a planted fault in a control run. The
  engine then met setup by 63.9 ps.
- ``path_sel`` at its full 4,096 QPs failed global routing with the 2 um
  halo (2,781 nets across an edge of 2,176 tracks between macros and the die
  edge). With 5 um it routed clean and missed setup by 262.6 ps, and at 35 %
  utilization by 283.6 ps, on the path from the lookup port through the
  same-cycle forward of the newest PSN into the QP RAM's write data at all 32
  macro rows. The lookup now takes the new set in its write cycle through a
  register beside the lookup RAM, so the epoch comes from registered PSNs,
  and the unit met setup by 129.6 ps.
- ``tx_sched`` with the new decision left 25 shorts on M6 beside a WQE store
  macro at the die edge, and a second detailed route kept 25. The proof of the
  scheduler stayed open: 1,800 s with four threads on the routed netlist,
  2,700 s with four threads on the synthesized netlist, where the log showed
  4,724 open goals in one step of the synthesis stages (FIFO counts, read
  pointers and entries of the packet unit, the chunk queue and the ready
  queue, and the lane stores' write data), and the checker listed 3,359
  open points. Synthesis with the rewrites that are hardest to prove left out
  gave a netlist that was proved in about 25 minutes with three threads. With
  that netlist and the 2 um halo global routing overflowed, and with 5 um the
  unit routed clean and met setup by 47.0 ps (hold 20.3 ps at WC, 14.7 ps at
  BC).
- ``retx`` with the new stage 1 and the ACK queue's pacing met setup by 172.2
  ps at 1,024 QPs.

Plain ``make pnr`` on a clean clone of 6f4410c took 98 minutes with three
units at a time beside ``.ci/run``. Ten units passed with the figures of the
README, and ``make netlist`` passed. The disk filled late in the run, so
``csr``, ``csr_cmd``, ``crc32c``, ``ack_gen``, ``csr_err`` and ``rx_psn``
stopped for lack of space; each had passed with the same script and settings
on a2e8148. The scheduler's proof of its routed netlist ended with exit 2 after
33 minutes of its 3,600 s budget (no relation found between the registers),
where the proof of its synthesized netlist had passed in about 25 minutes, so
the target fails. Whether the full disk played a part was not traced.

Synthesis runs
--------------

``make synth`` of 1a8c026, whose RTL is this revision's, met the clock before
placement by 142.5 ps over 567,463 endpoints, and synthesis's estimate of the
layout met it by 1 ps. Before the change of the tracker's stage 1, ``make synth``
of 9e2b596 gave -105.3 ps on the SACK check, whose 43 cells in a row of the
highest-bit encoder sat between the ACK's bitmap and ``s2_pre``. The check now
compares the bitmap by blocks of 16 against the span, and the tracker
synthesized alone gives it 1,104 ps of slack (185.6 ps before). The equivalence
checker proved the new stage 1 equal to the old one at its ports at full size,
and a planted one-character fault was found. ``make synth`` now fails on a
negative worst slack or a failing endpoint.

``make synth`` of b2eec54 took 4 minutes for synthesis with six threads
and half a minute for timing, on a machine running little else. It
reported +61.2 ps before placement with no failing endpoint of 566,016,
1,464,539 cells, 272,163 flops, 3,419 RAM macros and 1,406,493.2 um2 of cell
area, and synthesis's estimate of the layout missed the clock by 141 ps from
the ACK's SACK bitmap in the retransmission window's stage 1 to its SACK
check, through the 256-bit priority encoder of the highest SACKed offset.
Two variants moved that encoder out of stage 1 and were not kept:

* Found at the ACK's push, from the verdict stream: +9.7 ps before
  placement, on the path from the context pipeline's commit stage to the
  ACK queue's input register, and the estimate's worst path moved to the
  scheduler (-258 ps).
* Found behind the ACK queue's input register: the tracker's own worst path
  was +234.8 ps, and its layout at 1,024 QPs passed (+194.5 ps setup at the
  slow corner), but synthesis built an adder of the path selector's QP
  pipeline, whose RTL did not change, as a ripple chain and missed the clock
  by 713.4 ps before placement with 5,456 failing endpoints. A second run
  with six threads instead of three gave the same netlist.

Earlier runs, kept for their figures: ``make synth`` of 0258d06, the
rebuilt QP-order release (see the Architecture notes), measured a worst
slack of +130.8 ps before
placement with no failing endpoint of 553,318, in the retransmission
window. The scheduler's latest path is +206.7 ps, from the engine's WQE
lane RAM to the packet unit's job queue. The layout estimate misses the
clock by 223 ps, on the path in the completion window from the stage-1
event to the wait queue's count, which was not worked on. The run reported
1,430,061 cells, 267,263 flops, 3,279 RAM macros and 1,350,536.9 um2 of
cell area. Synthesis took 16 minutes with one thread and timing 1 minute,
beside other jobs. This was the fifth attempt at the clock. That path was
then reworked: every CQ's room is worked out ahead of the modify stage and
the wait queue's push is registered. Synthesized alone through its flat
wrapper at full size, the completion tracker now meets the clock in
synthesis's estimate of the layout with 16 ps to spare, where it missed by
231 ps, with 183,227 cells against 174,360 and 0.8 % more area. ``make
synth`` was not completed on the revisions between 0258d06 and b2eec54 (one
run was stopped by the kernel for lack of memory on the loaded machine and
two were stopped by hand).
The earlier figures were -131.9 ps before placement (layout estimate -249 ps) with
the first release, and -267.4 ps (estimate -411 ps) after the pick was
first registered, both with every failing endpoint in the packet release.

CI time
-------

CI must finish within 120 minutes on the machine it runs on, which may have
eight cores or only two, and aims at half an hour. The runner prints the
wall-clock and processor seconds of every Verilator build and every run, and
the processor minutes of the whole test step, so the time on two cores can be
read from a run on eight.

``.ci/run`` on a clean clone of the merged revision, on an eight-core
machine with nothing else running, took 2,943 s (49 minutes), before the
last testbench fixes. It failed on four top-level tests. Three of them
(``ecn_echo``, ``ecn_rate_hold``, ``bitmap_reuse``) had references older than
the ECN rule and the loss decision on time, and passed in Verilator without
coverage once brought up to date. ``read_jobs_reset`` is listed in the known
issues. The test step counted 221.7 processor
minutes, of which the two instrumented top-level builds took 92.5 (34.7 for
``tb`` and 57.9 for ``tb_macros``), the 22 unit and proof-checker builds
about 70, and the runs about 60. The formal jobs ran beside the tests and
the longest took 32 minutes of wall-clock time. The 30 mutants, in the
simulator, took about two minutes, and every one was killed or, for row 32,
is equivalent by the beat queue proof.

The instrumented top-level build's time is spread over the generated eval
files rather than one file of testbench classes. We compiled single files of
the generated ``tb`` code (Verilator 5.052, GCC 12) one compiler process each
on a loaded machine, and profiled the slow ones with perf.

==============================  ====================================  ========  ========
File                            Contents                              ``-Os``   ``-O1``
==============================  ====================================  ========  ========
``Vtb_top___024root__7.cpp``    17,800 lines of clocked logic with    152 s     26 s
                                3,537 coverage counter increments
``Vtb_top___024root__2.cpp``    22,600 lines of the testbench's       134 s     148 s
                                initial process as one coroutine,
                                no counters
==============================  ====================================  ========  ========

21 of the 28 eval files of ``tb`` hold 630 to 3,740 counter increments each. At ``-Os`` the compiler spends most of such a file in value numbering
(``get_ref_base_and_extent``, ``vn_reference_eq``,
``get_continuation_for_phi``), which walks back over every counter store for
every load of the function. Limiting that walk to 100 queries per access
(``--param=sccvn-max-alias-queries-per-access=100``) brought the first file
to 61 s, and ``-O1`` to 26 s. The coroutine file gains nothing from ``-O1``.
Its profile is mostly register allocation, and the file is the same with and
without coverage.

We changed the following:

- Every Verilator build with coverage compiles its eval code with
  ``OPT_FAST=-O1`` (``dv/run_tests.py``). Plain builds keep Verilator's
  default.
- A proof checker whose file list adds its files to a unit's list is
  compiled into that unit's testbench, so the unit tests and the checker run
  from one build. Six checkers share their unit's build, which leaves 14
  unit-level builds instead of 20. The serial checker of the context pipeline
  keeps a build of its own, because it holds a second instance of the unit
  and its list leaves out the unit's bound checkers.
- The two top-level builds are started ahead of the unit builds.

Formal's longest job is the context pipeline against its serial copy. Its
bounded task needs the full 30 cycles, because copy B gives its third verdict
inside that bound, and its cover task stops at step 28 where the last
comparison is reached, so neither depth can be lowered. On the loaded machine
the bounded task alone took 343 processor seconds (2,017 s of wall-clock
time). The cover task reached its cover at step 28 after 107 s. The solver
then spent 22 minutes (257 processor seconds) writing the trace signal by
signal and had not finished when it was stopped.
With ``vcd_sim on`` Yosys replays the witness into the trace instead, and the
whole cover task took 53 processor seconds (204 s of wall-clock time). The
job now sets ``vcd_sim on``. The job alone, run with the command of
``make formal``, then passed both tasks in 801 s of wall-clock time on the loaded machine, with 344 and
98 processor seconds for the bounded and the cover task. We also ran the bounded task alone with four
other engines, one process each, and read their progress from the wall-clock
times in the solver log.

======================================  ========================================
Engine                                  Progress
======================================  ========================================
``smtbmc --nopresat bitwuzla`` (kept)   step 24 at 14:39, step 29 at 28:38
``smtbmc --nopresat yices``             step 19 at 8:45, stopped
``smtbmc --nopresat boolector``         step 17 at 4:46 (bitwuzla 3:23), stopped
``btor btormc``                         bound 17 after about 10 minutes, stopped
``abc bmc3``                            step 20 at 222 s, the last step 135 s, stopped
======================================  ========================================

Bitwuzla stays the fastest at the deep steps, so the engine is unchanged.

The second round of changes was measured on the same loaded machine, with a
load average of about 35 on the six cores left to us, so wall-clock times
below are long and only the processor times compare.

Verilator concatenates its generated files into as many compile groups as
the build has compiler jobs. At four jobs the first group of ``tb`` holds
``Vtb_top___024root__0.cpp`` to ``__6.cpp``, and ``__0`` to ``__4`` are the
testbench's initial processes. The runner now passes ``--output-groups 16``
to both top-level builds, so every large file of ``tb`` is compiled in a
process of its own. The generated files are the same either way. We built
``tb`` with coverage at 16 groups with ``-j 4``, and compiled the first group
of the four-group build alone, from the generated files of an earlier build
of the same sources. A wrapper timed each compiler process.

=========================================  =============  ===========
Compile                                    Processor s    Peak memory
=========================================  =============  ===========
first group of four, ``__0`` to ``__6``    305            1.7 GB
the same files at 16 groups, summed        418
longest of them, ``__2`` alone             169            1.3 GB
``tb`` at 16 groups, every compile         928            1.8 GB
=========================================  =============  ===========

The compiler's own time is the same at 16 groups (295 user seconds against
301). The kernel's time of the separate files rose to 124 seconds, against 4
for the single group. They ran while the machine was short of memory, so we
read that as load, but only a repeat on a quiet machine can settle it. The
longest single compile drops from 305 to 169 processor seconds.
The 16-group ``tb`` build took 1,048 processor seconds in all, with
116 seconds of Verilator itself, and its ``write_single`` test passed. The
four-group build was not repeated whole, and ``tb_macros`` and the builds
without coverage were not measured at 16 groups.

Unit builds compile their eval code at ``-O0`` instead of ``-O1``. We built
and ran the unit tests and proof checkers of ``cmpl``, ``retx`` and
``rx_psn`` with coverage both ways, one compiler process per build. Times are
processor seconds.

===========  ==================  ==================  ==================  ==================
Unit         Build ``-O1``       Runs ``-O1``        Build ``-O0``       Runs ``-O0``
===========  ==================  ==================  ==================  ==================
``cmpl``     76.7 s              2.7 s               51.3 s              17.8 s
``retx``     680.4 s             1.4 s               208.7 s             12.0 s
``rx_psn``   45.3 s              3.1 s               47.1 s              13.6 s
===========  ==================  ==================  ==================  ==================

With one compiler job the whole eval code of a unit is one file, and the
``retx`` file took 570 processor seconds and 2.5 GB at ``-O1`` (2 GB at
``-O0``). At four compiler jobs, as in CI, each of the four ``retx`` groups
still took 132 to 161 processor seconds at ``-O1`` and 31 to 36 at ``-O0``
(0.9 and 0.7 GB), and the build with its runs took 663 processor seconds at
``-O1`` against 222 at ``-O0``.
In total ``-O0`` took 5.8 processor minutes against 13.5 at one compiler job.
Without ``retx`` the two are even, because ``cmpl`` saves 10 seconds at
``-O0`` and ``rx_psn`` loses 8. The ``-O0`` runs are four to nine times
slower, but every unit run stays under ten seconds.

Both passes were measured whole with ``.ci/run`` on a clean clone and an
empty HOME. The two-core run was of the revision with the first pass only.
The six-core run was of this revision, and ran beside the two-core run, so
neither machine share was idle.

=======================  ==========  ============  =========  ==================
Revision                 Cores       ``.ci/run``   Result     Test step
=======================  ==========  ============  =========  ==================
first pass               2 (0, 1)    5,854 s       pass       133.5 proc. min
this revision            6 (2 to 7)  2,209 s       pass       129.3 proc. min
=======================  ==========  ============  =========  ==================

On six cores the tests and coverage were done after about 28 minutes, and
the protection check's bounded proof, the longest formal task, ended 9
minutes later. The instrumented top-level builds took 817 (``tb``) and 1,211
(``tb_macros``) processor seconds and the largest unit build 227
(``retx``). This revision was not run on two cores, and no run on eight idle
cores was made.

Every formal job with a cover task was checked for the trace replay that the
serial context job uses. We ran each cover task alone with and without
``vcd_sim on``.

====================  ==================  ===============================  ===============================
Job                   Last cover          Without replay                   With replay (kept where shown)
====================  ==================  ===============================  ===============================
``cmpl``              step 37             trace unwritten after 13 min,    101 processor s, 392 s (kept)
                                          stopped
``place_prot``        step 9              82 processor s, 109 s            64 processor s, 173 s (kept)
``rx_psn``            step 13             10.6 processor s, 10 s           4.8 processor s, 5 s (kept)
``qp_ctx_arb``        step 4              1.6 processor s                  1.7 processor s
``tx_build_beatq``    step 13             108 processor s, 116 s           80 processor s, 111 s (kept)
``retx`` cover        step 9              60 processor s, 68 s             31 processor s, 41 s (kept)
``retx`` expiry       step 3              17 processor s, 19 s             13 processor s, 15 s (kept)
====================  ==================  ===============================  ===============================

The arbiter's cover task is unchanged. The whole jobs of ``rx_psn``,
``retx`` and ``tx_build_beatq`` then passed with the command of
``make formal``, one job at a time. The ``place_prot`` job passed its cover
task, and its bounded task was stopped at the last step (11 of depth 12) after
13 minutes. With the MR write taken at its slot, the same job later passed
both tasks with the command of ``make formal`` beside other runs on the
shared machine, the bounded task after 48 minutes, nearly all of them at
step 11. The bounded task of ``cmpl`` was not run, and neither
was the serial context job again.

Each Verilator build runs up to ``BUILD_JOBS`` compiler processes, and the
runner used to start up to ``JOBS`` builds at once, so at eight cores up to
32 compiler processes could run together. The compiler processes of ``tb``
took 0.3 to 1.8 GB each, a unit's four eval groups up to 0.7 GB each, and a
unit's eval code compiled as one file up to 2.5 GB. The formal cover tasks
took up to 1.8 GB (``place_prot``), a top-level run about 50 MB. The runner
now books 1.5 GB per compiler process of a top-level build and 0.75 GB per
process of a unit build, and starts a build only when it fits beside the
running builds in three quarters of the machine's memory, or when no other
build runs. On the 24 GB machine that admits both top-level builds and one
unit build at a time (15 GB). On a machine of 8 GB the builds run one after
another. The runner prints the peak memory of the largest process of every
build and run.

A third round looked at the two-core run again. We measured each change on
its own piece, pinned with ``taskset -c`` to one core (core 3 for the builds
and lint, cores 4 and 5 for the proofs) of the shared six-core machine, while
other work kept its load average between 35 and 47. Only processor times
compare across these runs, and the savings below are processor time, with the
wall-clock time of a two-core run taken as half of it, because that run keeps
both cores busy.

Every Verilator build compiled the same five run-time library files
(``verilated.cpp``, ``verilated_cov.cpp``, ``verilated_covergroup.cpp``,
``verilated_timing.cpp``, ``verilated_threads.cpp``) at ``-Os``. Compiled
alone from the commands of a unit build with coverage, they took 22.5
processor seconds (10.9 of them ``verilated.cpp``), and 17.9 at ``-O0``. The
runner now verilates and compiles in two commands and copies the library's
objects in between from the first build whose commands for them were the
same, keyed by a hash of those commands. The ``cmpl`` unit build with
coverage took 67.5 processor seconds before and 44.1 with the objects taken
from the ``rx_psn`` build. The two top-level builds start together and
compile the library themselves, so 15 of the 17 builds of ``make test`` take
it, which we expect to save about 6 processor minutes, or 3 minutes on two
cores. The unit tests and proof checkers of ``cmpl`` and ``rx_psn`` passed
through the runner from two-command builds with coverage, and the ``cmpl``
test passed from the build with the copied objects.

The lint steps ran before the formal jobs and used one core. On core 3,
Verilator's lint took 73.7 processor seconds, slang 2.1 and the synthesis
read 4.5. ``make ci`` now starts the formal jobs first, so on two cores the
proofs fill the second core during those 80 seconds, which saves about 40
seconds of the run. On more cores, where the protection check's bounded
proof ended last (six-core run above), the proof starts about 80 seconds
earlier and the run should end that much sooner. The mutants now run
before the wait for the formal jobs. ``make mutants`` with one job on
core 4 took 75.7 processor seconds (132 s of wall-clock time, 29 rows killed
and row 32 surviving as before), and it now overlaps the proofs whenever
they are the last step.

The protection check's bounded task spends its time in the assertion
queries of the last steps. With the kept engine on core 5 the task
reached the assertion query of step 9 after 26 processor seconds, which took
3.4 processor minutes. Step 10 took 3.8 and step 11 5.6 processor minutes,
and the assumption checks 7 to 10 seconds each. The task passed after 832
processor seconds (13.9 minutes) and 30 minutes of wall-clock time on the
shared core. The other engines ran on cores 4 and 5, one process each, and
were stopped early.

===================================  ==============================================
Engine                               Progress
===================================  ==============================================
``smtbmc bitwuzla`` (kept)           passed, 832 processor s
``smtbmc --nopresat bitwuzla``       step 10 at 4.5 processor minutes, as the kept
                                     engine beside it
``smtbmc --syn bitwuzla``            step 4 after 2 processor minutes
``smtbmc --stbv bitwuzla``           engine error in step 1, after 1 processor minute
``smtbmc boolector``                 step 1 after 2 processor minutes
``smtbmc yices``                     3 minutes of wall-clock time on the
                                     assumptions of step 9
``abc bmc3``                         still converting to an and-inverter graph
                                     after 7 minutes, at 5.4 GB
===================================  ==============================================

Leaving out the check of the assumptions gains only seconds, and every other
engine is slower at the early steps already, so the engine is unchanged.

The task needs 14 processor minutes, yet it ended 9 minutes after the tests
in the six-core run, most likely because it got a small share of a core
beside the compiler processes of the test step. ``make ci`` now runs the test step at
``nice -n 10``, so the formal jobs take the cores they need first and the
builds and runs fill the rest. The total work is the same, so the two-core
run gains nothing from it unless the proof would have ended last, and on
more cores the run should end with the tests. This was not measured in a
whole run.
``abc bmc3`` needs the memories mapped to flops, and the 4,096-entry read
table makes that model too large.

With the third round merged, ``.ci/run`` on a clean clone under ``taskset -c
0,1`` passed in 4,784 s (79.7 minutes), with a test step of 123.0 processor
minutes, against 5,854 s for the first round. The unit and checker builds
then took 17 to 175 processor seconds each and the two instrumented
top-level builds 774 (``tb``) and 1,049 (``tb_macros``). The revision that
lands after it, with the rebuilt scheduler release, the factored tests and
the error order checker, passed ``.ci/run`` on four cores (``taskset -c
2-5``) in 2,858 s with a test step of 126.2 processor minutes, beside layout
runs, and was not run on two cores.

With the port tests, the command, index and reserve tests and the reduced
build added (135 tests in Verilator, 57 runs in the simulator, and three
instrumented top-level builds), ``.ci/run`` of f97cf09 on a clean clone with
an empty HOME passed on eight cores in 1,822 s (30.4 minutes), beside
``make netlist``, with 191.8 processor minutes in builds and runs. The
revision after it, whose RTL and tests are those of f97cf09, passed
``.ci/run`` on a clean clone under ``taskset -c 0,1`` with an empty HOME in
3,548 s (59.1 minutes), with 101.6 processor minutes in builds and runs,
while other work ran on the remaining six cores.

``.ci/run`` of b2eec54 on a clean clone with an empty HOME passed on eight
cores in 1,142 s (19.0 minutes), beside ``make netlist``, with 107.6
processor minutes in builds and runs. ``.ci/run`` of d6f1e00, whose RTL and
tests are the same, passed under ``taskset -c 0,1`` in 3,706 s (61.8
minutes), while other work ran on the other six cores. Every test also ran
in the simulator alone on that revision: 138 passed and the three
small-message rate tests failed as listed.

``.ci/run`` of 0662c4b on a clean clone with an empty HOME passed on eight
cores in 1,937 s (32.3 minutes), with ``make netlist`` running beside it for
its first 15 minutes: 214 runs passed, 13 listed failures as listed, 145.2
processor minutes in builds and runs. ``.ci/run`` of 6f15ac2 under
``taskset -c 0,1``, with every other process held on the other six cores,
took 4,014 s (66.9 minutes) and failed only on the tests that the later
revisions mend or list (``ack_load_reduced``, ``small_msg_steady`` and
``small_msg_steady2``). That revision lacks ``forge_ack_busy`` and the
window's later fixes.

Protocol models
---------------

``make model`` runs the Murphi models in ``dv/model`` (outside CI). Their
configurations, what they leave out and the rules they settled are given in
the architecture notes, section Protocol models. Each
counterexample found while the models were written is covered by a test:

=====================================================  ==========================================
Counterexample                                         Test
=====================================================  ==========================================
PSN class decided after the protection check           top-level ``late_duplicate``, unit ``qp_ctx``
Read job runnable at acceptance                        top-level ``read_after_write``
No credit recovery                                     unit ``retx`` (ACK_REQ on expiry)
No timer while a Read is unanswered                    top-level ``fail_read_unanswered``, ``fail_resp_read``
No bypass of the write-back into a same-cycle read     unit ``qp_ctx`` (back-to-back packets)
No hold of a follower of the same QP                   unit ``qp_ctx`` (back-to-back packets)
Forged plain ACK merged with a true one                top-level ``forged_ack_after``, ``forged_ack_before``, ``forge_ack_busy``
Credit merged from a plain ACK behind ``una``          top-level ``forge_ack_busy``, unit ``retx`` (ACK ahead with an older credit)
=====================================================  ==========================================

The retry model was changed to the loss decision on time, with a receiver
that may send its GAP NACK at any moment while a hole waits. Its four
configurations found no counterexample.

The retry model also holds the retransmission tracker's intake queues: plain
ACKs merged before the window, and sent PSNs that reach the window after the
send, in runs, with a timer started by a run marking the whole run. An ACK is
held until the PSN it names is recorded. With forged plain ACKs, whose PSNs lie
outside ``[una, next]``, the model checks that the window's ``una`` and credit
after a merged ACK equal those that its ACKs would give one at a time.

Merging every plain ACK of a QP and generation failed this check. A forged
ACK ahead of ``next`` replaced a true ACK that it arrived behind, or had a
true ACK that arrived behind it discarded as stale, and the merged ACK was
then dropped whole, so ``una`` did not move. With merging limited to ACKs in
reach of the sender's high, the credit check still failed. A forged ACK one
behind the first PSN is in reach, and queued ahead of a true ACK it gave the
merged ACK its newer credit. A merge in which a later PSN brings its own
credit passes in ``retry_merge_forge`` and ``retry_merge_forge_recreate``, and
the two replaced rules are kept as the ``fault_merge_unreached`` and
``fault_merge_credit_max`` configurations, which must fail (the traces are in
the architecture notes). The design merges an ACK only when both its PSN
and its credit are at or after the entry's (interface specification, Tracker
event rate), so an ACK ahead with an older credit takes an entry of its own.
That rule gives the same outcome as the model's, because the PSN that the
merged ACK keeps always brings the credit that came with it.

The top-level test ``forge_ack_busy`` covers both counterexamples on 16 QPs,
with each pair of ACKs queued in both orders while the ACK queue is busy
enough to merge them:

- a plain ACK with a cumulative PSN ahead of ``next`` and a true plain ACK
  that moves ``una``, and
- a plain ACK with a cumulative PSN behind ``una``, in reach, and a newer
  credit than a true plain ACK that moves ``una``.

By the specification's rule under Reliability, ``una`` and the credit must end
as the true ACK alone sets them, and ``ACK_WINDOW`` must count the ACK ahead of
``next`` in both orders.
With both constants off, ``retry_base`` explores the same 835,708 states as
before.

The figures below are from one run of ``make model THREADS=2`` on this
revision's models, at one-minute load averages of 8 to 25 on the machine's
eight cores, with other jobs running. The time is the verifier's own, and
each configuration must stay under the limit of 300 s. It varies more than
twofold with the load (``retry_merge`` took 54 s alone at a load of 0.2). In
that run ``retry_merge_forge_recreate`` was cut off at 300 s, 6.1 million
states in, so the forge rule was made cheaper (two forged PSNs instead of
three, and its guard checked first for a plain ACK). The last two rows come
from runs after that change at loads of 15 to 20, and both fault
configurations then failed in 7 rules.

==========================  ===========  ============  ======
Configuration               States       Rules fired   Time
==========================  ===========  ============  ======
retry_base                  835,708      5,927,554     35 s
retry_credit                439,987      3,157,758     30 s
retry_recreate              3,229,954    24,373,256    141 s
retry_fail                  859,153      6,103,009     32 s
retry_merge                 2,245,532    18,335,222    80 s
retry_merge_credit          959,640      7,747,297     27 s
retry_merge_recreate        6,438,608    51,294,335    199 s
retry_merge_fail            2,301,933    18,855,638    76 s
pipe_base                   1,943,856    3,830,956     49 s
pipe_loss                   2,667,349    10,684,707    55 s
retry_merge_forge           2,245,532    19,076,296    82 s
retry_merge_forge_recreate  6,438,608    53,084,667    218 s
==========================  ===========  ============  ======

With reach checked, a forged ACK in the model either may not merge or leaves
the true ACK it meets as it was, so the forge configurations reach the same
states as those without forged ACKs. The two fault configurations reach their
failures through the same forge rule.

The pipeline model follows the RTL cycle by cycle, with its two modify
cycles, the one-cycle hold of a follower of the same QP and the forwarding
from write-back. Taking the hold out of the model gives a counterexample. With the hold
taken out of a copy of the arbiter, the ``qp_ctx`` unit test fails in both
simulators (the checker's forwarding assertion and 14,754 mismatches against
its model).

The pipeline model also carries the hole tick and NACKed flag of the loss
decision. It compares them with serial execution and checks that a hole is
NACKed at most once, never before its reorder time and at the first check
after it, in the ``pipe_loss`` configuration. Each of these checks failed on a
copy of the model with a fault planted (the faults are listed in the
architecture notes), and the committed model passes, so the design's rules
for the two fields gave no counterexample.

With the hole timer, a hole is probed once when it is old, and once more for
each further hole that ``c`` moves on to first. The pipeline model holds the
ACK generator's hole timer per QP, armed from each verdict with the ticks
left, and checks that the hole probes of a QP never outnumber the holes
started at its ``c`` and the commands taken while its timer was armed, and
that a waiting hole always has its timer armed. A timer due one tick early
and a hole probe whose verdict does not arm the timer again each gave a
counterexample on a copy of the model. The committed model passes, so the
rule gave no counterexample to turn into a test.

Module splits
-------------

The send window of the retransmission tracker and the path selector were each
over the limit of about 600 lines of logic, counted without blank and comment
lines, so both were split along their pipeline stages (see the Architecture
notes). The logic was moved unchanged, and we checked that the split changes
no behaviour:

- The equivalence checker proved the netlist of the split ``jsl_retx`` equal
  to the RTL before the split, at 8 QPs, 4 scoreboards and 64 timer slots,
  with registers free rather than paired by name.
- For ``jsl_path_sel`` at 4 QPs, where the probe and rate queues moved into
  modules of their own, the same check gave no answer: without the reset
  named it found no relation between the registers, and with the reset named
  it ran out of its 30 and 45 minute budgets on a shared machine. The path
  selector's split therefore rests on the tests below.
- The unit tests ``retx``, ``retx_init``, ``retx_props``, ``path_sel`` and
  ``path_sel_init`` wrote the same log in the simulator before and after the
  split.
- Mutant rows 1 and 26, which moved to ``jsl_path_sel_probe.sv``, and rows 6,
  9 and 12 of the timer wheel are killed before and after the split.
- The formal job ``retx``, whose expiry harness runs the split window, passes.

The completion window was later over the same limit once send opens took a
lane of their own, so the open lane moved to ``jsl_cmpl_open`` unchanged:

- The unit tests ``cmpl``, ``cmpl_init`` and ``cmpl_props`` wrote the same
  log before and after the split, in the simulator and in Verilator.
- The top-level tests ``write_single``, ``cqe_latency``,
  ``cqe_latency_storm`` and ``goodput`` wrote the same log in the simulator at
  seed 1, with the same figures.
- The formal job ``cmpl`` passes, and reaches its cover in the same step.
- Mutant row 16 stays on the window, because the replay budget did not move.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults, half in control logic,
drawn with ``shuf`` by ``dv/mutants/draw.py`` (seed 7 for the first 30 rows,
seed 8 for row 31 and seed 9 for row 32, each drawn for a row whose line was
rewritten). Every row is a deliberate test bug, applied by
``dv/mutants/run.py`` to a copy of the RTL and run against the test named in
the row, in the team's simulator. The runner elaborates the copy first, so a
mutant that does not compile is reported as such and never counted as
killed. ``make mutants`` runs the rows of units whose own tests pass, which
at this landing is every unit. In the first run three rows survived. Rows 1
and 12 are now killed by new unit tests (probe timing from reset, timer
traffic on QP 0). Row 23 exposed a QPN hash that cancelled its own low bits,
which was fixed, so its line is gone and row 31 replaced it. At this landing
the scheduler engine was rewritten, so row 4 left the table and row 32 (the
egress beat queue) was drawn. Rows whose lines only moved are followed by
their text. Row 16 (the completion window's replay budget) survived the
``cmpl`` unit test for one landing and is now killed by its case in which a
single CQ doorbell must release every retirement held by full CQs, as the
specification's completion rules require. Row 32 (the egress beat queue's
full check) survives the ``tx_build`` unit test, including its MAC stalls of
200 to 1,500 cycles with every source busy, and is the one row waived. The
beat queue proof shows why: the assembly never offers a beat to a full queue
and does not read ``push_ready``, so the mutant is equivalent. Every other row was killed in the last CI run,
rows 6, 9 and 12 in a run of their own after their unmutated baseline build
passed the runner's wall-clock limit beside seven other builds.
