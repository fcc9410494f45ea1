Jaslo-RDMA interface specification
==================================

Jaslo-RDMA is a reliable RDMA transport for one 400 Gb/s Ethernet port. It is
the requester and the responder for RDMA Write, Write with immediate, Send and
Read on 4,096 queue pairs (QPs). Packets carry a proprietary transport header
over Ethernet, IPv4 or IPv6 and UDP, and each packet can be placed in host
memory on its own, so the fabric may spray the packets of one QP over up to 32
paths and deliver them in any order. Loss is repaired by selective repeat,
driven by NACKs with a selective-acknowledgment (SACK) bitmap and by
retransmission timeouts.

This note specifies what is seen at the ports of ``jsl_top`` and in its
registers, and is written so that a testbench and a reference model can be
built from it alone. The register header ``sw/include/jsl_regs.h`` carries the
same addresses and encodings for software.

Design overview
---------------

The block runs on one clock (``clk``, 384 MHz) with one synchronous,
active-low reset (``rst_n``). There is no clock crossing.

* The receive path parses and validates every frame, keeps the frame in a
  64 KB receive buffer, runs every check of the packet against the QP context
  in one pipeline, and places accepted payload into host memory with AXI
  write bursts. Every dropped packet is counted under one cause.
* The completion tracker counts the bytes of every message from write
  responses and posts completion queue entries (CQEs) in message order.
* The send path fetches work queue entries (WQEs) from host memory, segments
  messages at the QP's MTU, reads the payload and sends packets. The
  retransmission tracker processes ACKs, NACKs and SACKs, and resends lost
  packets.
* The control unit holds the registers, runs QP and table commands through
  every unit, forwards doorbells and counts events.

Ports
-----

Every port is sampled or driven on the rising edge of ``clk``. In the table,
``mN_`` stands for the two host managers, ``m0_`` and ``m1_``.

=================== ====== ===== ===================================================
port                dir    width description
=================== ====== ===== ===================================================
clk                 in     1     clock, 384 MHz
rst_n               in     1     synchronous reset, active low
rx_tdata            in     2048  MAC receive data, byte 0 in bits 7:0
rx_tkeep            in     256   MAC receive byte enables
rx_tlast            in     1     last beat of a frame
rx_tuser            in     1     MAC error, sampled with ``rx_tlast``
rx_tvalid           in     1     receive beat valid
rx_tready           out    1     receive beat taken
tx_tdata            out    2048  MAC transmit data
tx_tkeep            out    256   MAC transmit byte enables
tx_tlast            out    1     last beat of a frame
tx_tvalid           out    1     transmit beat valid
tx_tready           in     1     transmit beat taken
mN_awid             out    6     write address ID
mN_awaddr           out    64    write address
mN_awlen            out    8     beats minus one, at most 15
mN_awsize           out    3     always 7 (128 bytes)
mN_awburst          out    2     always 1 (INCR)
mN_awvalid          out    1
mN_awready          in     1
mN_wdata            out    1024  write data
mN_wstrb            out    128   write strobes
mN_wlast            out    1
mN_wvalid           out    1
mN_wready           in     1
mN_bid              in     6     write response ID
mN_bresp            in     2     OKAY (0) or an error
mN_bvalid           in     1
mN_bready           out    1     high out of reset
mN_arid             out    6     read address ID
mN_araddr           out    64    read address
mN_arlen            out    8     beats minus one, at most 31
mN_arsize           out    3     always 7
mN_arburst          out    2     always 1
mN_arvalid          out    1
mN_arready          in     1
mN_rid              in     6     read data ID
mN_rdata            in     1024  read data
mN_rresp            in     2     OKAY (0) or an error
mN_rlast            in     1
mN_rvalid           in     1
mN_rready           out    1     high out of reset
psel                in     1     APB select
penable             in     1     APB enable
pwrite              in     1     APB write
paddr               in     16    APB byte address
pwdata              in     32    APB write data
pstrb               in     4     APB write strobes
prdata              out    32    APB read data
pready              out    1     APB ready
pslverr             out    1     APB error
irq                 out    1     interrupt, level, active high
rate_valid          out    1     rate hook event valid
rate_ready          in     1     rate hook event taken
rate_qpn            out    12    QP of the event
rate_path           out    5     path of the event
rate_kind           out    2     0 ECN echo, 1 packet lost, 2 timeout
=================== ====== ===== ===================================================

MAC streams
-----------

Both MAC streams are AXI4-Stream with 256-byte beats and a transfer on every
cycle where valid and ready are both high.

* A frame starts at byte 0 of a beat, and at most one frame starts per beat.
* ``tkeep`` is contiguous from byte 0. Only the last beat of a frame may be
  partial. Every other beat has all 256 bytes enabled.
* ``tdata`` carries the frame from the Ethernet destination address to the
  CRC-32C. There is no Ethernet FCS, preamble or gap in ``tdata``.
* ``rx_tuser`` high on the last beat marks a frame with a MAC error, and the
  frame is dropped with cause ``MAC_ERR``.
* ``rx_tready`` is high whenever the block is out of reset and the command
  engine's init sweep is done (``STATUS[0]`` set). A frame that finds no
  receive buffer room is dropped with cause ``NO_BUF`` rather than held back.
* The transmit side never starts a frame that it cannot finish without a gap,
  and holds ``tx_tvalid`` and the beat while ``tx_tready`` is low.

``CTRL.enable`` (reset 0) gates both MAC streams at frame boundaries.

* Receive: ``rx_tready`` stays high, so the MAC is never held. A frame whose
  first beat is taken while ``enable`` is clear is dropped whole with cause
  ``DISABLED`` and reaches no other check. A frame that started while
  ``enable`` was set is finished and checked as usual.
* Transmit: no frame starts on ``tx_tvalid`` later than the cycle after
  the APB write that clears ``enable``, and the frame being sent is
  finished. Packets of every source (ACKs, probes, ACK_REQ, data) wait in
  the builder and in their units, and leave in the usual order once
  ``enable`` is set. The only packets discarded are those of the ACK
  generator's output queue rule below.
* ACK output: the ACK generator queues at most four packets for the
  builder. While ``enable`` is clear, a NACK or an ECN echo that finds this
  queue full is discarded and counted under ``ACK_FULL`` (37). Its QP
  then owes an ACK as after a coalesced one: at an ACK timer expiry within
  two ``ACK_DELAY`` periods (Reliability), an ACK with the cumulative
  PSN, credit and SACK bitmap of that moment is queued if there is room,
  and otherwise the QP waits for the following expiry. That ACK carries no
  ECN echo for the discarded one, and a discarded echo gives no rate hook
  event at the peer. Plain ACKs are coalesced as usual and never
  discarded. Discarding is safe because the peer recovers by its own
  means: a hole whose GAP NACK is discarded is repaired by a timeout, a
  refused PSN is resent at the peer's next timeout as a retry, and after a discarded fatal NACK the peer's QP
  reaches its retry limit and completes with ``RETRY`` instead of the
  remote status.
* While ``enable`` is clear the ACK generator keeps taking verdicts, so
  retirements, commands and RQ doorbells never wait on ACKs held in the
  builder.
* Commands, doorbells, host traffic and timers are not gated. A QP with
  unacknowledged packets can therefore time out, and eventually reach ERROR,
  while the block is disabled. Probes are not scheduled while ``enable`` is
  clear.

Wire format
-----------

A frame is built as follows, all multi-byte fields big-endian unless stated
otherwise.

* Ethernet: destination MAC (the peer's), source MAC (``MAC_LO``/``MAC_HI``),
  an optional 802.1Q tag (TPID 0x8100 and the peer's TCI), then EtherType
  0x0800 or 0x86DD. A frame with two tags is dropped (``VLAN``).
* IPv4: version 4, IHL 5, DSCP 0, ECN ECT(0) (binary 10), total length,
  identification 0, DF set, fragment offset 0, TTL from ``IP_TTL``, protocol
  17 and a header checksum. Received frames with options, fragments or a bad
  checksum are dropped.
* IPv6: traffic class with ECN ECT(0), flow label 0, payload length, next
  header 17 and hop limit from ``IP_TTL``. Extension headers are not accepted.
* UDP: source port from the path (below), destination port from
  ``UDP_DPORT``, length, and checksum 0. The receiver does not check the UDP
  checksum, because the CRC-32C covers the transport header and payload.
* The transport header, the payload and a 4-byte CRC-32C.

The received frame must carry the local MAC and the local IPv4 or IPv6
address as destination, and its IP and UDP lengths must agree with the frame
length. An ECN-CE mark on a received packet is echoed to the sender.

The UDP source port is ``{2'b11, qpn[8:0] ^ {6'b0, qpn[11:9]}, path[4:0]}``,
where ``qpn`` is the sending QP's own QPN. The fabric steers on bits 4:0, so
each of the 32 paths is one source port value. How a path is
chosen is given under Path selection.

Transport header
~~~~~~~~~~~~~~~~

Every packet starts with a 24-byte base header. Opcode-specific fields follow
at fixed offsets. Reserved bytes are sent as zero and ignored on receipt.

====== ===== ============ ==========================================================
offset bytes field        notes
====== ===== ============ ==========================================================
0      1     version      1
1      1     opcode       see the opcode table
2      1     flags        bit 0 last packet of message, bit 1 ACK request
                          (set on the last packet of every message),
                          bit 2 ECN echo, bit 3 retransmission
3      1     path         bits 4:0, path index of the packet
4      3     dqpn         receiver's QPN (values below 4,096 are valid)
7      1     dgen         receiver QP's generation
8      3     psn          packet sequence number
11     1     reserved
12     3     msn          message sequence number
15     1     reserved
16     4     moff         offset of the payload in the message
20     4     mlen         message length in bytes
====== ===== ============ ==========================================================

========= ====== ============ ========================================= ============
opcode    code   header bytes fields after the base header              payload
========= ====== ============ ========================================= ============
WRITE     0      36           24 va (8), 32 rkey (4)                    up to MTU
WRITE_IMM 1      40           24 va (8), 32 rkey (4), 36 immediate (4)  up to MTU
SEND      2      28           25 receive index (3)                      up to MTU
READ_REQ  3      40           24 va (8), 32 rkey (4), 37 read tag (3)   none
READ_RESP 4      28           25 read tag (3)                           up to MTU
ACK       5      36 or 68     25 cumulative PSN (3), 29 MSN credit (3), none
                              32 NACK code (1), 33 ECN path (1),
                              34 flags (1, bit 0 SACK present),
                              36 SACK bitmap (32, when present)
PROBE     6      24           none                                      none
PROBE_RPL 7      24           none                                      none
ACK_REQ   8      24           none                                      none
========= ====== ============ ========================================= ============

The ``va`` field is the message's remote address in every packet, and a
WRITE packet is placed at ``va + moff``. The receive index of a SEND is the
number of SENDs the QP has sent since its last move to RTR. The read tag is
``{msn[11:0], counter[11:0]}``, the Read's MSN and the requester's send
counter index, and is echoed in every READ_RESP. In an ACK,
the cumulative PSN is the next PSN the receiver expects, and the MSN credit is
the oldest receive message not yet retired, so the peer may start message
``m`` while ``m < credit + 8`` (modulo 2^24).

SACK bitmap
~~~~~~~~~~~

The bitmap covers the 256 PSNs from the cumulative PSN on. Bit ``i`` (value
``1 << i``) of byte ``k`` at offset ``36 + k`` stands for PSN
``cumulative + 8k + i``, and is set when that PSN was received. Bit 0 of byte
0 is therefore always clear.

CRC-32C
~~~~~~~

The CRC is CRC-32C (Castagnoli, polynomial 0x1EDC6F41 reflected, initial
value 0xFFFFFFFF, final XOR 0xFFFFFFFF) over the transport header and the
payload. It is sent least significant byte first, directly after the payload.

Host ports
----------

Two AXI4 managers (``m0_`` and ``m1_``) share the host traffic. A request goes
to manager ``address[STEER_BIT]``, and a burst never crosses a 4 KB boundary,
so every burst goes whole to one manager.

* Only INCR bursts of 128-byte beats are issued. Write bursts have at most
  16 beats and read bursts at most 32.
* Each manager uses 64 write IDs and 32 read IDs, one per outstanding burst.
  Eight write IDs of each manager are kept for CQE writes.
* Responses may return in any order across IDs, and the read data of
  different bursts may interleave. ``bready`` and ``rready`` are high out of
  reset.
* W beats follow the order of their AW requests. A CQE write goes ahead of
  payload writes, and a manager never has more than one payload burst's W
  beats committed ahead of a waiting CQE.
* CQE writes on different managers may be accepted in any order, and each
  takes the ring slot of its place in the CQ's completion order.
* Write clients are payload placement and CQE writes. Read clients are WQE
  fetch and payload reads (for sends, retransmissions and read responses).

Error responses
~~~~~~~~~~~~~~~

A response with ``bresp`` or ``rresp`` other than OKAY (SLVERR or DECERR) is
an error. Read data of an errored beat is never used, and a burst with an
error on any beat counts as failed. Every error ends in one of the outcomes
below. None of them stops the block or the other QPs, and none is retried.
The read rows are detailed under Host read errors.

=================== ================================================================
client              outcome
=================== ================================================================
placement write     The message of the burst completes with status ``LOCAL_HOST``
                    and the QP moves to ERROR (``QP_ERR`` status ``LOCAL_HOST``).
                    On the requester (READ_RESP payload), the Read posts its send
                    CQE with ``LOCAL_HOST`` when the QP is flushed, and later
                    WQEs post FLUSH. On the responder, a SEND or WRITE_IMM that
                    reaches the head of the receive window before the flush posts
                    its receive CQE with ``LOCAL_HOST``. Otherwise it is abandoned
                    with the other open receive messages, and a plain WRITE never
                    posts one.
CQE write           The CQE is lost. ``CQE_ERR`` names the CQ and the entry,
                    ``IRQ_STATUS[2]`` is set and ``CQE_ERRORS`` counts it. The CQ
                    and its QPs carry on, and the producer index counts the lost
                    entry.
WQE fetch           The first WQE held in a failed beat completes with
                    ``LOCAL_HOST`` and every later WQE of the QP with FLUSH. The
                    QP moves to ERROR (``QP_ERR`` status ``LOCAL_HOST``). The peer
                    gets no packet of the failed WQE or of any later one.
payload read,       The packet is not sent, and neither is any later packet of
requester           the QP. Its WQE completes with ``LOCAL_HOST`` and every later
                    WQE with FLUSH. The QP moves to ERROR (``QP_ERR`` status
                    ``LOCAL_HOST``). The message stays open at the peer and posts
                    no receive CQE there. No NACK or other notice is sent.
payload read,       The READ_RESP is not sent, and neither is any later packet of
responder           the QP. The responder QP moves to ERROR (``QP_ERR`` status
                    ``LOCAL_HOST``) and posts no CQE, because the READ_REQ has
                    already retired. The requester's Read gets no more responses
                    and completes with RETRY after the retry limit (Responder
                    failure after acknowledgment).
=================== ================================================================

A placement write error does not reach the peer. Packets already acknowledged
stay completed there, and the peer's later packets are dropped
(``QP_STATE``), so the peer QP reaches ERROR through its retry limit unless
software moves it first.

Host memory formats
-------------------

Host memory structures are little-endian. Byte offsets are from the start of
the entry.

WQE (64 bytes)
~~~~~~~~~~~~~~

====== ===== ========= ====================================================
offset bytes field     notes
====== ===== ========= ====================================================
0      1     opcode    WRITE (0), WRITE_IMM (1), SEND (2), READ_REQ (3)
1      1     flags     reserved, zero
2      2     reserved
4      4     length    message length in bytes
8      8     wr_id     returned in the send CQE
16     8     local_va  source of a Write or Send, target of a Read
24     4     lkey      key of ``local_va``
28     4     imm       immediate of WRITE_IMM
32     8     remote_va target of a Write, source of a Read
40     4     rkey      key of ``remote_va`` at the peer
44     20    reserved
====== ===== ========= ====================================================

CQE (32 bytes)
~~~~~~~~~~~~~~

====== ===== ========= ====================================================
offset bytes field     notes
====== ===== ========= ====================================================
0      8     wr_id     send side, zero on the receive side
8      4     byte_len  message length
12     4     imm       immediate of a WRITE_IMM
16     4     qpn       local QP
20     4     msn       message number
24     4     recv_idx  receive index of a SEND
28     1     opcode    message opcode
29     1     status    completion status (table below)
30     1     flags     bit 0 phase, bit 1 immediate present, bit 2 receive side
31     1     gen       QP generation
====== ===== ========= ====================================================

====== ============= ==========================================
status name          meaning
====== ============= ==========================================
0      OK
1      FLUSH         flushed when the QP entered ERROR
2      RETRY         retry limit reached
3      REMOTE_PROT   fatal protection NACK from the peer
4      REMOTE_INV    fatal invalid-request NACK from the peer
5      REMOTE_ERR    remote failure
6      LOCAL_HOST    AXI error response
7      LOCAL_PROT    a READ_RESP of this Read refused at the
                     requester; a READ_RESP refused for its tag
                     names no Read
====== ============= ==========================================

Rings
~~~~~

* The send queue of a QP is a ring of ``2^sq_log2`` WQEs at ``sq_base``. WQE
  ``i`` sits at ``sq_base + (i mod 2^sq_log2) * 64``. Software writes WQEs and
  then the 16-bit producer index to ``SQ_DB``. The block fetches every WQE
  below the producer index in order.
* The receive ring of a QP has ``2^rq_log2`` slots of ``2^rq_slot_log2``
  bytes at ``rq_base``, under the key ``rq_lkey``. A SEND with receive index
  ``r`` is placed at ``rq_base + (r mod 2^rq_log2) * slot + moff``. The slot
  is posted when ``(r - ci) mod 2^16 < (pi - ci) mod 2^16``, where ``pi`` is
  the last producer index written to ``RQ_DB`` and ``ci`` counts the SENDs
  retired on the QP. A SEND to a slot that is not posted is dropped
  (``RQ_EMPTY``). A SEND whose ``moff`` plus payload, or whose ``mlen``,
  exceeds the slot is dropped (``RQ_OVERRUN``).
* A CQ is a ring of ``2^log2`` CQEs at its base. The block writes CQE ``n``
  at ``base + (n mod 2^log2) * 32`` with the phase bit equal to the inverse of
  bit ``log2`` of ``n``, so the first pass writes phase 1, the second phase
  0, and so on. Software finds new entries by the phase bit and returns them by
  writing its 16-bit consumer index to ``CQ_DB``. The ring is full when
  ``n - ci`` equals the ring size.

Registers
---------

The control port is APB4 with 16-bit byte addresses and 32-bit registers.
Accesses take no wait states except the doorbell case below, ``pready`` is low
while ``rst_n`` is low, and an access is answered from the first cycle after
reset.

* An address that is not in the table, or that is not a multiple of 4, reads
  0 and answers with ``pslverr``. A write to it has no effect.
* A write to a read-only register and a read of a write-only register are
  answered without error. The write has no effect and the read returns 0.
* ``pstrb`` masks the bytes of a write to an RW register. For write-only and
  write-one-to-clear registers, a byte with its strobe low is taken as zero.
* Bits not listed read 0 and are ignored on write.

============ ============== ====== =========================================================
address      name           access fields and reset
============ ============== ====== =========================================================
0x0000       ID             RO     0x4A534C31
0x0004       VERSION        RO     0x00010000
0x0008       CTRL           RW     [0] enable, reset 0
0x000C       STATUS         RO     [0] init sweep done
0x0010       UDP_DPORT      RW     [15:0] UDP destination port, reset 4791
0x0014       MAC_LO         RW     local MAC [31:0], reset 0
0x0018       MAC_HI         RW     [15:0] local MAC [47:32], reset 0
0x001C       IP4            RW     local IPv4 address, reset 0
0x0020       IP6_0          RW     local IPv6 address [31:0], reset 0
0x0024       IP6_1          RW     local IPv6 address [63:32], reset 0
0x0028       IP6_2          RW     local IPv6 address [95:64], reset 0
0x002C       IP6_3          RW     local IPv6 address [127:96], reset 0
0x0030       IP_TTL         RW     [7:0] TTL and hop limit, reset 64
0x0034       STEER_BIT      RW     [5:0] address bit that picks the host manager, software writes 12 to 63, reset 12
0x0038       ACK_COUNT      RW     [7:0] accepted packets per coalesced ACK, reset 8
0x003C       ACK_DELAY      RW     [15:0] cycles before a timer ACK, reset 768
0x0040       US_CYCLES      RW     [9:0] cycles per microsecond, reset 384
0x0044       RX_RESERVE     RW     [9:0] counter chunks kept for receive, reset 128
0x0048       STRIKE_LIMIT   RW     [3:0] strikes that exclude a path, reset 4
0x004C       PROBE_US       RW     [15:0] probe interval in microseconds, reset 100
0x0050       IRQ_STATUS     W1C    [0] CQ event, [1] QP error, [2] CQE write error, reset 0
0x0054       IRQ_ENABLE     RW     [2:0] enables for IRQ_STATUS, reset 0
0x0058       QP_ERR         RC     [11:0] QPN, [23:16] status, [31] valid, reset 0
0x005C       CQE_ERR        RC     [7:0] CQ, [23:8] ring slot, [31] valid, reset 0
0x0100+4*n   CMD_ARGn       RW     command argument n (0 to 31), reset 0
0x0180       CMD            WO     [3:0] op, [29:16] QPN or table index
0x0184       CMD_STATUS     RO     [0] busy, [7:4] result, [15:8] generation, reset 0
0x0200       SQ_DB          WO     [15:0] SQ producer index, [27:16] QPN
0x0204       RQ_DB          WO     [15:0] receive ring producer index, [27:16] QPN
0x0208       CQ_DB          WO     [15:0] CQ consumer index, [23:16] CQ, [31] arm
0x0210       QP_QUERY       WO     [11:0] QPN to query
0x0214       QP_INFO        RO     [2:0] QP state, [15:8] generation, reset 0
0x03FC       CNT_CLEAR      WO     [0] write 1 to clear every counter
0x0400+4*id  CNT[id]        RO     32-bit wrapping counter, id 0 to 63, reset 0
============ ============== ====== =========================================================

Notes on single registers:

* ``CTRL.enable`` is passed to the units as the global enable.
* ``STATUS[0]`` rises when the command engine's QP table sweep after reset is
  done (4,096 cycles). Until then no port accepts a transfer and
  ``CMD_STATUS.busy`` is set. Other units may still be sweeping, as stated
  under Reset behaviour.
* ``QP_ERR`` holds the last QP moved to ERROR by the hardware. After a fatal
  NACK that the QP sent, the status is the one that NACK gives the peer
  (``REMOTE_PROT`` or ``REMOTE_INV``), or ``LOCAL_PROT`` for a refused
  READ_RESP. A read clears the valid bit (RC) and leaves the other fields. A new record in the cycle of
  the clearing read wins.
* ``CQE_ERR`` holds the last CQE write answered with an error, as the CQ and
  the ring slot (``n mod 2^log2``) of the lost entry. When both host ports
  report one in the same cycle, it holds the one of ``m1_``. It clears like
  ``QP_ERR``.
* ``QP_INFO`` is loaded from the QP table in the cycle after the
  ``QP_QUERY`` write, so the next APB access reads it. A QPN beyond the table
  reads state NONE and generation 0. It shows the state that the command
  engine keeps. A move to ERROR by the hardware shows once that error command
  has run.
* Counters wrap at 2^32. ``CNT_CLEAR`` with bit 0 set clears all 64 counters.
  Events seen by the block in the cycle before the clearing write completes
  are lost, and later events are counted.

Counter ids
~~~~~~~~~~~

Ids 1 to 37 count drops by cause (see Drop causes). The others are:

== ============== ====================================================
id name           counts
== ============== ====================================================
48 RETX_NACK      packets resent after loss detection
49 RETX_TIMEOUT   packets resent after a timeout
50 TIMEOUTS       retransmission timeouts
51 ACK_REQ        ACK_REQ packets sent
52 RX_PKTS        packets accepted by the context pipeline
53 TX_PKTS        packets sent
54 QP_ERRORS      QPs moved to ERROR by the hardware
55 CQ_FULL        retirements held by a full CQ
56 CQE_ERRORS     CQE writes answered with an error
57 CHUNK_WAITS    QP directions queued for a counter chunk
58 RATE_DROP      rate hook events discarded on a full queue
== ============== ====================================================

Ids 0, 38 to 47 and 59 to 63 have no source and read 0 unless a unit sends
them. Several events on one counter in one cycle are all counted.

Commands
--------

Software writes the arguments to ``CMD_ARG0`` and up, then the op and index
to ``CMD``. ``CMD_STATUS.busy`` is set from that write until the command is
reported done. The arguments are taken with the ``CMD`` write, so they may be
rewritten as soon as it is written.

=== ============ ======================================================
op  name         effect
=== ============ ======================================================
0   NOP          finishes at once with result 0, reaches no unit
1   QP_CREATE    QP from NONE to RESET with the full configuration
2   QP_MODIFY    state transition to ``arg0[2:0]``
3   QP_DESTROY   QP to NONE
4   QP_ATTR      reorder time, timeout and path mask of a live QP
6   MR_WRITE     memory region entry
7   PEER_WRITE   peer table entry
8   CQ_WRITE     completion queue entry
=== ============ ======================================================

Op 5 (QP_ERROR) is used by the hardware only. Software writing op 5 or 9 to
15 gets result 1.

=================== ===================================================================
argument            fields of QP_CREATE, QP_MODIFY and QP_ATTR
=================== ===================================================================
0                   [2:0] target state (MODIFY), [6:4] max_rd, [11:8] mtu_log2,
                    [15:12] sq_log2, [19:16] rq_log2, [24:20] rq_slot_log2
1                   [9:0] peer, [23:16] send_cq
2                   [23:0] rqpn (peer QPN), [31:24] rgen (peer QP generation)
3                   [15:0] pd, [23:16] reorder_us, [31:24] recv_cq
4                   [9:0] timeout_us
5                   path_mask
6                   [23:0] send_psn (first PSN sent)
7                   [23:0] recv_psn (first PSN expected)
8, 9                sq_base low, high
10, 11              rq_base low, high
12                  rq_lkey
=================== ===================================================================

QP_ATTR uses arguments 3 (reorder time only), 4 and 5. QP_DESTROY uses none.
A new path mask applies from the command on, except to packets that already
hold a TX buffer slot (at most 64).
``mtu_log2`` is 8 to 12 and ``max_rd`` at most 4.

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - op
     - argument
     - fields
   * - MR_WRITE
     - 0
     - [0] valid, [6:4] rights (bit 0 local write, bit 1 remote write, bit 2 remote read)
   * -
     - 1
     - [17:0] tag
   * -
     - 2
     - [15:0] pd
   * -
     - 3, 4
     - base low, high
   * -
     - 5, 6
     - length low, high [15:0]
   * - PEER_WRITE
     - 0
     - [0] valid, [1] vlan_en, [2] ipv6
   * -
     - 1
     - MAC [31:0]
   * -
     - 2
     - MAC [47:32] in [15:0]
   * -
     - 3
     - [15:0] VLAN TCI
   * -
     - 4 to 7
     - IP address, argument 4 holds bits 31:0 and an IPv4 address
   * - CQ_WRITE
     - 0
     - [0] valid, [1] irq_en, [12:8] log2 of the entry count
   * -
     - 1, 2
     - base low, high

An rkey or lkey is ``{tag[17:0], MR index[13:0]}``.

QP states and transitions
~~~~~~~~~~~~~~~~~~~~~~~~~

The states are NONE (0), RESET (1), RTR (2), RTS (3) and ERROR (4). The
legal software transitions are:

* QP_CREATE from NONE, to RESET.
* QP_MODIFY from RESET to RTR, from RTR to RTS, from any state but NONE to
  ERROR (ERROR to ERROR included), and from ERROR to RESET.
* QP_DESTROY from any state but NONE, to NONE.
* QP_ATTR in RTR or RTS, state kept.

Every other request gives result 1 and changes nothing.

Generation rule
~~~~~~~~~~~~~~~

Every QP has an 8-bit generation, 0 after reset. QP_CREATE, QP_MODIFY and
QP_DESTROY increment it by one (modulo 256), and ``CMD_STATUS`` returns the
new value, so software can tell the peer the generation the QP will have in
RTS. QP_ATTR and a hardware move to ERROR keep it. Every packet carries the
receiver's generation in ``dgen``, and a packet with another generation is
dropped (``GEN``).

Results
~~~~~~~

====== ==================================================================
result meaning
====== ==================================================================
0      done, ``CMD_STATUS[15:8]`` holds the generation after the command
       (0 for table commands)
1      illegal transition or op, nothing sent, the generation field holds the
       unchanged generation
2      ``CMD`` written while busy, the write is ignored
3      QPN at or beyond the QP count, or table index at or beyond the build's
       table size (1,024 peers, 256 CQs and 16,384 MRs at full size), nothing
       sent
====== ==================================================================

The table indexes of result 3 are the index field of MR_WRITE, PEER_WRITE
and CQ_WRITE, and the ``peer``, ``send_cq`` and ``recv_cq`` arguments of
QP_CREATE and of every QP_MODIFY, whatever its target state. They are checked
before the transition, so a command that fails both checks gets result 3 and
its QP keeps its state and generation.

Result 2 is written when the refused write lands and replaces the result of
the running command if that command finishes in the same cycle. Software
should poll ``busy`` low before it writes ``CMD``. During the init sweep
``busy`` is set, so a command written then gets result 2.

Execution
~~~~~~~~~

A legal command is written into the engine's own QP table and presented to
all eight units at once (context pipeline, placement, completion tracker,
ACK generator, scheduler, retransmission tracker, path selector and egress
builder). Each unit takes it when it can and reports it done when every effect
of it in that unit is finished. The command is done when all eight have
reported, and only then does ``busy`` clear.

* QP_CREATE and QP_MODIFY load the configuration from the arguments and
  the new state into every unit that keeps per-QP state, so software writes
  the full set of QP arguments with both. A move to RESET restarts the QP's
  sequence state at ``send_psn`` and ``recv_psn`` with empty windows.
* QP_MODIFY to ERROR, QP_DESTROY and QP_ERROR flush the QP: open receive
  messages and read jobs are abandoned, and pool chunks, bitmaps and records
  return to their pools. Packets to the QP are dropped from then on
  (``QP_STATE`` or ``GEN``). After QP_MODIFY to ERROR and QP_ERROR the open
  send WQEs post CQEs with status FLUSH in MSN order. QP_DESTROY discards
  them instead, as QP_MODIFY to RESET does (QP lifecycle and flush).
* A QP in ERROR sends nothing but keeps fetching its send ring up to the
  producer index, and every WQE fetched then completes with FLUSH, so every
  WQE that software posts gets a CQE. Doorbells written in ERROR are served
  the same way. A move to RESET or NONE stops the fetch (QP lifecycle and
  flush).
* Once the scheduler has taken QP_MODIFY to ERROR, QP_ERROR or QP_DESTROY,
  it drops every packet of the QP that has not yet passed to the egress
  builder, including packets decided before the command, until QP_MODIFY to
  RESET or QP_CREATE. It takes QP_MODIFY to ERROR and QP_ERROR within a few
  cycles, and QP_DESTROY as stated under QP lifecycle and flush.
* MR_WRITE, QP_MODIFY to ERROR, QP_DESTROY and QP_ERROR are reported done
  only after every placement write accepted before them has its write
  response, so no write under an old key or to a destroyed QP is outstanding
  when ``busy`` clears. The flush CQEs wait in the same way (QP lifecycle and
  flush).
* MR_WRITE passes through the receive pipeline as an operation, so packets
  ahead of it are checked against the old entry and packets behind it
  against the new one. Placement keeps the entry from its command port until
  the command's slot of the pipeline reaches the protection check. The slot
  carries no packet check and reads nothing from the MR table, and placement
  writes the entry into the table in the cycle in which the slot would read
  it. That cycle is where placement takes the MR_WRITE. The entry never waits
  for the table, and placement never holds the pipeline for it.
* The context pipeline grants the MR_WRITE its slot as stated under Ordering
  (at most 25 cycles after it is presented, not counting cycles in which a
  unit holds the pipeline's output). The entry is written three cycles after
  the grant.
* Placement reports an MR_WRITE done only after the entry is in the table
  and the packets ahead of the slot have had their verdicts, so a second
  MR_WRITE can reach the check only after the first is written.
* PEER_WRITE and CQ_WRITE replace the entry. A CQ_WRITE resets the CQ's
  producer and consumer indices and disarms it.

Hardware errors
~~~~~~~~~~~~~~~

A unit that moves a QP to ERROR (fatal NACK sent or received, retry limit,
host write error, read failure) sends an error event with the QP, its
generation and a status. The engine runs each event as a QP_ERROR command
when the QP's generation still matches and its state is neither ERROR nor
NONE. Other events are discarded. A run records ``QP_ERR``, counts
``QP_ERRORS`` and sets ``IRQ_STATUS[1]`` once it is done. Software commands
and hardware errors take turns when both wait.

No event of the live QP is lost, whatever the number. Each of the four
sources (context pipeline, completion tracker, scheduler, retransmission
tracker) can deliver one event per cycle, and the engine keeps one waiting
entry per QP and source, in arrival order. An event is compared with the
QP's generation in the engine's table when it arrives. An event of another
generation belongs to an old incarnation and is discarded at once, so it
never takes or replaces a waiting entry. An event of the current generation
for a QP that already waits from the same source replaces the waiting one
(generation and status) and keeps its place. Discarded events are not
counted. The generation is checked again when the event runs, because the
QP may have been destroyed or created again while the event waited.
A peer that fails with every QP open therefore moves all of them to ERROR,
and ``QP_ERRORS`` rises by exactly the number of QPs in RTR or RTS with that
peer once their flushes are done. Events from different sources wait in
separate queues served in turn, so their order across sources is free.

Each source raises the events of a QP in generation order. An event of an
old generation can arrive only before any event of the current generation
from the same source, so it never meets a waiting event of the live QP, and
the comparison on arrival changes no run of this block. It is kept as a
guard. The Architecture notes (Hardware error order) give the reasons, one
of which rests on rates.

Doorbells
---------

* ``SQ_DB`` passes the QPN and the send queue producer index to the
  scheduler.
* ``RQ_DB`` passes the producer index of the receive ring to the context
  pipeline as an operation, with the QP's generation from the engine's table.
  A post for another generation is ignored there.
* ``CQ_DB`` passes the CQ consumer index and the arm bit to the completion
  tracker.

Each doorbell register has its own queue of four entries. A write to a full
queue stretches the APB access (``pready`` low) until an entry leaves, so no
doorbell is lost. Doorbells of one register are delivered in write order.

Doorbells and commands are kept in APB order. A doorbell written before a
``CMD`` write is delivered before the command is presented, and the command
waits for it. A doorbell written while a command is busy is held until the
command is done, and an RQ doorbell then carries the new generation. A
doorbell waiting in its queue at reset is lost.

A doorbell whose QPN is at or beyond the QP count, or whose CQ is at or
beyond the build's CQ count, reaches no unit and is not counted or recorded.
Its write is answered like any other doorbell write, waiting while the queue
is full, but takes no entry.

Interrupts
----------

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero. Bit 0 is set
when a CQE is written to a CQ whose ``irq_en`` is set and which was armed by
a ``CQ_DB`` write with bit 31 set. That CQE disarms the CQ. Bit 1 is set when
a hardware error has been run. Bit 2 is set when a CQE write is answered with
an error (see Error responses). Writing 1 to a bit clears it, and a new event
in the same cycle wins.

Rate hook
---------

The rate hook reports events of the sending side for a congestion-control
engine outside the block. Every event carries the local QP, a path and a
kind.

==== ========= ================================================ ===================================
kind name      raised when                                      path
==== ========= ================================================ ===================================
0    ECN       an ACK with the ECN echo flag arrives, whether   the ACK's ECN path field
               or not it passes the ACK window check
1    LOSS      a PSN is resent on a GAP NACK                    the path of the PSN (Exclusion)
2    TIMEOUT   a retransmission timeout of the QP               the path of ``una`` (Exclusion)
==== ========= ================================================ ===================================

Every event is also a strike against its QP and path (Path selection),
whether or not it reaches the port.

The port is a valid-ready stream behind a queue of 16 events. Events leave in
the order they were raised, one per cycle while ``rate_ready`` is high. The
consumer may hold ``rate_ready`` low for any time. Events raised while the
queue holds 16 are discarded and each is counted in ``RATE_DROP`` (counter
58), so the number of events presented plus ``RATE_DROP`` equals the number
raised. No event is merged, and nothing upstream waits on the hook: the
receive path, ACK processing and retransmission run at full rate whatever
``rate_ready`` does.

ECN
~~~

Every accepted data packet (WRITE, WRITE_IMM, SEND, READ_REQ, READ_RESP)
that arrives with ECN-CE (IP ECN bits 11) is answered at once by an ACK with
the ECN echo flag (flags bit 2) set and the packet's path in the ECN path
field. One CE mark gives one echo, and one echo gives one ECN event at the
sender, also when the rest of its ACK fails the window check (an echo that
arrives behind ``una``). Like a NACK, an echo is never
coalesced: when the receiver's ACK output queue is full it waits for room,
and the verdicts behind it wait too. While ``CTRL.enable`` is clear, an
echo that finds the queue full is discarded instead (see MAC streams).
Duplicates and dropped packets are not echoed.

Drop causes
-----------

Each dropped packet is counted once, under the first check that failed, in
the counter with the id of its cause. The one exception is a plain ACK behind
``una`` that a later plain ACK merged into in the tracker's ACK queue, which
is dropped with it uncounted (see Tracker event rate). Parser checks run on every frame.
Pipeline checks run in the order of the table for the frames that passed the
parser. ``ACK_WINDOW`` is checked by the retransmission tracker.
``ACK_FULL`` counts packets that the block generates, not received
frames.

The Ethernet header decides ``ETHERTYPE`` and ``VLAN`` on its own. A frame
that holds its Ethernet header (14 bytes, or 18 when the first EtherType is
0x8100 or 0x88A8) but which carries two tags, or whose EtherType after at
most one 802.1Q tag is neither IPv4 nor IPv6, is counted under ``VLAN`` or
``ETHERTYPE`` however short it is. A lone 0x88A8 tag is an unknown EtherType. ``RUNT`` counts a frame that is shorter than its Ethernet
header, and an IPv4 or IPv6 frame that is too short for the rest of its
headers and the CRC.

.. list-table::
   :header-rows: 1
   :widths: 6 16 56 22

   * - code
     - cause
     - check
     - reply
   * - 36
     - DISABLED
     - first beat taken while ``CTRL.enable`` is clear
     - none
   * - 1
     - MAC_ERR
     - ``rx_tuser`` on the last beat
     - none
   * - 2
     - RUNT
     - frame shorter than its Ethernet header, or an IP frame or UDP datagram too short for its headers (the transport header of its opcode included) and the CRC
     - none
   * - 3
     - ETHERTYPE
     - not IPv4 or IPv6
     - none
   * - 4
     - VLAN
     - two tags, each of TPID 0x8100 or 0x88A8
     - none
   * - 5
     - DST_ADDR
     - destination MAC or IP not local
     - none
   * - 6
     - IP4_CSUM
     - IPv4 header checksum
     - none
   * - 7
     - IP_HDR
     - IP version, IPv4 options or fragment, or a protocol other than UDP
     - none
   * - 8
     - IP_LEN
     - IP length against the frame, longer or shorter
     - none
   * - 9
     - UDP_LEN
     - UDP length against the IP length
     - none
   * - 10
     - UDP_PORT
     - destination port not ``UDP_DPORT``
     - none
   * - 11
     - TH_HDR
     - transport version or opcode, or a payload over 4,096 bytes
     - none
   * - 12
     - CRC
     - CRC-32C
     - none
   * - 13
     - NO_BUF
     - no receive buffer or descriptor room
     - none
   * - 14
     - QPN_RANGE
     - dqpn at or beyond the QP count
     - none
   * - 15
     - QP_STATE
     - data and READ_REQ outside RTR and RTS, or ACK, ACK_REQ, PROBE and PROBE_REPLY outside RTS
     - none
   * - 16
     - GEN
     - dgen differs from the QP's generation
     - none
   * - 17
     - SRC
     - source IP not the QP's peer
     - none
   * - 18
     - PSN_WINDOW
     - PSN neither new nor a recent duplicate
     - none
   * - 19
     - DUPLICATE
     - PSN 1 to 256 behind the cumulative point, or already received
     - ACK
   * - 34
     - OPCODE_ROLE
     - a READ_REQ with payload, a READ_RESP to a QP in RTR, or an opcode that differs from its message's first packet
     - NACK INVALID, fatal
   * - 35
     - MSG_RANGE
     - ``moff`` plus payload beyond ``mlen``
     - NACK INVALID, fatal
   * - 23
     - PAY_MTU
     - payload over the QP's MTU
     - NACK INVALID, fatal
   * - 24
     - KEY
     - key index or tag invalid
     - NACK PROT, fatal
   * - 25
     - PD
     - protection domain differs
     - NACK PROT, fatal
   * - 26
     - ACCESS
     - region lacks the right
     - NACK PROT, fatal
   * - 27
     - BOUNDS
     - access outside the region
     - NACK PROT, fatal
   * - 30
     - READ_TAG
     - READ_RESP tag not a live Read of the QP
     - NACK PROT, fatal
   * - 31
     - READ_LEN
     - READ_RESP beyond the Read's length, or ``mlen`` not equal to it
     - NACK PROT, fatal
   * - 28
     - RQ_EMPTY
     - SEND to a slot that is not posted
     - NACK RNR
   * - 29
     - RQ_OVERRUN
     - SEND beyond its slot
     - NACK INVALID, fatal
   * - 20
     - BMP_POOL
     - no bitmap for a packet that opens a gap
     - NACK RESOURCE
   * - 21
     - MSG_WINDOW
     - MSN outside the message window, or no chunk
     - NACK RESOURCE
   * - 22
     - MSG_LEN
     - ``mlen`` differs from the message's first packet
     - NACK INVALID, fatal
   * - 32
     - READ_JOBS
     - no read job record for a READ_REQ
     - NACK RESOURCE
   * - 33
     - ACK_WINDOW
     - ACK outside the sender's ``[una, next]``, except one that a later
       plain ACK merged into (see Tracker event rate)
     - none
   * - 37
     - ACK_FULL
     - NACK or ECN echo of the local receiver found the ACK output queue full while ``CTRL.enable`` was clear
     - none

A fatal NACK moves the responder QP to ERROR and names the refused PSN. The
protection checks (24 to 27, 30, 31) are done by the placement unit before the
pipeline commits, and the receive ring checks follow them, so a refused
packet never changes the QP's receive state and is never acknowledged.

Reliability
-----------

PSN arithmetic is modulo 2^24. Each QP receives into a window of 256 PSNs
from its cumulative point ``c``, the next PSN expected.

* A packet with ``0 <= p - c < 256`` is new unless it was already received.
  When ``p == c``, ``c`` moves past every contiguous received PSN.
* A packet 1 to 256 behind ``c``, or a new-window PSN already received, is a
  duplicate. It is dropped without placement and answered with an ACK that
  carries the current state.
* Anything else is out of window and dropped without reply.
* The PSN class is decided before every later check, protection included. A
  late duplicate is therefore dropped as DUPLICATE even if its region has
  been invalidated since, and an out-of-window packet never reaches the
  protection check.

An ACK carries ``c``, the MSN credit and, while the QP has out-of-order
packets, the SACK bitmap. An ACK is sent whenever the credit moves, for
ACK_REQ and for a duplicate. Every accepted data packet except the first of
its message adds one spare ACK to its QP (every READ_RESP adds one), and the
ACK of a message's first packet is left to the retirement of that message,
which moves the credit. While the QP has a spare ACK, an ACK is sent after
``ACK_COUNT`` accepted packets and for a packet with the ACK request flag.
Every ACK other than that of a retirement uses one spare ACK if there is
one. A trigger that finds none waits for the next ACK of the QP.

A QP owes an ACK while it has an unacknowledged packet, and its ACK timer
runs while it owes one. The timer is not started while the QP has no spare
ACK and a hole waits for its GAP NACK (see Loss decision), because the NACK
acknowledges the QP's packets. The first verdict that leaves no hole waiting
starts it. The timer expires ``ACK_DELAY`` cycles after it starts. The QP
then sends an ACK if it has a spare ACK or if one of its unacknowledged
packets arrived before the timer started. When all of them arrived later,
the timer starts again and its next expiry sends the ACK. An accepted packet
is therefore acknowledged within two ``ACK_DELAY`` periods and the probes'
loops through the context pipeline, unless a hole waits for its NACK. On a QP
without spare ACKs, a one-packet message that retires within ``ACK_DELAY``
cycles of its packet is answered once, with its credit, whether it carries
the flag or not, and one that retires later can draw a timer ACK as well. On a
QP with a spare ACK, the flag or the count can draw an ACK of its own ahead
of the retirement's. Apart from NACKs, ECN echoes, the answers to duplicates
and ACK_REQ, and the ACK timer's answers, which come at most once every
``ACK_DELAY`` cycles, a QP never sends more ACKs than it accepted packets.
QP_CREATE, QP_MODIFY, QP_DESTROY and QP_ERROR clear the QP's unacknowledged
count, spare ACKs, timer flag and pending ECN echo. A timer armed before the command
stays armed, and its probe finds nothing owed.

A NACK is sent at once with one of these codes, and the requester acts as
follows.

====== ============= ===================================== ==========================================
code   name          sent when                             requester action
====== ============= ===================================== ==========================================
1      GAP           the oldest hole has been overtaken     resends the named PSN (see Loss decision)
                     for longer than the QP's reorder
                     time (once per hole)
2      RESOURCE      bitmap pool, message window, chunk     remembers the PSN as refused (see Refused
                     or read job record exhausted           PSNs)
3      RNR           receive slot not posted                as RESOURCE
4      PROT          protection failure, fatal              completes the WQE with REMOTE_PROT, ERROR
5      INVALID       invalid request, fatal                 completes the WQE with REMOTE_INV, ERROR
6      REMOTE        remote failure, fatal                  completes the WQE with REMOTE_ERR, ERROR
====== ============= ===================================== ==========================================

``nack_psn`` (sent in the PSN field of the ACK) names the refused packet, or
for GAP the hole at ``c``, which is also the NACK's cumulative PSN.

Loss decision
~~~~~~~~~~~~~

Loss is decided at the receiver, on time. A hole is declared lost once a
later packet of its QP has overtaken it for longer than the QP's reorder
time ``R`` (``reorder_us``, 1 to 255 microseconds, 0 taken as 1). The sender
resends exactly the PSN that the receiver names.

The context pipeline counts microsecond ticks from ``US_CYCLES``. While a
QP holds an out-of-order bitmap, it keeps the tick at which the hole at
``c`` started to be overtaken and whether that hole has been NACKed.

* The tick is taken and the NACKed flag cleared when a packet opens the
  gap, that is when a packet is accepted with ``p != c`` while the QP holds
  no bitmap. Both are cleared with the bitmap when no hole remains, and by
  QP_CREATE, QP_MODIFY and QP_DESTROY.
* When ``c`` moves and a hole remains, the tick is taken again and the
  NACKed flag is cleared, because the hole at the new ``c`` is a new oldest
  hole. Its true age may be larger, so its NACK can come late but never
  early.
* When ``R + 1`` or more ticks have passed since the tick and the hole has
  not been NACKed, the receiver sends NACK GAP naming ``c`` and marks the
  hole NACKed. The NACK carries the cumulative PSN, credit and SACK bitmap
  like any ACK. Each hole is NACKed at most once.
* The age is checked at every packet of the QP that reaches the PSN check
  and whose verdict carries no other NACK (a verdict carries one NACK), and
  at every probe of the QP. A probe whose hole is not yet old sends nothing
  unless the QP owes an ACK, and a hole probe then sends one only if the QP
  has a spare ACK.
* Ticks are 16 bits wide. A waiting hole is probed within the bound below,
  far less than 2^16 ticks, so its age never wraps before it is NACKed.

The receiver probes a waiting hole once, when it has become old. Every
operation that leaves a hole held and not NACKed gives the ticks left until
that hole is old, ``R + 1`` less its age and at least 0. The ACK generator
keeps per QP a hole timer beside its ACK timer.

* A verdict that leaves a hole waiting arms the QP's hole timer if it is not
  armed. The due tick is the ACK generator's tick when the verdict reaches it
  plus the ticks left, so the timer is never due before the hole is old, and
  it can be due one tick after, when a tick passes between the verdict and
  the ACK generator. The ACK generator counts ticks by the same rule from the
  same ``US_CYCLES`` register and the same reset as the context pipeline, so
  the two counts are equal in every cycle.
* The timer is due once ``(tick - due) mod 2^16 < 2^15``, so the 16-bit tick
  may wrap while a hole waits.
* The timer's entry comes round every ``ACK_DELAY`` cycles, or once per armed
  entry when more than ``ACK_DELAY`` QPs have their hole timers armed. The
  first time it comes round at or after its due tick, it waits at the head of
  its queue until the ACK generator can send one hole probe for the QP into
  the context pipeline, and it is not sent round again.
* An entry armed by a verdict goes into the queue ahead of one sent round, and
  the armed flag keeps one entry per QP in a queue as deep as the QP count,
  so the hole timer never holds a verdict.
* The timer is disarmed when the verdict of that probe returns, and armed
  again at once if the verdict still leaves a hole waiting. This happens
  when ``c`` has moved on to a further hole since the timer was armed.
* The ACK timer probes a QP only while it owes an ACK, as it does for a QP
  without a hole, and it is not started for a waiting hole while the QP has
  no spare ACK. Such a probe checks the hole like any other.

A hole at ``c`` therefore costs one hole probe. When ``c`` moves on to a
further hole before that probe, the probe finds the new hole young and the
new hole costs one more. A QP_CREATE, QP_MODIFY, QP_DESTROY or QP_ERROR
while the timer is armed leaves one probe for the QP that finds no hole.
A QP_ATTR that changes ``R`` while a hole waits leaves the timer due by the
old ``R``, so the NACK can come by the old ``R`` and one more probe can
follow. The hole probes of a QP never outnumber the holes that have stood
at its ``c`` (the hole a gap opens with and each further hole that ``c``
moves on to), those commands and its QP_ATTR commands. A hole that a later
packet fills or NACKs before the timer is due still costs its probe.

A waiting hole is NACKed at most ``(R + 2) * US_CYCLES + ACK_DELAY``
cycles after its tick, plus the verdict's wait in the ACK generator's
queue, the number of armed hole timers above ``ACK_DELAY`` (one cycle each
for the round), one ACK timer probe that takes its turn first, the arbiter
wait of every hole probe that fell due before it (at most 5 cycles each, so
a few thousand cycles when hundreds of holes fall due in one tick), the
probe's own wait at the context pipeline's arbiter and its loop through the
pipeline (about 15 cycles), and at most four ACKs ahead of the NACK in the
output queue.

The share of the context pipeline that the hole probes take is bounded by
the rate at which holes start. With all 512 bitmaps holding holes that wait
for their NACKs, the 512 holes cost 512 probes in all, whatever the reorder
time. Holes that stay at ``c`` until they are NACKed are probed ``R + 1``
or more ticks after their ticks, so they take on average at most
``512 / ((R + 1) * US_CYCLES)`` of the pipeline's operations while they
wait, 0.67 per cycle at ``R = 1`` and the reset ``US_CYCLES`` and 0.013 at
``R = 99``. When ``c`` moves on before the probes, a probe can find the next
hole part of the way through its wait, and the bound doubles to
``1024 / ((R + 1) * US_CYCLES)``. A QP is never probed by its hole timer more
than once every ``ACK_DELAY`` cycles, so the share never passes
``512 / ACK_DELAY``. A hole that has been NACKed costs no further probe.

A packet that is only late arrives within the spread of one-way delays
after any later packet of its QP, so it is never NACKed when ``R`` exceeds
that spread. Software chooses ``R`` as the spread that packets of one QP
see in the fabric (largest one-way delay minus smallest), measured in a
loss-free round, plus 1 us. ``R`` belongs to the QP's receive direction,
so at a requester it is the spread of the READ_RESP packets from the
responder. The message credit does not bound ``R``, because the decision
does not count later PSNs. A GAP NACK can only repair a loss before the
sender's timeout if ``R + 1`` microseconds, one ``ACK_DELAY`` and the round
trip together stay below the sender's initial timeout ``T0``. Software must
choose ``R`` and ``T0`` so, because the hardware checks neither. Otherwise
every loss is repaired by the timeout, as a retry.

The sender keeps per QP ``una`` (the oldest unacknowledged PSN), ``next``
(the next new PSN), a resend cursor and a scoreboard of the PSNs in
``[una, next)`` that the peer has SACKed. The responder keeps the same state
for its READ_RESP packets, which use its own send sequence, and the
requester NACKs their holes by the same rule. Every ACK is processed as
below, NACKs included, in the order the tracker takes them. Plain ACKs that
the tracker's ACK queue has merged are processed as the one ACK they became
(see Tracker event rate). The queue merges only ACKs that lie at or before
``next``, so an ACK outside ``[una, next]`` changes nothing that another ACK
does, and every ACK has the effect it would have alone. The one exception is
the count of a plain ACK behind ``una`` that a later plain ACK merged into,
which is not counted (see Tracker event rate).

* An ACK whose cumulative PSN is outside ``[una, next]`` is dropped
  (``ACK_WINDOW``) and changes nothing but its ECN echo, which is still
  raised (see ECN). Otherwise ``una`` moves to the
  cumulative PSN and the SACK bitmap is merged into the scoreboard. A SACK
  bitmap that marks a PSN at or beyond ``next`` is ignored as a whole, and
  the rest of the ACK is taken.
* The cursor always lies in ``[una, next]``, and it is raised to ``una``
  whenever ``una`` passes it. A PSN ``p`` is at or past the cursor when
  ``(p - una) mod 2^24`` is at least ``(cursor - una) mod 2^24``.
* A GAP NACK naming ``p`` then resends ``p`` once, if ``p`` is in
  ``[una, next)``, not SACKed, not refused and at or past the cursor. Only
  then the cursor moves to ``p + 1``. The cursor never moves back, so a NACK
  never resends a PSN twice. Only a timeout resends it again.
* Each such resend counts ``RETX_NACK`` (48) once, sends one rate hook
  event of kind 1 and restarts the QP's timer with its current timeout
  (see Timeouts).
* No other ACK declares a PSN lost.

A lost NACK, a lost resend and a loss with no later packet of its QP (the
last PSNs sent before the QP falls silent) are repaired by the timeout.

Refused PSNs
~~~~~~~~~~~~

A RESOURCE or RNR NACK names one refused PSN. The requester remembers every
refused PSN of the QP in ``[una, next)``, up to the whole window, and not
only the last one.

* A NACK that a later ACK has overtaken in the fabric carries a cumulative
  PSN behind ``una`` and is dropped (``ACK_WINDOW``) like any such ACK, but
  its refused PSN is still remembered if it lies in ``[una, next)``.
* A refused PSN is not declared lost by the loss decision.
* It is forgotten when it is acknowledged, SACKed or resent by a timeout.
* At the next expiry of the QP's timer, every refused PSN still remembered
  is resent exactly once. That expiry counts ``RETX_NACK`` (48) for each of
  them, restarts the timer with the current timeout, and is not a retry:
  the retry count, the timeout, ``TIMEOUTS`` and the rate hook do not move,
  and nothing else is resent.

A peer that keeps refusing a PSN therefore sees it once per timeout for as
long as the QP lives, and the QP never reaches its retry limit through
refusals. The refused PSNs are kept in the QP's scoreboard. While the pool
of 512 scoreboards is empty, a QP without one keeps only the last refused
PSN, and earlier ones are recovered by a timeout, which counts a retry.

Loss figure accounting
~~~~~~~~~~~~~~~~~~~~~~

For the loss figure (retransmitted packets at most 1.2 times the lost
packets), both directions of the fabric are counted over the whole run.

* The loss applies to data packets only, first sends and resends alike, in
  both directions. Each one is dropped by the fabric model with a
  probability of 1 %.
* Goodput is taken in the steady state, from the cycle in which 10 % of the
  round's payload bytes have been written at the responder's host to the
  cycle in which 90 % have, over the bytes written between them. A loss
  among a QP's last packets waits for the sender's timeout, which is longer
  than the whole round, so the last 10 % of the bytes are left out.

* Data packets are the frames with opcode WRITE, WRITE_IMM, SEND, READ_REQ
  or READ_RESP. ACKs, NACKs, ACK_REQ and probes never count, although their
  loss can cause resends.
* Lost data packets are the data packets that the fabric model drops, first
  sends and resends alike.
* Retransmitted data packets are the data packets sent with flag bit 3
  (retransmission), counted by the fabric model as they leave the sending
  instance, before its loss decision.
* ``RETX_NACK`` plus ``RETX_TIMEOUT`` of an instance counts the PSNs its
  tracker queued for resending. The scheduler skips a queued PSN that has
  been acknowledged in the meantime, so this sum is at least the instance's
  retransmitted data packets.

Tracker event rate
~~~~~~~~~~~~~~~~~~

The retransmission tracker takes one operation per cycle over all QPs and at
most one operation of one QP every three cycles. An operation is a command, a
Read retirement, a timer expiry, an ACK or a run of sent packets. Sent
packets and ACKs wait in two queues in front of the tracker, and both queues
merge events of one QP while they wait, so one operation can stand for
several events.

Sent packets wait in a sent queue of 16 entries. Resends are discarded at
its input, also while it is full, because the tracker takes nothing from
them. The youngest entry
of a QP is its open entry, and an entry is closed when a later one of its QP
is allocated. A new sent packet is merged into the open entry of its QP when
all of these hold:

* the entry has the packet's generation and holds fewer than 8 packets,
* the packet's PSN is the entry's first PSN plus its packet count,
* either both the entry and the packet are read responses, or the entry
  holds messages whose last packet has ``last`` set and the packet is a
  whole one-packet message (``last`` set, not a read response, not a
  READ_REQ) whose MSN is the entry's first MSN plus its packet count,
* the entry is not the head of the queue.

Otherwise the packet takes a new entry. The queue takes a packet in every
cycle in which it has a free entry or the packet merges and the stream is not
held for the ACKs (under Tracker event rate), and holds the scheduler's sent
stream otherwise.

ACKs wait in the ACK queue of 32 entries. A plain ACK carries no NACK
(``nack`` 0), no SACK bitmap and no ECN echo. Only a plain ACK that is in
reach may merge, which is decided by a reach table of 16 recently sent QPs
in front of the queue. Each table entry holds a QPN, a generation and
``high``, the PSN after the last first send of that QPN that the sent queue
took (read responses included, resends not).

* A first send of a QPN that the table holds sets the entry's ``high`` to the
  packet's PSN plus 1 and its generation to the packet's.
* A first send of any other QPN replaces the entry under a round-robin
  pointer, which then moves on.
* A command for the QPN taken by the tracker removes its entry, and a first
  send of that QPN in the same cycle writes nothing.
* Each of these changes the table in the cycle after the sent packet or
  the command is taken.

An ACK reads the table in the cycle after it arrives at the queue, so every
first send the table shows was taken before the ACK arrived, and the ACK's
record of queued sent entries (below) names its entry while it waits.

A plain ACK with cumulative PSN ``p`` is in reach when the table holds its
QPN and generation and ``(high - p) mod 2^24`` is at most 256. The ACK waits
for its QP's sent entries queued before it (below), so ``next`` has reached
``high`` when the tracker takes it, and ``next - una`` never exceeds 256. An
ACK in reach therefore lies at or before ``next``, and if it is outside
``[una, next]`` it is behind ``una``.

The youngest queued ACK of a QP and generation is its open entry while it
is in reach and does not leave the queue in the same cycle. Every other ACK, plain or not, takes an
entry of its own that is not open and closes the open entry of its QP and
generation. ACKs of one QP are therefore never reordered across a NACK, a
SACK, an ECN echo or an ACK out of reach. A new ACK in reach meets the open
entry of its QP and generation as follows, with PSNs and credits compared
modulo 2^24 within half the space:

* When its cumulative PSN and its credit are both at or after the entry's,
  it is merged, and the entry takes its PSN and credit.
* When its PSN is at or after the entry's and its credit is before the
  entry's, it takes a new entry, which becomes the open one.
* When its PSN is before the entry's, it is stale and is discarded. The
  entry counts it, and when the tracker takes the entry for a QP in RTS of
  the entry's generation it adds these discards to ``ACK_WINDOW``. A stale
  ACK that finds three already counted takes an entry of its own, which is
  not open, and closes the open entry. It is dropped and counted when the
  tracker takes it.

Otherwise an ACK in reach takes a new entry, which becomes the open one. An
older ACK that a later one merges into is taken with it, and the merged ACK
counts ``ACK_WINDOW`` once if the tracker drops it. A merge never lets an
ACK outside ``[una, next]`` change what another ACK does, because every
merged or discarded ACK is at or before ``next`` and a merge keeps a PSN
and a credit at or after those of both ACKs. A discarded ACK is always
behind ``una`` when the tracker takes its entry. The one difference is the
count. An ACK behind ``una`` that a later one merges into is not counted,
so ``ACK_WINDOW`` is a lower bound when plain ACKs of a QP arrive out of
order. The verdict stream is held at the same fill level as without
merging, with the ACK being merged counted as an entry.

An ACK is not taken while the sent queue holds an entry of its QPN that was
queued before the ACK arrived, whatever the entry's generation. Each ACK
entry records those sent entries (and the one its QP's sent packet enters in
the same cycle), a merge joins the records of both ACKs, and a record clears
as its sent entry leaves. A waiting ACK at the head holds the ACKs of every
QP behind it.
While the ACK at the head waits, expiries and sent runs are taken, so the
wait ends after at most the 16 sent entries.

A run of ``k`` sent packets with first PSN ``p`` and first MSN ``m`` is
applied in one operation exactly as its packets would be one after another:
the first packet as it was sent, and packet ``i`` (``i`` from 1 to
``k - 1``) with PSN ``p + i``, MSN ``m + i`` and ``last`` set. A run of read
responses holds only read responses, and its packet ``i`` has PSN ``p + i``
and no message. ``next``, the highest MSN sent, the message slots, the credit
wait and the timer come out as they would after the last of them. The one difference is the timer's
mark: a timer that the run starts records every PSN of the run as
outstanding, because all of them were sent before the tracker took the run.
A run changes the timer's link at most once. A merged ACK is processed as
one ACK, as under Reliability.

A QP gets a scheduler decision at most every 3 cycles (Scheduling), so it
sends at most one packet every 3 cycles, and its peer sends at most one ACK
per accepted packet. A run carries up to 8 sent packets and a merged ACK any
number of plain ACKs, so one run and one ACK of the QP, two operations in 6
cycles, cover up to 8 of its packets. The tracker then does not hold a QP
below the scheduler's rate while the peer's ACKs are plain. An ACK that
carries a NACK, a SACK bitmap or an ECN echo takes an operation of its own.

Over all QPs, with the peer ACKing every one-packet message, an instance
sends at most ``1 / (1/S + 1/A)`` packets per cycle, where ``S`` is the
average number of packets in a run and ``A`` the average number of ACKs
that an ACK operation stands for. Without merging both are 1 and the bound
is one packet every two cycles. The 0.9 packets per cycle of Scheduling needs
1.8 events per cycle, which one operation per cycle covers once ``S`` and
``A`` average 1.8 or more. Events merge only while they wait, so the
averages grow with the load. A QP merges only while an earlier run or ACK of
it still waits, and the sent queue holds 16 entries, the ACK queue 32 and the
reach table 16 QPs, so with many more busy QPs than entries each QP rarely
has two events waiting and the bound falls toward one packet every two cycles.
With more than 16 QPs sending in turn, the table replaces each entry before the
ACKs of its packets come back, so no ACK merges and ``A`` is 1. Commands, Read
retirements and expiries take operations from the same cycles. These figures assume an ``ACK_DELAY`` of 8
cycles or more. With a shorter delay, a one-packet message that retires
after its timer ACK draws a second ACK, so a packet can take three events and
the ACK verdicts of one QP can wait behind one another.

Commands and Read retirements are taken first. An expiry that can be taken
is taken next in three cases: no ACK or sent run can be taken, one ACK or
sent run has been taken since the last expiry, or two have while both an ACK
and a sent run can be taken. Otherwise an ACK or a sent run goes first, and
between the two the tracker keeps a balance: the ACK operations taken less
the sent packets taken, held between -16 and +16. When both an ACK and a
sent run can be taken, the sent run is taken while the balance is above zero
and the ACK otherwise. When only one of them can be taken, it is taken
whatever the balance.

While an ACK can be taken, the sent packets taken exceed the ACK operations
taken by at most 23 (a balance of 16, and a run of 8 taken at a balance of
1). Sent packets taken while no ACK can be taken also lower the balance, but
those that would take it below -16 are not counted. An ACK often waits for
the run of its own packet and then for its QP's two cycles, and runs are
taken in those cycles, so at full load the balance can sit at -16. The sent
queue therefore holds the scheduler's sent stream while the balance is at
-16 and 4 or more ACKs wait in the ACK queue, and a full sent queue holds
it as well. The ACK queue also paces the stream, whatever the kind of the
ACKs in it. While 10 or more ACKs wait, a first send is taken only after two
ACK operations since the last one (a credit of two operations, refilled
whenever fewer than 10 wait), so a packet can draw an ECN echo beside its
ACK. While 12 or more wait, no sent packet is taken. Every one of these
holds is lifted in the cycle after any result queue of the tracker lacked
room, because the resend queue drains through the scheduler, whose resends
come back through the sent stream. The pacing acts only on new sends, so
the ACKs of packets already sent, GAP NACKs and the answers to resends can
still take the ACK queue to its verdict hold, and so can ACKs that wait
while a result queue other than the resend queue is full.

While fewer than 12 ACKs wait, a peer that floods ACKs still leaves a sent
run one operation in every 18 or fewer, or every 27 with expiries. An operation that the tracker can take (its
QP has no operation in the last two cycles and its results have room) is
passed over by at most two operations of other kinds if it is an expiry, 25
if it is an ACK and 26 if it is a sent run. While ACKs or sent runs wait,
expiries get at most every second operation, and every third when both
wait, so a mass timeout slows the ACK and sent streams by at most a half and
never stops them. Expiries that wait alone are taken back to back. The one
exception is the order stated under Lost NACK against the timeout: an expiry
goes ahead of an ACK of its own QP. That ACK counts as one that cannot be
taken, so the two never wait for each other.

The timer wheel holds a QP at a slot no later than its deadline and moves it
only when the deadline comes earlier than that slot, or when the clock has
reached that slot and the expiry of it has not yet been taken. An ACK or a
sent run that moves the deadline later, and a timer that stops, otherwise
leave the wheel as it is. When the wheel reaches the slot of a QP whose
deadline has since moved later, the expiry is taken as an operation that
places the QP at its deadline and does nothing else. A QP has at most two
such expiries in any period of its timeout, and one per period while ACKs
keep moving its deadline. The QP is placed then, when its timer starts while
it is off the wheel, when its deadline comes earlier (its timeout falls back
to ``T0``), and when a new deadline finds its slot reached but not yet taken.

A packet's sent event enters the scheduler's sent stream when the packet
leaves the scheduler, and the sent queue takes it in the next cycle unless
the queue holds the stream. An ACK that arrives while the sent event of its
PSN is in the sent queue waits for it (above). Only a sent event held in the
stream is not waited for, so an ACK can overtake its PSN's sent event only
when the queue holds the stream for longer than the packet's round trip, which crosses two egress builders, the fabric twice and the peer's
receive pipeline. Such an ACK has its cumulative PSN beyond ``next`` and is
dropped as ``ACK_WINDOW``, and the messages it covers wait for a later ACK
or the timeout.

The completion tracker takes a send open and one other event per cycle (a
command, receive open, byte count, acknowledgment or recheck). A send
message needs its open and its acknowledgment, and a retirement takes no
further event unless its successor is already done, so one-packet messages
retire at up to one per cycle. An acknowledgment waits while a send open is
queued ahead of it that is not taken in the same cycle, and it is not taken
in the cycle of an open of its own QP.

Read retirements wait in a queue of 8. When it is full, the completion
tracker holds the next Read retirement and every retirement behind it
until there is room, so no retirement is lost and their order is kept.

Timeouts
~~~~~~~~

Each QP has one retransmission timer on a wheel of 1 us slots derived from
``US_CYCLES``. Its initial timeout ``T0`` is ``timeout_us`` microseconds (4
to 1,000). With ``k`` retries since the last progress, the timeout is
``T(k) = min(T0 * 2^k, 1000)`` microseconds. A QP_ATTR that changes
``timeout_us`` takes effect at the next return to ``T0``.

The timer is armed while the QP is in RTS and any of these holds:

* a PSN in ``[una, next)`` is unacknowledged,
* every message the credit allows has been started (the highest MSN sent
  is ``credit + 7``), so new work waits on message credit,
* a Read of the QP has its READ_REQ PSN acknowledged but has not retired
  (its send CQE is not yet posted, see Completion rules).

The timer is started when it becomes armed, and restarted with ``T(k)`` at
every forward move of ``una``, at every ACK that answers (below), at every
expiry and at every resend on a GAP NACK. Other events leave the
deadline where it is. An expiry acts in this order, and the first case that
applies is taken:

1. Refused PSNs are remembered: they are resent as under Refused PSNs. This
   is not a retry.
2. The retry count is 7: the QP moves to ERROR. The open send WQEs complete
   with status RETRY in MSN order, and the flush that follows completes the
   WQEs not yet started with FLUSH. Nothing is sent.
3. A PSN is unacknowledged: every PSN that was already in ``[una, next)``
   when the timer was last started and that is not SACKed is resent once and
   counts ``RETX_TIMEOUT`` (49). ``una`` is always among them. The cursor
   moves past the last of them if it is behind, and the remembered refused
   PSNs are forgotten. PSNs sent after the timer was started are left to the
   GAP NACKs and to the next expiry, which restarts the timer and so
   covers them.
4. Otherwise the QP waits for credit or for a Read: one ACK_REQ is sent to
   the peer on the QP's lowest enabled path and counts ``ACK_REQ`` (51).

Cases 2 to 4 are retries. Each one counts ``TIMEOUTS`` (50) once, sends one
rate hook event of kind 2 (cases 2 and 3 only), increments the retry count
and doubles the timeout up to 1 ms. ``TIMEOUTS`` therefore moves by exactly
the number of retries, the last one included.

The retry count returns to 0 and the timeout to ``T0`` at any forward move
of ``una``, and, while every PSN is acknowledged, at any ACK of the QP in
window. The peer answers an ACK_REQ with such an ACK, so a live peer never
lets the count grow, and a QP waiting on a slow peer sends one ACK_REQ per
``T0``.

Without progress and without an answer, the QP sends seven retries and the
eighth expiry moves it to ERROR. That expiry comes
``sum(T(k), k = 0..7)`` microseconds after the last progress or answer, for
example 5,500 us for ``T0`` = 100 and 1,020 us for ``T0`` = 4. Each interval
may end up to 1 us early, because deadlines are kept in whole slots, and up
to 64 cycles late while few timers expire together. The expiries of QPs
whose deadline has moved past their slot count among the timers that expire
together. Expiries are taken with ACKs and sent runs as stated under Tracker
event rate, so the last of many timers due in one slot can end later than
that. A timeout never ends early by more than the 1 us of the slot, whatever
the load. An expiry that the tracker cannot take for 1,024 us or more (its
results held for that long) can end a lap of the wheel, 1,024 us, late.
The wheel's walk and the moves of deadlines take turns, so deadlines that
keep moving never hold back an expiry.

Every PSN that an expiry resends (cases 1 and 3) or that is declared lost
(see Loss decision) is offered to the scheduler on the retransmit queue within
``1 + sum(r + 1)`` cycles of the decision, where the sum runs over the resend
requests queued up to and including its own and ``r`` is the number of runs of
consecutive PSNs in a request. An expiry is decided 2 cycles after the tracker
takes it. At most 8 requests wait and one is being cut into runs, so with at
most 8 PSNs in flight per QP (at most 4 runs a request) the bound is 46
cycles. Cycles in which the scheduler holds the retransmit queue or the rate
hook holds the loss port are not counted.

A PSN resent by case 3 has been outstanding for at least one timeout. With an
initial timeout well above the round trip under load, case 3 therefore resends
only lost PSNs and PSNs whose every ACK was lost. The figure's conditions (64
QPs, 16 paths, reordering up to 128 packets, 1 us host latency) use 100 us,
with the reorder time set from the delay spread of a loss-free round as
under Loss decision. A loss among the last PSNs of a QP's sequence is
repaired by a GAP NACK when a later PSN of the QP arrives, and by case 3 when
none does.

Lost NACK against the timeout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tracker takes the events of one QP one at a time. An expiry and an ACK
offered to it in the same cycle are taken expiry first. Where a GAP NACK
naming ``p`` meets an expiry of the same QP that resends unacknowledged PSNs
(case 3 of Timeouts), ``p`` is resent exactly once, as follows.

* The NACK is lost in the fabric before the expiry: the expiry resends ``p``
  (case 3, one retry, ``TIMEOUTS`` and ``RETX_TIMEOUT`` count it). The
  receiver does not NACK the same hole again, and a later ACK resends
  nothing, because only a GAP NACK declares a loss.
* The NACK arrives at the expiry and is taken second: as above, and the
  NACK resends nothing, because ``p`` is below the cursor.
* The NACK is taken first: ``p`` is resent on the NACK (``RETX_NACK``) and
  the timer restarts, so the expiry that was due is dropped. The retry
  count does not move, and ``TIMEOUTS`` does not count.

In every order ``RETX_NACK + RETX_TIMEOUT`` counts ``p`` once and ``p``
leaves the sender once more. Where the expiry instead resends remembered
refused PSNs (case 1), it resends only those and counts no retry, and a
NACK taken second still resends ``p`` on its own (``RETX_NACK``). Where the
expiry moves the QP to ERROR (case 2), ``p`` is not resent at all.

Responder failure after acknowledgment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A responder may acknowledge a READ_REQ and then fail (its QP goes to ERROR,
or it is destroyed) before every READ_RESP has arrived. The requester follows
these rules:

* A Read is done only when its READ_REQ PSN is acknowledged and its
  READ_RESP bytes all have write responses.
* The requester's timer stays armed while any Read of the QP is incomplete,
  even when every PSN it sent is acknowledged (see Timeouts). Each expiry
  sends ACK_REQ and counts a retry.
* A live responder answers every ACK_REQ and resends missing READ_RESP
  packets on its own timeout, because they belong to its send sequence. A
  failed responder drops the ACK_REQ (``QP_STATE`` or ``GEN``) and sends
  nothing, so after seven retries the eighth expiry moves the requester QP
  to ERROR and the Read completes with status RETRY.
* READ_RESP packets for a Read that has completed or been flushed fail the
  read tag check and are dropped (``READ_TAG``).

A responder QP can itself reach its retry limit while READ_RESP packets are
unacknowledged, for example when the requester has failed. It then moves to
ERROR like a requester (case 2 of Timeouts): its read jobs are abandoned,
its own open send WQEs complete with RETRY, and it sends no further
READ_RESP, ACK or NACK for the QP. The peer sees only silence. If the peer
QP is still alive, its Read stays incomplete, its ACK_REQs are dropped at
the responder (``QP_STATE``), and it moves to ERROR after its own eight
expiries with the Read completing RETRY.

Path selection
--------------

Each data packet of a QP is sent on one of the QP's usable paths: those set
in its ``path_mask`` and not excluded. The choice is a fixed function of the
PSN, the QPN and the usable set, so no per-packet state is kept.

* The key is ``bitrev10(psn[9:0]) ^ hash[9:0]``, where ``bitrev10`` reverses
  the order of ten bits and ``hash = ((qpn * 1673) mod 4096) >> 2``.
* The usable paths are listed in increasing index, ``u`` of them. The packet
  goes on entry ``(key * u) >> 10`` of the list.
* A retransmission goes on the entry after that one (the first entry after
  the last).
* A QP whose every enabled path is excluded uses all its enabled paths as if
  none were excluded. A QP with an empty mask sends on path 0.

In any aligned run of 32 PSNs every usable path carries ``floor(32/u)`` or
``ceil(32/u)`` of the first transmissions, and in an aligned run of 1,024
PSNs ``floor(1024/u)`` or ``ceil(1024/u)``. The hash spreads QPs of any
stride. For 64 QPs numbered ``q0 + s*k`` (``k`` from 0 to 63, ``s`` 1, 32,
33 or 64) that each send ``n`` packets from one common first PSN over the
same 32 usable paths, every path carries at least ``n`` and at most ``3n`` of
the ``64n`` packets. Over the same 16 usable paths every path carries at
least ``2n`` and at most ``5n``.

Exclusion
~~~~~~~~~

Every rate hook event is a strike against its QP and path. A LOSS or TIMEOUT
event is charged to the path the PSN was first sent on. For this the
selector keeps, per QP, the usable set before the last change of its usable
paths and ``epoch``, the PSN after the newest first transmission that was
given a path under that older set. A PSN ``p`` with
``0 < (epoch - p) mod 2^24 < 2^23`` is charged under the older set and every
other PSN under the current set.

Only one older set is kept. When the set changes again while PSNs sent under
the older set can still be outstanding, a later LOSS or TIMEOUT of a PSN
sent before the previous change is raised with the path that PSN has under
the older set that is kept, and it strikes nothing. A scan that finds at
least 256 first transmissions since the last change drops the older set,
because no PSN sent under it can still be in the window. QP_CREATE and
QP_MODIFY start a QP without an older set.

The probe timer ticks every ``PROBE_US`` microseconds, and at each tick a
scan visits every QP in turn, one per cycle (4,096 cycles), and clears the
strikes of its paths that are not excluded.

* A path is excluded when its strike count reaches ``STRIKE_LIMIT`` (reset
  4) between two scans of its QP. ``2 * STRIKE_LIMIT - 1`` strikes within one
  probe interval therefore always exclude it.
* From the cycle the excluding event is presented on the rate hook, no data
  packet of the QP is given the path. Packets that already hold a TX buffer
  slot are still sent, at most 64.
* The excluded path's share is spread over the remaining usable paths by
  the rule above, so each carries ``floor(32/u)`` or ``ceil(32/u)`` of every
  aligned run of 32 PSNs.
* ACKs, NACKs and PROBE_REPLY go back on the path of the packet that caused
  them and are not affected by exclusion.

Probes
~~~~~~

At every scan, a QP in RTS with excluded paths sends one PROBE (transport
header only, ``dqpn`` and ``dgen`` of the peer QP) on the next excluded path
after the one it probed last, in increasing index with wrap. The peer
answers a PROBE in RTS at once with a PROBE_REPLY on the same path. A
PROBE_REPLY for the QP's current generation clears the path's exclusion and
strikes, and data uses the path again from then on. A healed path of a QP
with ``k`` excluded paths is therefore reinstated within ``k`` probe
intervals plus the scan (4,096 cycles) and the round trip. A lost PROBE or
PROBE_REPLY strikes nothing, and the path is probed again in its turn. A QP
never waits for a probe, because a fully excluded QP sends on every enabled
path.

Completion rules
----------------

* Completions post in MSN order per QP and direction. A message retires only
  when it and every earlier message of the same QP and direction are done.
* Receive side: SEND and WRITE_IMM post a receive CQE. A plain WRITE and a
  READ_REQ retire without one. A message is done when its written bytes
  equal ``mlen``, each counted from the write response of its placement
  write, or at acceptance for a zero-length message and a READ_REQ.
* Send side: every WQE posts a send CQE. WRITE, WRITE_IMM and SEND are done
  when their last PSN is acknowledged. A Read is done as stated above.
* The CQE's W beat is accepted within 48 cycles of the moment its message
  is done, which for a message with payload is the last write response.
  Where an earlier message of the same QP and direction is still open, the
  count starts at that earlier message's CQE, or when that message is done
  if it posts no CQE. The 48 cycles do not count these waits:

  - the time a retirement waits for room in a full CQ, which ends at the
    ``CQ_DB`` write that makes room,
  - the time a CQE waits for the host's write response to free a write ID
    of its port. Payload bursts never take the last free IDs from a waiting
    CQE, but a CQE that finds all 64 write IDs of its port outstanding (for
    example when the CQEs of many QPs on one port arrive faster than one per
    6 cycles at a 1 us host latency) waits for a write response,
  - cycles in which the host holds ``awready`` or ``wready`` low while a CQE
    of that port waits for it.

  Every other wait counts, the CQEs of other QPs and CQs ahead of it
  included.
* A full CQ holds the retirement, and every later one of that QP and
  direction, until the consumer index moves. Each held retirement counts
  ``CQ_FULL`` once. Nothing is dropped. A ``CQ_DB`` write that makes room
  releases every retirement that the room allows, on every QP held by that
  CQ, without a further doorbell.

Counter chunks
~~~~~~~~~~~~~~

Each QP direction needs one chunk of 8 counters from a pool of 512 while it
has open messages. The chunk is taken by the first message that opens an
empty window and returned when the window empties again. A send allocation
never takes the free count below ``RX_RESERVE``, so that many chunks are
always left for receive windows. The whole register value is compared, so a
reserve at or above the pool size gives no send chunk, so software must keep
``RX_RESERVE`` below the pool size, or no send message of a QP without a
chunk ever starts.

When a QP direction needs a chunk and none can be given, it is refused and
joins the waiter queue of its direction, once, however often it is refused
while it waits. A refused receive message drops its packet with cause
``MSG_WINDOW`` (NACK RESOURCE), and the peer resends it at its next timeout.
A refused send message is held by the scheduler. Each join counts
``CHUNK_WAITS``.

While either waiter queue is not empty, the pool is short and holders give
their chunks back:

* A QP that holds a send chunk starts no new send message. Messages already
  started run to completion.
* A QP that holds a receive chunk keeps advertising the MSN credit it had
  when the shortage began, so the peer starts no message beyond the current
  window. A retirement while the pool is short that leaves the QP holding
  its receive chunk does not move the advertised credit and sends no ACK.
  The retirement that gives the chunk back, and the first retirement after
  the shortage, advertise the true credit again. A QP without a receive
  chunk advertises its true credit.
* Every chunk freed while a queue waits goes to the head of a queue, the
  receive queue first. A send waiter is served only while the free count
  is above ``RX_RESERVE``. The chunk is held for that QP direction and
  taken by its next message. One chunk per direction is held for a waiter
  at a time. Chunks freed meanwhile stay free, and the next waiter is served
  when the held chunk is taken or withdrawn. A grant not taken within 2,000
  microsecond ticks (``US_CYCLES``) is withdrawn, and the QP leaves the
  queue and rejoins at the tail when it is refused again.

When no chunk is free in the lists and no send waiter holds the chunk offered
to the send side, a receive window takes that chunk over. It also takes over
a chunk granted to a send waiter once the free count has fallen to
``RX_RESERVE``, and that waiter rejoins at the tail when it is refused again.

A chunk held for a waiting QP direction is refused to every other QP
direction, which joins its queue. A receive message is refused only when
the packet that would open it passes every earlier check (Drop causes), so
a QP joins the receive queue only through a ``MSG_WINDOW`` drop of its own.

A test can observe that no QP direction is refused for ever: a refused QP
whose peer keeps resending is served after the waiters ahead of it in its
queue, one grant at a time. Each of those grants waits for a free chunk,
which takes at most one window lifetime of the holders, and is then taken
or withdrawn within 2,000 microsecond ticks, so a QP with ``k`` waiters
ahead of it waits at most ``k + 1`` such rounds. This bound holds while no
grant is taken over by a receive window at the reserve, because a send
waiter whose grant is taken over rejoins at the tail. Resource refusals are counted under ``MSG_WINDOW`` (drops) and
``CHUNK_WAITS`` (joins), and they are never counted as retries.

A QP command takes a waiting QP direction out of its queue. QP_CREATE,
QP_DESTROY and QP_MODIFY to RESET do this for both directions, and a move to
ERROR (QP_MODIFY or QP_ERROR) for receive only, because a send side in ERROR
still fetches its WQEs to flush them. A grant held for that QP direction
passes to the next waiter before the command is done, and its place in the
queue is skipped without a grant when it reaches the head. The QP direction
joins again only at the tail, once the next command has been taken and its
old place has left the queue, so a refusal before then is not counted in
``CHUNK_WAITS``.

Send side
---------

Scheduling
~~~~~~~~~~

The scheduler keeps queues of ready QPs and decides one operation per cycle
in a pipeline of three stages (state read, send record read, decision and
write-back). A QP has at most one operation in the pipeline, so it gets a
decision at most every 3 cycles. SQ doorbells, retirements and ACK updates
are written beside the pipeline and never take a decision slot.

A QP leaves the queues when it has nothing to send. It comes back when a
WQE fetch of the QP ends, when a doorbell raises its producer index while no
fetch of the QP is out, when a send chunk is offered to it, or, if it left
waiting for window, credit or send records, on its next ACK or retirement.

* A QP that has a message ready sends at least one packet every 8 cycles
  while nothing else is ready.
* Across QPs the scheduler decides up to one packet per cycle. With ten or
  more QPs ready, one-beat payloads and a host, builder and ACK path that keep
  up, it must send at least 0.9 packets per cycle. This figure is not yet
  met (see Limitations).
* Which ready QP goes next is free. Within a QP, read responses go before a
  new message only between messages, and packets leave in the order they are
  decided, so first sends leave in PSN order. Packets of different QPs may
  pass each other.
* A resend queued by the retransmission tracker is decided ahead of new
  packets. No new packet is decided while a resend waits, so a resend waits
  only for the packet jobs already queued.
* A QP may have two WQE bursts out. Its messages are opened in MSN order
  whatever order the bursts return in. Bursts of different QPs are opened in
  the order their beats return, so a slow burst delays only its own QP. A
  command that restarts the QP waits until both have returned (QP lifecycle
  and flush).
* While the pool is short (Counter chunks), a QP that holds a send chunk
  fetches no new WQE, so it opens no new send message until its window has
  emptied and the chunk has gone back. If WQEs are left to fetch, the QP
  asks for a chunk again at once and is refused like any other. A QP that
  waits for a chunk takes only the chunk granted to it and reports each
  refusal to the completion tracker.
  While no QP holds the grant, a QP that finds no free chunk reports the
  refusal once and waits until a chunk is offered, and the waiters are
  offered free chunks one at a time in the order they were refused.

Read responses
~~~~~~~~~~~~~~

A READ_REQ takes a read job record at the responder. The record is kept until
every READ_RESP PSN of the job is acknowledged, because a resend needs it.
The limit ``max_rd``, however, counts only jobs whose READ_RESP packets have
not all been sent once. A job stops counting as soon as its last READ_RESP
leaves the scheduler, which is before the requester can have its data, so a
Read that retires at the requester before its ACK reaches the responder never
causes the next READ_REQ to be refused.

A READ_REQ is refused with cause ``READ_JOBS`` (NACK RESOURCE) when the QP
already has ``max_rd`` Reads of nonzero length whose responses are not all
sent, when it holds 8 read job records, or when the pool of 512 records is
empty. A zero-length Read takes a record but never counts against ``max_rd``.
A zero-length Read has no READ_RESP and is done when its READ_REQ is
acknowledged. A refused READ_REQ is resent like any other resource NACK.

A READ_REQ that holds a record never waits for room at the responder once it
retires. The responder queues the job of every retired READ_REQ, up to the
whole pool, so its read jobs never hold the receive pipeline. With the pool
in use by many QPs at once, every READ_REQ is therefore answered, by a
READ_RESP or by a READ_JOBS refusal, and ACKs and other packets of the
responder keep being taken.

Host read errors
~~~~~~~~~~~~~~~~

The outcomes of a failed WQE fetch or payload read are listed under Error
responses. The scheduler applies them as follows.

* WQEs are fetched in bursts of up to eight, or seven when the first WQE
  sits in the upper half of a 128-byte beat, and taken in ring order. A WQE
  fails when its own beat or an earlier beat of the same burst carries an
  error. WQEs in earlier beats are fetched normally and their packets are
  sent until the QP enters ERROR. Every WQE of a later burst of the QP that
  was requested before the failure reached the scheduler opens with FLUSH,
  whatever the number of QPs that fail at the same time.
* The CQE of a WQE whose fetch failed carries its QPN, MSN, generation and
  status. ``wr_id``, ``byte_len``, ``imm`` and ``opcode`` are zero, because
  the WQE was never read. The MSN counts the WQEs fetched since the QP's
  last move to RTR, so the WQE sits at ring index MSN mod ``2^sq_log2``.
* After a failed payload read, no further packet of the QP leaves the
  scheduler, first sends, resends and READ_RESPs alike, until the QP is
  moved to RESET or destroyed. Only the first failed packet of a QP gives
  ``LOCAL_HOST`` to its WQE.
* Earlier WQEs of the QP that are not done when the QP enters ERROR complete
  with FLUSH.
* A fetch issued while the QP is in ERROR opens every WQE with FLUSH, and a
  failed beat there changes nothing else.

QP lifecycle and flush
----------------------

A QP is created in RESET, moved to RTR (it receives) and to RTS (it also
sends). Software exchanges QPN, generation and first PSNs with the peer out of
band. A QP reaches ERROR by QP_MODIFY or by the hardware, flushes as described
under Execution, and returns to RESET by QP_MODIFY or to NONE by QP_DESTROY.
Because each of those commands bumps the generation, packets and write
responses of the old incarnation are recognised and ignored. A QP recreated
under the same number while old packets are in the fabric drops them with
cause ``GEN``.

FLUSH CQEs carry the generation the QP has after the flushing command (the
value QP_MODIFY returns in ``CMD_STATUS``, unchanged by QP_ERROR).

QP_CREATE, QP_DESTROY and QP_MODIFY to RESET restart the QP. The scheduler
takes such a command only when no WQE burst of the QP is out, and from the
cycle after the command is presented until it is taken, the scheduler
requests no WQE and decides no packet of the QP. A burst that is out therefore returns and opens its WQEs before
the command takes effect there, and no WQE fetched for one incarnation ever
opens in the next. Packets of the QP that the scheduler decided earlier and
that have not left when it takes the command are dropped, so none of them
leaves with the old generation. Such a command can wait for the host's read
latency. A WQE of a burst out at QP_DESTROY or QP_MODIFY to RESET completes
with FLUSH or gets no CQE. Which is free, but those that complete form a
prefix in MSN order.

QP_MODIFY to RESET and QP_DESTROY discard every completion of the QP that
has not retired when the completion tracker takes the command, whatever its
status and direction, FLUSH CQEs of WQEs fetched in ERROR included. A
retirement held by a full CQ has not retired, so it is discarded too, and
neither command waits for room in a CQ. A completion that retired before
that point has its CQE written before the command is reported done, and
CQEs already written stay in the ring. No CQE write of the old incarnation
is issued once ``CMD_STATUS`` shows either command done, and no completion
of the old incarnation reaches the new one. The CQEs that the old incarnation
does post therefore cover a prefix of its WQEs in MSN order, as the ERROR
flush rule requires. QP_DESTROY flushes the QP in every other respect
(Execution).

Completions of an earlier incarnation never retire work of a later one. Every
retirement carries the generation of its CQE, and the scheduler ignores a
retirement with a generation from before the QP's last restart.

A flush posts its CQEs only after placement of the QP has settled. Every FLUSH
CQE of the QP, and the CQE of every Read that was open when the flush began
(status ``LOCAL_HOST``, ``LOCAL_PROT``, RETRY, a remote status or FLUSH), is
written after the write response of every placement write of a packet that the
receive pipeline accepted before the flushing command passed it. Packets behind
the command are dropped. So, at the AW handshake of such a CQE, no placement
write carrying payload of that QP is outstanding on either host port.

A Read that fails at the requester (``LOCAL_HOST`` or ``LOCAL_PROT``) is held
with every later WQE of its QP until that flush, and then posts its own status.
A Read that is open at the flush posts the status it has (RETRY or a remote
status from a fatal NACK), or FLUSH when it has none. CQEs that retire before
the flush with status OK, and send CQEs of Writes and Sends completed by a
fatal NACK, are not held.

A send message is open at the flush when it has not retired by the time the
flushing command is presented to the units. A Read whose READ_RESP writes
still wait for their responses at that point is open, so it completes with
FLUSH (or its own error status) even when its last response arrives while the
flush waits for placement to settle. Nothing of the send queue retires in
that wait. Whether a message that becomes done within the few cycles of the
``CMD`` write retires first is free.

Reset behaviour
---------------

A reset returns every control register and every unit's control state to its
reset value. It does not clear RAM contents. After reset, the command engine
sweeps its QP table to NONE with generation 0, and every unit with a table
sweeps it in the same way. Every valid and ready output is low in every cycle
in which ``rst_n`` is low, the first included. Until the sweeps are done, no
AXI request is issued. Until the engine's sweep is done,
``rx_tready`` is low and commands report busy. ``STATUS[0]`` rises when the
engine's sweep is done, and ``CMD_STATUS.busy`` then follows the commands
alone. The sweeps of the other units can outlast it. Placement sweeps its MR
table (16,384 entries, one per cycle) and holds the receive pipeline until
it is done, so packets taken after ``STATUS[0]`` are checked only after the
sweep. A command written after ``STATUS[0]`` is accepted. Placement takes no
command before its sweep is done, and the context pipeline grants none while
placement holds it, so ``busy`` stays set until the sweep is done and the
command has run. The sweep therefore never overwrites an entry written by
MR_WRITE. The APB port answers from the first cycle after reset, so registers
can be read and written during the sweep. A command, a doorbell or a packet in
flight at reset is lost. ``rst_n`` is also the reset of both AXI interfaces:
the host side is reset with the block, and abandons write bursts whose W
beats are not all taken as well as responses to requests issued before the
reset.

In the first cycle after ``rst_n`` rises, an APB access is answered with
``pready`` high and no wait state, and a write to an RW register takes effect
as in any later cycle. A ``CMD`` write then gets result 2 because the sweep is
busy. A MAC beat offered in that cycle is not taken, because ``rx_tready``
stays low until ``STATUS[0]`` rises, and it is taken once ``rx_tready`` rises
(the MAC holds it).

One instance can be reset while its peer runs. Every QP of the reset instance
is NONE after its sweep, so the peer's packets are dropped there
(``QP_STATE``) without a reply. Each peer QP with work outstanding therefore
times out, reaches its retry limit and moves to ERROR, its open WQEs complete
as stated under Timeouts, and ``QP_ERRORS`` counts every such QP. A peer QP
without outstanding work stays in RTS until software moves it. Traffic
continues only after software recreates the QP on the reset instance and
moves the peer QP to ERROR, RESET, RTR and RTS again with the new generations
and PSNs exchanged out of band.

Ordering
--------

Where requests meet on one address or resource, the outcome is as follows.

* Two packets of one QP: the context pipeline runs one operation per cycle
  across QPs, and an operation of one QP at most every second cycle, so
  packets of one QP are checked at up to one per two cycles. It forwards
  the state, so the outcome is that of the two packets run one
  after the other in arrival order. Which of two copies of one PSN is
  accepted depends only on arrival order, and the other is a duplicate.
* A command against traffic: a command passes through the receive pipeline
  as an operation. Packets ahead of it see the old entry and packets behind
  it the new one. This holds for QP commands and for MR_WRITE. For an
  MR_WRITE the switch is the cycle in which its slot reaches the protection
  check (Execution).
* Internal operations against packets: the receive pipeline takes packets,
  commands, message retirements, read job returns, receive ring posts and
  ACK probes one per cycle. A packet waits at most 4 cycles and any other
  operation at most 5 cycles per internal source, 25 with the five sources.
  Cycles in which a unit holds the pipeline's output do not count.
* A doorbell against the scheduler: an SQ doorbell only raises the producer
  index, so the WQEs it covers are fetched after the doorbell is taken, in
  ring order. The scheduler's choice among ready QPs is free.
* A doorbell against a command: delivered in APB order (see Doorbells).
* Two writes to one host address: placement order between different
  messages, and between packets of one message, is free. A copy of a placed
  packet is never written again, because duplicates are dropped before
  placement. Software must not let two messages in flight target the same
  bytes.
* A CQE against a full CQ: the retirement waits (Completion rules), so a CQE
  never overwrites an entry that software has not returned.
* A key invalidation against writes in flight: MR_WRITE is done only after
  every placement write accepted before it has its response. Writes of
  packets behind it are checked against the new entry. After ``busy``
  clears, no write under the old entry is outstanding.
* A READ_REQ against an earlier Write to the same region: the read job
  starts only when the READ_REQ retires, behind every earlier message of the
  QP, so the Read returns the written data.
* A late duplicate against protection: the PSN class is decided first (see
  Reliability).
* A write response against a freed counter: it names the counter's QP and
  generation, does not match the new owner and is ignored.

Limitations
-----------

* Across ten QPs with one-packet messages one instance sends 0.712 packets
  per cycle against a peer model that ACKs every packet at once with full
  credit (``make test ONLY=small_msg_rate_peer``) and 0.457 with an instance
  as its peer (``make test ONLY=small_msg_rate``), below the 0.9 stated under
  Scheduling. The tracker needs 1.4 operations per packet at that load (see
  Tracker event rate), and each QP is held to its eight send records, which
  stay in use from the WQE fetch until the message retires, about 110 cycles
  against the peer model and 160 against an instance. With
  acknowledgments fed to it directly, the scheduler alone sends 0.892 to
  0.931 packets per cycle in Verilator over seeds 1 to 6, below 0.9 at seeds
  1 and 6, and 0.908 to 0.930 in the simulator (``make test
  ONLY=tx_sched_rate``). A QP that has sent all it holds still spends a
  decision on its
  next fetch, and one that waits for a send chunk polls for it.
