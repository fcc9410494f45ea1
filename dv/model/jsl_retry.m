-- Retry protocol of two endpoints over a lossy, reordering channel.

const
  WIN: 2;        -- receive and send window in PSNs
  PMOD: 8;       -- PSN space, small so that PSNs wrap
  NMSG: 2;       -- messages an endpoint posts per incarnation
  MAXPSN: 4;     -- PSNs an endpoint sends per incarnation
  MWIN: 2;       -- message window of the receiver
  CHAN: 3;       -- packets in flight
  LIMIT: 1;      -- timeouts without progress before ERROR
  WRITE_PKTS: 2; -- packets of a Write message
  RECREATE: false;  -- destroy and create both QPs once, old packets in flight
  FAIL: false;      -- the responder fails once after acknowledging a Read
  MERGE: false;     -- plain ACKs to one endpoint are merged before the window
  LATE: false;      -- sent PSNs reach the window later, in runs
  FORGE: false;     -- the channel carries one forged plain ACK
  REACH: true;      -- only ACKs in reach of the sender's high merge
  CREDIT_MAX: false;  -- a merge keeps the newer credit whatever the PSNs

type
  ep_t: 0..1;
  psn_t: 0..PMOD-1;
  abs_t: 0..MAXPSN;
  slot_t: 0..MAXPSN-1;
  msn_t: 0..NMSG;
  msg_t: 0..NMSG-1;
  cidx_t: scalarset(CHAN);
  gen_t: 0..1;
  kind_t: enum {K_WRITE, K_RREQ, K_RRESP, K_ACK, K_ACKREQ};
  job_t: enum {J_NONE, J_WAIT, J_RUN, J_SENT};
  state_t: enum {S_RTS, S_ERROR};
  forge_t: enum {F_AHEAD, F_BEHIND};  -- ahead of every next, or one behind the first PSN

  pkt_t: record
    valid: boolean;
    src: ep_t;
    kind: kind_t;
    gen: gen_t;
    psn: psn_t;
    ghost: slot_t;   -- absolute PSN index, never read by the protocol
    msn: msg_t;
    last: boolean;
    cum: psn_t;
    credit: msn_t;
    sack: array [0..WIN-1] of boolean;
    gap: boolean;    -- NACK GAP naming the hole at cum
    best: abs_t;     -- highest c of the true ACKs merged, 0 if none, never read by the protocol
    best_credit: msn_t;  -- the credit sent with best, never read by the protocol
  end;

  info_t: record
    kind: kind_t;
    msn: msg_t;
    last: boolean;
  end;

  ep_rec: record
    st: state_t;
    gen: gen_t;
    -- send side
    opened: msn_t;
    segs: array [msg_t] of 0..WRITE_PKTS;
    sent: abs_t;     -- next PSN the builder sends
    nxt: abs_t;      -- next PSN the window has recorded
    una: abs_t;
    info: array [slot_t] of info_t;
    sacked: array [slot_t] of boolean;
    resend: array [slot_t] of boolean;
    cursor: abs_t;
    mark: abs_t;     -- nxt when the timer last started
    retries: 0..LIMIT;
    credit: msn_t;
    resp: array [msg_t] of boolean;
    done: msn_t;
    -- responder
    job: array [msg_t] of job_t;
    -- receive side
    c: abs_t;
    got: array [slot_t] of boolean;
    parts: array [msg_t] of 0..WRITE_PKTS;
    head: msn_t;
    ackp: boolean;
    nacked: boolean;  -- the hole at c has been NACKed
    -- ghost
    serial: abs_t;    -- una had every ACK been taken one at a time
    serial_credit: msn_t;
  end;

var
  ep: array [ep_t] of ep_rec;
  chan: array [cidx_t] of pkt_t;
  recreated: boolean;
  failed: boolean;

-- Endpoint 0 posts a Write then a Read of the same buffer. Endpoint 1 posts no
-- message of its own and answers the Read, so both directions carry tracked PSNs.
function msg_kind(e: ep_t; m: msg_t): kind_t;
begin
  if e = 0 & m = 0 then return K_WRITE; endif;
  return K_RREQ;
end;

function msg_count(e: ep_t): msn_t;
begin
  if e = 0 then return 2; endif;
  return 0;
end;

function msg_pkts(e: ep_t; m: msg_t): 0..WRITE_PKTS;
begin
  if msg_kind(e, m) = K_WRITE then return WRITE_PKTS; endif;
  return 1;
end;

-- first wire PSN of each endpoint, near the top of the space so that PSNs wrap
function base(e: ep_t): psn_t;
begin
  if e = 0 then return 6; endif;
  return 7;
end;

function wire(e: ep_t; a: abs_t): psn_t;
begin
  return (base(e) + a) % PMOD;
end;

procedure add_pkt(p: pkt_t);
var placed: boolean;
begin
  placed := false;
  for i: cidx_t do
    if !placed & !chan[i].valid then
      chan[i] := p;
      chan[i].valid := true;
      placed := true;
    endif;
  endfor;
  assert placed "channel overflow";
end;

procedure clear_pkt(i: cidx_t);
begin
  undefine chan[i];
  chan[i].valid := false;
end;

procedure reset_ep(e: ep_t; g: gen_t);
begin
  undefine ep[e];
  ep[e].st := S_RTS;
  ep[e].gen := g;
  ep[e].opened := 0;
  ep[e].sent := 0;
  ep[e].nxt := 0;
  ep[e].una := 0;
  ep[e].serial := 0;
  ep[e].serial_credit := 0;
  ep[e].cursor := 0;
  ep[e].mark := 0;
  ep[e].retries := 0;
  ep[e].credit := 0;
  ep[e].done := 0;
  ep[e].c := 0;
  ep[e].head := 0;
  ep[e].ackp := false;
  ep[e].nacked := false;
  for m: msg_t do
    ep[e].segs[m] := 0;
    ep[e].resp[m] := false;
    ep[e].job[m] := J_NONE;
    ep[e].parts[m] := 0;
  endfor;
  for s: slot_t do
    ep[e].sacked[s] := false;
    ep[e].resend[s] := false;
    ep[e].got[s] := false;
  endfor;
end;

procedure send_data(e: ep_t; a: slot_t);
var p: pkt_t;
begin
  undefine p;
  p.src := e;
  p.kind := ep[e].info[a].kind;
  p.gen := ep[e].gen;
  p.psn := wire(e, a);
  p.ghost := a;
  p.msn := ep[e].info[a].msn;
  p.last := ep[e].info[a].last;
  add_pkt(p);
end;

-- A run started with nothing outstanding records all of its PSNs in the
-- mark, because each was sent before the window took the run.
procedure record_sent(e: ep_t; k: abs_t);
begin
  if ep[e].una = ep[e].nxt then
    ep[e].mark := ep[e].nxt + k;
  endif;
  ep[e].nxt := ep[e].nxt + k;
end;

procedure to_error(e: ep_t);
begin
  ep[e].st := S_ERROR;
  ep[e].sent := ep[e].nxt;  -- sent events still waiting are dropped
  -- flush: every open message completes once, with error status
  ep[e].done := msg_count(e);
  for s: slot_t do
    ep[e].resend[s] := false;
  endfor;
  ep[e].ackp := false;
  ep[e].nacked := false;
end;

function armed_data(e: ep_t): boolean;
begin
  return ep[e].st = S_RTS & ep[e].una < ep[e].nxt;
end;

-- credit recovery, and a Read acknowledged but not answered yet
function armed_wait(e: ep_t): boolean;
var blocked: boolean;
var read_open: boolean;
begin
  blocked := ep[e].opened < msg_count(e) & ep[e].opened >= ep[e].credit + MWIN;
  read_open := ep[e].done < ep[e].opened & msg_kind(e, ep[e].done) = K_RREQ
               & !ep[e].resp[ep[e].done];
  return ep[e].st = S_RTS & ep[e].una = ep[e].nxt & (blocked | read_open);
end;

function in_flight(): 0..CHAN;
var n: 0..CHAN;
begin
  n := 0;
  for i: cidx_t do
    if chan[i].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

procedure send_ack(e: ep_t; gap: boolean);
var p: pkt_t;
begin
  undefine p;
  p.src := e;
  p.kind := K_ACK;
  p.gen := ep[e].gen;
  p.cum := wire(1 - e, ep[e].c);
  p.credit := ep[e].head;
  for i: 0..WIN-1 do
    p.sack[i] := ep[e].c + i < MAXPSN & ep[e].got[ep[e].c + i];
  endfor;
  p.gap := gap;
  p.best := ep[e].c;
  p.best_credit := ep[e].head;
  add_pkt(p);
end;

-- The intake holds an ACK behind the sent entries of its QP queued before it
-- arrived, and every PSN sent is queued at once here. An ACK that passes the
-- record of its PSN upstream of the sent queue is dropped, which is a loss.
function ack_waits(p: pkt_t): boolean;
var d: ep_t;
var dist: psn_t;
begin
  if p.kind != K_ACK then
    return false;
  endif;
  d := 1 - p.src;
  if ep[d].st = S_ERROR | p.gen != ep[d].gen then
    return false;
  endif;
  dist := (p.cum + PMOD - wire(d, ep[d].una)) % PMOD;
  return ep[d].una + dist > ep[d].nxt & ep[d].una + dist <= ep[d].sent;
end;

startstate
begin
  reset_ep(0, 0);
  reset_ep(1, 0);
  recreated := false;
  failed := false;
  for i: cidx_t do
    clear_pkt(i);
  endfor;
end;

ruleset e: ep_t do

  rule "open message"
    ep[e].st = S_RTS & ep[e].opened < msg_count(e) & ep[e].opened < ep[e].credit + MWIN
  ==>
  begin
    ep[e].opened := ep[e].opened + 1;
  end;

  -- read responses go ahead of new packets of the endpoint's own messages
  rule "send read response"
    ep[e].st = S_RTS & ep[e].sent < MAXPSN & ep[e].sent - ep[e].una < WIN & in_flight() < CHAN
    & exists m: msg_t do ep[e].job[m] = J_RUN endexists
  ==>
  var a: slot_t;
  begin
    a := ep[e].sent;
    for m: msg_t do
      if ep[e].job[m] = J_RUN & ep[e].sent = a then
        -- the data read must see every earlier message of the peer placed
        for k: msg_t do
          if k < m then
            assert ep[e].parts[k] = msg_pkts(1 - e, k) "read job runs ahead of an earlier write";
          endif;
        endfor;
        ep[e].info[a].kind := K_RRESP;
        ep[e].info[a].msn := m;
        ep[e].info[a].last := true;
        ep[e].job[m] := J_SENT;
        ep[e].sent := a + 1;
      endif;
    endfor;
    if !LATE then
      record_sent(e, 1);
    endif;
    send_data(e, a);
  end;

  rule "send new packet"
    ep[e].st = S_RTS & ep[e].sent < MAXPSN & ep[e].sent - ep[e].una < WIN & in_flight() < CHAN
    & !(exists m: msg_t do ep[e].job[m] = J_RUN endexists)
    & exists m: msg_t do m < ep[e].opened & ep[e].segs[m] < msg_pkts(e, m) endexists
  ==>
  var a: slot_t;
  var picked: boolean;
  begin
    a := ep[e].sent;
    picked := false;
    for m: msg_t do
      if !picked & m < ep[e].opened & ep[e].segs[m] < msg_pkts(e, m) then
        ep[e].info[a].kind := msg_kind(e, m);
        ep[e].info[a].msn := m;
        ep[e].segs[m] := ep[e].segs[m] + 1;
        ep[e].info[a].last := ep[e].segs[m] = msg_pkts(e, m);
        picked := true;
      endif;
    endfor;
    ep[e].sent := a + 1;
    if !LATE then
      record_sent(e, 1);
    endif;
    send_data(e, a);
  end;

  ruleset s: slot_t do
    rule "resend"
      ep[e].st = S_RTS & ep[e].resend[s] & in_flight() < CHAN
    ==>
    begin
      ep[e].resend[s] := false;
      if s >= ep[e].una & !ep[e].sacked[s] then
        send_data(e, s);
      endif;
    end;
  endruleset;

  ruleset k: 1..WIN do
    rule "record sent run"
      LATE & ep[e].st = S_RTS & ep[e].nxt + k <= ep[e].sent
    ==>
    begin
      record_sent(e, k);
    end;
  endruleset;

  -- only PSNs sent before the timer started are resent, una at least
  rule "timeout"
    armed_data(e)
  ==>
  begin
    for s: slot_t do
      if s >= ep[e].una & (s < ep[e].mark | s = ep[e].una) & !ep[e].sacked[s] then
        ep[e].resend[s] := true;
        if ep[e].cursor <= s then
          ep[e].cursor := s + 1;
        endif;
      endif;
    endfor;
    ep[e].mark := ep[e].nxt;
    if ep[e].retries = LIMIT then
      to_error(e);
    else
      ep[e].retries := ep[e].retries + 1;
    endif;
  end;

  -- an unanswered ACK_REQ counts as a retry, so a dead peer ends in ERROR
  rule "timeout without data"
    armed_wait(e) & in_flight() < CHAN
  ==>
  var p: pkt_t;
  begin
    undefine p;
    p.src := e;
    p.kind := K_ACKREQ;
    p.gen := ep[e].gen;
    add_pkt(p);
    if ep[e].retries = LIMIT then
      to_error(e);
    else
      ep[e].retries := ep[e].retries + 1;
    endif;
  end;

  rule "send ACK"
    ep[e].st = S_RTS & ep[e].ackp & in_flight() < CHAN
  ==>
  begin
    send_ack(e, false);
    ep[e].ackp := false;
  end;

  -- Real time is not modelled: the hole at c may be declared lost at any
  -- moment, so a NACK for a packet that is only late is covered too.
  rule "send GAP NACK"
    ep[e].st = S_RTS & !ep[e].nacked & in_flight() < CHAN
    & exists s: slot_t do s > ep[e].c & ep[e].got[s] endexists
  ==>
  begin
    send_ack(e, true);
    ep[e].nacked := true;
  end;

  rule "retire receive message"
    ep[e].st = S_RTS & ep[e].head < msg_count(1 - e)
    & ep[e].parts[ep[e].head] = msg_pkts(1 - e, ep[e].head)
    & ep[e].job[ep[e].head] != J_SENT & ep[e].job[ep[e].head] != J_RUN
  ==>
  var m: msg_t;
  begin
    m := ep[e].head;
    if msg_kind(1 - e, m) = K_RREQ then
      ep[e].job[m] := J_RUN;
    endif;
    ep[e].head := m + 1;
    ep[e].ackp := true;
  end;

  rule "complete send message"
    ep[e].st = S_RTS & ep[e].done < ep[e].opened
    & exists s: slot_t do
        s < ep[e].una & ep[e].info[s].msn = ep[e].done & ep[e].info[s].last
        & ep[e].info[s].kind != K_RRESP
      endexists
    & (msg_kind(e, ep[e].done) = K_WRITE | ep[e].resp[ep[e].done])
  ==>
  var m: msg_t;
  begin
    m := ep[e].done;
    -- no completion for data the peer has not placed
    if !recreated | ep[1 - e].gen = ep[e].gen then
      assert ep[1 - e].parts[m] = msg_pkts(e, m) | ep[1 - e].head > m
        "completion before the peer placed the message";
    endif;
    ep[e].done := m + 1;
  end;

  rule "responder fails after acknowledging"
    FAIL & !failed & e = 1 & ep[e].st = S_RTS
    & exists m: msg_t do ep[e].job[m] = J_RUN endexists
  ==>
  begin
    failed := true;
    to_error(e);
  end;

endruleset;

-- receive one packet
ruleset i: cidx_t do
  rule "deliver"
    chan[i].valid & !ack_waits(chan[i])
  ==>
  var p: pkt_t;
  var d: ep_t;
  var dist: psn_t;
  var a: abs_t;
  begin
    p := chan[i];
    clear_pkt(i);
    d := 1 - p.src;
    if ep[d].st = S_ERROR | p.gen != ep[d].gen then
      return;
    endif;

    if p.kind = K_ACKREQ then
      ep[d].ackp := true;
      return;
    endif;

    if p.kind = K_ACK then
      -- ghost: the ACKs of a merge taken one at a time
      -- A true ACK never carries less credit than one with a lower c, so the
      -- credit one at a time is that of the highest c taken.
      if p.best >= ep[d].serial & p.best <= ep[d].nxt then
        ep[d].serial := p.best;
        if p.best_credit > ep[d].serial_credit then
          ep[d].serial_credit := p.best_credit;
        endif;
      endif;

      dist := (p.cum + PMOD - wire(d, ep[d].una)) % PMOD;
      if ep[d].una + dist > ep[d].nxt then
        return;
      endif;
      a := ep[d].una + dist;
      if a > ep[d].una | ep[d].una = ep[d].nxt then
        ep[d].mark := ep[d].nxt;
      endif;
      if a > ep[d].una then
        ep[d].retries := 0;
      endif;
      ep[d].una := a;
      if p.credit > ep[d].credit then
        ep[d].credit := p.credit;
      endif;
      -- a bitmap naming a PSN at or beyond next is ignored whole
      if forall k: 0..WIN-1 do !p.sack[k] | a + k < ep[d].nxt endforall then
        for k: 0..WIN-1 do
          if p.sack[k] then
            ep[d].sacked[a + k] := true;
          endif;
        endfor;
      endif;
      -- a GAP NACK names the hole at its cumulative PSN, queued once
      if p.gap & a < ep[d].nxt & a >= ep[d].cursor then
        if !ep[d].sacked[a] then
          ep[d].resend[a] := true;
          ep[d].cursor := a + 1;
          ep[d].mark := ep[d].nxt;
        endif;
      endif;
      if ep[d].cursor < ep[d].una then
        ep[d].cursor := ep[d].una;
      endif;
      return;
    endif;

    -- data: classify the PSN before any other check
    dist := (p.psn + PMOD - wire(p.src, ep[d].c)) % PMOD;
    if dist >= PMOD - WIN then
      assert p.ghost < ep[d].c "duplicate class for a new PSN";
      ep[d].ackp := true;
      return;
    endif;
    if dist >= WIN then
      assert p.ghost >= ep[d].c + WIN | p.ghost + WIN < ep[d].c "window class wrong";
      return;
    endif;
    assert p.ghost = ep[d].c + dist "PSN maps to the wrong packet";
    if ep[d].got[p.ghost] then
      ep[d].ackp := true;
      return;
    endif;

    if p.kind = K_RRESP then
      -- a response must answer an open Read of this incarnation
      assert p.msn < ep[d].opened & msg_kind(d, p.msn) = K_RREQ & !ep[d].resp[p.msn]
        "unexpected read response";
      ep[d].resp[p.msn] := true;
    else
      if p.msn >= ep[d].head + MWIN then
        return;  -- message window, the sender retries
      endif;
      assert p.msn >= ep[d].head "packet of a retired message accepted";
      ep[d].parts[p.msn] := ep[d].parts[p.msn] + 1;
      if p.kind = K_RREQ then
        ep[d].job[p.msn] := J_WAIT;
      endif;
    endif;

    ep[d].got[p.ghost] := true;
    while ep[d].c < MAXPSN & ep[d].got[ep[d].c] do
      ep[d].c := ep[d].c + 1;
      ep[d].nacked := false;  -- a new oldest hole, if any
    endwhile;
    ep[d].ackp := true;
  end;

  rule "lose"
    chan[i].valid
  ==>
  begin
    clear_pkt(i);
  end;
endruleset;

function plain_ack(p: pkt_t): boolean;
begin
  return p.valid & p.kind = K_ACK & !p.gap
         & forall k: 0..WIN-1 do !p.sack[k] endforall;
end;

-- The intake's high is the PSN after the last one the sent queue took, which
-- here is every PSN sent. An ACK of another generation is not held.
function in_reach(p: pkt_t): boolean;
var d: ep_t;
begin
  d := 1 - p.src;
  return p.gen = ep[d].gen & (wire(d, ep[d].sent) + PMOD - p.cum) % PMOD <= WIN;
end;

function may_merge(q: pkt_t; r: pkt_t): boolean;
begin
  return MERGE & plain_ack(q) & plain_ack(r) & q.src = r.src & q.gen = r.gen
         & (!REACH | in_reach(q) & in_reach(r));
end;

-- r arrives behind the queued ACK q
procedure merge_ack(var q: pkt_t; r: pkt_t);
var dist: psn_t;
begin
  -- at or after within half the PSN space, else r is stale
  dist := (r.cum + PMOD - q.cum) % PMOD;
  if dist < PMOD / 2 then
    -- A later PSN brings its own credit, because q may lie behind una and
    -- would then have been dropped with its credit.
    if r.credit > q.credit | dist > 0 & !CREDIT_MAX then
      q.credit := r.credit;
    endif;
    q.cum := r.cum;
  endif;
  if r.best > q.best | r.best = q.best & r.best_credit > q.best_credit then
    q.best := r.best;
    q.best_credit := r.best_credit;
  endif;
end;

-- Plain ACK merge at the sender's intake. Packet i is the queued ACK and j
-- the one that arrives behind it. The channel reorders freely, so merging
-- here covers every arrival order at the intake queue. Both are checked for
-- reach when j arrives, so an entry that falls out of reach while it waits
-- takes no more ACKs.
ruleset i: cidx_t; j: cidx_t do
  rule "merge plain ACKs"
    i != j & may_merge(chan[i], chan[j])
  ==>
  begin
    merge_ack(chan[i], chan[j]);
    clear_pkt(j);
  end;
endruleset;

function forged_ack(d: ep_t; k: forge_t): pkt_t;
var p: pkt_t;
begin
  undefine p;
  p.valid := true;
  p.src := 1 - d;
  p.kind := K_ACK;
  p.gen := ep[1 - d].gen;
  if k = F_AHEAD then
    p.cum := (base(d) + MAXPSN + 1) % PMOD;
  else
    p.cum := (base(d) + PMOD - 1) % PMOD;
  endif;
  p.credit := NMSG;
  for n: 0..WIN-1 do
    p.sack[n] := false;
  endfor;
  p.gap := false;
  p.best := 0;
  p.best_credit := 0;
  return p;
end;

-- A plain ACK with a cumulative PSN that no incarnation of the peer sends,
-- ahead of every next or one behind the first PSN. Alone it is dropped at the
-- window and changes nothing, so it is forged only as it meets a plain ACK at
-- the intake, queued ahead of that ACK or arriving behind it.
ruleset c: cidx_t; k: forge_t; ahead: boolean do
  rule "forge ACK"
    FORGE & plain_ack(chan[c])
    & may_merge(chan[c], forged_ack(1 - chan[c].src, k))
  ==>
  var p: pkt_t;
  begin
    p := forged_ack(1 - chan[c].src, k);
    if ahead then
      merge_ack(p, chan[c]);
      chan[c] := p;
    else
      merge_ack(chan[c], p);
    endif;
  end;
endruleset;

-- both QPs destroyed and created again under the same numbers, old packets still in flight
rule "recreate"
  RECREATE & !recreated
==>
begin
  recreated := true;
  reset_ep(0, 1);
  reset_ep(1, 1);
end;

rule "quiet"
  forall e: ep_t do ep[e].st = S_ERROR | ep[e].done = msg_count(e) endforall
  & in_flight() = 0
==>
begin
end;

invariant "cumulative point within the sent PSNs"
  forall e: ep_t do ep[e].c <= ep[1 - e].sent | ep[e].gen != ep[1 - e].gen | ep[1 - e].st = S_ERROR endforall;

invariant "window records only sent PSNs"
  forall e: ep_t do ep[e].nxt <= ep[e].sent endforall;

invariant "una never passes next"
  forall e: ep_t do ep[e].una <= ep[e].nxt endforall;

invariant "completions in order and once"
  forall e: ep_t do ep[e].done <= msg_count(e) endforall;

invariant "a merged ACK moves una as its ACKs one at a time"
  forall e: ep_t do ep[e].una = ep[e].serial endforall;

invariant "a merged ACK moves the credit as its ACKs one at a time"
  forall e: ep_t do ep[e].credit = ep[e].serial_credit endforall;
