-- Receive context pipeline, cycle by cycle, against serial execution.

const
  NQP: 2;        -- queue pairs
  PMOD: 4;       -- PSN space
  WIN: 2;        -- receive window, bits of a bitmap
  NBMP: 1;       -- bitmaps in the pool
  OPS: 4;        -- operations issued in one run
  DEPTH: 5;      -- stages: read, data, check, modify, write-back

type
  qp_t: 0..NQP-1;
  psn_t: 0..PMOD-1;
  bmp_t: 0..NBMP;          -- NBMP means none
  stage_t: 0..DEPTH-1;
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
  end;

var
  pipe: array [stage_t] of op_t;
  ram: array [qp_t] of ctx_t;
  bram: array [0..NBMP-1] of bits_t;
  free: array [0..NBMP-1] of boolean;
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
  endfor;
  for s: stage_t do clear_op(s); endfor;
  issued := 0;
end;

-- one clock: the input offers an operation or a bubble
ruleset k: kind_t; q: qp_t; p: psn_t; g: 0..1; bubble: boolean do
  rule "clock"
    (bubble & k = OP_PKT & q = 0 & p = 0 & g = 0)
    | (!bubble & issued < OPS & (k = OP_PKT | (p = 0 & g = 0)))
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
  begin
    -- WRITE-BACK of the operation committed last cycle
    wb := pipe[4];
    if wb.valid then
      ram[wb.qp] := wb.ctx;
      if wb.ctx.bmp != NBMP then
        bram[wb.ctx.bmp] := wb.bits;
      endif;
    endif;

    -- MODIFY: decide and commit from the forwarded context
    m := pipe[3];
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
      assert acc = sacc "verdict differs from serial execution";

      -- bitmap pool: allocate when a gap opens, free when the window is clear
      if nb = NBMP & x.bmp != NBMP then
        free[x.bmp] := true;
        bram[x.bmp] := no_bits();
        x.bmp := NBMP;
      endif;
      if x.bmp = NBMP & exists i: 0..WIN-1 do b[i] endexists then
        if exists i: 0..NBMP-1 do free[i] endexists then
          for i: 0..NBMP-1 do
            if free[i] & x.bmp = NBMP then
              free[i] := false;
              x.bmp := i;
            endif;
          endfor;
        else
          -- pool empty: the gap-opening packet is refused, nothing changes
          x := m.ctx;
          b := m.bits;
          sx := serial[m.qp];
          sb := sbits[m.qp];
        endif;
      endif;
      sx.bmp := x.bmp;
      serial[m.qp] := sx;
      sbits[m.qp] := sb;
      m.ctx := x;
      m.bits := b;

      -- forward-merge into every younger operation of the same QP
      for s: 0..2 do
        if pipe[s].valid & pipe[s].qp = m.qp then
          pipe[s].ctx := x;
          pipe[s].bits := b;
        endif;
      endfor;
    endif;

    -- ADVANCE
    pipe[4] := m;
    pipe[3] := pipe[2];
    pipe[2] := pipe[1];
    pipe[1] := pipe[0];
    clear_op(0);

    -- READ: the RAM returns the old word when written in the same cycle, so the
    -- operation in write-back and the one just committed are forwarded
    if !bubble then
      issued := issued + 1;
      pipe[0].valid := true;
      pipe[0].kind := k;
      pipe[0].qp := q;
      pipe[0].psn := p;
      pipe[0].gen := g;
      pipe[0].ctx := ram[q];
      if pipe[0].ctx.bmp != NBMP then
        pipe[0].bits := bram[pipe[0].ctx.bmp];
      else
        pipe[0].bits := no_bits();
      endif;
      if wb.valid & wb.qp = q then
        pipe[0].ctx := wb.ctx;
        pipe[0].bits := wb.bits;
      endif;
      if pipe[4].valid & pipe[4].qp = q then
        pipe[0].ctx := pipe[4].ctx;
        pipe[0].bits := pipe[4].bits;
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
    free[i] -> forall q: qp_t do serial[q].bmp != i endforall
  endforall;
