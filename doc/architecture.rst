Architecture
============

Jaslo-RDMA is one clock domain (``clk``, 384 MHz, 2.604 ns) with one synchronous
active-low reset. There is no clock crossing. The block is split into eleven
units that talk through SystemVerilog interfaces. The top, ``jsl_top``, has flat
ports and only wires units together.

The design expects disorder. Packets of one queue pair (QP) are sprayed over up
to 32 paths, so they arrive in any order, and every packet carries enough to be
placed on its own (PSN, message number, offset, length and the QP generation).
Loss is repaired by selective repeat driven by SACK bitmaps, with a timeout as
the fallback.

Units
-----

==================  ==================  ===============================================  ==========================================
Unit                Module              Owns                                             Job
==================  ==================  ===============================================  ==========================================
parser              ``jsl_rx_parse``    RX buffer, 256 rows of 2,048 bits                frame checks, drop causes, descriptors
context pipeline    ``jsl_qp_ctx``      context RAM, 4,096 entries                       per-packet read-modify-write, every check
PSN tracker         ``jsl_rx_psn``      512 bitmaps of 256 bits and their free list      window, duplicates, cumulative point,
                                                                                         hole age and GAP NACK
placement           ``jsl_place``       MR table (16,384), read placement table (4,096)  protection check, AXI write bursts
completion          ``jsl_cmpl``        4,096 counters in 512 chunks, 256 CQs            byte accounting, in-order CQEs
ACK generator       ``jsl_ack_gen``     per-QP coalescing state, ACK and hole timer      ACK, NACK, SACK, ECN echo, hole probes
                                        FIFOs
scheduler           ``jsl_tx_sched``    ready queue, SMT (4,096), read jobs (512),       WQE fetch, segmentation, payload reads,
                                        TX buffer (64 slots of 4 KB)                     read responses, retransmissions
retransmission      ``jsl_retx``        send windows, 512 scoreboards, timer wheel       ACK processing, resends on NACK, timeouts
path selector       ``jsl_path_sel``    path masks, exclusions, strike counts            path per PSN, probes, rate hook
egress builder      ``jsl_tx_build``    peer table (1,024)                               arbitration, headers, CRC-32C
control             ``jsl_csr``         registers, QP state table, counters              APB, command engine, doorbells, interrupt
host port (x2)      ``jsl_axi_port``    64 write IDs, 32 read IDs                        AXI4 manager shared by four clients
==================  ==================  ===============================================  ==========================================

Shared definitions sit in ``rtl/common``: the package ``jsl_pkg`` (widths,
opcodes, drop causes, descriptor structs, host memory formats), the interfaces,
RAM wrappers (``jsl_ram_1rw``, ``jsl_ram_1r1w``), a flop FIFO, a register
slice and the CRC-32C engine. Every table size is a parameter of ``jsl_top``
with the full size as its default, so formal runs and layout can use reduced
sizes from one configuration.

Interfaces between units
------------------------

We use five interface shapes for all unit-to-unit traffic.

* ``jsl_stream_if``: valid and ready, for streams that can be held.
* ``jsl_event_if``: valid only. The sink takes an item every cycle.
* ``jsl_bcast_if``: the verdict broadcast of the context pipeline, one instance
  per sink. A sink raises ``hold`` while it has room for fewer than 16 more
  verdicts, and the pipeline stops issuing within 16 cycles.
* ``jsl_lookup_if``: fixed-latency request and response. The check port answers
  in 4 cycles, the path lookup in 2, the RX and TX buffer reads in 2.
* ``jsl_cmd_if``: a command from the command engine. Every unit takes every
  command and pulses ``done`` once all its effects are complete.

The host ports have their own client interfaces (``jsl_axi_wr_if``,
``jsl_axi_rd_if``). A client sends each request to port ``addr[STEER_BIT]``.

Receive path
------------

1. The parser takes one packet start per cycle, writes every frame into the RX
   buffer and checks it beat by beat. At the end of the frame it either drops
   it with exactly one cause or emits a descriptor. The CRC-32C result may come
   a few cycles after ``tlast``.
2. The context pipeline merges descriptors with internal operations (commands,
   ACK probes, message retires, read job returns, receive ring posts) and runs
   one operation per cycle through read, check, forward-merge, modify and
   write-back.
3. The modify stage decides every check of a packet before it commits anything.
   The order is fixed: QP number, state, generation, source address, then the
   PSN class. A duplicate is re-acknowledged and an out-of-window PSN dropped,
   and neither goes through another check. Only a new PSN continues through
   opcode and message range, the protection verdict, the receive ring, the
   bitmap pool, the message window and its counter chunk, and the read job
   records. The first failing check gives the drop cause.
4. Each operation leaves one verdict, which is broadcast to placement,
   completion, the ACK generator, retransmission, the path selector, the
   scheduler and the counters.
5. Placement reads the payload from the RX buffer, rotates it to the host
   alignment and writes bursts split at 4 KB and at 16 beats. Every burst
   carries its counter, QP and generation, and its write response returns the
   byte count to completion.

The RX buffer holds a frame until its verdict has passed and its last W beat has
been read. Placement releases rows in verdict order.

Verdict sinks
~~~~~~~~~~~~~

A sink that raises ``hold`` stops every verdict, so the context pipeline stops
with it. No sink may therefore wait, directly or through another queue, for an
operation that still has to pass the context pipeline. The table lists what
each sink waits for while it holds. We checked it by reading the RTL. The tests
``bcast_fill`` and ``bcast_fill_place_port`` run traffic to completion while
placement holds, and ``bcast_fill_cmpl``, ``bcast_fill_ack``,
``bcast_fill_retx`` and ``bcast_fill_path`` do the same for the other sinks
that can hold.

=================  ===========================  ==============================================================
sink               holds when                   the queue drains on
=================  ===========================  ==============================================================
placement          job queue of 32 near full,   RX buffer reads (fixed latency) and host write bursts. A burst
                   protection table sweep       waits for a write ID and for the write responses of the port
                                                its page is on, never for the other port. A lane issues at
                                                most 64 bursts whose byte counts the completion tracker has
                                                not taken, so placement also waits for the tracker's counter
                                                pipeline (next row). A burst holds its ID for the host
                                                latency, so at a small MTU, where each packet is one burst,
                                                the 56 payload IDs of a port bound placement.
completion         verdict queue of 32 near     its counter and window pipelines. The window waits only for
                   full, until the pools are    room in its retirement queue, which drains to CQE writes (host
                   swept                        write IDs), send retirements (the scheduler's wake queue,
                                                never held longer than a command's three issue cycles) and
                                                receive retirements to the context pipeline. These wait on the
                                                pipeline, but a window issues one only with one of eight
                                                credits that the retirement queue returns as the pipeline
                                                takes them, and a retirement without a credit waits in the
                                                wait queue as one held by a full CQ, so the window never stops
                                                for them. A full CQ holds only its own QP in the wait queue.
                                                Because of these credits, held receive CQE writes fill at most
                                                eight entries and never stop the window. Held CQE writes of
                                                send retirements do fill the retirement queue.
ACK generator      verdict queue of 32 near     the state pipeline. Only a NACK or an ECN echo at the head
                   full, QP table sweep         waits, for room in the output queue, which the egress builder
                                                empties ahead of every other packet at the MAC's pace. While
                                                ``CTRL.enable`` is clear such an item is dropped and counted.
                                                ACK and hole probes go to the pipeline from two timer queues
                                                with one entry per QP each, which never fill.
retransmission     ACK queue of 32 near full,   the tracker pipeline, which needs room in its resend, batch,
                   QP table sweep               ACK_REQ, loss event and timer link queues. These drain to the
                                                scheduler's retransmission intake (its packet queue, emptied by
                                                payload reads and the MAC), the completion window's
                                                acknowledgment input, the egress builder and the path selector.
                                                Read retirements and sent runs need only timer link room.
path selector      verdict queue of 32 near     its own pipeline. A probe reply waits for the probe queue to
                   full, QP table sweep         the egress builder, and a PROBE_REPLY behind commands and loss
                                                events, which never wait on the context pipeline.
scheduler          only until its read job      nothing: every verdict is taken in the cycle it arrives. The
(read jobs)        records are swept            runnable read job queue holds the whole record pool.
counters (csr)     never                        nothing
=================  ===========================  ==============================================================

The loops we looked for close through the context pipeline's own inputs: receive
retirements, read job returns, receive ring posts, commands and ACK probes. Each of
these is queued at its source, and none of the sinks above waits for such a queue to
drain.

Transmit path
-------------

1. Software posts WQEs in a per-QP send ring and writes a doorbell.
2. The scheduler keeps two FIFOs of ready QPs, one for QPs it queues again
   after a decision and one for woken QPs, with one in-queue bit per QP, so
   no RAM is searched. A QP is ready when it has runnable read jobs, or
   fetched WQEs and room: window room (``next - una < 256``) and message
   credit (``msn < credit + 8``).
3. A popped QP emits one packet with its PSN, path and TX buffer slot. The
   payload is read over AXI into the slot, and the packet is offered to the
   builder only when the slot holds all of it, so a frame never underruns.
   Packets of one QP leave in decision order, and a packet waits only for the
   packet before it on its own QP.
4. The builder arbitrates per packet (ACK and NACK, probes, ACK_REQ, then the
   scheduler's own order of retransmissions, read responses and new data),
   builds the headers, the IPv4 checksum and the CRC-32C, and streams the frame.
5. Retransmissions arrive as PSN ranges from the retransmission tracker. The
   scheduler finds the record that covers each PSN by comparing the QP's eight
   SMT records and its read jobs in parallel, reads the payload again and
   rebuilds the packet with its original PSN, MSN and offset.
6. Read responses use the responder's send PSN sequence but are outside its
   message window. A READ_REQ takes a read job record (pool of 512, at most 4
   per QP) before commit. The job becomes runnable when the READ_REQ retires in
   MSN order, so a Read never overtakes an earlier Write's data.
   The completion tracker drops the open receive messages of a QP that
   leaves RTS, so a READ_REQ accepted just before such a command never
   retires. The scheduler keeps the record of each receive MSN lane of every
   QP, and a restart returns every record of the QP that still waits for its
   retirement before the command is done. A retirement counts only for a
   waiting record of the same QP and lane.

Scheduler throughput
--------------------

We keep every decision slot for packets, so nothing that can be done beside
the pipeline goes through it.

* Doorbells, retirements and ACK updates are written into their own RAMs
  beside the pipeline and only wake the QP.
* A QP leaves the queues when its decision finds nothing to send. A QP with
  a WQE fetch out is brought back by the end of the fetch, and any other is
  marked parked, so that its next ACK or retirement brings it back. Events
  for a QP that is neither parked nor in the pipeline are dropped.
* An event that arrives while the QP is in the pipeline marks the operation,
  and the decision then queues the QP again instead of parking it.
* A QP that finds no free send chunk waits in an eight-entry queue of its own
  and is woken when the pool offers a chunk, one waiter per chunk.
* A QP restart waits in the scheduler until no WQE burst of the QP is out,
  and the QP requests and decides nothing meanwhile, so a fetched WQE always
  opens in the incarnation that fetched it. Retirements carry the generation
  of their CQE and are compared with the generation of the QP's last restart.
* Each QP may have two WQE bursts out. A burst takes the lowest free of 16
  tags and gives it back when its last WQE is opened. Its beats are stored by
  tag and beat in one RAM per host port. A tag that is taken while an earlier
  burst of the same QP is unread records that burst, found by comparing the
  16 tag owners, and waits until it has been read. A round-robin arbiter
  picks one beat per cycle among the tags whose next beat is in, and the pick
  is registered before the store is read. Messages of one QP therefore open
  in MSN order, and a slow burst holds back only its own QP. The serializer
  skips a half beat outside the burst in the same cycle.
* Packets leave the TX buffer in QP order, not build order
  (``jsl_tx_sched_release``, beside the packet unit). Each slot records
  the slot built before it on the same QP, found by comparing the 64 slot
  owners in parallel. A round-robin arbiter of prefix ORs picks a slot whose
  payload is in and whose predecessor has left. The pick is registered as a
  one-hot grant and its index. In the next cycle it clears its slot, frees
  its follower by an index compare, reads the failed flag and addresses the
  descriptor RAM, and the descriptor enters the output queue a cycle later.
  A follower can be picked in the cycle after its predecessor. A packet built
  in the cycle its predecessor is picked still links to it, and the
  registered pick frees it.

Each QP is held to its eight send records, which stay in use from the WQE
fetch until the message retires, so the rate with ten QPs depends on the
host and ACK latencies. The opening order of the WQE bursts matters most.
While bursts were opened in request order, one burst with a long host
latency held back every burst behind it, and in about one cycle in ten the
send pipeline found no QP with a loaded record. We also tried deciding the
fetches beside the send pipeline, from a queue of their own fed by
retirements, doorbells and the ends of fetches. That removed the decisions
that sent nothing but left the same cycles idle (0.853 to 0.891 packets per
cycle over seeds 1 to 6 in the simulator), so it was not kept.

Reliability
-----------

The receiver keeps a cumulative point ``c`` per QP and, once a gap opens, a
256-bit bitmap from the pool. PSNs are compared modulo 2^24. A packet with
``0 <= p - c < 256`` is new unless its bit is set. A packet behind ``c`` by 1 to
256 is a duplicate. Anything else is out of window. With the pool empty, a
packet that would open a gap is dropped with a resource NACK, and the QP takes
only ``p == c`` until a bitmap is free.

Loss is decided at the receiver, on time. The context pipeline counts 1 us
ticks from ``US_CYCLES``, and while a QP holds a bitmap it keeps, for the
oldest hole at ``c``, the tick at which a later PSN first overtook it and
whether the hole has been NACKed. The tick is taken again whenever ``c`` moves
on to a further hole. Once the reorder time R of the QP plus one tick has
passed, the next packet of the QP that reaches the PSN check, or a probe,
sends NACK GAP naming ``c``, once per hole.

Every verdict that leaves a hole waiting carries ``gap_wait`` and
``gap_left``, the ticks left until the hole is old. The PSN tracker works
``gap_left`` out in its first cycle beside the age compare. The ACK
generator keeps a hole timer per QP beside its ACK timer, with its own
armed flag in the ACK state RAM and its own queue of one entry per QP. The
entry holds the tick at which it is due, counted by the ACK generator's own
copy of the microsecond counter, which runs in step with the pipeline's
because both count ``US_CYCLES`` from the same reset. The entry comes round
every ``ACK_DELAY`` cycles and is pushed back until its tick has come, and
then leaves as one probe with ``hole`` set. Its verdict returns with
``hole_probe`` set, which disarms the timer, and arms it again if a hole
still waits. Pushing an entry back costs only the timer queue's cycles, so
a hole costs the context pipeline one probe, and one more for every further
hole that ``c`` moves on to before that probe.

The ACK generator's probes enter the context pipeline on one stream, the
``op_probe`` interface of ``jsl_top`` from ``u_ack_gen.probe`` to
``u_qp_ctx.op_probe`` (``ctx_op_t``, kind ``CTX_PROBE``). ACK timer probes
have ``hole`` clear and hole probes have it set. The checker
``jsl_ack_gen_chk`` keeps per QP the holes started (the verdicts with
``gap_start``), the QP commands taken while the hole timer was armed and the
QP_ATTR commands, less the hole probes sent, and asserts that no hole probe
is sent while that count is zero (``a_hole_probe_bound``).

The ACK state of a QP also holds its spare ACKs (8 bits, held at 255) and a
flag that every unacknowledged packet came after the ACK timer started. A
data packet that finds the timer armed and no packet unacknowledged sets the
flag, and an ACK or the timer's probe clears it. A probe that finds the flag
set and no spare ACK arms the timer again, so the next expiry answers. The
ACK timer is not armed for a QP without spare ACKs while the verdict at hand
has ``gap_wait`` set. An armed hole timer does not hold it back, so the first
verdict after a fill arms it. The verdict queue carries ``msg_open``, so the modify stage can tell
the first packet of a message, whose ACK is left to the retirement. The
checker counts per QP, in the order of the modify stage, the accepted data
packets and ACK_REQs, duplicates, NACKs, ECN echoes and ACK timer probes,
less the ACKs sent, and asserts that no ACK is sent while that count is zero
(``a_ack_allowance``). The count is kept across commands, because a command
overtakes the verdicts queued before it, and a retirement among them still
sends its ACK.

The sender keeps ``una``, ``next``, a retransmit cursor, a retry count and the
current timeout per QP. A SACK bitmap is merged into the QP's scoreboard. A gap
NACK is first taken as an ACK, and then resends the PSN it names once if that
PSN is outstanding, not SACKed, not refused and at or past the cursor, which
then moves past it. SACKs alone declare nothing lost. Each timer start records
how many PSNs are outstanding (the mark, kept as an offset from ``una``). A
timeout resends the PSNs below
the mark that are not SACKed, because only they have waited a whole timeout,
then doubles the timeout up to 1 ms and counts a retry. The eighth
consecutive timeout without progress moves the QP to ERROR.

The timer wheel has 1,024 slots of 1 us. Each QP has at most one entry, kept in
doubly linked slot lists, so a QP is moved in one step. The clock, the walk,
deadlines and linked slots are 11-bit slot numbers, and the wheel is indexed
by their low 10 bits. The extra bit tells a slot from the same slot a lap
later. A slot number is ahead of another when it lies 1 to 1,024 slots after
it, and behind it otherwise.

The wheel holds a QP at a slot no later than its deadline. Apart from
``armed`` and the deadline ``slot``, the window record keeps ``linked`` and
``link_slot``, the slot the QP was last linked at. Stage 2 pushes a link only
when the QP is armed and either not linked or its deadline comes before
``link_slot``. Both are counted from the slot after the current one, so a
linked slot that the clock has reached counts as late and is moved while its
expiry has not been taken. This order is exact while ``link_slot`` lies at
most 1,047 slots behind the clock (the 2,048 slot numbers less the 1,000
that a deadline can take ahead of the clock). A later deadline and a disarm push nothing. The compare uses
``link_slot - now``, ``slot - now`` and the timeout, which are all at hand in
stage 2, and adds nothing to stage 1.

The walk takes each entry off the wheel as it reports it, with the slot the
entry was linked for, read from the timer's own meta RAM. An expiry of the
linked slot clears ``linked`` and then does one of three things:

* The QP is armed and its deadline has been reached (it is not ahead of the
  clock). It times out as under the interface specification's Timeouts, and
  its restart links it again.
* The QP is armed with a deadline ahead of the clock. It is linked again at
  the deadline.
* The QP is disarmed. Nothing more is done.

An expiry of any other slot is stale and dropped. A QP is moved later only
at its linked slot, and then to a deadline set by a restart after the
previous such move. Of three successive expiries of a QP that do not time
out, the first and the last therefore lie more than a timeout apart. The
wheel costs each QP at most two links and two extra expiry operations in any
timeout period, and one of each while ACKs restart its timer steadily.

Every link targets a slot ahead of the clock, but it waits in the link
queue, and the clock can tick and the walk take that slot before the link
arrives. The timer therefore places a link at the front of the walk, which
takes it next, when its slot is being walked or is not ahead of the last
slot walked. Any other link lies at most 1,016 slots ahead of the walk
(1,000 ahead of the clock, which waits while the walk is 16 slots behind),
so the walk reaches every entry at the slot it was linked for and never a
lap early. The front rule is exact for a link that waits fewer than 1,024
slots in the link queue.

The bounds above hold at any lag of the walk. Lazy expiries add up to one
operation per busy QP and timeout period, which can slow the walk, and the
clock then waits for it, so timeouts end late and never early. A deadline
lies at most 1,000 slots ahead of the clock, so it is never taken as reached
early. Only an expiry that the window takes 1,024 or more slots after its
deadline (its results held for about a millisecond) finds the deadline ahead
again, and the QP is linked for the next lap and times out a lap late.

The path of a PSN is a fixed function of the PSN, a hash of the QPN and the QP's
usable path mask, so consecutive PSNs of a QP spread evenly over its paths and
no per-PSN path memory is needed. A retransmission uses the next usable path.
Losses and ECN echoes strike the path, and a path at the strike limit is
excluded until a probe on it is answered.

A loss is charged to the path of the PSN's first transmission. The selector
keeps the usable set before the last change and the PSN after the newest
first transmission looked up under it, so the boundary is exact. A third set is not kept, and a loss of a PSN sent before
two changes is reported on the rate hook but strikes nothing, which stops one
wrong strike from spreading to further paths. The scan drops the older set
once 256 PSNs have been sent since the change.

The new set takes effect for lookups presented in the cycle that writes it to
the state RAMs. The lookup RAM still returns the old word in that cycle, so
the new set is also held in a register, and a lookup of the same QP in the
write cycle picks from the register. The last lookup under the old set is
therefore at least one cycle before the write, and the epoch is built from
registered PSNs of first transmissions only, so no port reaches the state
RAM's write data. Resend lookups are not counted. The scan's check of 256
PSNs likewise counts first transmissions up to the cycle before its write.

The send window takes one operation per cycle, and an operation can carry
several events of one QP. Admission keeps two small counters. One counts the
ACKs and sent runs taken since the last expiry (0 to 2) and gives expiries
their turn, and an expiry is also taken whenever no ACK or run can be taken,
so expiries alone go back to back. The other is the balance of ACK
operations less sent packets, saturating at -16 and +16, which picks between
a waiting ACK and a waiting run. Both counters are flops, and the pick adds
one gate level after the readiness terms.

The balance alone does not keep the sent queue from running ahead of the
ACKs. An ACK at the head of its queue waits for the sent runs of its QP
queued before it, and then for the two cycles of its QP, and runs are taken
in those cycles. In the top-level testbench at reduced sizes, with 16 QPs and
a peer that ACKs every packet at once, ACKs took 40 % of the operations and
runs 60 %, the balance sat at -16 and the ACK queue at its hold, and the
receive buffer dropped frames. A flop ``sent_hold`` is therefore set while
the balance is at -16 and 4 or more ACKs are queued, and it holds the
scheduler's sent stream in front of the sent queue. The sender then slows to
the rate at which ACKs are taken.

An ECN echo, a SACK ACK or a NACK takes an operation of its own, so with
CE-marked packets the ACK operations outnumber the sent packets, the balance
rises, and the hold above never sets. The flop is therefore also set from
the ACK queue's fill, whatever the ACKs in it. From 10 queued ACKs a 2-bit
credit counts the ACK operations taken, and a first send passes only when
two have been taken since the last one. From 12 the stream is held. Every
term is masked in the cycle after any of the window's result queues lacked
room, because the resend queue drains through the scheduler, whose resends
wait in the same stream. The mask covers the other result queues too, so
while one of them is full the ACK queue can reach its verdict hold with the
stream open.
The credit is updated from the window's ACK pick and the stream's
handshake, and ``sent_hold`` still adds one gate to the stream's ready.

Two queues in front of the window merge events that wait:

* The sent queue ``jsl_retx_sentq`` holds 16 runs in flops. Each entry keeps
  the QP, generation, opcode and ``last`` of its first packet, its first PSN
  and MSN, the packet count and the PSN and MSN that a packet must have to
  merge. A merge compares only equalities against the open entry of the QP,
  and the incremented PSN and MSN are computed once at the input. The queue
  drops resends, because the window changes nothing for them. It never merges
  into its head entry, so its ready does not wait for the window's take.
* The ACK queue ``jsl_retx_ackq`` holds 32 ACKs in flops behind an input
  register, so its search of the QPN and generation starts from a flop. The
  reach table ``jsl_retx_reach`` in front of it keeps 16 recently sent QPs in
  flops, each with its generation and the PSN after its last first send. The
  table is written from registers of the sent stream and of the commands, so
  its write decode starts from flops too, and the cycle of lag only lowers
  ``high``. The staged ACK is compared with every table entry at once, each
  entry with its own 24-bit distance, so the lookup runs beside the queue's
  search and the two meet in the merge decision. A plain ACK in reach merges
  into the open entry of its QP and generation when its PSN and credit are
  both at or after the entry's, and is counted in the entry as stale when its
  PSN is before. Any other ACK of the QP closes the open entry. Each entry also keeps
  a 16-bit record of the sent queue's entries of its QP that were queued
  before it, which the window's admission reads at the head.

The window works a run out in closed form instead of looping over its
packets. With ``d`` the distance of the first PSN from ``una``, the span is
constant up to the first packet that extends it, and from that packet on
every packet extends while it lies inside the 256-PSN window, so packet
``i`` extends exactly when ``next - una <= d + i <= 255``. The first packet
that opens a message is ``i = top - m`` (``m`` the first MSN), and the
packets after it open while fewer than 8 messages are open. A run of at most
8 packets writes each of the 8 message slots at most once, so stage 1 gives
stage 2 a per-slot mask of opens and marks and the PSN each marked slot
records, and stage 2 only selects. Because ``next - una`` is at most 256 and
``top - head`` at most 8, the distances are reduced to short signed values
after the one 24-bit subtraction of each, and the run adds no long carry
chain to stage 1. The timer decision is the one of a single sent packet
taken on the state after the run, with the span after the run as its mark.

Both units are split along their pipeline stages in the RTL. The send window
``jsl_retx_win`` keeps the admission, the pipeline registers and the window
and message RAMs, and its two stages are modules of their own:
``jsl_retx_win_stage1`` does the sequence arithmetic on the RAM outputs, and
``jsl_retx_win_stage2`` applies the operation and decides the timer. The path
selector keeps its QP pipeline and lookup, and places the probe timer, the
queue of probe verdicts and the probe packet queue in ``jsl_path_sel_probe``
and the rate hook queue with its drop count in ``jsl_path_sel_rate``.

Message completion
------------------

Each QP has a receive and a send message window of at most 8 messages, each
backed by one chunk of 8 counters while messages are open. Message ``m`` uses
counter ``chunk * 8 + m mod 8``. A send allocation may not take the free list
below the receive reserve (register ``RX_RESERVE``). A QP direction that is
refused a chunk joins a waiter queue of its direction in the completion
tracker, and freed chunks are held for the queue heads. The context pipeline
refuses the receive side with a resource NACK and reports the QP, and while
the pool is short a receive chunk holder keeps its advertised credit, so its
window empties and the chunk comes back.

A restart of a QP (QP_CREATE, QP_DESTROY, QP_MODIFY to RESET) takes it out of
both waiter queues, and a move to ERROR out of the receive queue. A grant held
for it passes to the next waiter at once, and a queued place is marked stale
in a bit per QP and direction and skipped when it reaches the head, so no
queue is searched.

* Receive side: the first accepted packet of a message opens its counter, and
  write responses add bytes. A message is done when its bytes equal its length,
  or at acceptance for zero length and READ_REQ.
* Send side: WRITE, WRITE_IMM and SEND are done when their last PSN is
  acknowledged. A Read is done when its READ_RESP bytes equal its length and
  its READ_REQ PSN is acknowledged.
* Completions post in MSN order per QP and direction. A retire advances the
  window head, moves the MSN credit and, for a READ_REQ, makes its read job
  runnable.
* A CQE is a 32-byte write to the CQ ring. Each host port keeps write IDs for
  CQEs, and never has more than one payload burst of at most 16 beats committed
  ahead of a waiting CQE.
* A flushing command stops the send retirements of its QP as soon as the
  tracker takes it. Its flush event reaches the windows only after placement
  reports every earlier write answered, and then retires every open send
  message with FLUSH or its own error status. While the send window flushes
  it also takes opens of the previous generation, from WQE fetches that were
  outstanding when the command passed.
* QP_DESTROY flushes the send window with a flag that keeps every
  retirement from writing a CQE. Its open messages still retire to the
  scheduler, which frees their records and chunk then. QP_MODIFY to RESET
  clears the window instead, because the scheduler frees them at the command
  itself.
* The window takes two events per cycle on two lanes. Send opens have a lane
  of their own, and every other event (commands, receive opens, byte counts,
  acknowledgments, rechecks and replays) takes the main lane, which alone
  retires. A send open writes its slot's fields and an open toggle into a
  per-QP open table, which the main lane reads beside the window and never
  writes. The main lane closes a slot by flipping its own toggle, so a slot
  is open while the two toggles differ, and for send windows it stores only
  the bits that its own events change. The open lane checks the generation
  and state from a copy that the main lane writes. An open that reaches a
  flushing window queues a recheck, because only the main lane retires.
  A command is never issued beside an open, and an acknowledgment is never
  issued beside an open of its own QP or ahead of a waiting open.
  In the RTL the open lane is a module of its own, ``jsl_cmpl_open``, which
  holds the open table, the state copy and the recheck queue of late opens.
  The window ``jsl_cmpl_win`` keeps the main lane and its arbitration.
* The main lane takes one event per cycle. A retirement whose
  successor is ready queues a recheck of its QP and direction. A recheck
  after a retirement without a CQE goes ahead of new events, because the
  successor's latency count has already started. A recheck after a CQE goes
  behind counter events, acknowledgments and replays, and takes every third
  slot it competes for, because the successor's count starts at that CQE's
  write.

State ownership
---------------

Every per-QP field has one writer. Other units learn it from events.

=======================================================  ======================  ==========================================
State                                                    Writer                  Readers, by event
=======================================================  ======================  ==========================================
QP state, generation, configuration                      command engine          every unit, by command
``c``, bitmap handle, window head copy, credit, read     context pipeline        ACK generator, by verdict
job count
counters, window heads                                   completion              context pipeline (retire), scheduler
``una``, cursor, retries, timeout, scoreboard, credit    retransmission          scheduler (``ackinfo``, retransmit queue)
``next``, send MSN, SMT, read job records                scheduler               retransmission (sent events)
path masks, exclusions, strikes                          path selector           scheduler (lookup)
=======================================================  ======================  ==========================================

Hardware error order
~~~~~~~~~~~~~~~~~~~~

Each source raises the error events of one QP in generation order. An event
of an old incarnation therefore never arrives behind a waiting event of the
live one, and the error queue's generation comparison only discards events
that the check at run time would drop anyway. We found this by reading every
source, as follows.

* The context pipeline and the retransmission tracker raise their events
  from one pipeline stage, with the generation that their own QP table holds
  at that stage. Commands pass the same pipeline as operations, so the
  generation of their events never steps back.
* The scheduler raises failed WQE fetches and failed payload reads. It takes
  a restart only with no burst of the QP out, and the restart marks every
  queued packet of the QP, so a failed packet of the old incarnation is
  dropped without an event. A move to ERROR halts the QP's packets within a
  few cycles. A burst fetched before the move can still fail after it, with
  the old generation, but the restart that follows waits for that burst, so
  its event comes before any event of the next incarnation. Bursts fetched
  in ERROR raise nothing.
* The completion tracker raises a placement write error when the write's
  byte count reaches an open counter of the same QP and generation.
  Placement reports a flushing command done once every earlier write is
  answered, but the byte counts may still wait in its two per-port queues,
  which the counter stage serves after verdicts and send opens. An old count
  can follow a count of the restarted QP only if the counter stage takes no
  byte count from the end of the flush until a write of the restarted QP is
  answered, a span that holds a RESET, an RTR, an RTS and a host write. This
  rests on those rates and is not proved.

An event of an old generation can still arrive between the engine's table
write for a command and the source taking that command, before the source
can raise an event of the new generation. The comparison stays in the error
queue as a guard.

Pools
-----

========================  ========================  ==============================================
Pool                      Size                      When empty
========================  ========================  ==============================================
receive bitmaps           512 x 256 bits            gap-opening packet dropped, resource NACK
counter chunks            512 x 8, receive reserve  resource NACK (receive) or hold, the QP waits
sender scoreboards        512 x 256 bits            recovery falls to the timeout, counted
read job records          512, at most 4 per QP     READ_REQ dropped with a resource NACK
TX buffer slots           64 x 4 KB                 the scheduler waits
AXI IDs                   32 reads, 64 writes       the client waits
========================  ========================  ==============================================

Budgets
-------

======================  ============================================
Quantity                Figure
======================  ============================================
clock period            2.604 ns
MAC stream              256 bytes per beat, 786 Gb/s
400 Gb/s line           130 bytes per cycle, a 4 KB packet per 32.5 cycles
4 KB frame (IPv6)       17 beats, 96.7 % payload on the wire
AXI manager             128 bytes per beat, 393 Gb/s
host latency            1 us, 384 cycles, 50 KB in flight at 400 Gb/s
CQE latency             48 cycles
timeouts                4 us to 1 ms at 1 us, 7 retries
receive window          256 PSNs
======================  ============================================

Timing
------

The whole design is timed at the slow corner (SS) of the ASAP7 RVT cells
against ``syn/jsl_top.sdc``, which gives every port a third of the period and
50 ps of clock uncertainty. ``syn/jsl_top_synth.sdc`` adds a fan-out limit of
32, so that synthesis builds buffer trees for RAM addresses and wide enables,
and leaves the reset net untimed until the router has built its tree.
``make synth`` writes the summary (see the Tools notes).

RAM wrappers of more than 4,096 bits are built from the platform's macros
when ``JSL_RAM_MACROS`` is defined. ``jsl_ram_1r1w`` takes the two-port
register files (128 x 64, 64 x 64 and 32 x 46). An array of 32 bits or less is
folded, so that one tile row holds 2, 4 or 8 of its words. A write sets only
its own word through the tile's bit mask, and the word of the last read is
selected after the tile. A byte lane of the TX buffer (1,024 x 8) therefore
takes one tile instead of eight, and the buffer takes 512 tiles instead of
4,096. ``jsl_ram_1rw`` takes the single-port RAMs (2048 x 39, 256 x 256,
256 x 128, 256 x 64 and 512 x 8), choosing the shape that needs the fewest
tiles and, of those, the least area.

An array goes on one port where its reads and writes can be kept apart:

* The MR table (16,384 x 150, 32 tiles of 2048 x 39 instead of 384 register
  files). An ``MR_WRITE`` taken at placement's command port waits in a
  register. The context pipeline gives the command a slot without a packet,
  and at stage 1 it sends that slot to the protection check as a request of
  kind ``CHK_MR_WRITE``. That request reads no table, so the port is free in
  its read cycle, and the entry is written there. Checks ahead of the slot
  read the old entry and checks behind it the new one, with no forwarding.
  The request is answered like any other, and the pipeline ignores the
  answer because the slot holds no operation. The sweep after reset pauses
  for a read, but no read comes while it runs, because placement holds the
  pipeline until it is done.

  The slot leaves no verdict, so placement cannot close the command's epoch
  (the writes it waits for before it reports done) at a verdict, as it does
  for a draining QP command. It closes it six cycles after the slot's check
  request instead, the cycle in which the slot's verdict would appear. That
  delay (``SLOT_TO_VERDICT``) follows the depth of the context pipeline and
  must change with it. ``a_mr_close_empty`` asserts that no verdict comes in
  that cycle, which fails under traffic if the two disagree.
* The builder's peer table (1,024 x 195, 4 tiles of 256 x 256 instead of 32).
  The arbiter issues no packet in a cycle in which a ``PEER_WRITE`` command is
  presented, and none during the sweep.
* The context pipeline's configuration and reorder tables (4,096 x 178 and
  4,096 x 8, 10 and 2 tiles of 2048 x 39 instead of 96 and 4). They are
  written by the reset sweep, when the arbiter grants nothing, and by a QP
  command in the cycle it is granted, which is that command's own read slot.
  The command's verdict takes its configuration from the command register, and
  no command uses the reorder time. The command writes the entry its own
  operation reads, so the RAM address takes the write side only in the sweep
  and the arbiter's grant does not select it.
* The context pipeline's peer table (1,024 x 130, 4 tiles of 256 x 256 instead
  of 24). It is read in stage 1. A ``PEER_WRITE`` is written one cycle after
  its grant, when stage 1 is empty because the command does not enter the
  pipeline, so operations ahead of it read the old entry and those behind it
  the new one, as before.
* RAM-backed FIFOs whose halves are each over 4,096 bits. ``jsl_ram_fifo``
  keeps the even and odd entries in two single-port banks. A push always
  writes, and a read of the bank being written waits one cycle, after which
  the pointers sit in opposite banks while both move every cycle. The output
  stage of four words hides the wait. The banked queues are:

  ====================================  ==============  =======  ======
  queue                                 depth x width    before   after
  ====================================  ==============  =======  ======
  ACK generator timer queue             4,096 x 37           32       2
  hardware error order, four sources    4,096 x 12           32       8
  RX descriptor queue                   256 x 830            26       8
  chunk waiter queues, two              4,096 x 12           16       4
  completion window wait queue          8,192 x 13           16       4
  scheduler ready queues, two           4,096 x 12           16       4
  ACK generator verdict queue           32 x 413              9       4
  completion counter verdict queue      32 x 299              7       4
  read job run queue                    512 x 61              4       2
  ====================================  ==============  =======  ======

  The ACK generator's hole timer queue (4,096 x 53) is banked the same way.
  It has not been synthesized yet, so its macro count is not in the table.

The checkers assert the port rules of the context pipeline's tables
(``a_table_port``, ``a_peer_port``) and of the banked queues
(``a_bank_port``).

Every other table needs a read and a write in the same cycle, so it stays on
register files:

* Read-modify-write pipelines, which read the entry of one operation while
  they write back that of an earlier one in every cycle: the scheduler's QP
  state, ACK state and retirement table, the path selector's QP state and
  last PSN, the context pipeline's dynamic state and message windows, the
  PSN tracker's bitmaps, the retransmission tracker's window, message rows and
  scoreboards, the timer wheel's links, the completion tracker's windows and
  counters, and the ACK generator's state.
* Tables that one stream writes while another reads, where neither can wait:
  the TX and RX buffers, the WQE fetch store, the scheduler's WQE and PSN
  lanes, the packet unit's WQE table and descriptor slots, the path lookup
  table (written back by the path pipeline, read by every packet), the read
  placement table, the SQ producer indexes (doorbells are written beside the
  decision pipeline), the read job records, the completion records and CQ
  bases, and the hardware error records, generation copies and command table,
  whose events are never dropped.
* Queues too small to bank, whose halves hold 4,096 bits or less (the pool
  lists of 512 x 9, the bitmap free ring), and the builder's beat queue
  (32 x 2,069), which has its own proof.

Paths that were cut for the clock:

* The PSN tracker computes the distance of a QP's open NACK in its second
  cycle from registered copies, because the cumulative point reaches the first
  cycle late through the context pipeline's forwarding.
* The bitmap free list decides its refill read without the pop of the same
  cycle, which is known only at the commit. The output still never runs dry
  while the ring holds an index (assertion ``a_free_never_dry``).
* The ACK generator registers a timer entry before it enters the timer queue.
  The deadline is taken in the cycle of the arm, so a timer ACK with
  ``ACK_DELAY`` of 0 or 1 leaves one cycle later than before and never early.
* The retransmit queue registers its run length before the counter adders.
* The completion window works out the room of every CQ from its own indexes
  ahead of the modify stage, so a retirement selects one bit by its CQ
  instead of two 16-bit indexes and a subtract behind the window read. The
  bit is looked up both by the window's CQ and by the command's, and the
  command picks one. The slot select takes the head as read, because an
  event that clears the head also leaves nothing open.
* The completion window registers the push into its wait queue, whose bank
  select the retirement decision reached too late. A held retirement is
  therefore replayed one cycle later, and the replay budget counts the
  register as a third stage. The ``CQ_FULL`` count event is registered too.

* The RAM-backed FIFO works out its RAM fill count both for a push and for
  none, and the push picks one at the end, because a late push also decides
  whether a banked read waits. Synthesized alone at full size, the hardware
  error queue (``jsl_csr_err``) has its latest path from the arrival register
  through the waiting set and the push to the bank address, 6.6 ps inside the
  clock before repair and 175 ps in synthesis's estimate of the layout.
* The scheduler's QP-order release picks from registers through one index
  compare and a log-depth arbiter, and the failed flag and the descriptor RAM
  are read from the registered index a cycle later. Before, the pick was a
  priority chain over the 64 slots and also drove the RAM address and a
  64-way mux in its own cycle. The figures are in the Known issues document.

Protocol models
---------------

Two Murphi models sit in ``dv/model`` and run with ``make model`` (rumur, C
compiled with ``-O2 -mcx16``). Each configuration must finish within five
minutes, so the models are kept at the smallest sizes at which requests
collide. The verifier's thread count is fixed when rumur generates it, from
``THREADS`` (the number of cores unless given). States are kept unpacked,
which cut ``retry_recreate`` from 224 s to 80 s at a load average of about 14.

``jsl_retry.m`` has two endpoints over a channel that loses and reorders up to
three packets, with a PSN space of 8 so that PSNs wrap. Endpoint 0 posts a
two-packet Write and then a Read of the same buffer. Endpoint 1 answers the Read
from its own send sequence. Timeouts may fire at any time while armed, and a
receiver may send its GAP NACK for the hole at ``c`` at any time while the
hole is held and not yet NACKed, so premature timeouts, NACKs for packets
that are only late, and late duplicates are covered. The model has no clock,
so it checks that a NACK sent too early is harmless, not that the reorder
time prevents it (the pipeline model checks that). It checks that no PSN is
accepted twice, that the PSN class from the wire matches the true packet, that
a read job never runs ahead of an earlier Write, that no completion is posted
for data the peer has not placed, and that no state is stuck (rumur's deadlock
check, with an idle rule only when every message has completed or its QP is in
ERROR).

Two constants add the retransmission tracker's intake queues. With ``MERGE``
set, two plain ACKs in the channel to the same endpoint and of one
generation (no GAP NACK and no SACK bit) can be replaced by their merge at
any time. Either of the two can act as the queued ACK, so both orders of
arrival at the ACK queue are covered. Only ACKs in reach merge. An ACK is in
reach when its generation is the endpoint's own and its PSN lies at most
``WIN`` below the endpoint's high, which in the model is the PSN after the
last one sent, because every sent PSN enters the sent queue at once. The
queued ACK takes the later one's PSN when that PSN is at or after its own
within half the PSN space, and otherwise the later ACK is discarded as
stale. A later PSN brings its own credit, and an equal PSN the newer of the
two credits. Because the channel reorders freely, a merged ACK that moves
ahead of a NACK queued between the two is covered as well.

The model merges more often than the design. It does not close the open
entry when an ACK out of reach or one that is not plain arrives. Both ACKs
are checked for reach when the later one arrives, so the model leaves out an
entry that falls more than the window behind high while it waits and then
takes another ACK.

With ``LATE`` set, a packet leaves the sender at once but enters the
window's ``next`` only by a later rule, which records one or more sent PSNs
in order. The sender keeps its own count of the PSNs it has sent and limits
them to the window. A run that finds nothing outstanding starts the timer
with its mark past the last PSN of the run. An ACK, merged or not, is not
taken while it names a PSN that is sent but not yet recorded, as the intake
holds it behind the sent entries of its QP. A sent event held upstream of a
full sent queue is left out. An ACK that overtakes one is dropped at the
window, which has the same effect as a loss, and the channel covers losses.
The model records any run of consecutive PSNs, not only the runs that the
sent queue would merge, because in the model the window treats every run
alike, whatever its packets (with the model's messages the sent queue would
merge none).

With ``FORGE`` set, a plain ACK whose PSN no incarnation of the peer sends
(ahead of every ``next``, or one behind the first PSN) and whose credit is
``NMSG`` can meet a plain ACK of the same endpoint at the intake, queued
ahead of it or arriving behind it. Such an ACK alone is dropped at the
window and changes nothing, so the model forges one only where it merges.
Each endpoint keeps as ghost values the ``una`` and credit it would have if
every ACK had been taken one at a time. Each ACK in the channel carries the
highest ``c`` of the true ACKs merged into it and the credit sent with that
``c``. A true ACK never carries less credit than one with a lower ``c``, and
the hold above puts every PSN of a merge at or below ``next`` when the window
takes it. One ACK at a time would therefore leave ``una`` at that ``c`` if it
lies in ``[una, next]``, and the credit at its credit. Two invariants check
that the window's ``una`` and credit equal the ghost values.

The model does not count ``ACK_WINDOW``. A merge counts it differently from
one ACK at a time by the specification's own rule (an older ACK taken with a
later one is not counted), and a count in every state would cost more than
the check is worth. A forged PSN between ``next`` and high is not modelled,
because once its records are in, the window cannot tell it from a true ACK,
merged or not.

Two rules that the design had before are kept as configurations that must
fail, and ``make model`` fails if either passes.

=======================  ============================================  ============
Configuration            Rule replaced                                 Rules to the
                                                                       failure
=======================  ============================================  ============
fault_merge_unreached    every plain ACK of the generation merges      7
                         (``REACH`` false)
fault_merge_credit_max   a merge keeps the newer credit whatever the   7
                         PSNs (``CREDIT_MAX`` true)
=======================  ============================================  ============

In ``fault_merge_unreached``, endpoint 0 sends its first PSN (6), records it
and gets the true ACK naming 7. A forged ACK naming 3, five ahead of 6, is
queued ahead of it, and the true ACK is discarded as stale. The window drops
the merged ACK, so ``una`` stays at 6, where one ACK at a time moves it to 7.
A copy of the model in which a stale ACK merges with nothing found the other
order in 9 rules: endpoint 0 sends and records 6 and 7, the true ACK naming 0
is queued, and the forged ACK naming 3 arrives behind it and replaces it.

In ``fault_merge_credit_max``, the forged ACK names 5, one behind the first
PSN, and carries a credit of 2. It is in reach and is queued ahead of the
true ACK naming 7 with a credit of 0. The entry takes the PSN 7 and keeps
the newer credit, 2, and the window moves ``una`` to 7 and the credit to 2,
where one ACK at a time leaves the credit at 0. A merge that keeps the newer
credit of the two has this fault whether or not reach is checked, because an
ACK behind ``una`` can be in reach. The design's ACK queue merges only an ACK
whose PSN and credit are both at or after the entry's, so here the true ACK
takes an entry of its own.

The base sizes are enough for a merge, a run, a loss and a timeout to meet.
Before ACKs were held for their records, a copy of the model with a flag for
each of these reached, in 13 rules, a state in which a merged ACK had been
dropped ahead of the record of its PSNs and a run of two, a timeout and a
loss had followed. That check was not repeated with the hold.

``jsl_pipe.m`` runs the receive context pipeline cycle by cycle as it is
built: the read, the stages before the modify stage, the two modify cycles
and write-back, with one bitmap in the pool, a PSN space of 4 and four
operations (packets, retires, ACK timer probes, hole probes and a generation
command).
The first modify cycle takes the write-back value of its QP and makes the
checks. The second commits from that view and gets no forwarding, so the
arbiter holds an operation of the QP that entered the pipeline in the
previous cycle. A released bitmap is pushed to the free list in write-back
and can be popped from the next cycle on. At each commit the model checks
that the context, the bitmap, the verdict and the GAP NACK equal those of
serial execution.

The context carries the hole tick and NACKed flag of the loss decision. The
model keeps the tick as an age, which every microsecond tick moves on and
which stops one past R + 1, because the design only compares the age with
R + 1 (R is 1 in the model). A tick may come at any clock edge. As in the PSN
tracker, the age is read in the first modify cycle, and a gap that opens or a
``c`` that moves on to a further hole takes the tick of that cycle. A new PSN
may also be refused by a later check, which gives its own NACK and leaves the
hole to the next packet.

The model also holds the ACK generator's hole timer of each QP. At each
commit the verdict arms it, if it is not armed and a hole waits, with the
ticks left as the PSN tracker reads them in the first modify cycle, and the
commit of a hole probe disarms it first. The timer counts its ticks down from
the commit, which is the earliest moment the ACK generator can take the
verdict, and a hole probe of the QP can be issued at any time once the count
is zero and no other hole probe of the QP is in the pipeline. ACK timer
probes can be issued at any time.

Beside serial execution, the model keeps for each QP, in commit order, what
the Jaslo-RDMA interface specification promises in its section Loss
decision: whether the current hole has had its GAP NACK, and the age of the
specification's tick, which is taken when the gap opens or ``c`` moves on to a
further hole and is cleared with the bitmap and by a command. These are kept
apart from the context's own fields. The model checks that

* no hole is NACKed twice,
* no hole is NACKed before R + 1 ticks have passed since its tick,
* a hole that is old and not NACKed is NACKed by the next probe or by the
  next packet of its QP that reaches the PSN check and carries no other NACK,
* the hole probes of a QP never outnumber the holes started at its ``c`` and
  the commands taken while its hole timer was armed,
* a hole that waits has its hole timer armed,
* the NACKed flag is set only while the QP holds a bitmap.

Each of these checks, and the serial comparison of the new fields, was seen
to fail on a copy of the model with one fault planted, in the ``pipe_loss``
configuration. The committed model has none of them.

================================================================  ======================================
Fault in the copy                                                 Check that fails
================================================================  ======================================
write-back forwards the context but not the hole's tick and flag  context differs from serial execution
the pipeline takes a new hole's tick in the second modify cycle   context differs from serial execution
a probe reads the age in the second modify cycle                  GAP NACK differs from serial execution
a NACK leaves the flag clear                                      hole NACKed twice
a hole is old after R ticks                                       hole NACKed before the reorder time
the tick is not taken again when ``c`` moves on                   hole NACKed before the reorder time
the flag is not cleared when ``c`` moves on                       old hole not NACKed at its check
a duplicate does not look at the hole                             old hole not NACKed at its check
a command leaves the flag set                                     NACKed flag only with a bitmap
the hole timer is due one tick early                              hole probed more than once
the verdict of a hole probe does not arm the timer again          a waiting hole has its timer armed
================================================================  ======================================

With the one-cycle hold taken out (``HOLD`` false), ``pipe_base`` finds a
context that differs from serial execution, because a follower in the first
modify cycle misses the commit of the operation just ahead of it.

The state counts and times of the configurations below are given in the
Verification notes, section Protocol models.

==========================  ================================================
Configuration               What it adds
==========================  ================================================
retry_base                  message window 2
retry_credit                message window 1, so credit recovery is needed
retry_recreate              both QPs destroyed and created with old
                            packets in flight
retry_fail                  the responder fails after accepting a Read
retry_merge                 ACK merge and late sent records on retry_base
retry_merge_credit          the same on retry_credit
retry_merge_recreate        the same on retry_recreate
retry_merge_fail            the same on retry_fail
retry_merge_forge           forged ACKs on retry_merge
retry_merge_forge_recreate  forged ACKs on retry_merge_recreate
pipe_base                   two QPs, a window of 2, no ticks, probes or
                            refused PSNs, so the hole fields stay clear
pipe_loss                   one QP, a window of 3 so that ``c`` can move on
                            to a further hole, ticks, ACK timer and hole
                            timer probes and refused PSNs, no retires
==========================  ================================================

``pipe_loss`` keeps one QP so that it ends within the limit. Forwarding
between QPs is left to ``pipe_base``, because the hole fields travel with the
rest of the context. With two QPs, an earlier form of this configuration with
only two stages before the first modify cycle passed 2.8 million states with
2 million still queued when it was stopped.

Left out of the models:

* Reads in both directions at once, and more than one message per direction
  at endpoint 1. With both endpoints posting, the state count passed 65
  million without finishing.
* Per-path behaviour. The channel reorders freely, which covers any path mix.
* Counter chunks, CQ rings and the receive ring.
* Real time in the retry model. A timeout can fire whenever its timer is
  armed. The pipeline model counts ticks only as ages against R + 1, so a
  16-bit tick that wraps is not modelled.
* The merge conditions and depth of the sent queue and the depth of the ACK
  queue. Any run of sent PSNs can be recorded, and any two plain ACKs in the
  channel can merge.
* Counters and ECN echoes. The ``ACK_WINDOW`` count of a stale ACK is
  therefore not checked.

Rules that the models settled:

* The PSN class is decided before the protection and receive-ring checks. With
  the order reversed, a late duplicate READ_RESP after the Read completed is
  refused as unexpected (counterexample kept as a top-level test).
* A requester whose Read is acknowledged but not answered keeps its timer
  armed and sends ACK_REQ, and an unanswered ACK_REQ counts as a retry. Without
  this, a responder that fails after accepting the Read leaves the requester
  stuck forever (counterexample in ``retry_fail``).
* Credit recovery: with work, no credit and nothing unacknowledged, the timer
  stays armed and its expiry sends ACK_REQ. Without it the model deadlocks.
* A read job becomes runnable only when its READ_REQ retires in MSN order.
  Making it runnable at acceptance lets the Read run ahead of the Write when the
  message window is 2.
* In the pipeline, write-back forwards its result to every stage up to the
  first modify cycle, and into a read issued in the same cycle, because the
  RAM returns the old word then. An operation of the QP that entered the
  pipeline in the previous cycle waits one cycle, because the second modify
  cycle has no forwarding. Without the hold the model finds a context that
  differs from serial execution.
* A timer started by a run of sent PSNs may record the whole run as
  outstanding in its mark. The first timeout after the run then resends all
  of it, and the ``retry_merge`` configurations found no counterexample.
* An ACK that reaches the window before the record of its PSNs is dropped as
  beyond ``next``. In the model, merged into an earlier plain ACK, it takes
  that ACK's progress with it, which costs no more than a lost ACK that a
  timeout repairs, and no completion comes early. The design merges only
  ACKs in reach of the PSNs its sent queue has taken, so such an ACK is
  dropped alone.
