Known issues
============

Each line names a failing test, a missed target or a feature not yet built,
with its reason. The test runner reads the lines that start with "- test" and
does not fail CI on them.

Tests
-----

No test of ``dv/tests.txt`` fails at this landing.

Targets
-------

- Figure 2 (1 % random loss: retransmitted packets at most 1.2 times the lost
  packets, goodput at least 85 % of the loss-free figure) is not measured. The
  ``loss`` test checks that every message completes correctly under 1 % loss,
  but counts neither retransmissions nor goodput.
- Figure 3 (10 % of ingress packets corrupted across at least ten defect
  classes) is not measured as one run. ``defects`` (17 classes), ``corrupt``
  (1 % of frames) and ``hostile`` (76 frames, 17 causes) check the drop
  counters, the host writes and the completions.
- Timing at 384 MHz is not shown for the whole design. Single units were
  synthesized at the slow ASAP7 corner by their designers (placement, host
  port, CRC, parser and builder headers, completion window); the full design
  was not.

Features not yet built
----------------------

- A requester does not keep its timer armed while an acknowledged Read waits
  for its response, so a responder that fails after accepting a READ_REQ
  leaves the requester's Read open. The protocol model shows the stuck state.
- Counter chunks are not shared fairly when the pool runs out: busy QPs keep
  their chunks and other QPs are refused with resource NACKs that are never
  counted as retries.
- Flush CQEs are not held until the placement writes accepted before the flush
  have their write responses. MR_WRITE, QP_DESTROY and QP_ERROR do wait.
- The retransmission tracker remembers one resource or RNR NACK per QP; other
  refused PSNs wait for a full timeout, which counts a retry.
- A Read can retire at the requester before its ACK reaches the responder, so
  the next READ_REQ can be refused once with a resource NACK.
- The scheduler sustains about 0.5 packets per cycle across QPs, not one.
- The retransmission tracker takes one event per QP every 3 cycles, and its
  ACK update stage (a 256-bit shift, merge and search) has not been timed.
- The QPN hash of the path selector spreads QPs with consecutive numbers, but
  QPs numbered with some strides (for example 33 apart) share a path.
- The steering bit cannot be set below 12.
- ``CTRL.enable`` is not used by the parser and the builder.
- A short frame of a non-IP EtherType counts as RUNT, not ETHERTYPE.
- The command engine queues 16 hardware errors per source; more at once are
  lost (an assertion fires).
- ``make coverage`` (line, branch and cover points) is not set up.
- Formal proofs of the completion tracker, the retransmission tracker and the
  context pipeline are not written, and ``make formal`` is not in CI. The two
  proofs that exist are bounded (12 and 28 cycles).
- ``make synth`` and ``make pnr`` are not set up: no full-size synthesis, no
  layout, no equivalence check and no netlist simulation from an unknown
  state. Arrays over 4,096 bits are not yet mapped to RAM macros.
- No top-level test runs 512 or more QPs (receive reserve of counter chunks),
  marks ECN in the fabric, or injects AXI error responses.
