-- Per-flow chain protocol of the flow context store, at message level.
-- One flow, two tenants, three reused records, two image slots.

const
  NREC:    3;
  NTEN:    2;
  NGEN:    2;          -- generation values, wraps quickly on purpose
  GEN_WINDOW: true;    -- a generation is reused only after a full sweep
  MIGRATE: true;       -- flows on an old slot move with a bridge piece
  ACTIVATE: true;      -- software may switch tenant 0 to its other slot
  RESETS: true;        -- tenant resets
  SWEEP: true;         -- background sweep of retired generations
  NRESET:  1;          -- tenants below this one may be reset
  FAILS:   true;       -- lanes may end a final piece with ok = 0

type
  rec_t:  0..NREC-1;
  ten_t:  0..NTEN-1;
  gen_t:  0..NGEN-1;
  slot_t: 0..1;
  val_t:  0..2*NREC;   -- 0 is the root, else the end state of a record allocation
  cnt_t:  0..NREC+2;

  kind_t:  enum { KRefused, KZero, KShort, KLong };
  piece_t: enum { PNone, PParked, PRun, PDone };
  slotst_t: enum { SFree, SActive, SDraining };

  ctx_t: record
    open:  boolean;
    owner: ten_t;
    gen:   gen_t;
    slot:  slot_t;
    sv:    boolean;    -- saved state valid
    st:    val_t;
    gap:   boolean;
    pv:    boolean;    -- pending member valid
    pend:  rec_t;
  end;

  rec_rec_t: record
    alive:  boolean;
    tenant: ten_t;
    tag:    0..1;      -- flips at every allocation of the record id
    nstate: boolean;   -- waits for sdone
    sdone:  boolean;
    dst:    piece_t;   -- piece that takes the chain state
    dslot:  slot_t;
    dfinal: boolean;
    ost:    piece_t;   -- piece from the root carrying the final state
    oslot:  slot_t;
    bridge: boolean;   -- dependent piece holds a count on the old slot
    cvalid: boolean;   -- record counts on cslot until it retires
    cslot:  slot_t;
    fm:     boolean;   -- final state on its way to the store
    fmok:   boolean;
    expv:   val_t;     -- reference start state of the dependent piece
    expgap: boolean;
  end;

var
  ctx:    ctx_t;
  succv:  array [rec_t] of boolean;
  succ:   array [rec_t] of rec_t;
  recs:   array [rec_t] of rec_rec_t;
  curgen: array [ten_t] of gen_t;
  oldest: array [ten_t] of gen_t;    -- oldest generation a context may still hold
  flows:  array [ten_t] of 0..1;     -- open-flow count
  pins:   array [ten_t] of array [slot_t] of 0..2;
  segcnt: array [ten_t] of array [slot_t] of cnt_t;
  slotst: array [ten_t] of array [slot_t] of slotst_t;
  cur:    array [ten_t] of slot_t;
  swact:  boolean;
  swvis:  boolean;
  swsnap: array [ten_t] of gen_t;
  -- reference view
  gopen:  boolean;
  gowner: ten_t;
  glast:  val_t;
  glgap:  boolean;

function val(r: rec_t): val_t;
begin
  return 1 + r * 2 + recs[r].tag;
end;

function live(): boolean;
begin
  if !ctx.open then return false; endif;
  return ctx.gen = curgen[ctx.owner];
end;

procedure clear_rec(r: rec_t);
var tag: 0..1;
begin
  tag := recs[r].tag;
  undefine recs[r];
  recs[r].alive := false;
  recs[r].tag := tag;
end;

procedure unpin(t: ten_t; s: slot_t);
begin
  assert pins[t][s] > 0 "unpin of a slot with no pinned flow";
  pins[t][s] := pins[t][s] - 1;
end;

-- dependent piece leaves the scheduler with a start state
procedure start_dep(q: rec_t; v: val_t; g: boolean);
begin
  assert recs[q].alive "start of a dead record";
  assert v = recs[q].expv & g = recs[q].expgap "dependent piece starts from a wrong state";
  recs[q].dst := PRun;
  undefine recs[q].expv;
  undefine recs[q].expgap;
end;

-- a failed piece turns its end state into a gap for whoever follows it
procedure ref_fail(p: rec_t);
begin
  for r: rec_t do
    if recs[r].alive & recs[r].dst = PParked & recs[r].expv = val(p) then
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

-- a closed or stale context keeps only what unpinning needs
procedure forget_chain();
begin
  undefine ctx.sv;
  undefine ctx.st;
  undefine ctx.gap;
  undefine ctx.pv;
  undefine ctx.pend;
end;

procedure ref_close();
begin
  gopen := false;
  undefine gowner;
  undefine glast;
  undefine glgap;
end;

procedure make_gap();
begin
  ctx.sv := true;
  ctx.st := 0;
  ctx.gap := true;
  ctx.pv := false;
  undefine ctx.pend;
  glast := 0;
  glgap := true;
end;

-- ARRIVAL
ruleset r: rec_t; t: ten_t; k: kind_t; op: boolean; cl: boolean do
rule "arrive"
  !recs[r].alive & (k != KRefused | (!op & !cl))
==>
var own: boolean; accept: boolean; mig: boolean; old: slot_t;
begin
  -- allocation
  recs[r].alive := true;
  recs[r].tag := 1 - recs[r].tag;
  recs[r].tenant := t;
  recs[r].nstate := false;
  recs[r].sdone := false;
  recs[r].dst := PNone;
  recs[r].ost := PNone;
  recs[r].bridge := false;
  recs[r].cvalid := false;
  recs[r].fm := false;

  own := false;
  if live() then own := ctx.owner = t; endif;
  accept := false;

  if k = KRefused then
    if own then make_gap(); endif;
  elsif op then
    if live() & !own then
      -- not owner, no change
    elsif slotst[t][cur[t]] != SActive then
      if own then make_gap(); endif;
    else
      if ctx.open then unpin(ctx.owner, ctx.slot); endif;
      if !own then flows[t] := flows[t] + 1; endif;
      ctx.open := true;
      ctx.owner := t;
      ctx.gen := curgen[t];
      ctx.slot := cur[t];
      pins[t][cur[t]] := pins[t][cur[t]] + 1;
      ctx.sv := true;
      ctx.st := 0;
      ctx.gap := false;
      ctx.pv := false;
      undefine ctx.pend;
      gopen := true;
      gowner := t;
      glast := 0;
      glgap := false;
      accept := true;
    endif;
  else
    accept := own;
  endif;

  if !accept & (k = KShort | k = KLong) then
    -- store refusal of a segment that has pieces: emptied pieces end at once
    recs[r].dst := PRun;
    recs[r].dslot := 0;
  endif;

  if accept & (k = KShort | k = KLong) then
    mig := MIGRATE & ctx.slot != cur[t] & slotst[t][cur[t]] = SActive;
    old := ctx.slot;
    recs[r].nstate := true;
    recs[r].dslot := old;
    if mig then
      recs[r].bridge := true;
      segcnt[t][old] := segcnt[t][old] + 1;
      unpin(t, old);
      ctx.slot := cur[t];
      pins[t][cur[t]] := pins[t][cur[t]] + 1;
    endif;
    recs[r].cvalid := true;
    recs[r].cslot := ctx.slot;
    segcnt[t][ctx.slot] := segcnt[t][ctx.slot] + 1;
    recs[r].dfinal := (k = KShort & !mig);
    if !recs[r].dfinal then
      recs[r].ost := PRun;
      recs[r].oslot := ctx.slot;
    endif;
    recs[r].expv := glast;
    recs[r].expgap := glgap;
    if ctx.sv then
      start_dep(r, ctx.st, ctx.gap);
      ctx.gap := false;
    else
      assert ctx.pv "member parks with no pending predecessor";
      assert !succv[ctx.pend] "predecessor already has a successor";
      succv[ctx.pend] := true;
      succ[ctx.pend] := r;
      recs[r].dst := PParked;
    endif;
    ctx.sv := false;
    undefine ctx.st;
    ctx.gap := false;
    ctx.pv := true;
    ctx.pend := r;
    glast := val(r);
    glgap := false;
  endif;

  if accept & k = KZero & !recs[r].cvalid then
    recs[r].cvalid := true;
    recs[r].cslot := ctx.slot;
    segcnt[t][ctx.slot] := segcnt[t][ctx.slot] + 1;
  endif;

  if accept & cl then
    ctx.open := false;
    unpin(t, ctx.slot);
    flows[t] := flows[t] - 1;
    undefine ctx.owner;
    undefine ctx.gen;
    undefine ctx.slot;
    forget_chain();
    ref_close();
  endif;
end;
endruleset;

-- LANES
ruleset r: rec_t; ok: boolean do
rule "dependent piece ends"
  recs[r].alive & recs[r].dst = PRun & (ok | FAILS)
==>
begin
  recs[r].dst := PDone;
  if recs[r].bridge then
    segcnt[recs[r].tenant][recs[r].dslot] := segcnt[recs[r].tenant][recs[r].dslot] - 1;
    recs[r].bridge := false;
  endif;
  if recs[r].nstate & recs[r].dfinal then
    recs[r].fm := true;
    recs[r].fmok := ok;
    if !ok then ref_fail(r); endif;
  endif;
end;

rule "root piece ends"
  recs[r].alive & recs[r].ost = PRun & (ok | FAILS)
==>
begin
  recs[r].ost := PDone;
  recs[r].fm := true;
  recs[r].fmok := ok;
  if !ok then ref_fail(r); endif;
end;
endruleset;

-- FINAL STATE AT THE STORE
ruleset p: rec_t do
rule "final state"
  recs[p].alive & recs[p].fm
==>
var q: rec_t;
begin
  assert recs[p].nstate & !recs[p].sdone "final state a record does not expect";
  if succv[p] then
    q := succ[p];
    assert recs[q].alive & recs[q].dst = PParked "state hand-off to a piece that is not parked";
    start_dep(q, recs[p].fmok ? val(p) : 0, !recs[p].fmok);
    succv[p] := false;
    undefine succ[p];
  elsif live() then
    if ctx.owner = recs[p].tenant & ctx.pv then
      if ctx.pend = p then
        assert !ctx.sv "pending member with a saved state";
        ctx.sv := true;
        ctx.st := recs[p].fmok ? val(p) : 0;
        ctx.gap := !recs[p].fmok;
        ctx.pv := false;
        undefine ctx.pend;
      endif;
    endif;
  endif;
  recs[p].sdone := true;
  recs[p].fm := false;
  undefine recs[p].fmok;
end;

-- COMPLETION
rule "record retires"
  recs[p].alive & recs[p].dst != PParked & recs[p].dst != PRun & recs[p].ost != PRun
  & !recs[p].fm & (!recs[p].nstate | recs[p].sdone)
==>
begin
  if recs[p].cvalid then
    segcnt[recs[p].tenant][recs[p].cslot] := segcnt[recs[p].tenant][recs[p].cslot] - 1;
  endif;
  clear_rec(p);
end;
endruleset;

-- TENANT RESET AND SWEEP
ruleset t: ten_t do
rule "tenant reset"
  RESETS & t < NRESET & (!GEN_WINDOW | (curgen[t] + 1) % NGEN != oldest[t])
==>
begin
  curgen[t] := (curgen[t] + 1) % NGEN;
  flows[t] := 0;
  if gopen then
    if gowner = t then ref_close(); endif;
  endif;
  if ctx.open then
    if ctx.owner = t then forget_chain(); endif;
  endif;
end;

-- IMAGE SLOTS
rule "activate"
  ACTIVATE & t = 0 & slotst[t][1 - cur[t]] = SFree
==>
begin
  slotst[t][cur[t]] := SDraining;
  cur[t] := 1 - cur[t];
  slotst[t][cur[t]] := SActive;
end;
endruleset;

ruleset t: ten_t; s: slot_t do
rule "slot drained"
  slotst[t][s] = SDraining & pins[t][s] = 0 & segcnt[t][s] = 0
==>
begin
  slotst[t][s] := SFree;
end;
endruleset;

rule "sweep starts"
  SWEEP & !swact
==>
begin
  swact := true;
  swvis := false;
  for t: ten_t do swsnap[t] := curgen[t]; endfor;
end;

rule "sweep visits the context"
  swact & !swvis
==>
begin
  if ctx.open then
    if ctx.gen != curgen[ctx.owner] then
      ctx.open := false;
      unpin(ctx.owner, ctx.slot);
      undefine ctx.owner;
      undefine ctx.gen;
      undefine ctx.slot;
    endif;
  endif;
  swvis := true;
end;

rule "sweep ends"
  swact & swvis
==>
begin
  for t: ten_t do oldest[t] := swsnap[t]; endfor;
  swact := false;
  for t: ten_t do undefine swsnap[t]; endfor;
end;

startstate
begin
  undefine ctx;
  ctx.open := false;
  for r: rec_t do
    undefine recs[r];
    recs[r].alive := false;
    recs[r].tag := 0;
    succv[r] := false;
    undefine succ[r];
  endfor;
  for t: ten_t do
    curgen[t] := 0;
    oldest[t] := 0;
    flows[t] := 0;
    cur[t] := 0;
    for s: slot_t do
      pins[t][s] := 0;
      segcnt[t][s] := 0;
      slotst[t][s] := s = 0 ? SActive : SFree;
    endfor;
    undefine swsnap[t];
  endfor;
  swact := false;
  swvis := false;
  gopen := false;
  undefine gowner;
  undefine glast;
  undefine glgap;
end;

-- OWNERSHIP
invariant "store and reference agree on the open flow"
  live() = gopen & (gopen -> ctx.owner = gowner);

invariant "a live flow knows its chain"
  live() -> !isundefined(ctx.sv) & !isundefined(ctx.pv) & (ctx.sv | ctx.pv);

invariant "open-flow counts"
  forall t: ten_t do
    flows[t] = ((live() & ctx.owner = t) ? 1 : 0)
  endforall;

invariant "pins follow the open bit"
  forall t: ten_t do forall s: slot_t do
    pins[t][s] = (ctx.open ? ((ctx.owner = t & ctx.slot = s) ? 1 : 0) : 0)
  endforall endforall;

-- DATA
invariant "no piece on a free slot"
  forall r: rec_t do
    recs[r].alive ->
      ((recs[r].nstate & (recs[r].dst = PParked | recs[r].dst = PRun) ->
          slotst[recs[r].tenant][recs[r].dslot] != SFree)
       & (recs[r].ost = PRun -> slotst[recs[r].tenant][recs[r].oslot] != SFree))
  endforall;

-- ORDER
invariant "a successor link names a record still waiting for its final state"
  forall p: rec_t do
    succv[p] -> (recs[p].alive & recs[p].nstate & !recs[p].sdone
                 & recs[succ[p]].alive & recs[succ[p]].dst = PParked)
  endforall;

invariant "every parked piece has exactly one link"
  forall q: rec_t do
    (recs[q].alive & recs[q].dst = PParked) ->
      exists p: rec_t do succv[p] & succ[p] = q endexists
  endforall;

-- DEADLOCK
invariant "a live record can always make progress"
  forall r: rec_t do
    recs[r].alive ->
      exists p: rec_t do
        recs[p].alive & (recs[p].dst = PRun | recs[p].ost = PRun | recs[p].fm
                         | (recs[p].dst != PParked & (!recs[p].nstate | recs[p].sdone)))
      endexists
  endforall;
