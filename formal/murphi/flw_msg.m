-- mw_flw flow-cache protocol, message level (see doc/flow_protocol.rst)

const
  -- switches for the rules of the specification; each false value is a
  -- counterexample run by `make counterexamples`
  MAC_CREDITS: true;       -- MAC frames need a park credit
  ADMIT: 0;                -- 0: and a handler credit; 1: a miss waits at the lookup for a
                           -- handler; 2: a miss parks on the wait list
  DRAIN_AT_GOOD_END: true; -- a drain starts only at the good END of the gap closer
  INFLIGHT_GUARD: true;    -- no victim while a packet of the slot is before the tro decision
  WB_WAIT: true;           -- a context read waits for the B of the write-back
  HOLD_TO_B: true;         -- a handler keeps its buckets until its directory B
  AGING_OWNS: true;        -- an aging visit owns its bucket like a miss handler
  FLOW_HANDLERS: true;     -- one handler per missing flow (false: hand-over of one list)
  RESET_SWEEP: true;       -- the directory is cleared after reset
  ENABLE_RESET: true;
  AGING_VISITS: 1;

  NF: 3;     -- flows
  NB: 2;     -- buckets
  NW: 2;     -- ways per bucket
  NI: 4;     -- flow indices, NB * NW
  NS: 2;     -- cache slots, all in one set
  NH: 2;     -- miss handlers
  NP: 3;     -- park entries
  MAXSEG: 3; -- sequence numbers
  NSEG0: 3;  -- segments of flow 0
  NSEG1: 2;  -- segments of flow 1
  NSEG2: 1;  -- segments of flow 2
  HMAX: 2;   -- held segments per flow
  PQ: 2;     -- frames between the mw_prs mux and the mw_flw lookup
  RQ: 2;     -- re-injected frames waiting at the mux
  SQ: 2;     -- records between mw_flw and the mw_tro decision
  DQ: 2;     -- deferred packets per flow in mw_tro
  NQ: 4;     -- DRAM requests in flight
  NBAD: 1;   -- MAC errors in one run
  PERM_LO: 0; -- orders of flow 0 that are checked
  PERM_HI: 5;

type
  flow_t: 0..NF-1;
  bucket_t: 0..NB-1;
  way_t: 0..NW-1;
  idx_t: 0..NI-1;
  slot_t: 0..NS-1;
  hid_t: 0..NH-1;
  hidx_t: 0..NH;
  seq_t: 0..MAXSEG-1;
  seqc_t: 0..MAXSEG;
  ver_t: 0..3;
  arr_t: 0..3;
  perm_t: 0..5;
  cand_t: 0..1;
  mq_t: scalarset(NQ);

  pkt_t: record
    f: flow_t;
    seq: seq_t;
    rj: boolean;   -- re-injected
    ok: boolean;   -- good END
    k: arr_t;      -- MAC arrival number of the flow, modulo 4
  end;

  rkind_t: enum { R_PKT, R_FILL, R_EVICT };
  rec_t: record
    kd: rkind_t;
    p: pkt_t;
    s: slot_t;
    f: flow_t;
    ver: ver_t;
    wb: boolean;
    ix: idx_t;
  end;

  plist_t: record
    n: 0..NP;
    e: array[0..NP-1] of pkt_t;
  end;

  dlist_t: record
    n: 0..DQ;
    e: array[0..DQ-1] of rec_t;
  end;

  way_e: record
    v: boolean;
    f: flow_t;
  end;
  line_t: array[way_t] of way_e;

  ctx_t: record
    f: flow_t;
    ver: ver_t;
  end;

  phase_t: enum { P_WAIT, P_DIR, P_INS, P_CTXW, P_CTX, P_RDY, P_DSP,
                  A_DIR, A_SCAN, A_CTX, A_DEC, A_WR, A_WB };

  hrec_t: record
    v: boolean;
    ag: boolean;                     -- aging visit
    ph: phase_t;
    f: flow_t;                       -- miss: flow
    b: bucket_t;                     -- aging: bucket
    rl: boolean;                     -- buckets released
    wt: array[hid_t] of boolean;     -- older handlers it waits for
    nd: 0..2;
    ln: array[cand_t] of line_t;
    ib: bucket_t;                    -- insert bucket
    ix: idx_t;
    ver: ver_t;
    hs: boolean;
    s: slot_t;
    fl: boolean;                     -- FILL sent
    wr: boolean;                     -- directory write in flight
    aw: way_t;
    chg: boolean;
    l: plist_t;
  end;

  tstate_t: enum { T_FREE, T_PEND, T_VALID };
  tag_t: record
    st: tstate_t;
    f: flow_t;
    ix: idx_t;
  end;

  dstate_t: enum { D_NONE, D_DRAIN, D_REL };

  mkind_t: enum { M_DIRRD, M_DIRWR, M_CTXRD, M_CTXWR };
  mreq_t: record
    v: boolean;
    kd: mkind_t;
    h: hid_t;
    c: cand_t;
    sw: boolean;     -- reset sweep write
    b: bucket_t;
    ix: idx_t;
    ln: line_t;
    cx: ctx_t;
  end;

  unit_t: record
    v: boolean;
    f: flow_t;
    ver: ver_t;
  end;

var
  -- MAC senders
  perm: perm_t;
  snd: array[flow_t] of seqc_t;
  arr: array[flow_t] of arr_t;
  badleft: 0..NBAD;

  -- mw_prs mux and the re-injection queue
  pq: array[0..PQ-1] of pkt_t;
  pqn: 0..PQ;
  rq: array[0..RQ-1] of pkt_t;
  rqn: 0..RQ;

  -- mw_flw
  hd: array[hid_t] of hrec_t;
  tag: array[slot_t] of tag_t;
  inflight: array[slot_t] of 0..SQ;
  fdrain: array[flow_t] of dstate_t;
  dl: array[flow_t] of plist_t;
  wl: plist_t;                         -- wait list, one cache set
  wbpend: array[idx_t] of boolean;
  sweeping: boolean;
  swp: 0..NB;
  swb: 0..NB;

  -- stream from mw_flw to mw_tro
  sq: array[0..SQ-1] of rec_t;
  sqn: 0..SQ;

  -- mw_tro
  tknown: array[flow_t] of boolean;
  tnext: array[flow_t] of seqc_t;
  theld: array[flow_t] of array[seq_t] of boolean;
  tdrain: array[flow_t] of boolean;
  trc: array[flow_t] of 0..HMAX;
  tarr: array[flow_t] of arr_t;
  dq: array[flow_t] of dlist_t;

  -- slices of all units after mw_tro, by slot
  unit: array[slot_t] of unit_t;

  -- DRAM
  mq: array[mq_t] of mreq_t;
  dir: array[bucket_t] of line_t;
  ctx: array[idx_t] of ctx_t;

  -- reference state
  gin: array[flow_t] of boolean;       -- flow is in the table
  gix: array[flow_t] of idx_t;
  gver: array[flow_t] of ver_t;        -- committed packets of the flow
  gxk: array[flow_t] of boolean;
  gx: array[flow_t] of seqc_t;         -- next sequence expected at commit
  resetleft: 0..1;
  agingleft: 0..AGING_VISITS;
  wasreset: boolean;

------------------------------------------------------------------------------
-- topology

function nseg(f: flow_t): seqc_t;
begin
  if f = 0 then return NSEG0; elsif f = 1 then return NSEG1; else return NSEG2; end;
end;

-- flow 0 sends its segments in one of six orders
function segat(f: flow_t; n: seq_t): seq_t;
begin
  if f != 0 then return n; end;
  switch perm
    case 0: return n;
    case 1: if n = 0 then return 0; elsif n = 1 then return 2; else return 1; end;
    case 2: if n = 0 then return 1; elsif n = 1 then return 0; else return 2; end;
    case 3: if n = 0 then return 1; elsif n = 1 then return 2; else return 0; end;
    case 4: if n = 0 then return 2; elsif n = 1 then return 0; else return 1; end;
    else    if n = 0 then return 2; elsif n = 1 then return 1; else return 0; end;
  end;
end;

-- flow 0 hashes to bucket 0 twice, flow 1 to bucket 1 twice, flow 2 to both
function cand(f: flow_t; c: cand_t): bucket_t;
begin
  if f = 0 then return 0; elsif f = 1 then return 1; else return c; end;
end;

function hbucket(h: hid_t; b: bucket_t): boolean;
begin
  if hd[h].ag then return hd[h].b = b; end;
  return cand(hd[h].f, 0) = b | cand(hd[h].f, 1) = b;
end;

-- handler h still owns (or queues for) a bucket that flow f needs
function hconflict(h: hid_t; f: flow_t): boolean;
begin
  return hd[h].v & !hd[h].rl & (AGING_OWNS | !hd[h].ag)
       & (hbucket(h, cand(f, 0)) | hbucket(h, cand(f, 1)));
end;

------------------------------------------------------------------------------
-- queries

function hfind(f: flow_t): hidx_t;
begin
  for h: hid_t do
    if hd[h].v & !hd[h].ag & hd[h].f = f then return h; end;
  end;
  return NH;
end;

-- plan rule: a missing packet parks on a handler that owns one of its buckets
function hbyb(f: flow_t): hidx_t;
begin
  for h: hid_t do
    if hconflict(h, f) then return h; end;
  end;
  return NH;
end;

function tfind(f: flow_t): 0..NS;
begin
  for s: slot_t do
    if tag[s].st = T_VALID & tag[s].f = f then return s; end;
  end;
  return NS;
end;

function tany(f: flow_t): boolean;
begin
  return exists s: slot_t do tag[s].st != T_FREE & tag[s].f = f end;
end;

function parked(): 0..NP*3;
var n: 0..NP*3;
begin
  n := 0;
  for h: hid_t do if hd[h].v then n := n + hd[h].l.n; end; end;
  for f: flow_t do n := n + dl[f].n; end;
  return n + wl.n;
end;

function nhandlers(): 0..NH;
var n: 0..NH;
begin
  n := 0;
  for h: hid_t do if hd[h].v then n := n + 1; end; end;
  return n;
end;

function macwait(): 0..PQ;
var n: 0..PQ;
begin
  n := 0;
  for i: 0..PQ-1 do if i < pqn then if !pq[i].rj then n := n + 1; end; end; end;
  return n;
end;

function freehandler(): hidx_t;
begin
  for h: hid_t do if !hd[h].v then return h; end; end;
  return NH;
end;

function mfree(): 0..NQ;
var n: 0..NQ;
begin
  n := 0;
  for q: mq_t do if !mq[q].v then n := n + 1; end; end;
  return n;
end;

-- a slot may be given to a new flow
function eligible(s: slot_t): boolean;
var g: flow_t;
begin
  if tag[s].st = T_FREE then return true; end;
  if tag[s].st = T_PEND then return false; end;
  g := tag[s].f;
  return hfind(g) = NH & fdrain[g] = D_NONE & (!INFLIGHT_GUARD | inflight[s] = 0);
end;

-- nothing of flow g is anywhere in the block (the idle timeout is far
-- longer than any queue, so an idle flow has nothing in flight)
function idle(g: flow_t): boolean;
begin
  if exists i: 0..PQ-1 do i < pqn & pq[i].f = g end then return false; end;
  if exists i: 0..RQ-1 do i < rqn & rq[i].f = g end then return false; end;
  if exists i: 0..SQ-1 do i < sqn & sq[i].kd = R_PKT & sq[i].p.f = g end then return false; end;
  if exists h: hid_t do hd[h].v & exists i: 0..NP-1 do i < hd[h].l.n & hd[h].l.e[i].f = g end end
    then return false; end;
  if exists i: 0..NP-1 do i < wl.n & wl.e[i].f = g end then return false; end;
  if exists s: seq_t do theld[g][s] end then return false; end;
  return dl[g].n = 0 & dq[g].n = 0 & !tdrain[g] & trc[g] = 0 & fdrain[g] = D_NONE & hfind(g) = NH;
end;

function quiet(): boolean;
begin
  return (forall f: flow_t do snd[f] = nseg(f) & fdrain[f] = D_NONE & dq[f].n = 0 end)
       & pqn = 0 & rqn = 0 & sqn = 0 & wl.n = 0 & !sweeping
       & (forall h: hid_t do !hd[h].v end)
       & (forall q: mq_t do !mq[q].v end);
end;

------------------------------------------------------------------------------
-- queues

procedure plpush(var l: plist_t; p: pkt_t);
begin
  assert l.n < NP "park list overflow";
  l.e[l.n] := p;
  l.n := l.n + 1;
end;

procedure plpop(var l: plist_t);
begin
  for i: 0..NP-1 do
    if i + 1 < l.n then l.e[i] := l.e[i + 1]; end;
  end;
  l.n := l.n - 1;
  undefine l.e[l.n];
end;

procedure sqpush(r: rec_t);
begin
  assert sqn < SQ "stream overflow";
  sq[sqn] := r;
  sqn := sqn + 1;
end;

procedure sqpop();
begin
  for i: 0..SQ-1 do
    if i + 1 < sqn then sq[i] := sq[i + 1]; end;
  end;
  sqn := sqn - 1;
  undefine sq[sqn];
end;

procedure pqpush(p: pkt_t);
begin
  pq[pqn] := p;
  pqn := pqn + 1;
end;

procedure pqpop();
begin
  for i: 0..PQ-1 do
    if i + 1 < pqn then pq[i] := pq[i + 1]; end;
  end;
  pqn := pqn - 1;
  undefine pq[pqn];
end;

procedure mpush(r: mreq_t);
var done: boolean;
begin
  done := false;
  for q: mq_t do
    if !done & !mq[q].v then
      mq[q] := r;
      if isundefined(r.sw) then mq[q].sw := false; end;
      mq[q].v := true;
      done := true;
    end;
  end;
  assert done "DRAM request overflow";
end;

-- waiters of handler h stop waiting for it
procedure release(h: hid_t);
begin
  hd[h].rl := true;
  for j: hid_t do
    if hd[j].v then hd[j].wt[h] := false; end;
  end;
end;

procedure hfree(h: hid_t);
begin
  release(h);
  undefine hd[h];
  hd[h].v := false;
end;

-- plan rule: a handler with frames of other flows keeps its buckets
function keeps(h: hid_t): boolean;
begin
  return !FLOW_HANDLERS & exists i: 0..NP-1 do i < hd[h].l.n & hd[h].l.e[i].f != hd[h].f end;
end;

-- plan rule: the handler passes to the oldest flow parked on it
procedure handover(h: hid_t);
begin
  assert !FLOW_HANDLERS "packet of another flow parked on a handler";
  release(h);
  hd[h].ag := false;
  hd[h].f := hd[h].l.e[0].f;
  hd[h].ph := P_WAIT;
  hd[h].rl := false;
  hd[h].hs := false;
  hd[h].fl := false;
  hd[h].wr := false;
  undefine hd[h].s;
  undefine hd[h].ix;
  undefine hd[h].ln;
  undefine hd[h].ver;
  undefine hd[h].nd;
  undefine hd[h].ib;
  undefine hd[h].aw;
  undefine hd[h].chg;
  undefine hd[h].b;
  for j: hid_t do
    hd[h].wt[j] := j != h & hconflict(j, hd[h].f);
  end;
end;

procedure hdone(h: hid_t);
begin
  if hd[h].l.n > 0 then handover(h); else hfree(h); end;
end;

procedure dispatch(p: pkt_t; s: slot_t);
var r: rec_t;
begin
  undefine r;
  r.kd := R_PKT;
  r.p := p;
  r.s := s;
  sqpush(r);
  inflight[s] := inflight[s] + 1;
end;

-- the flow leaves the table
procedure forget(g: flow_t);
begin
  gin[g] := false;
  undefine gix[g];
  gver[g] := 0;
  gxk[g] := false;
  undefine gx[g];
  tknown[g] := false;
  undefine tnext[g];
end;

------------------------------------------------------------------------------
-- commit point: the units behind mw_tro apply records in stream order

procedure commit(r: rec_t);
var f: flow_t;
begin
  f := r.p.f;
  assert unit[r.s].v & unit[r.s].f = f "packet scanned with another flow's context";
  assert unit[r.s].ver = gver[f] "packet sees a stale context";
  unit[r.s].ver := (unit[r.s].ver + 1) % 4;
  gver[f] := (gver[f] + 1) % 4;
  if gxk[f] then
    assert r.p.seq = gx[f] "segment committed out of sequence order";
  end;
  gxk[f] := true;
  gx[f] := r.p.seq + 1;
end;

procedure unit_token(r: rec_t);
var m: mreq_t;
begin
  if r.kd = R_FILL then
    assert !unit[r.s].v "FILL to an occupied slot";
    assert !exists s: slot_t do unit[s].v & unit[s].f = r.f end "flow cached twice";
    assert r.ver = gver[r.f] "FILL carries a stale context";
    unit[r.s].v := true;
    unit[r.s].f := r.f;
    unit[r.s].ver := r.ver;
  else
    assert unit[r.s].v "EVICT of an empty slot";
    if r.wb then
      undefine m;
      m.kd := M_CTXWR;
      m.ix := r.ix;
      m.cx.f := unit[r.s].f;
      m.cx.ver := unit[r.s].ver;
      mpush(m);
    end;
    undefine unit[r.s];
    unit[r.s].v := false;
  end;
end;

------------------------------------------------------------------------------
-- mw_tro

procedure start_drain(f: flow_t);
var s: seqc_t;
begin
  if !tdrain[f] then
    assert fdrain[f] != D_DRAIN "drain mark for a draining flow";
    tdrain[f] := true;
    fdrain[f] := D_DRAIN;
  end;
  s := tnext[f];
  while s < MAXSEG & theld[f][s] do
    theld[f][s] := false;
    assert rqn < RQ "re-injection queue overflow";
    rq[rqn].f := f;
    rq[rqn].seq := s;
    rq[rqn].rj := true;
    rq[rqn].ok := true;
    undefine rq[rqn].k;
    rqn := rqn + 1;
    trc[f] := trc[f] + 1;
    s := s + 1;
  end;
end;

function closes_gap(f: flow_t; q: seq_t): boolean;
begin
  return tknown[f] & q = tnext[f] & q + 1 < MAXSEG & theld[f][q + 1];
end;

procedure tro_seg(r: rec_t);
var f: flow_t; q: seq_t; n: 0..MAXSEG;
begin
  f := r.p.f;
  q := r.p.seq;
  if !r.p.rj then
    assert r.p.k = tarr[f] "MAC frames of a flow reach mw_tro out of arrival order";
    tarr[f] := (tarr[f] + 1) % 4;
  end;

  if !r.p.ok then
    -- plan rule: the drain was marked at the START of the gap closer
    if !DRAIN_AT_GOOD_END & closes_gap(f, q) & !tdrain[f] then
      tdrain[f] := true;
      fdrain[f] := D_DRAIN;
    end;
    return;
  end;

  if !tknown[f] then
    tknown[f] := true;
    tnext[f] := q;
  end;

  if q = tnext[f] then
    commit(r);
    tnext[f] := q + 1;
    if r.p.rj then trc[f] := trc[f] - 1; end;
    if tnext[f] < MAXSEG then
      if theld[f][tnext[f]] then start_drain(f); end;
    end;
  elsif q > tnext[f] then
    assert !r.p.rj "re-injected frame out of order";
    assert !theld[f][q] "segment held twice";
    n := 0;
    for s: seq_t do if theld[f][s] then n := n + 1; end; end;
    assert n < HMAX "hold overflow";
    theld[f][q] := true;
  else
    assert !r.p.rj "re-injected frame behind the flow";
  end;
end;

-- the last re-injected frame has passed: send the deferred packets, then end
procedure end_drain(f: flow_t);
var r: rec_t;
begin
  while dq[f].n > 0 & trc[f] = 0 do
    r := dq[f].e[0];
    for i: 0..DQ-1 do
      if i + 1 < dq[f].n then dq[f].e[i] := dq[f].e[i + 1]; end;
    end;
    dq[f].n := dq[f].n - 1;
    undefine dq[f].e[dq[f].n];
    tro_seg(r);
  end;
  if trc[f] = 0 then
    tdrain[f] := false;
    assert fdrain[f] = D_DRAIN "drain end for a flow that is not draining";
    fdrain[f] := D_REL;
  end;
end;

------------------------------------------------------------------------------
-- start

ruleset pm: PERM_LO..PERM_HI do
startstate
begin
  perm := pm;
  for f: flow_t do
    snd[f] := 0;
    arr[f] := 0;
    tarr[f] := 0;
    fdrain[f] := D_NONE;
    dl[f].n := 0;
    undefine dl[f].e;
    dq[f].n := 0;
    undefine dq[f].e;
    tdrain[f] := false;
    trc[f] := 0;
    tknown[f] := true;
    tnext[f] := 0;
    for s: seq_t do theld[f][s] := false; end;
    gin[f] := false;
    undefine gix[f];
    gver[f] := 0;
    gxk[f] := true;
    gx[f] := 0;
  end;
  badleft := NBAD;
  wl.n := 0;
  undefine wl.e;
  pqn := 0;
  undefine pq;
  rqn := 0;
  undefine rq;
  sqn := 0;
  undefine sq;
  for h: hid_t do
    undefine hd[h];
    hd[h].v := false;
  end;
  for s: slot_t do
    undefine tag[s];
    tag[s].st := T_FREE;
    inflight[s] := 0;
    undefine unit[s];
    unit[s].v := false;
  end;
  for i: idx_t do
    wbpend[i] := false;
  end;
  undefine ctx;
  for b: bucket_t do
    for w: way_t do
      dir[b][w].v := false;
      undefine dir[b][w].f;
    end;
  end;
  for q: mq_t do
    undefine mq[q];
    mq[q].v := false;
  end;
  sweeping := false;
  swp := 0;
  swb := 0;
  if ENABLE_RESET then resetleft := 1; else resetleft := 0; end;
  wasreset := false;
  agingleft := AGING_VISITS;
end;
end;

------------------------------------------------------------------------------
-- MAC and the mw_prs mux

ruleset f: flow_t; good: boolean do
rule "MAC frame"
  snd[f] < nseg(f) & pqn < PQ & !sweeping & (good | badleft > 0)
  & (!MAC_CREDITS | (parked() + macwait() < NP & (ADMIT > 0 | nhandlers() + macwait() < NH)))
==>
var p: pkt_t;
begin
  p.f := f;
  p.seq := segat(f, snd[f]);
  p.rj := false;
  p.ok := good;
  p.k := arr[f];
  arr[f] := (arr[f] + 1) % 4;
  if good then
    snd[f] := snd[f] + 1;
  else
    badleft := badleft - 1;
  end;
  pqpush(p);
end;
end;

rule "re-injected frame"
  rqn > 0 & pqn < PQ
==>
begin
  pqpush(rq[0]);
  for i: 0..RQ-1 do
    if i + 1 < rqn then rq[i] := rq[i + 1]; end;
  end;
  rqn := rqn - 1;
  undefine rq[rqn];
end;

procedure halloc(h: hid_t; p: pkt_t);
begin
  undefine hd[h];
  hd[h].v := true;
  hd[h].ag := false;
  hd[h].f := p.f;
  hd[h].ph := P_WAIT;
  hd[h].rl := false;
  hd[h].hs := false;
  hd[h].fl := false;
  hd[h].wr := false;
  for j: hid_t do
    hd[h].wt[j] := j != h & hconflict(j, p.f);
  end;
  hd[h].l.n := 0;
  plpush(hd[h].l, p);
end;

------------------------------------------------------------------------------
-- mw_flw lookup

rule "flw lookup"
  pqn > 0
==>
var p: pkt_t; h: hidx_t; s: 0..NS; f: flow_t;
begin
  p := pq[0];
  f := p.f;
  s := tfind(f);
  if p.rj then
    assert fdrain[f] = D_DRAIN "re-injected frame for a flow that mw_flw does not drain";
    assert s < NS "draining flow is not cached";
    if sqn < SQ then
      dispatch(p, s);
      pqpop();
    end;
    return;
  end;

  if ADMIT = 2 & wl.n > 0 then
    assert parked() < NP "MAC frame without a park entry";
    plpush(wl, p);
    pqpop();
    return;
  end;

  h := hfind(f);
  if h = NH & !FLOW_HANDLERS & fdrain[f] = D_NONE & s = NS then
    h := hbyb(f);
  end;
  if h < NH then
    if parked() < NP then
      plpush(hd[h].l, p);
      pqpop();
    else
      assert MAC_CREDITS = false "MAC frame without a park entry";
    end;
  elsif fdrain[f] != D_NONE then
    if parked() < NP then
      plpush(dl[f], p);
      pqpop();
    else
      assert MAC_CREDITS = false "MAC frame without a park entry";
    end;
  elsif s < NS then
    if sqn < SQ then
      dispatch(p, s);
      pqpop();
    end;
  else
    h := freehandler();
    if h = NH & ADMIT = 1 then
      return;
    end;
    if h = NH & ADMIT = 2 then
      assert parked() < NP "MAC frame without a park entry";
      plpush(wl, p);
      pqpop();
      return;
    end;
    if h < NH & parked() < NP then
      halloc(h, p);
      pqpop();
    else
      assert MAC_CREDITS = false "MAC frame without a handler";
    end;
  end;
end;

-- the head of the wait list is looked up again while a handler is free, with
-- every rule but the wait list itself; it keeps its park entry unless it leaves
rule "wait list head"
  ADMIT = 2 & wl.n > 0 & freehandler() < NH
==>
var p: pkt_t; h: hidx_t; s: 0..NS; f: flow_t;
begin
  p := wl.e[0];
  f := p.f;
  s := tfind(f);
  h := hfind(f);
  if h < NH then
    plpop(wl);
    plpush(hd[h].l, p);
  elsif fdrain[f] != D_NONE then
    plpop(wl);
    plpush(dl[f], p);
  elsif s < NS then
    if sqn < SQ then
      plpop(wl);
      dispatch(p, s);
    end;
  else
    plpop(wl);
    halloc(freehandler(), p);
  end;
end;

------------------------------------------------------------------------------
-- miss handlers

ruleset h: hid_t do

rule "miss start"
  hd[h].v & !hd[h].ag & hd[h].ph = P_WAIT & (forall j: hid_t do !hd[h].wt[j] end) & mfree() >= 2
==>
var m: mreq_t;
begin
  undefine m;
  m.kd := M_DIRRD;
  m.h := h;
  m.c := 0;
  m.b := cand(hd[h].f, 0);
  mpush(m);
  hd[h].nd := 1;
  if cand(hd[h].f, 1) != cand(hd[h].f, 0) then
    m.c := 1;
    m.b := cand(hd[h].f, 1);
    mpush(m);
    hd[h].nd := 2;
  end;
  hd[h].ph := P_DIR;
end;

rule "insert write"
  hd[h].v & hd[h].ph = P_INS & mfree() > 0
==>
var m: mreq_t;
begin
  undefine m;
  m.kd := M_DIRWR;
  m.h := h;
  m.b := hd[h].ib;
  m.ln := hd[h].ln[0];
  mpush(m);
  undefine hd[h].ln;
  undefine hd[h].ib;
  undefine hd[h].nd;
  hd[h].wr := true;
  hd[h].ver := 0;
  hd[h].ph := P_RDY;
end;

rule "context read"
  hd[h].v & hd[h].ph = P_CTXW & (!WB_WAIT | !wbpend[hd[h].ix]) & mfree() > 0
==>
var m: mreq_t;
begin
  undefine m;
  m.kd := M_CTXRD;
  m.h := h;
  m.ix := hd[h].ix;
  mpush(m);
  hd[h].ph := P_CTX;
end;

rule "fill"
  hd[h].v & hd[h].ph = P_RDY & hd[h].hs & sqn < SQ
==>
var r: rec_t;
begin
  undefine r;
  r.kd := R_FILL;
  r.s := hd[h].s;
  r.f := hd[h].f;
  r.ver := hd[h].ver;
  sqpush(r);
  tag[hd[h].s].st := T_VALID;
  tag[hd[h].s].f := hd[h].f;
  tag[hd[h].s].ix := hd[h].ix;
  hd[h].fl := true;
  undefine hd[h].ver;
  undefine hd[h].ix;
  hd[h].ph := P_DSP;
  if (!HOLD_TO_B | !hd[h].wr) & !keeps(h) then release(h); end;
end;

rule "dispatch parked"
  hd[h].v & hd[h].ph = P_DSP & hd[h].l.n > 0
==>
var p: pkt_t; f: flow_t; i: 0..NP;
begin
  f := hd[h].f;
  -- hand-over plan: send the handler's own flow from anywhere in the list
  i := 0;
  while i < hd[h].l.n & hd[h].l.e[i].f != f do i := i + 1; end;
  if i < hd[h].l.n then
    p := hd[h].l.e[i];
    if fdrain[f] != D_NONE then
      plpush(dl[f], p);
    elsif sqn < SQ then
      dispatch(p, hd[h].s);
    else
      return;
    end;
    for j: 0..NP-1 do
      if j >= i & j + 1 < hd[h].l.n then hd[h].l.e[j] := hd[h].l.e[j + 1]; end;
    end;
    hd[h].l.n := hd[h].l.n - 1;
    undefine hd[h].l.e[hd[h].l.n];
  elsif !hd[h].wr then
    handover(h);
  end;
end;

rule "handler free"
  hd[h].v & hd[h].ph = P_DSP & hd[h].l.n = 0 & !hd[h].wr
==>
begin
  hfree(h);
end;

ruleset s: slot_t do
rule "victim"
  hd[h].v & !hd[h].ag & !hd[h].hs
  & (hd[h].ph = P_DIR | hd[h].ph = P_INS | hd[h].ph = P_CTXW | hd[h].ph = P_CTX | hd[h].ph = P_RDY)
  & eligible(s) & (tag[s].st = T_FREE | sqn < SQ)
==>
var r: rec_t;
begin
  if tag[s].st = T_VALID then
    assert !wbpend[tag[s].ix] "cached flow with a write-back in flight";
    undefine r;
    r.kd := R_EVICT;
    r.s := s;
    r.wb := true;
    r.ix := tag[s].ix;
    sqpush(r);
    wbpend[tag[s].ix] := true;
  end;
  tag[s].st := T_PEND;
  tag[s].f := hd[h].f;
  undefine tag[s].ix;
  hd[h].hs := true;
  hd[h].s := s;
end;
end;

end;

------------------------------------------------------------------------------
-- aging

ruleset h: hid_t; b: bucket_t do
rule "aging start"
  agingleft > 0 & !hd[h].v & !sweeping & mfree() > 0
  & (!MAC_CREDITS | (ADMIT > 0 & wl.n = 0) | nhandlers() + macwait() < NH)
  & (!AGING_OWNS | !exists j: hid_t do hd[j].v & !hd[j].rl & hbucket(j, b) end)
==>
var m: mreq_t;
begin
  undefine hd[h];
  hd[h].v := true;
  hd[h].ag := true;
  hd[h].b := b;
  hd[h].rl := false;
  hd[h].wr := false;
  hd[h].chg := false;
  hd[h].l.n := 0;
  for j: hid_t do hd[h].wt[j] := false; end;
  hd[h].ph := A_DIR;
  agingleft := agingleft - 1;
  undefine m;
  m.kd := M_DIRRD;
  m.h := h;
  m.c := 0;
  m.b := b;
  mpush(m);
end;
end;

procedure age_next(h: hid_t);
begin
  if hd[h].aw < NW - 1 then
    hd[h].aw := hd[h].aw + 1;
    hd[h].ph := A_SCAN;
  elsif hd[h].chg then
    hd[h].ph := A_WR;
  else
    hdone(h);
  end;
end;

ruleset h: hid_t do

rule "aging skip way"
  hd[h].v & hd[h].ph = A_SCAN
  & (!hd[h].ln[0][hd[h].aw].v
     | tany(hd[h].ln[0][hd[h].aw].f)
     | hfind(hd[h].ln[0][hd[h].aw].f) < NH
     | (WB_WAIT & wbpend[hd[h].b * NW + hd[h].aw]))
==>
begin
  age_next(h);
end;

rule "aging evicts idle cached flow"
  hd[h].v & hd[h].ph = A_SCAN & hd[h].ln[0][hd[h].aw].v & sqn < SQ
  & tfind(hd[h].ln[0][hd[h].aw].f) < NS
  & idle(hd[h].ln[0][hd[h].aw].f)
  & eligible(tfind(hd[h].ln[0][hd[h].aw].f))
==>
var g: flow_t; s: slot_t; r: rec_t;
begin
  g := hd[h].ln[0][hd[h].aw].f;
  s := tfind(g);
  undefine r;
  r.kd := R_EVICT;
  r.s := s;
  r.wb := false;
  sqpush(r);
  undefine tag[s];
  tag[s].st := T_FREE;
  forget(g);
  hd[h].ln[0][hd[h].aw].v := false;
  undefine hd[h].ln[0][hd[h].aw].f;
  hd[h].chg := true;
  age_next(h);
end;

rule "aging reads state beat"
  hd[h].v & hd[h].ph = A_SCAN & hd[h].ln[0][hd[h].aw].v
  & !tany(hd[h].ln[0][hd[h].aw].f)
  & hfind(hd[h].ln[0][hd[h].aw].f) = NH
  & (!WB_WAIT | !wbpend[hd[h].b * NW + hd[h].aw]) & mfree() > 0
==>
var m: mreq_t;
begin
  undefine m;
  m.kd := M_CTXRD;
  m.h := h;
  m.ix := hd[h].b * NW + hd[h].aw;
  mpush(m);
  hd[h].ph := A_CTX;
end;

rule "aging keeps flow"
  hd[h].v & hd[h].ph = A_DEC
==>
begin
  age_next(h);
end;

rule "aging clears idle flow"
  hd[h].v & hd[h].ph = A_DEC & idle(hd[h].ln[0][hd[h].aw].f) & !tany(hd[h].ln[0][hd[h].aw].f)
==>
begin
  forget(hd[h].ln[0][hd[h].aw].f);
  hd[h].ln[0][hd[h].aw].v := false;
  undefine hd[h].ln[0][hd[h].aw].f;
  hd[h].chg := true;
  age_next(h);
end;

rule "aging write"
  hd[h].v & hd[h].ph = A_WR & mfree() > 0
==>
var m: mreq_t;
begin
  undefine m;
  m.kd := M_DIRWR;
  m.h := h;
  m.b := hd[h].b;
  m.ln := hd[h].ln[0];
  mpush(m);
  hd[h].wr := true;
  hd[h].ph := A_WB;
  if !HOLD_TO_B then release(h); end;
end;

end;

------------------------------------------------------------------------------
-- drained flows give back their parked packets

ruleset f: flow_t do
rule "release parked"
  fdrain[f] = D_REL & (dl[f].n = 0 | sqn < SQ)
==>
var s: 0..NS;
begin
  if dl[f].n > 0 then
    s := tfind(f);
    assert s < NS "released flow is not cached";
    dispatch(dl[f].e[0], s);
    plpop(dl[f]);
  end;
  if dl[f].n = 0 then fdrain[f] := D_NONE; end;
end;
end;

------------------------------------------------------------------------------
-- mw_tro takes the stream head

rule "tro"
  sqn > 0 & (sq[0].kd != R_EVICT | !sq[0].wb | mfree() > 0)
==>
var r: rec_t; f: flow_t;
begin
  r := sq[0];
  sqpop();
  if r.kd != R_PKT then
    unit_token(r);
    return;
  end;
  f := r.p.f;
  inflight[r.s] := inflight[r.s] - 1;
  if r.p.rj then
    assert tdrain[f] "re-injected frame for a flow that mw_tro does not drain";
    tro_seg(r);
    if trc[f] = 0 then end_drain(f); end;
  elsif tdrain[f] then
    assert dq[f].n < DQ "deferred queue overflow";
    dq[f].e[dq[f].n] := r;
    dq[f].n := dq[f].n + 1;
  else
    tro_seg(r);
  end;
end;

------------------------------------------------------------------------------
-- DRAM: requests complete in any order; a write takes effect with its B

ruleset q: mq_t do

rule "dram response"
  mq[q].v
==>
var m: mreq_t; h: hid_t; f: flow_t; found: boolean; c: cand_t; n0: 0..NW; n1: 0..NW; w: 0..NW;
begin
  m := mq[q];
  undefine mq[q];
  mq[q].v := false;

  if m.kd = M_DIRWR then
    dir[m.b] := m.ln;
  elsif m.kd = M_CTXWR then
    ctx[m.ix] := m.cx;
  end;

  switch m.kd
  case M_CTXWR:
    assert wbpend[m.ix] "write-back response without a write-back";
    wbpend[m.ix] := false;

  case M_DIRWR:
    if m.sw then
      assert sweeping & swb > 0 "sweep response outside the sweep";
      swb := swb - 1;
      if swp = NB & swb = 0 then sweeping := false; end;
    else
      h := m.h;
      assert hd[h].v & hd[h].wr "directory write response without a write";
      hd[h].wr := false;
      if hd[h].ag then
        hdone(h);
      elsif hd[h].fl & !hd[h].rl & !keeps(h) then
        release(h);
      end;
    end;

  case M_DIRRD:
    h := m.h;
    if hd[h].v & hd[h].ag then
      assert hd[h].ph = A_DIR "directory line for an aging visit that did not ask";
      hd[h].ln[0] := dir[m.b];
      hd[h].aw := 0;
      hd[h].ph := A_SCAN;
      return;
    end;
    assert hd[h].v & hd[h].ph = P_DIR & hd[h].nd > 0 "directory line for a handler that did not ask";
    hd[h].ln[m.c] := dir[m.b];
    if cand(hd[h].f, 0) = cand(hd[h].f, 1) then hd[h].ln[1] := dir[m.b]; end;
    hd[h].nd := hd[h].nd - 1;
    if hd[h].nd = 0 then
      f := hd[h].f;
      found := false;
      for cc: cand_t do
        for ww: way_t do
          if !found & hd[h].ln[cc][ww].v then
            if hd[h].ln[cc][ww].f = f then
              found := true;
              hd[h].ix := cand(f, cc) * NW + ww;
            end;
          end;
        end;
      end;
      if found then
        assert gin[f] & gix[f] = hd[h].ix "directory holds a flow that the table does not";
        undefine hd[h].ln;
        undefine hd[h].nd;
        hd[h].ph := P_CTXW;
      else
        assert !gin[f] "directory misses a flow of the table";
        n0 := 0;
        n1 := 0;
        for ww: way_t do
          if hd[h].ln[0][ww].v then n0 := n0 + 1; end;
          if hd[h].ln[1][ww].v then n1 := n1 + 1; end;
        end;
        if n1 < n0 then c := 1; else c := 0; end;
        w := NW;
        for ww: way_t do
          if w = NW & !hd[h].ln[c][ww].v then w := ww; end;
        end;
        assert w < NW "table full";
        hd[h].ib := cand(f, c);
        hd[h].ix := cand(f, c) * NW + w;
        hd[h].ln[0] := hd[h].ln[c];
        hd[h].ln[0][w].v := true;
        hd[h].ln[0][w].f := f;
        undefine hd[h].ln[1];
        assert gver[f] = 0 "new flow with old context";
        assert !exists g: flow_t do gin[g] & gix[g] = hd[h].ix end "two flows share a flow index";
        gin[f] := true;
        gix[f] := hd[h].ix;
        hd[h].ph := P_INS;
      end;
    end;

  case M_CTXRD:
    h := m.h;
    if hd[h].v & hd[h].ag then
      assert hd[h].ph = A_CTX "state beat for an aging visit that did not ask";
      f := hd[h].ln[0][hd[h].aw].f;
      assert ctx[m.ix].f = f & ctx[m.ix].ver = gver[f] "aging reads a stale state beat";
      hd[h].ph := A_DEC;
      return;
    end;
    assert hd[h].v & hd[h].ph = P_CTX "context for a handler that did not ask";
    f := hd[h].f;
    assert ctx[m.ix].f = f "context of another flow";
    assert ctx[m.ix].ver = gver[f] "stale context read";
    hd[h].ver := ctx[m.ix].ver;
    hd[h].ph := P_RDY;
  end;
end;

end;

------------------------------------------------------------------------------
-- reset of the block; DRAM keeps its contents

rule "reset"
  resetleft > 0
==>
begin
  resetleft := 0;
  wasreset := true;
  wl.n := 0;
  undefine wl.e;
  pqn := 0;
  undefine pq;
  rqn := 0;
  undefine rq;
  sqn := 0;
  undefine sq;
  for h: hid_t do
    undefine hd[h];
    hd[h].v := false;
  end;
  for s: slot_t do
    undefine tag[s];
    tag[s].st := T_FREE;
    inflight[s] := 0;
    undefine unit[s];
    unit[s].v := false;
  end;
  for i: idx_t do wbpend[i] := false; end;
  for q: mq_t do
    undefine mq[q];
    mq[q].v := false;
  end;
  for f: flow_t do
    fdrain[f] := D_NONE;
    dl[f].n := 0;
    undefine dl[f].e;
    dq[f].n := 0;
    undefine dq[f].e;
    tdrain[f] := false;
    trc[f] := 0;
    for s: seq_t do theld[f][s] := false; end;
    tarr[f] := arr[f];
    forget(f);
  end;
  sweeping := RESET_SWEEP;
  swp := 0;
  swb := 0;
end;

rule "sweep write"
  sweeping & swp < NB & mfree() > 0
==>
var m: mreq_t;
begin
  undefine m;
  m.kd := M_DIRWR;
  m.sw := true;
  m.b := swp;
  for w: way_t do
    m.ln[w].v := false;
  end;
  mpush(m);
  swp := swp + 1;
  swb := swb + 1;
end;

------------------------------------------------------------------------------

rule "quiet"
  quiet()
==>
begin
  if !wasreset then
    assert forall f: flow_t do forall s: seq_t do !theld[f][s] end end "segment left held";
  end;
end;

invariant "one active handler per bucket"
  forall i: hid_t do forall j: hid_t do
    (i != j & hd[i].v & hd[j].v & !hd[i].rl & !hd[j].rl & hd[i].ph != P_WAIT & hd[j].ph != P_WAIT
     & (AGING_OWNS | (!hd[i].ag & !hd[j].ag)))
    -> !(exists b: bucket_t do hbucket(i, b) & hbucket(j, b) end)
  end end;

invariant "one handler per flow"
  forall i: hid_t do forall j: hid_t do
    (i != j & hd[i].v & hd[j].v & !hd[i].ag & !hd[j].ag) -> hd[i].f != hd[j].f
  end end;

invariant "one tag per flow"
  forall i: slot_t do forall j: slot_t do
    (i != j & tag[i].st != T_FREE & tag[j].st != T_FREE) -> tag[i].f != tag[j].f
  end end;

invariant "one fetch per flow"
  forall i: mq_t do forall j: mq_t do
    (i != j & mq[i].v & mq[j].v & mq[i].kd = M_CTXRD & mq[j].kd = M_CTXRD) -> mq[i].ix != mq[j].ix
  end end;

liveness "every run can finish" quiet();

cover "a frame on the wait list" ADMIT != 2 | wl.n > 0;
