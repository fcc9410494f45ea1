-- Receive context pipeline, cycle by cycle as built, against serial execution.

const
  NQP: 2;        -- queue pairs
  PMOD: 4;       -- PSN space
  WIN: 2;        -- receive window, bits of a bitmap
  NBMP: 1;       -- bitmaps in the pool
  OPS: 4;        -- operations issued in one run
  PRE: 4;        -- stages between the read and the first modify cycle
  HOLD: true;    -- an operation of the QP that entered last cycle waits one cycle

  M1: PRE + 1;   -- first modify cycle: checks on the forwarded context
  M2: PRE + 2;   -- second modify cycle: commit, no forwarding into it
  WB: PRE + 3;   -- write-back

type
  qp_t: 0..NQP-1;
  psn_t: 0..PMOD-1;
  bmp_t: 0..NBMP;          -- NBMP means none
  stage_t: 1..WB;
  kind_t: enum {OP_PKT, OP_RETIRE, OP_CMD};
  count_t: 0..OPS;

  ctx_t: record
    gen: 0..1;
    c: psn_t;
    bmp: bmp_t;
    head: 0..3;
  end;

  bits_t: array [0..WIN-1] of boolean;

  op_t: record
    valid: boolean;
    kind: kind_t;
    qp: qp_t;
    psn: psn_t;
    gen: 0..1;
    ctx: ctx_t;       -- context as seen by this operation
    bits: bits_t;     -- its bitmap as seen by this operation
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

function no_bits(): bits_t;
var b: bits_t;
begin
  for i: 0..WIN-1 do b[i] := false; endfor;
  return b;
end;

procedure clear_op(s: stage_t);
begin
  undefine pipe[s];
  pipe[s].valid := false;
end;

-- one operation applied to a context and its bitmap
procedure apply(var x: ctx_t; var b: bits_t; var nb: bmp_t; k: kind_t; p: psn_t; g: 0..1; var accept: boolean);
var d: psn_t;
begin
  accept := false;
  if k = OP_CMD then
    x.gen := 1 - x.gen;
    x.c := 0;
    x.head := 0;
    b := no_bits();
    nb := NBMP;   -- bitmap returned
    return;
  endif;
  if k = OP_RETIRE then
    if x.head < 3 then x.head := x.head + 1; endif;
    return;
  endif;
  if g != x.gen then
    return;
  endif;
  d := (p + PMOD - x.c) % PMOD;
  if d >= WIN then
    return;
  endif;
  if d = 0 then
    accept := true;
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
    if !(exists i: 0..WIN-1 do b[i] endexists) then
      nb := NBMP;
    endif;
    return;
  endif;
  if b[d] then
    return;
  endif;
  b[d] := true;
  accept := true;
  nb := x.bmp;
end;

function cmd_in_flight(): boolean;
begin
  return exists s: stage_t do pipe[s].valid & pipe[s].kind = OP_CMD endexists;
end;

startstate
begin
  for q: qp_t do
    ram[q].gen := 0;
    ram[q].c := 0;
    ram[q].bmp := NBMP;
    ram[q].head := 0;
    serial[q] := ram[q];
    sbits[q] := no_bits();
  endfor;
  for i: 0..NBMP-1 do
    bram[i] := no_bits();
    free[i] := true;
    pending[i] := false;
  endfor;
  for s: stage_t do clear_op(s); endfor;
  issued := 0;
end;

-- one clock: the arbiter grants an operation or leaves a bubble
ruleset k: kind_t; q: qp_t; p: psn_t; g: 0..1; bubble: boolean do
  rule "clock"
    (bubble & k = OP_PKT & q = 0 & p = 0 & g = 0)
    | (!bubble & issued < OPS & (k = OP_PKT | (p = 0 & g = 0))
       & !(HOLD & pipe[1].valid & pipe[1].qp = q)
       & !(k = OP_CMD & cmd_in_flight()))
  ==>
  var m: op_t;
  var x: ctx_t;
  var b: bits_t;
  var nb: bmp_t;
  var sx: ctx_t;
  var sb: bits_t;
  var snb: bmp_t;
  var acc: boolean;
  var sacc: boolean;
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

    -- SECOND MODIFY CYCLE: commit from the view taken in the first cycle
    m := pipe[M2];
    if m.valid then
      x := m.ctx;
      b := m.bits;
      nb := x.bmp;
      apply(x, b, nb, m.kind, m.psn, m.gen, acc);

      -- serial execution of the same operation
      sx := serial[m.qp];
      sb := sbits[m.qp];
      snb := sx.bmp;
      assert sx.gen = m.ctx.gen & sx.c = m.ctx.c & sx.head = m.ctx.head & sx.bmp = m.ctx.bmp
        "context differs from serial execution";
      for i: 0..WIN-1 do
        assert sb[i] = m.bits[i] "bitmap differs from serial execution";
      endfor;
      apply(sx, sb, snb, m.kind, m.psn, m.gen, sacc);

      -- bitmap pool: a released bitmap is pushed in write-back, a new one is
      -- popped here from what the free list held at the start of the cycle
      m.frees := NBMP;
      if nb = NBMP & x.bmp != NBMP then
        m.frees := x.bmp;
        x.bmp := NBMP;
      endif;
      if x.bmp = NBMP & exists i: 0..WIN-1 do b[i] endexists then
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
        endif;
      endif;
      assert acc = sacc "verdict differs from serial execution";
      sx.bmp := x.bmp;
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
    if !bubble then
      issued := issued + 1;
      pipe[1].valid := true;
      pipe[1].kind := k;
      pipe[1].qp := q;
      pipe[1].psn := p;
      pipe[1].gen := g;
      pipe[1].ctx := old_ram[q];
      undefine pipe[1].bits;
      pipe[1].frees := NBMP;
      if wb.valid & wb.qp = q then
        pipe[1].ctx := wb.ctx;
      endif;
    endif;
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
