-- Receive context pipeline, cycle by cycle as built, against serial execution.

const
  NQP: 2;        -- queue pairs
  PMOD: 4;       -- PSN space
  WIN: 3;        -- receive window, bits of a bitmap; 3 so that c can move on to a further hole
  NBMP: 1;       -- bitmaps in the pool
  OPS: 4;        -- operations issued in one run
  PRE: 4;        -- stages between the read and the first modify cycle
  HOLD: true;    -- an operation of the QP that entered last cycle waits one cycle
  TICKS: true;     -- microsecond ticks come
  PROBES: true;    -- hole timer probes are issued
  ACK_PROBES: true;  -- ACK timer probes are issued at any time
  REFUSALS: true;  -- new PSNs may be refused by a later check
  RETIRES: true;   -- message retires are issued
  AGE: 2;          -- a hole is old after R + 1 ticks, here R = 1
  SAT: AGE + 1;    -- ages stop here, so an age less one tick still compares exactly with AGE

  M1: PRE + 1;   -- first modify cycle: checks on the forwarded context
  M2: PRE + 2;   -- second modify cycle: commit, no forwarding into it
  WB: PRE + 3;   -- write-back

type
  qp_t: scalarset(NQP);
  psn_t: 0..PMOD-1;
  off_t: 0..WIN-1;
  bmp_t: 0..NBMP;          -- NBMP means none
  stage_t: 1..WB;
  kind_t: enum {OP_PKT, OP_RETIRE, OP_CMD, OP_PROBE, OP_HOLE};
  count_t: 0..OPS;
  credit_t: 0..OPS + 1;
  age_t: 0..SAT;           -- ticks since an event, saturated
  since_t: 0..1;           -- ticks since the first modify cycle

  ctx_t: record
    gen: 0..1;
    c: psn_t;
    bmp: bmp_t;
    head: 0..3;
    nacked: boolean;   -- the hole at c has been NACKed
    age: age_t;        -- age of the tick at which the hole at c was first overtaken
  end;

  bits_t: array [off_t] of boolean;   -- by offset from c

  op_t: record
    valid: boolean;
    kind: kind_t;
    qp: qp_t;
    psn: psn_t;
    gen: 0..1;
    bad: boolean;     -- a new PSN refused by a later check, with its own NACK
    ctx: ctx_t;       -- context as seen by this operation
    bits: bits_t;     -- its bitmap as seen by this operation
    since: since_t;   -- ticks since the first modify cycle, where the age is read
    frees: bmp_t;     -- in write-back: bitmap returned to the pool
  end;

var
  pipe: array [stage_t] of op_t;
  ram: array [qp_t] of ctx_t;
  bram: array [0..NBMP-1] of bits_t;
  free: array [0..NBMP-1] of boolean;      -- can be popped this cycle
  pending: array [0..NBMP-1] of boolean;   -- pushed this cycle, poppable next cycle
  issued: count_t;
  -- serial execution, updated in commit order
  serial: array [qp_t] of ctx_t;
  sbits: array [qp_t] of bits_t;
  -- what the specification promises, kept apart from the context's own fields
  named: array [qp_t] of boolean;   -- the current hole has had its GAP NACK
  taken: array [qp_t] of age_t;     -- age of the specification's tick of the current hole
  -- hole timer of the ACK generator, armed from the verdict at its commit
  armed: array [qp_t] of boolean;
  left: array [qp_t] of age_t;       -- ticks until the timer is due
  credit: array [qp_t] of credit_t;  -- holes started less hole probes

function no_bits(): bits_t;
var b: bits_t;
begin
  for i: off_t do b[i] := false; endfor;
  return b;
end;

procedure clear_op(s: stage_t);
begin
  undefine pipe[s];
  pipe[s].valid := false;
end;

procedure age_up(var a: age_t);
begin
  if a < SAT then a := a + 1; endif;
end;

procedure age_ctx(var x: ctx_t);
begin
  if x.bmp != NBMP then age_up(x.age); endif;
end;

-- the hole at c is checked, and NACKed if it was old in the first modify cycle
procedure check_hole(var x: ctx_t; since: since_t; var gap: boolean);
begin
  if x.bmp != NBMP & !x.nacked & x.age - since >= AGE then
    gap := true;
    x.nacked := true;
  endif;
end;

-- one operation applied to a context and its bitmap
procedure apply(var x: ctx_t; var b: bits_t; var nb: bmp_t; k: kind_t; p: psn_t; g: 0..1;
                bad: boolean; since: since_t; var accept: boolean; var gap: boolean);
var d: psn_t;
begin
  accept := false;
  gap := false;
  if k = OP_CMD then
    x.gen := 1 - x.gen;
    x.c := 0;
    x.head := 0;
    x.nacked := false;
    x.age := 0;
    b := no_bits();
    nb := NBMP;   -- bitmap returned
    return;
  endif;
  if k = OP_RETIRE then
    if x.head < 3 then x.head := x.head + 1; endif;
    return;
  endif;
  if k = OP_PROBE | k = OP_HOLE then
    check_hole(x, since, gap);
    return;
  endif;
  if g != x.gen then
    return;
  endif;

  -- a duplicate or out-of-window PSN is checked, and its verdict carries no NACK
  d := (p + PMOD - x.c) % PMOD;
  if d >= WIN then
    check_hole(x, since, gap);
    return;
  endif;
  if b[d] then
    check_hole(x, since, gap);
    return;
  endif;
  if bad then
    return;
  endif;

  accept := true;
  if d = 0 then
    x.c := (x.c + 1) % PMOD;
    -- shift the bitmap past every contiguous received PSN
    for i: 0..WIN-2 do b[i] := b[i + 1]; endfor;
    b[WIN - 1] := false;
    while b[0] do
      for i: 0..WIN-2 do b[i] := b[i + 1]; endfor;
      b[WIN - 1] := false;
      x.c := (x.c + 1) % PMOD;
    endwhile;
    nb := x.bmp;
    x.nacked := false;
    x.age := 0;
    if exists i: off_t do b[i] endexists then
      x.age := since;   -- a new oldest hole
    else
      nb := NBMP;
    endif;
    return;
  endif;
  if x.bmp = NBMP then
    -- the packet opens the gap
    x.nacked := false;
    x.age := since;
  else
    check_hole(x, since, gap);
  endif;
  b[d] := true;
  nb := x.bmp;
end;

function cmd_in_flight(): boolean;
begin
  return exists s: stage_t do pipe[s].valid & pipe[s].kind = OP_CMD endexists;
end;

function hole_in_flight(q: qp_t): boolean;
begin
  return exists s: stage_t do pipe[s].valid & pipe[s].kind = OP_HOLE & pipe[s].qp = q endexists;
end;

-- ticks left until the hole at c is old, as read in the first modify cycle
function ticks_left(x: ctx_t; since: since_t): age_t;
begin
  if x.age - since >= AGE then
    return 0;
  endif;
  return AGE - (x.age - since);
end;

function same_ctx(a: ctx_t; b: ctx_t): boolean;
begin
  return a.gen = b.gen & a.c = b.c & a.head = b.head & a.bmp = b.bmp
         & a.nacked = b.nacked & a.age = b.age;
end;

-- PROMISES OF THE LOSS DECISION, checked at each commit in commit order
procedure promise(m: op_t; x: ctx_t; acc: boolean; gap: boolean);
var q: qp_t;
var d: psn_t;
var step: psn_t;
var checks: boolean;
var had: boolean;
begin
  q := m.qp;
  had := m.ctx.bmp != NBMP;

  -- operations that look at the hole
  checks := m.kind = OP_PROBE | m.kind = OP_HOLE;
  if m.kind = OP_PKT & m.gen = m.ctx.gen then
    d := (m.psn + PMOD - m.ctx.c) % PMOD;
    if d >= WIN then
      checks := true;
    else
      checks := m.bits[d] | (d != 0 & !m.bad);
    endif;
  endif;

  if gap then
    assert !named[q] "hole NACKed twice";
    assert taken[q] - m.since >= AGE "hole NACKed before the reorder time";
    named[q] := true;
  elsif had & checks & !named[q] & taken[q] - m.since >= AGE then
    assert false "old hole not NACKed at its check";
  endif;

  -- the bound on hole probes
  if m.kind = OP_HOLE then
    assert credit[q] > 0 "hole probed more than once";
    credit[q] := credit[q] - 1;
  endif;

  -- new state of the hole
  if m.kind = OP_CMD then
    named[q] := false;
    taken[q] := 0;
    if armed[q] then
      credit[q] := credit[q] + 1;
    endif;
    return;
  endif;
  if !acc then
    return;
  endif;
  step := (x.c + PMOD - m.ctx.c) % PMOD;
  if x.bmp = NBMP then
    named[q] := false;
    taken[q] := 0;
  elsif step != 0 | !had then
    -- the gap opens, or c moves on to a further hole
    named[q] := false;
    taken[q] := m.since;
    credit[q] := credit[q] + 1;
  endif;
end;

-- the ACK generator takes the verdict: a hole probe disarms the timer, and a
-- hole left waiting arms it for the ticks left
procedure hole_timer(m: op_t; x: ctx_t);
var q: qp_t;
begin
  q := m.qp;
  if m.kind = OP_HOLE then
    armed[q] := false;
  endif;
  if PROBES & x.bmp != NBMP & !x.nacked & !armed[q] then
    armed[q] := true;
    left[q] := ticks_left(x, m.since);
  endif;
end;

-- one clock: the arbiter grants operation n or leaves a bubble, and the
-- microsecond tick comes at the clock edge if tick is set
procedure clock(n: op_t; tick: boolean);
var m: op_t;
var x: ctx_t;
var b: bits_t;
var nb: bmp_t;
var sx: ctx_t;
var sb: bits_t;
var snb: bmp_t;
var acc: boolean;
var sacc: boolean;
var gap: boolean;
var sgap: boolean;
var wb: op_t;
var old_ram: array [qp_t] of ctx_t;
var old_bram: array [0..NBMP-1] of bits_t;
var got: boolean;
begin
  -- WRITE-BACK: the RAMs take the word at the clock edge, so reads issued
  -- in this cycle still return the old word
  old_ram := ram;
  old_bram := bram;
  wb := pipe[WB];
  if wb.valid then
    ram[wb.qp] := wb.ctx;
    if wb.ctx.bmp != NBMP then
      bram[wb.ctx.bmp] := wb.bits;
    endif;
    if wb.frees != NBMP then
      pending[wb.frees] := true;
    endif;
  endif;

  -- FORWARDING from write-back into every stage up to the first modify cycle
  for s: 1..M1 do
    if pipe[s].valid & wb.valid & pipe[s].qp = wb.qp then
      pipe[s].ctx := wb.ctx;
      pipe[s].bits := wb.bits;
    elsif s = 1 & pipe[s].valid then
      -- bitmap read in the first stage, by the handle of the forwarded context
      if pipe[s].ctx.bmp != NBMP then
        pipe[s].bits := old_bram[pipe[s].ctx.bmp];
      else
        pipe[s].bits := no_bits();
      endif;
    endif;
  endfor;
  if pipe[M1].valid then
    pipe[M1].since := 0;
  endif;

  -- SECOND MODIFY CYCLE: commit from the view taken in the first cycle
  m := pipe[M2];
  if m.valid then
    x := m.ctx;
    b := m.bits;
    nb := x.bmp;
    apply(x, b, nb, m.kind, m.psn, m.gen, m.bad, m.since, acc, gap);

    -- serial execution of the same operation
    sx := serial[m.qp];
    sb := sbits[m.qp];
    snb := sx.bmp;
    assert same_ctx(sx, m.ctx) "context differs from serial execution";
    for i: off_t do
      assert sb[i] = m.bits[i] "bitmap differs from serial execution";
    endfor;
    apply(sx, sb, snb, m.kind, m.psn, m.gen, m.bad, m.since, sacc, sgap);

    -- bitmap pool: a released bitmap is pushed in write-back, a new one is
    -- popped here from what the free list held at the start of the cycle
    m.frees := NBMP;
    if nb = NBMP & x.bmp != NBMP then
      m.frees := x.bmp;
      x.bmp := NBMP;
    endif;
    if x.bmp = NBMP & exists i: off_t do b[i] endexists then
      got := false;
      for i: 0..NBMP-1 do
        if free[i] & !got then
          free[i] := false;
          x.bmp := i;
          got := true;
        endif;
      endfor;
      if !got then
        -- pool empty: the gap-opening packet is refused, nothing changes
        x := m.ctx;
        b := m.bits;
        m.frees := NBMP;
        acc := false;
        sx := serial[m.qp];
        sb := sbits[m.qp];
        sacc := false;
        sgap := false;
      endif;
    endif;
    assert acc = sacc "verdict differs from serial execution";
    assert gap = sgap "GAP NACK differs from serial execution";
    sx.bmp := x.bmp;
    promise(m, x, acc, gap);
    hole_timer(m, x);
    serial[m.qp] := sx;
    sbits[m.qp] := sb;
    m.ctx := x;
    m.bits := b;
  endif;

  -- ADVANCE
  pipe[WB] := m;
  for s: 2..M2 do
    pipe[M2 + 2 - s] := pipe[M2 + 1 - s];
  endfor;
  clear_op(1);
  if !pipe[WB].valid then
    clear_op(WB);
  endif;
  for i: 0..NBMP-1 do
    if pending[i] then
      free[i] := true;
      pending[i] := false;
    endif;
  endfor;

  -- READ: the context RAM returns the old word, and the write that landed
  -- in the same cycle is taken from write-back instead
  if n.valid then
    issued := issued + 1;
    pipe[1] := n;
    pipe[1].ctx := old_ram[n.qp];
    undefine pipe[1].bits;
    undefine pipe[1].since;
    pipe[1].frees := NBMP;
    if wb.valid & wb.qp = n.qp then
      pipe[1].ctx := wb.ctx;
    endif;
  endif;

  -- MICROSECOND TICK: every stored age moves on together
  if tick then
    for q: qp_t do
      age_ctx(ram[q]);
      age_ctx(serial[q]);
      if serial[q].bmp != NBMP then
        age_up(taken[q]);
      endif;
      if armed[q] & left[q] > 0 then
        left[q] := left[q] - 1;
      endif;
    endfor;
    for s: stage_t do
      if pipe[s].valid then
        age_ctx(pipe[s].ctx);
      endif;
    endfor;
    if pipe[M2].valid then
      pipe[M2].since := 1;
    endif;
  endif;
end;

startstate
begin
  for q: qp_t do
    ram[q].gen := 0;
    ram[q].c := 0;
    ram[q].bmp := NBMP;
    ram[q].head := 0;
    ram[q].nacked := false;
    ram[q].age := 0;
    serial[q] := ram[q];
    sbits[q] := no_bits();
    named[q] := false;
    taken[q] := 0;
    armed[q] := false;
    left[q] := 0;
    credit[q] := 0;
  endfor;
  for i: 0..NBMP-1 do
    bram[i] := no_bits();
    free[i] := true;
    pending[i] := false;
  endfor;
  for s: stage_t do clear_op(s); endfor;
  issued := 0;
end;

ruleset k: kind_t; q: qp_t; p: psn_t; g: 0..1; bad: boolean; tick: boolean do
  rule "issue"
    issued < OPS & (k = OP_PKT | (p = 0 & g = 0 & !bad))
    & (TICKS | !tick) & (REFUSALS | !bad)
    & (ACK_PROBES | k != OP_PROBE) & (RETIRES | k != OP_RETIRE)
    & (k != OP_HOLE | (PROBES & armed[q] & left[q] = 0 & !hole_in_flight(q)))
    & !(HOLD & pipe[1].valid & pipe[1].qp = q)
    & !(k = OP_CMD & cmd_in_flight())
  ==>
  var n: op_t;
  begin
    undefine n;
    n.valid := true;
    n.kind := k;
    n.qp := q;
    n.psn := p;
    n.gen := g;
    n.bad := bad;
    clock(n, tick);
  end;
endruleset;

ruleset tick: boolean do
  rule "bubble"
    (TICKS & tick) | (!tick & exists s: stage_t do pipe[s].valid endexists)
  ==>
  var n: op_t;
  begin
    undefine n;
    n.valid := false;
    clock(n, tick);
  end;
endruleset;

rule "drained"
  issued = OPS & forall s: stage_t do !pipe[s].valid endforall
==>
begin
end;

invariant "free bitmaps are not held"
  forall i: 0..NBMP-1 do
    (free[i] | pending[i]) -> forall q: qp_t do serial[q].bmp != i endforall
  endforall;

invariant "a waiting hole has its timer armed"
  forall q: qp_t do
    (PROBES & serial[q].bmp != NBMP & !serial[q].nacked) -> armed[q]
  endforall;

invariant "NACKed flag only with a bitmap"
  forall q: qp_t do
    serial[q].nacked -> serial[q].bmp != NBMP
  endforall;
