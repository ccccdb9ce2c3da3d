-- Flow context store read-modify-write frame, cycle by cycle.
-- One flow, one tenant, three reused records, two image slots.

const
  NREC:     3;
  MIGRATE:  true;      -- segments of 64 bytes or more on the old image migrate
  ACTIVATE: true;      -- software may switch to the other slot
  DRAIN:    true;      -- software may retire the draining slot at once
  SEG_LATE: true;      -- record counts reach the slot through the completion unit
  FAILS:    true;      -- lanes may end a final piece with ok = 0

type
  rec_t:   0..NREC-1;
  slot_t:  0..1;
  phase_t: 0..3;
  val_t:   0..2*NREC;  -- 0 is the root, else the end state of a record allocation
  cnt_t:   0..NREC+2;

  kind_t:   enum { KRefused, KZero, KSmall, KShort, KLong };
  piece_t:  enum { PNone, PParked, PRun, PDone };
  slotst_t: enum { SFree, SActive, SDraining, SRetired };

  ctx_t: record
    open: boolean;
    pinned: boolean;   -- cleared by the sweep on a retired slot
    slot: slot_t;
    sv:   boolean;     -- saved state valid
    st:   val_t;
    gap:  boolean;
    pv:   boolean;     -- pending member valid
    pend: rec_t;
  end;

  hdr_t: record
    rec:  rec_t;
    kind: kind_t;
    op:   boolean;
    cl:   boolean;
  end;

  rec_rec_t: record
    alive:  boolean;
    made:   boolean;   -- record created at the completion unit
    tag:    0..1;      -- flips at every allocation of the record id
    nstate: boolean;   -- waits for the state-done message
    sdone:  boolean;
    dst:    piece_t;   -- piece that takes the chain state
    dslot:  slot_t;
    dfinal: boolean;
    ost:    piece_t;   -- piece from the root carrying the final state
    oslot:  slot_t;
    cpend:  boolean;   -- record count still on its way to the slot
    cvalid: boolean;   -- record counts on cslot until it retires
    cslot:  slot_t;
    hold:   boolean;   -- migrating record holds its old slot until it retires
    hslot:  slot_t;
    fm:     boolean;   -- final state waiting at a lane
    fmok:   boolean;
    expv:   val_t;     -- reference start state of the dependent piece
    expgap: boolean;
  end;

var
  phase:   phase_t;
  ram:     ctx_t;
  rdata:   ctx_t;

  -- header op
  a_valid: boolean;
  a_hdr:   hdr_t;
  a_done:  boolean;
  a_ctx:   ctx_t;
  a_park:  boolean;
  a_pred:  rec_t;
  a_stamp: boolean;    -- results waiting for the write cycle
  a_dep:   piece_t;
  a_start: val_t;
  a_sgap:  boolean;

  -- side op
  b_fs:    boolean;    -- final-state op, else sweep
  b_rec:   rec_t;
  b_ok:    boolean;
  b_succv: boolean;
  b_done:  boolean;
  b_we:    boolean;
  b_ctx:   ctx_t;

  succv:   array [rec_t] of boolean;
  succ:    array [rec_t] of rec_t;
  srd:     rec_t;      -- successor table read data

  recs:    array [rec_t] of rec_rec_t;
  pins:    array [slot_t] of 0..1;
  segcnt:  array [slot_t] of cnt_t;
  slotst:  array [slot_t] of slotst_t;
  cur:     slot_t;

  -- reference view
  gopen:   boolean;
  glast:   val_t;
  glgap:   boolean;

function val(r: rec_t): val_t;
begin
  return 1 + r * 2 + recs[r].tag;
end;

procedure clear_rec(r: rec_t);
var tag: 0..1;
begin
  tag := recs[r].tag;
  undefine recs[r];
  recs[r].alive := false;
  recs[r].tag := tag;
end;

procedure pin(s: slot_t);
begin
  assert pins[s] = 0 "second pin of one flow";
  pins[s] := 1;
end;

procedure unpin(s: slot_t);
begin
  assert pins[s] = 1 "unpin of a slot with no pinned flow";
  pins[s] := 0;
end;

procedure count(s: slot_t);
begin
  segcnt[s] := segcnt[s] + 1;
end;

procedure uncount(s: slot_t);
begin
  assert segcnt[s] > 0 "count release below zero";
  segcnt[s] := segcnt[s] - 1;
end;

procedure start_dep(q: rec_t; v: val_t; g: boolean);
begin
  assert recs[q].alive "start of a dead record";
  assert v = recs[q].expv & g = recs[q].expgap "dependent piece starts from a wrong state";
  recs[q].dst := PRun;
  undefine recs[q].expv;
  undefine recs[q].expgap;
end;

procedure ref_fail(p: rec_t);
begin
  for r: rec_t do
    -- a member computed but not yet stamped counts as parked
    if r != p & recs[r].alive & !isundefined(recs[r].expv) & recs[r].expv = val(p) then
      recs[r].expv := 0;
      recs[r].expgap := true;
    endif;
  endfor;
  if gopen then
    if glast = val(p) then
      glast := 0;
      glgap := true;
    endif;
  endif;
end;

procedure clear_a();
begin
  undefine a_hdr;
  undefine a_ctx;
  undefine a_pred;
  undefine a_dep;
  undefine a_start;
  undefine a_sgap;
end;

procedure clear_b();
begin
  undefine b_rec;
  undefine b_ok;
  undefine b_succv;
  undefine b_ctx;
  undefine srd;
end;

-- CYCLE 0: HEADER READ
-- The reference view moves at issue, because headers are taken in order.
ruleset r: rec_t; k: kind_t; op: boolean; cl: boolean do
rule "header read"
  phase = 0 & !recs[r].alive & (k != KRefused | (!op & !cl))
==>
begin
  recs[r].alive := true;
  recs[r].made := false;
  recs[r].tag := 1 - recs[r].tag;
  recs[r].nstate := false;
  recs[r].sdone := false;
  recs[r].dst := PNone;
  recs[r].ost := PNone;
  recs[r].cpend := false;
  recs[r].cvalid := false;
  recs[r].hold := false;
  recs[r].fm := false;
  a_valid := true;
  a_hdr.rec := r;
  a_hdr.kind := k;
  a_hdr.op := op;
  a_hdr.cl := cl;
  rdata := ram;
  b_done := false;
  phase := 1;
end;
endruleset;

rule "no header"
  phase = 0
==>
begin
  a_valid := false;
  b_done := false;
  undefine rdata;
  phase := 1;
end;

-- CYCLE 1: HEADER COMPUTE, SIDE READ
procedure make_gap(var c: ctx_t);
begin
  c.sv := true;
  c.st := 0;
  c.gap := true;
  c.pv := false;
  undefine c.pend;
  glast := 0;
  glgap := true;
end;

-- The record counts on its slot, at once or through the completion unit
procedure count_record(r: rec_t; s: slot_t);
begin
  recs[r].cslot := s;
  if SEG_LATE then
    recs[r].cpend := true;
  else
    recs[r].cvalid := true;
    count(s);
  endif;
end;

procedure header_compute();
var c: ctx_t; accept: boolean; mig: boolean; pieces: boolean;
    k: kind_t; r: rec_t;
begin
  c := rdata;
  k := a_hdr.kind;
  r := a_hdr.rec;
  accept := false;
  a_park := false;
  a_stamp := false;
  undefine a_pred;
  if c.open then
    if c.pv then a_pred := c.pend; endif;
  endif;
  pieces := (k = KSmall | k = KShort | k = KLong);

  if k = KRefused then
    if c.open then make_gap(c); endif;
  elsif a_hdr.op then
    if slotst[cur] != SActive then
      if c.open then make_gap(c); endif;
    else
      if c.open then
        if c.pinned then unpin(c.slot); endif;
      endif;
      c.open := true;
      c.pinned := true;
      c.slot := cur;
      pin(cur);
      c.sv := true;
      c.st := 0;
      c.gap := false;
      c.pv := false;
      undefine c.pend;
      gopen := true;
      glast := 0;
      glgap := false;
      accept := true;
    endif;
  else
    accept := c.open;
  endif;

  if !accept & pieces then
    -- emptied pieces end at once
    a_stamp := true;
    a_dep := PDone;
    undefine a_start;
    undefine a_sgap;
  endif;

  if accept then
    if !c.pinned | (c.slot != cur & slotst[c.slot] = SRetired) then
      -- a retired image is left at once, the chain restarts from the root
      if c.pinned then unpin(c.slot); endif;
      c.pinned := true;
      c.slot := cur;
      pin(cur);
      make_gap(c);
    endif;
  endif;

  if accept & pieces then
    mig := MIGRATE & c.slot != cur & k != KSmall;
    recs[r].nstate := true;
    recs[r].dslot := c.slot;
    if mig then
      -- the old slot is counted before the pin moves
      count(c.slot);
      recs[r].hold := true;
      recs[r].hslot := c.slot;
      unpin(c.slot);
      c.slot := cur;
      pin(cur);
    endif;
    count_record(r, c.slot);
    recs[r].dfinal := (k != KLong & !mig);
    if !recs[r].dfinal then
      recs[r].ost := PRun;
      recs[r].oslot := c.slot;
    endif;
    recs[r].expv := glast;
    recs[r].expgap := glgap;
    a_stamp := true;
    if c.sv then
      a_dep := PRun;
      a_start := c.st;
      a_sgap := c.gap;
    else
      assert c.pv "member parks with no pending predecessor";
      a_park := true;
      a_dep := PParked;
      undefine a_start;
      undefine a_sgap;
    endif;
    c.sv := false;
    undefine c.st;
    c.gap := false;
    c.pv := true;
    c.pend := r;
    glast := val(r);
    glgap := false;
  endif;

  if accept & k = KZero then
    count_record(r, c.slot);
  endif;

  if accept & a_hdr.cl then
    c.open := false;
    unpin(c.slot);
    undefine c.pinned;
    undefine c.slot;
    undefine c.sv;
    undefine c.st;
    undefine c.gap;
    undefine c.pv;
    undefine c.pend;
    gopen := false;
    undefine glast;
    undefine glgap;
  endif;

  a_ctx := c;
end;

-- Successor valid bit set after the side op sampled it, then the side read
procedure end_cycle1();
begin
  if a_valid & a_park then
    assert !succv[a_pred] "predecessor already has a successor";
    succv[a_pred] := true;
  endif;
  rdata := ram;
  a_done := a_valid;
  a_valid := false;
  if !a_done then clear_a(); endif;
  phase := 2;
end;

-- Side op: a final state taken from a lane, or the sweep.
ruleset p: rec_t do
rule "final state read"
  phase = 1 & recs[p].alive & recs[p].fm
==>
begin
  if a_valid then header_compute(); endif;
  b_fs := true;
  b_rec := p;
  b_ok := recs[p].fmok;
  recs[p].fm := false;
  undefine recs[p].fmok;
  b_succv := succv[p];
  if succv[p] then srd := succ[p]; else undefine srd; endif;
  end_cycle1();
end;
endruleset;

rule "sweep read"
  phase = 1
==>
begin
  if a_valid then header_compute(); endif;
  b_fs := false;
  undefine b_rec;
  undefine b_ok;
  undefine b_succv;
  undefine srd;
  end_cycle1();
end;

-- CYCLE 2: HEADER WRITE, SIDE COMPUTE
rule "header write, side compute"
  phase = 2
==>
var c: ctx_t; hit: boolean; q: rec_t; save: boolean; move: boolean;
    v: val_t; g: boolean;
begin
  -- side compute first, from the context before this cycle's write
  if a_done then c := a_ctx; else c := rdata; endif;
  b_we := false;
  if b_fs then
    v := b_ok ? val(b_rec) : 0;
    g := !b_ok;
    hit := b_succv;
    if a_done & a_park then
      hit := hit | a_pred = b_rec;
    endif;
    if a_done & a_park then
      if a_pred = b_rec then q := a_hdr.rec; endif;
    endif;
    if isundefined(q) & b_succv then q := srd; endif;
    save := false;
    if !hit & c.open then
      if c.pv then save := c.pend = b_rec; endif;
    endif;
    if save then
      c.sv := true;
      c.st := v;
      c.gap := g;
      c.pv := false;
      undefine c.pend;
      b_we := true;
    endif;
  else
    move := false;
    if c.open then
      if c.pinned then
        move := c.sv & slotst[c.slot] = SRetired;
      endif;
    endif;
    if move then
      -- idle flow on a retired image, its next member takes a gap
      unpin(c.slot);
      c.pinned := false;
      b_we := true;
    endif;
  endif;
  b_ctx := c;
  b_done := true;

  -- header write and its results
  if a_done then
    recs[a_hdr.rec].made := true;
    ram := a_ctx;
    if a_park then succ[a_pred] := a_hdr.rec; endif;
    if a_stamp then
      recs[a_hdr.rec].dst := a_dep;
      if a_dep = PRun then
        start_dep(a_hdr.rec, a_start, a_sgap);
      endif;
    endif;
  endif;

  -- final-state results
  if b_fs then
    if hit then
      assert recs[q].alive & recs[q].dst = PParked "state hand-off to a piece that is not parked";
      start_dep(q, v, g);
      succv[b_rec] := false;
      undefine succ[b_rec];
    endif;
    assert recs[b_rec].nstate & !recs[b_rec].sdone "final state a record does not expect";
    recs[b_rec].sdone := true;
  endif;
  phase := 3;
end;

-- CYCLE 3: SIDE WRITE
rule "side write"
  phase = 3
==>
begin
  if b_done & b_we then ram := b_ctx; endif;
  a_done := false;
  a_park := false;
  a_stamp := false;
  clear_a();
  b_done := false;
  b_we := false;
  undefine b_fs;
  clear_b();
  undefine rdata;
  phase := 0;
end;

-- LANES
ruleset r: rec_t; ok: boolean do
rule "dependent piece ends"
  recs[r].alive & recs[r].dst = PRun & (ok | FAILS) & !recs[r].fm
==>
begin
  recs[r].dst := PDone;
  if recs[r].nstate & recs[r].dfinal then
    recs[r].fm := true;
    recs[r].fmok := ok;
    if !ok then ref_fail(r); endif;
  endif;
end;

rule "root piece ends"
  recs[r].alive & recs[r].ost = PRun & (ok | FAILS) & !recs[r].fm
==>
begin
  recs[r].ost := PDone;
  recs[r].fm := true;
  recs[r].fmok := ok;
  if !ok then ref_fail(r); endif;
end;
endruleset;

-- COMPLETION
ruleset p: rec_t do
rule "record count arrives"
  recs[p].alive & recs[p].cpend
==>
begin
  recs[p].cpend := false;
  recs[p].cvalid := true;
  count(recs[p].cslot);
end;

rule "record retires"
  recs[p].alive & recs[p].made & recs[p].dst != PParked & recs[p].dst != PRun & recs[p].ost != PRun
  & !recs[p].fm & !recs[p].cpend & (!recs[p].nstate | recs[p].sdone)
==>
begin
  if recs[p].cvalid then uncount(recs[p].cslot); endif;
  if recs[p].hold then uncount(recs[p].hslot); endif;
  clear_rec(p);
end;
endruleset;

-- IMAGE SLOTS
rule "activate"
  ACTIVATE & slotst[1 - cur] = SFree
==>
begin
  slotst[cur] := SDraining;
  cur := 1 - cur;
  slotst[cur] := SActive;
end;

rule "drain"
  DRAIN & slotst[1 - cur] = SDraining
==>
begin
  slotst[1 - cur] := SRetired;
end;

ruleset s: slot_t do
rule "slot freed"
  (slotst[s] = SDraining | slotst[s] = SRetired) & pins[s] = 0 & segcnt[s] = 0
==>
begin
  slotst[s] := SFree;
end;
endruleset;

startstate
begin
  phase := 0;
  undefine ram;
  ram.open := false;
  undefine rdata;
  a_valid := false;
  a_done := false;
  a_park := false;
  a_stamp := false;
  clear_a();
  undefine b_fs;
  b_done := false;
  b_we := false;
  clear_b();
  for r: rec_t do
    undefine recs[r];
    recs[r].alive := false;
    recs[r].tag := 0;
    succv[r] := false;
    undefine succ[r];
  endfor;
  cur := 0;
  for s: slot_t do
    pins[s] := 0;
    segcnt[s] := 0;
    slotst[s] := s = 0 ? SActive : SFree;
  endfor;
  gopen := false;
  undefine glast;
  undefine glgap;
end;

-- OWNERSHIP AND COUNTS
invariant "store and reference agree on the open flow"
  phase = 0 -> ram.open = gopen;

invariant "pins follow the open bit"
  phase = 0 ->
    forall s: slot_t do
      pins[s] = (ram.open ? ((ram.pinned & ram.slot = s) ? 1 : 0) : 0)
    endforall;

-- DATA
invariant "no piece on a free slot"
  forall r: rec_t do
    recs[r].alive ->
      (((recs[r].dst = PParked | recs[r].dst = PRun) & recs[r].nstate ->
          slotst[recs[r].dslot] != SFree)
       & (recs[r].ost = PRun -> slotst[recs[r].oslot] != SFree))
  endforall;

-- ORDER
invariant "a successor link names a record still waiting for its final state"
  forall p: rec_t do
    (succv[p] & phase = 0) -> (recs[p].alive & recs[p].nstate & !recs[p].sdone
                               & recs[succ[p]].alive & recs[succ[p]].dst = PParked)
  endforall;

invariant "every parked piece has exactly one link"
  forall q: rec_t do
    (recs[q].alive & recs[q].dst = PParked) ->
      exists p: rec_t do succv[p] & !isundefined(succ[p]) & succ[p] = q endexists
  endforall;

-- DEADLOCK
invariant "a live record can always make progress"
  phase = 0 ->
  forall r: rec_t do
    recs[r].alive ->
      exists p: rec_t do
        recs[p].alive & (recs[p].dst = PRun | recs[p].ost = PRun | recs[p].fm | recs[p].cpend
                         | (recs[p].dst != PParked & (!recs[p].nstate | recs[p].sdone)))
      endexists
  endforall;
