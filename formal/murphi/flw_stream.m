-- mw_flw lookup pipeline and the record stream, cycle by cycle (see doc/flow_protocol.rst)

const
  -- switches for the rules of the specification; each false value is a
  -- counterexample run by `make counterexamples`
  TOKENS_AT_BOUNDARY: true; -- FILL and EVICT enter only between frames
  TAG_FORWARD: true;        -- a lookup sees the tag write of the op ahead of it
  FWD_NOW: true;            -- a unit forwards the write of the record one stage ahead
  FWD_LAST: true;           -- a unit forwards its write of the previous cycle
  DECISION_REG: true;       -- handler writes of a decision reach the table a cycle later
  TABLE_WAIT: true;         -- only an END passes the decision while such a write waits

  NF: 3;    -- flows, all in one cache set
  NS: 2;    -- ways of the set (cache slots)
  NU: 2;    -- units behind mw_flw, each read at stage 0 and written at stage 2
  NPK: 2;   -- park entries per flow
  PK0: 2;   -- frames sent by flow 0
  PK1: 2;   -- frames sent by flow 1
  PK2: 1;   -- frames sent by flow 2

type
  flow_t: 0..NF-1;
  slot_t: 0..NS-1;
  unit_t: 0..NU-1;
  val_t: 0..3;
  stage_t: 0..2;

  skind_t: enum { S_NONE, S_START, S_END, S_FILL, S_EVICT };
  srec_t: record
    kd: skind_t;
    f: flow_t;
    s: slot_t;
    ok: boolean;
    exp: val_t;                       -- slice value the record must see
    fv: array[unit_t] of val_t;       -- FILL: slice values from DRAM
    cap: array[unit_t] of val_t;      -- EVICT: slice values read
    rv: boolean;                      -- RAM read data, stage 0 to stage 1
    rd: val_t;
  end;

  tstate_t: enum { T_FREE, T_PEND, T_VALID };
  tag_t: record
    st: tstate_t;
    f: flow_t;
  end;

  okind_t: enum { O_NONE, O_START, O_END, O_VICTIM, O_FILL, O_DSTART, O_DEND };
  op_t: record
    kd: okind_t;
    f: flow_t;
    ok: boolean;
    w: slot_t;
    tg: array[slot_t] of tag_t;       -- tag line read at F0
  end;

  tagw_t: record
    v: boolean;
    w: slot_t;
    t: tag_t;
  end;

  slice_t: record
    v: boolean;
    val: val_t;
  end;

  write_t: record
    v: boolean;
    s: slot_t;
    d: slice_t;
  end;

  unitst_t: record
    x: array[stage_t] of srec_t;
    ram: array[slot_t] of slice_t;
    lw: write_t;
    pk: val_t;
  end;

  hstate_t: enum { H_NONE, H_VICTIM, H_FILL, H_DISP };
  pentry_t: record
    endk: boolean;
    ok: boolean;
  end;
  handler_t: record
    st: hstate_t;
    s: slot_t;
    n: 0..NPK;
    e: array[0..NPK-1] of pentry_t;
    dend: boolean;     -- END of a dispatched parked frame still to send
    dok: boolean;
  end;

  instate_t: enum { I_IDLE, I_SENT, I_PARKED };

  hwrite_t: record
    v: boolean;
    f: flow_t;
    st: hstate_t;
    s: slot_t;
  end;

var
  -- ingress
  left: array[flow_t] of 0..2;
  inopen: boolean;
  inf: flow_t;

  -- lookup result of the frame at stage 1
  inst: instate_t;
  ins: slot_t;

  -- mw_flw
  tag: array[slot_t] of tag_t;
  tlw: tagw_t;
  f0: op_t;
  f1: op_t;
  fopen: boolean;
  hd: array[flow_t] of handler_t;
  dreg: hwrite_t;                      -- decision register, applied one clock later
  out: srec_t;

  -- units and DRAM
  un: array[unit_t] of unitst_t;
  dram: array[unit_t] of array[flow_t] of val_t;
  evfl: array[flow_t] of boolean;      -- EVICT not yet at the end of the stream

  -- reference: good frames of each flow sent into the stream
  gcount: array[flow_t] of val_t;

------------------------------------------------------------------------------

function npk(f: flow_t): 0..2;
begin
  if f = 0 then return PK0; elsif f = 1 then return PK1; else return PK2; end;
end;

function nostream(f: flow_t): boolean;
begin
  return out.kd = S_NONE | out.f != f;
end;

procedure emit(r: srec_t);
begin
  assert out.kd = S_NONE "two records in one cycle";
  out := r;
end;

procedure srec_clear(var r: srec_t);
begin
  undefine r;
  r.kd := S_NONE;
end;

------------------------------------------------------------------------------
-- one unit: read at stage 0, data and check at stage 1, write at stage 2

procedure unit_clock(u: unit_t; inr: srec_t; var outr: srec_t);
var w: write_t; d: slice_t; r: srec_t;
begin
  undefine w;
  w.v := false;

  -- stage 2 writes
  r := un[u].x[2];
  if r.kd = S_END & r.ok then
    w.v := true;
    w.s := r.s;
    w.d.v := true;
    w.d.val := (un[u].pk + 1) % 4;
  elsif r.kd = S_FILL then
    assert r.fv[u] = r.exp "FILL carries a stale slice";
    w.v := true;
    w.s := r.s;
    w.d.v := true;
    w.d.val := r.fv[u];
  elsif r.kd = S_EVICT then
    w.v := true;
    w.s := r.s;
    w.d.v := false;
    undefine w.d.val;
  end;

  -- stage 1 takes RAM data or a forwarded write
  r := un[u].x[1];
  if r.kd = S_START | r.kd = S_EVICT then
    if FWD_NOW & w.v & w.s = r.s then
      d := w.d;
    elsif FWD_LAST & un[u].lw.v & un[u].lw.s = r.s then
      d := un[u].lw.d;
    else
      d.v := r.rv;
      if r.rv then d.val := r.rd; else undefine d.val; end;
    end;
    assert d.v "record reads an empty slice";
    assert d.val = r.exp "record reads a stale slice";
    if r.kd = S_START then
      un[u].pk := d.val;
    else
      un[u].x[1].cap[u] := d.val;
    end;
    undefine un[u].x[1].rv;
    undefine un[u].x[1].rd;
  end;

  -- stage 0 reads the RAM before this cycle's write
  r := un[u].x[0];
  if r.kd = S_START | r.kd = S_EVICT then
    un[u].x[0].rv := un[u].ram[r.s].v;
    if un[u].ram[r.s].v then
      un[u].x[0].rd := un[u].ram[r.s].val;
    end;
  end;

  if w.v then un[u].ram[w.s] := w.d; end;
  un[u].lw := w;

  outr := un[u].x[2];
  un[u].x[2] := un[u].x[1];
  un[u].x[1] := un[u].x[0];
  un[u].x[0] := inr;
end;

-- end of the stream: mw_vdt returns the evicted context for write-back
procedure sink(r: srec_t);
begin
  if r.kd = S_EVICT then
    for u: unit_t do
      dram[u][r.f] := r.cap[u];
    end;
    evfl[r.f] := false;
  end;
end;

------------------------------------------------------------------------------
-- handler table writes of a decision, direct or through the decision register

procedure hwrite(var w: hwrite_t; f: flow_t; st: hstate_t; s: slot_t);
begin
  w.v := true;
  w.f := f;
  w.st := st;
  w.s := s;
end;

procedure happly(w: hwrite_t);
begin
  if w.v then
    hd[w.f].st := w.st;
    if w.st = H_NONE then
      assert hd[w.f].n = 0 "handler freed with parked frames";
      undefine hd[w.f].s;
    elsif w.st = H_FILL then
      hd[w.f].s := w.s;
    end;
  end;
end;

function stalled(): boolean;
begin
  return TABLE_WAIT & dreg.v & f1.kd != O_NONE & f1.kd != O_END & f1.kd != O_DEND;
end;

------------------------------------------------------------------------------
-- mw_flw stage 1: tags as read at stage 0, corrected by the write of the op ahead

procedure flw_f1();
var t: array[slot_t] of tag_t; f: flow_t; r: srec_t; hit: 0..NS; s: slot_t; tw: tagw_t;
    hw: hwrite_t;
begin
  undefine tw;
  tw.v := false;
  undefine hw;
  hw.v := false;
  undefine r;
  if f1.kd = O_NONE then
    tlw := tw;
    happly(dreg);
    undefine dreg;
    dreg.v := false;
    return;
  end;

  t := f1.tg;
  if TAG_FORWARD & tlw.v then t[tlw.w] := tlw.t; end;
  f := f1.f;

  switch f1.kd
  case O_START:
    hit := NS;
    for w: slot_t do
      if t[w].st = T_VALID & t[w].f = f then hit := w; end;
    end;
    assert inst = I_IDLE "two frames open at the lookup";
    if hd[f].st != H_NONE then
      assert hd[f].n < NPK "park list overflow";
      hd[f].e[hd[f].n].endk := false;
      undefine hd[f].e[hd[f].n].ok;
      hd[f].n := hd[f].n + 1;
      inst := I_PARKED;
    elsif hit < NS then
      r.kd := S_START;
      r.f := f;
      r.s := hit;
      r.exp := gcount[f];
      emit(r);
      inst := I_SENT;
      ins := hit;
    else
      assert !exists w: slot_t do t[w].st = T_PEND & t[w].f = f end "pending tag without handler";
      hwrite(hw, f, H_VICTIM, 0);
      hd[f].n := 1;
      hd[f].e[0].endk := false;
      undefine hd[f].e[0].ok;
      inst := I_PARKED;
    end;

  case O_END:
    if inst = I_PARKED then
      assert hd[f].n > 0 "END of a parked frame without its entry";
      hd[f].e[hd[f].n - 1].endk := true;
      hd[f].e[hd[f].n - 1].ok := f1.ok;
    else
      assert inst = I_SENT "END without its START";
      r.kd := S_END;
      r.f := f;
      r.s := ins;
      r.ok := f1.ok;
      emit(r);
      if f1.ok then gcount[f] := (gcount[f] + 1) % 4; end;
    end;
    inst := I_IDLE;
    undefine ins;

  case O_VICTIM:
    s := f1.w;
    if hd[f].st = H_VICTIM
       & (t[s].st = T_FREE
          | (t[s].st = T_VALID & hd[t[s].f].st = H_NONE)) then
      if t[s].st = T_VALID then
        r.kd := S_EVICT;
        r.f := t[s].f;
        r.s := s;
        r.exp := gcount[t[s].f];
        emit(r);
        evfl[t[s].f] := true;
      end;
      tw.v := true;
      tw.w := s;
      tw.t.st := T_PEND;
      tw.t.f := f;
      hwrite(hw, f, H_FILL, s);
    end;

  case O_FILL:
    s := hd[f].s;
    r.kd := S_FILL;
    r.f := f;
    r.s := s;
    r.exp := gcount[f];
    for u: unit_t do r.fv[u] := dram[u][f]; end;
    emit(r);
    tw.v := true;
    tw.w := s;
    tw.t.st := T_VALID;
    tw.t.f := f;
    hwrite(hw, f, H_DISP, 0);

  case O_DSTART:
    assert hd[f].n > 0 & hd[f].e[0].endk "parked frame sent before its END arrived";
    r.kd := S_START;
    r.f := f;
    r.s := hd[f].s;
    r.exp := gcount[f];
    emit(r);
    hd[f].dend := true;
    hd[f].dok := hd[f].e[0].ok;
    for i: 0..NPK-1 do
      if i + 1 < hd[f].n then hd[f].e[i] := hd[f].e[i + 1]; end;
    end;
    hd[f].n := hd[f].n - 1;
    undefine hd[f].e[hd[f].n];

  case O_DEND:
    r.kd := S_END;
    r.f := f;
    r.s := hd[f].s;
    r.ok := hd[f].dok;
    emit(r);
    if hd[f].dok then gcount[f] := (gcount[f] + 1) % 4; end;
    hd[f].dend := false;
    undefine hd[f].dok;
    if hd[f].n = 0 then
      hwrite(hw, f, H_NONE, 0);
    end;
  end;

  if tw.v then tag[tw.w] := tw.t; end;
  tlw := tw;

  -- the table takes the previous decision's write now, this one a clock later
  happly(dreg);
  if DECISION_REG then
    dreg := hw;
  else
    happly(hw);
    undefine dreg;
    dreg.v := false;
  end;
end;

------------------------------------------------------------------------------
-- one clock: every register moves; `o` is what enters mw_flw stage 0

procedure clock(o: op_t);
var r: srec_t; m: srec_t;
begin
  -- stage 0 reads the tags before this cycle's write
  if f0.kd != O_NONE then f0.tg := tag; end;
  srec_clear(out);
  flw_f1();

  -- units in series, last first
  r := out;
  for u: unit_t do
    unit_clock(u, r, m);
    r := m;
  end;
  sink(r);
  srec_clear(out);

  f1 := f0;
  f0 := o;
end;

-- the decision stage waits: the table takes the register, the waiting ops keep
-- every tag write from the cycles they wait, and the stream moves on
procedure stall_clock();
var r: srec_t; m: srec_t;
begin
  if f0.kd != O_NONE then f0.tg := tag; end;
  if TAG_FORWARD & tlw.v then f1.tg[tlw.w] := tlw.t; end;
  undefine tlw;
  tlw.v := false;
  happly(dreg);
  undefine dreg;
  dreg.v := false;
  srec_clear(out);
  r := out;
  for u: unit_t do
    unit_clock(u, r, m);
    r := m;
  end;
  sink(r);
  srec_clear(out);
end;

-- a handler has one op in the pipeline at a time, and its result is part of it
-- until the table has taken it
function inpipe(f: flow_t): boolean;
begin
  return (f0.kd != O_NONE & f0.kd != O_START & f0.kd != O_END & f0.f = f)
       | (f1.kd != O_NONE & f1.kd != O_START & f1.kd != O_END & f1.f = f)
       | (dreg.v & dreg.f = f);
end;

function op(k: okind_t; f: flow_t): op_t;
var o: op_t;
begin
  undefine o;
  o.kd := k;
  o.f := f;
  return o;
end;

-- no FILL or EVICT may enter while a frame's START is ahead of its END
function boundary(): boolean;
begin
  return !TOKENS_AT_BOUNDARY | !fopen;
end;

function quiet(): boolean;
begin
  return (forall f: flow_t do left[f] = 0 & hd[f].st = H_NONE end)
       & !inopen & inst = I_IDLE & f0.kd = O_NONE & f1.kd = O_NONE & !dreg.v
       & (forall u: unit_t do forall s: stage_t do un[u].x[s].kd = S_NONE end end);
end;

------------------------------------------------------------------------------

startstate
begin
  for f: flow_t do
    left[f] := npk(f);
    undefine hd[f];
    hd[f].st := H_NONE;
    hd[f].n := 0;
    hd[f].dend := false;
    gcount[f] := 0;
    evfl[f] := false;
    for u: unit_t do dram[u][f] := 0; end;
  end;
  inopen := false;
  undefine inf;
  inst := I_IDLE;
  undefine ins;
  for s: slot_t do
    undefine tag[s];
    tag[s].st := T_FREE;
  end;
  undefine tlw;
  tlw.v := false;
  undefine dreg;
  dreg.v := false;
  undefine f0;
  f0.kd := O_NONE;
  undefine f1;
  f1.kd := O_NONE;
  fopen := false;
  srec_clear(out);
  for u: unit_t do
    for s: stage_t do srec_clear(un[u].x[s]); end;
    for s: slot_t do
      undefine un[u].ram[s];
      un[u].ram[s].v := false;
    end;
    undefine un[u].lw;
    un[u].lw.v := false;
    undefine un[u].pk;
  end;
end;

rule "decision waits"
  stalled()
==>
begin
  stall_clock();
end;

rule "idle cycle"
  !quiet() & !stalled()
==>
var o: op_t;
begin
  o := op(O_NONE, 0);
  undefine o.f;
  clock(o);
end;

ruleset f: flow_t do
rule "frame START"
  left[f] > 0 & !inopen & !fopen & !stalled()
==>
begin
  left[f] := left[f] - 1;
  inopen := true;
  inf := f;
  fopen := true;
  clock(op(O_START, f));
end;
end;

ruleset ok: boolean do
rule "frame END"
  inopen & !stalled()
==>
var o: op_t;
begin
  o := op(O_END, inf);
  o.ok := ok;
  inopen := false;
  undefine inf;
  fopen := false;
  clock(o);
end;
end;

ruleset f: flow_t; w: slot_t do
rule "victim op"
  hd[f].st = H_VICTIM & boundary() & !inpipe(f) & !stalled()
==>
var o: op_t;
begin
  o := op(O_VICTIM, f);
  o.w := w;
  clock(o);
end;
end;

ruleset f: flow_t do
rule "fill op"
  hd[f].st = H_FILL & !evfl[f] & boundary() & !inpipe(f) & !stalled()
==>
begin
  clock(op(O_FILL, f));
end;

rule "parked START op"
  hd[f].st = H_DISP & hd[f].n > 0 & !hd[f].dend & !fopen & !inpipe(f) & !stalled()
==>
begin
  fopen := true;
  clock(op(O_DSTART, f));
end;

rule "parked END op"
  hd[f].st = H_DISP & hd[f].dend & !inpipe(f) & !stalled()
==>
begin
  fopen := false;
  clock(op(O_DEND, f));
end;
end;

rule "quiet"
  quiet()
==>
begin
end;

liveness "every run can finish" quiet();
