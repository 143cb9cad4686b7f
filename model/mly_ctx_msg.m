-- Context ownership in mly_ctxm, message level

const
  NF: 3;          -- flows A and B start in the bucket, C is new
  WAYS: 2;        -- one bucket, shared by all flows
  LINES: 1;       -- one cache set of one line, shared by all flows
  NENT: 2;        -- in-flight entries, one engine of one cell each
  NSLOT: 2;       -- transaction-memory slots
  NWB: 1;         -- write buffer entries
  MAXOPS: 4;      -- input descriptors over the whole run
  QD: 4;
  RQD: 2;         -- retire queue of each engine
  MARK: 1;        -- output queue fill mark
  MAXERR: 1;      -- memory errors injected over the run
  MAXRETRY: 1;    -- age walk retries over the run
  OOO_FLOW: 0;    -- the one flow whose segments may take the out-of-order path

type
  flow_t: 0..NF-1;
  way_t: 0..WAYS-1;
  -- Entries are interchangeable, so rumur checks one ordering of them
  ent_t: scalarset(NENT);
  line_t: 0..LINES-1;
  wb_t: 0..NWB-1;
  seq_t: 0..MAXOPS;
  qi_t: 0..QD-1;
  qn_t: 0..QD;
  -- Answers are taken in any order, so their places are interchangeable too
  rsi_t: scalarset(QD);
  pn_t: 0..NSLOT;

  -- seq 0 marks internal commands, which carry no arrival number
  kind_t: enum {PKT, AGE};
  desc_t: record
    kind: kind_t;
    flow: flow_t;
    seq: seq_t;
  end;

  rec_t: record
    flow: flow_t;
    last: seq_t;
    ending: boolean;
    dirty: boolean;
  end;

  cell_t: record
    rec: rec_t;
    ended: boolean;
    ooo: boolean;
  end;

  est_t: enum {FREE, LOADING, LIVE, DRAINING};
  ent_rec: record
    st: est_t;
    flow: flow_t;
    ref: 0..QD*2;
    cell: cell_t;
    park: array [pn_t] of desc_t;
    np: pn_t;
  end;

  way_rec: record
    valid: boolean;
    bad: boolean;
    rec: rec_t;
  end;

  line_rec: record
    valid: boolean;
    rec: rec_t;
  end;

  wb_rec: record
    valid: boolean;
    taken: boolean;
    rec: rec_t;
  end;

  fop_t: enum {RD, RDI, WR, DELW, REP};
  freq_t: record
    op: fop_t;
    flow: flow_t;
    ent: ent_t;
    wb: wb_t;
    rec: rec_t;
    victim: flow_t;
  end;

  rop_t: enum {HIT, INSERTED, FULL, ABSENT, RERR, WOK, WERR};
  resp_t: record
    valid: boolean;
    op: rop_t;
    ent: ent_t;
    wb: wb_t;
    rec: rec_t;
  end;

  eitem_t: record
    ent: ent_t;
    d: desc_t;
    handback: boolean;
  end;

  equeue_t: record
    q: array [qi_t] of eitem_t;
    n: qn_t;
  end;

  rtqueue_t: record
    q: array [qi_t] of ent_t;
    n: qn_t;
  end;

var
  arr: array [flow_t] of seq_t;
  ops: 0..MAXOPS;
  done: array [flow_t] of seq_t;
  alive: array [flow_t] of boolean;
  latest: array [flow_t] of seq_t;
  emitted: array [flow_t] of seq_t;

  inq_valid: boolean;
  inq: desc_t;

  ent: array [ent_t] of ent_rec;
  slots_used: pn_t;
  line: array [line_t] of line_rec;
  wbuf: array [wb_t] of wb_rec;
  table: array [way_t] of way_rec;
  wayflow: array [way_t] of flow_t;

  fq: array [qi_t] of freq_t;
  fqn: qn_t;
  rs: array [rsi_t] of resp_t;

  eq: array [ent_t] of equeue_t;
  rq: array [ent_t] of equeue_t;
  ret: array [ent_t] of equeue_t;
  rt: array [ent_t] of rtqueue_t;

  hostq: 0..MARK;
  rest: boolean;
  errs: 0..MAXERR;
  retries: 0..MAXRETRY;

  -- scratch, undefined between rules
  x_rt: ent_t;

-- helpers

function onchip(f: flow_t): 0..NENT+LINES+NWB;
var c: 0..NENT+LINES+NWB;
begin
  c := 0;
  for x: ent_t do
    if (ent[x].st = LIVE | ent[x].st = DRAINING) & ent[x].flow = f then
      c := c + 1;
    end;
  end;
  for l: line_t do
    if line[l].valid & line[l].rec.flow = f then
      c := c + 1;
    end;
  end;
  for w: wb_t do
    if wbuf[w].valid & !wbuf[w].taken & wbuf[w].rec.flow = f then
      c := c + 1;
    end;
  end;
  return c;
end;

function has_entry(f: flow_t): boolean;
begin
  return exists x: ent_t do ent[x].st != FREE & ent[x].flow = f end;
end;

function slot_free(): boolean;
begin
  return slots_used < NSLOT;
end;

function sum_parked(): 0..NENT*NSLOT;
var c: 0..NENT*NSLOT;
begin
  c := 0;
  for x: ent_t do
    c := c + ent[x].np;
  end;
  return c;
end;

function quiet(): boolean;
begin
  if inq_valid | fqn != 0 then
    return false;
  end;
  for x: ent_t do
    if ent[x].st != FREE then
      return false;
    end;
  end;
  for i: rsi_t do
    if rs[i].valid then
      return false;
    end;
  end;
  for w: wb_t do
    if wbuf[w].valid then
      return false;
    end;
  end;
  for e: ent_t do
    if eq[e].n != 0 | rq[e].n != 0 | ret[e].n != 0 | rt[e].n != 0 then
      return false;
    end;
  end;
  return true;
end;

procedure account(d: desc_t);
begin
  if d.seq != 0 then
    assert d.seq = done[d.flow] + 1 "descriptor out of arrival order";
    done[d.flow] := d.seq;
  end;
end;

-- A read names its entry and a write-back its buffer entry. Other fields stay undefined.
procedure ftab_push(op: fop_t; f: flow_t; r: rec_t);
begin
  assert fqn < QD "table queue overflow";
  undefine fq[fqn];
  fq[fqn].op := op;
  fq[fqn].flow := f;
  fq[fqn].rec := r;
  fqn := fqn + 1;
end;

procedure ftab_push_read(op: fop_t; f: flow_t; x: ent_t; r: rec_t);
begin
  ftab_push(op, f, r);
  fq[fqn - 1].ent := x;
end;

procedure ftab_push_write(f: flow_t; w: wb_t; r: rec_t);
begin
  ftab_push(WR, f, r);
  fq[fqn - 1].wb := w;
end;

procedure resp_push(op: rop_t; r: rec_t);
begin
  assert exists i: rsi_t do !rs[i].valid end "response overflow";
  for i: rsi_t do
    if !rs[i].valid then
      undefine rs[i];
      rs[i].valid := true;
      rs[i].op := op;
      rs[i].rec := r;
      return;
    end;
  end;
end;

-- The answer to a read names its entry, the answer to a write-back its buffer entry
procedure resp_push_read(op: rop_t; x: ent_t; r: rec_t);
begin
  for i: rsi_t do
    if !rs[i].valid then
      resp_push(op, r);
      rs[i].ent := x;
      return;
    end;
  end;
end;

procedure resp_push_write(op: rop_t; w: wb_t; r: rec_t);
begin
  for i: rsi_t do
    if !rs[i].valid then
      resp_push(op, r);
      rs[i].wb := w;
      return;
    end;
  end;
end;

procedure eq_push(var q: equeue_t; x: ent_t; d: desc_t; hb: boolean);
begin
  assert q.n < QD "engine queue overflow";
  q.q[q.n].ent := x;
  q.q[q.n].d := d;
  q.q[q.n].handback := hb;
  q.n := q.n + 1;
end;

procedure eq_pop(var q: equeue_t);
begin
  for i: qi_t do
    if i < q.n - 1 then
      q.q[i] := q.q[i + 1];
    end;
  end;
  q.n := q.n - 1;
  undefine q.q[q.n];
end;

procedure rt_push(e: ent_t; x: ent_t);
begin
  assert rt[e].n < RQD "retire queue overflow";
  rt[e].q[rt[e].n] := x;
  rt[e].n := rt[e].n + 1;
end;

procedure free_slot(d: desc_t);
begin
  assert slots_used > 0 "slot freed twice";
  slots_used := slots_used - 1;
end;

procedure park(x: ent_t; d: desc_t);
begin
  assert slots_used < NSLOT "no slot";
  slots_used := slots_used + 1;
  ent[x].park[ent[x].np] := d;
  ent[x].np := ent[x].np + 1;
end;

procedure dispatch(x: ent_t; d: desc_t);
begin
  assert ent[x].st = LIVE "dispatch to a context that is not live";
  ent[x].ref := ent[x].ref + 1;
  eq_push(eq[x], x, d, false);
end;

procedure release_parked(x: ent_t);
begin
  for i: pn_t do
    if i < ent[x].np then
      free_slot(ent[x].park[i]);
      dispatch(x, ent[x].park[i]);
    end;
  end;
  undefine ent[x].park;
  ent[x].np := 0;
end;

procedure drop_parked(x: ent_t);
begin
  for i: pn_t do
    if i < ent[x].np then
      free_slot(ent[x].park[i]);
      account(ent[x].park[i]);
    end;
  end;
  undefine ent[x].park;
  ent[x].np := 0;
end;

procedure free_ent(x: ent_t);
begin
  assert ent[x].np = 0 "entry freed with parked descriptors";
  undefine ent[x];
  ent[x].st := FREE;
  ent[x].np := 0;
end;

procedure go_live(x: ent_t; r: rec_t);
begin
  ent[x].st := LIVE;
  ent[x].ref := 0;
  ent[x].cell.rec := r;
  ent[x].cell.rec.dirty := false;
  ent[x].cell.ended := false;
  ent[x].cell.ooo := false;
end;

-- The record is taken out of the cache or the write buffer into the entry, so
-- the cache never holds a copy of a live flow.
procedure take_onchip(x: ent_t; f: flow_t);
begin
  for l: line_t do
    if line[l].valid & line[l].rec.flow = f then
      go_live(x, line[l].rec);
      ent[x].cell.rec.dirty := line[l].rec.dirty;
      undefine line[l];
      line[l].valid := false;
    end;
  end;
  for w: wb_t do
    if wbuf[w].valid & !wbuf[w].taken & wbuf[w].rec.flow = f then
      go_live(x, wbuf[w].rec);
      ent[x].cell.rec.dirty := true;
      wbuf[w].taken := true;
    end;
  end;
end;

function room(x: ent_t; k: pn_t): boolean;
begin
  return eq[x].n + k <= QD;
end;

function can_lookup(d: desc_t): boolean;
begin
  if has_entry(d.flow) then
    for x: ent_t do
      if ent[x].st = LIVE & ent[x].flow = d.flow then
        return room(x, 1);
      end;
    end;
    return slot_free();
  end;
  if !(exists x: ent_t do ent[x].st = FREE end) then
    return false;
  end;
  -- A free entry's engine queue is empty, so any free entry has room
  if onchip(d.flow) != 0 then
    return exists x: ent_t do ent[x].st = FREE & room(x, 1) end;
  end;
  return slot_free() & fqn < QD;
end;

procedure lookup(d: desc_t);
var found: boolean;
begin
  found := false;
  for x: ent_t do
    if !found & ent[x].st != FREE & ent[x].flow = d.flow then
      found := true;
      if ent[x].st = LIVE then
        dispatch(x, d);
      else
        park(x, d);
      end;
    end;
  end;
  for x: ent_t do
    if !found & ent[x].st = FREE then
      found := true;
      ent[x].flow := d.flow;
      ent[x].np := 0;
      if onchip(d.flow) != 0 then
        take_onchip(x, d.flow);
        dispatch(x, d);
      else
        ent[x].st := LOADING;
        ent[x].ref := 0;
        park(x, d);
        if d.kind = PKT then
          ftab_push_read(RDI, d.flow, x, ent[x].cell.rec);
        else
          ftab_push_read(RD, d.flow, x, ent[x].cell.rec);
        end;
      end;
    end;
  end;
end;

-- The engine never waits on the output queue. Over the mark, a record becomes
-- a pending gap and a flow end is left marked in the record.
procedure emit(f: flow_t; s: seq_t);
begin
  assert hostq < MARK "output over its mark";
  if s != 0 then
    assert s > emitted[f] "output out of order";
    emitted[f] := s;
  end;
  hostq := hostq + 1;
end;

procedure end_flow(x: ent_t; s: seq_t);
var f: flow_t;
begin
  f := ent[x].flow;
  if hostq < MARK then
    emit(f, s);
    ent[x].cell.ended := true;
    ent[x].cell.rec.ending := false;
    alive[f] := false;
  else
    ent[x].cell.rec.ending := true;
  end;
  ent[x].cell.rec.dirty := true;
end;

-- Descriptors take effect here, in the order the engine finishes them.
procedure finish(x: ent_t; d: desc_t);
var f: flow_t;
begin
  f := ent[x].flow;
  assert ent[x].st = LIVE & d.flow = f "descriptor for a context that is not live";
  account(d);
  switch d.kind
  case PKT:
    if ent[x].cell.ended then
      -- a new connection on the same key restarts in the cell
      ent[x].cell.ended := false;
      ent[x].cell.rec.last := 0;
      ent[x].cell.rec.ending := false;
      alive[f] := true;
      latest[f] := 0;
    end;
    assert ent[x].cell.rec.last = latest[f] "engine holds a stale record";
    ent[x].cell.rec.last := d.seq;
    ent[x].cell.rec.dirty := true;
    latest[f] := d.seq;
    if hostq < MARK then
      emit(f, d.seq);
    end;
  case AGE:
    if !ent[x].cell.ended then
      end_flow(x, d.seq);
    end;
  end;
  rt_push(x, x);
end;

function in_reasm(e: ent_t; x: ent_t): boolean;
begin
  for i: qi_t do
    if i < rq[e].n & rq[e].q[i].ent = x then
      return true;
    end;
  end;
  return false;
end;

function later_return(e: ent_t; x: ent_t): boolean;
begin
  for i: qi_t do
    if i > 0 & i < ret[e].n & ret[e].q[i].ent = x then
      return true;
    end;
  end;
  return false;
end;

function queued(x: ent_t): 0..QD*4;
var c: 0..QD*4;
begin
  c := 0;
  for e: ent_t do
    for i: qi_t do
      if i < eq[e].n & eq[e].q[i].ent = x then c := c + 1; end;
      if i < rq[e].n & rq[e].q[i].ent = x then c := c + 1; end;
      if i < ret[e].n & ret[e].q[i].ent = x then c := c + 1; end;
      if i < rt[e].n & rt[e].q[i] = x then c := c + 1; end;
    end;
  end;
  return c;
end;

function ending_mark(f: flow_t): boolean;
begin
  for l: line_t do
    if line[l].valid & line[l].rec.flow = f & line[l].rec.ending then
      return true;
    end;
  end;
  if onchip(f) = 0 then
    for w: way_t do
      if table[w].valid & wayflow[w] = f & table[w].rec.ending then
        return true;
      end;
    end;
  end;
  return false;
end;

function copy_last(f: flow_t): seq_t;
begin
  for x: ent_t do
    if (ent[x].st = LIVE | ent[x].st = DRAINING) & ent[x].flow = f then
      return ent[x].cell.rec.last;
    end;
  end;
  for l: line_t do
    if line[l].valid & line[l].rec.flow = f then
      return line[l].rec.last;
    end;
  end;
  for w: wb_t do
    if wbuf[w].valid & !wbuf[w].taken & wbuf[w].rec.flow = f then
      return wbuf[w].rec.last;
    end;
  end;
  for w: way_t do
    if table[w].valid & wayflow[w] = f then
      return table[w].rec.last;
    end;
  end;
  return MAXOPS;
end;

function can_drain(x: ent_t): boolean;
begin
  if fqn >= QD - 1 then
    return false;
  end;
  if ent[x].cell.ended then
    return true;
  end;
  for l: line_t do
    if !line[l].valid then
      return true;
    end;
  end;
  -- a dirty victim needs a write buffer entry
  return !line[0].rec.dirty | exists w: wb_t do !wbuf[w].valid end;
end;

-- rules

ruleset f: flow_t; k: kind_t do
  rule "arrive"
    !inq_valid & ops < MAXOPS & (k = PKT | f != NF - 1)
  ==>
    ops := ops + 1;
    arr[f] := arr[f] + 1;
    inq.kind := k;
    inq.flow := f;
    inq.seq := arr[f];
    inq_valid := true;
  end;
end;

ruleset f: flow_t do
  rule "age walk retries an ending flow"
    !inq_valid & alive[f] & !has_entry(f) & ending_mark(f) & retries < MAXRETRY
  ==>
    retries := retries + 1;
    inq.kind := AGE;
    inq.flow := f;
    inq.seq := 0;
    inq_valid := true;
  end;
end;

rule "lookup"
  inq_valid & can_lookup(inq)
==>
  lookup(inq);
  inq_valid := false;
  undefine inq;
end;

-- table unit, one request at a time in queue order
ruleset err: boolean do
  rule "table"
    fqn > 0 & (!err | fq[0].op != DELW & errs < MAXERR)
  ==>
    if err then
      errs := errs + 1;
    end;
    alias r: fq[0] do
      switch r.op
      case RD, RDI:
        assert onchip(r.flow) = 0 "live context re-read from memory";
        assert ent[r.ent].st = LOADING & ent[r.ent].flow = r.flow "read for no loading entry";
        if exists w: way_t do table[w].valid & wayflow[w] = r.flow end then
          for w: way_t do
            if table[w].valid & wayflow[w] = r.flow then
              assert !table[w].bad "read of a bad location";
              if err then
                resp_push_read(RERR, r.ent, table[w].rec);
              else
                resp_push_read(HIT, r.ent, table[w].rec);
              end;
            end;
          end;
        elsif r.op = RD then
          resp_push_read(ABSENT, r.ent, ent[r.ent].cell.rec);
        elsif exists w: way_t do !table[w].valid & !table[w].bad end then
          for w: way_t do
            if !table[w].valid & !table[w].bad & !alive[r.flow] then
              table[w].valid := true;
              wayflow[w] := r.flow;
              table[w].rec.flow := r.flow;
              table[w].rec.last := 0;
              table[w].rec.ending := false;
              table[w].rec.dirty := false;
              alive[r.flow] := true;
              latest[r.flow] := 0;
            end;
          end;
          resp_push_read(INSERTED, r.ent, ent[r.ent].cell.rec);
        else
          resp_push_read(FULL, r.ent, ent[r.ent].cell.rec);
        end;
      case WR:
        assert exists w: way_t do table[w].valid & wayflow[w] = r.flow end "write-back to no location";
        for w: way_t do
          if table[w].valid & wayflow[w] = r.flow then
            if err then
              table[w].bad := true;
            else
              table[w].rec := r.rec;
              table[w].rec.dirty := false;
              table[w].bad := false;
            end;
          end;
        end;
        if err then
          resp_push_write(WERR, r.wb, r.rec);
        else
          resp_push_write(WOK, r.wb, r.rec);
        end;
      case DELW:
        for w: way_t do
          if table[w].valid & wayflow[w] = r.flow then
            undefine table[w].rec;
            undefine wayflow[w];
            table[w].valid := false;
            table[w].bad := false;
          end;
        end;
      case REP:
        -- the old record goes to an engine untracked for its flow end
        assert onchip(r.victim) = 0 "replacement of a live or cached flow";
        assert ent[r.ent].st = LOADING & ent[r.ent].flow = r.flow "replace for no loading entry";
        for w: way_t do
          if table[w].valid & wayflow[w] = r.victim then
            assert !table[w].bad & !table[w].rec.ending "replacement of a marked way";
            alive[r.victim] := false;
            wayflow[w] := r.flow;
            table[w].rec.flow := r.flow;
            table[w].rec.last := 0;
            table[w].rec.ending := false;
            table[w].rec.dirty := false;
            alive[r.flow] := true;
            latest[r.flow] := 0;
          end;
        end;
        if alive[r.flow] then
          resp_push_read(INSERTED, r.ent, ent[r.ent].cell.rec);
        else
          -- the victim left the table meanwhile
          resp_push_read(FULL, r.ent, ent[r.ent].cell.rec);
        end;
      end;
    end;
    for i: qi_t do
      if i < fqn - 1 then
        fq[i] := fq[i + 1];
      end;
    end;
    fqn := fqn - 1;
    undefine fq[fqn];
  end;
end;

function victim_ok(w: way_t): boolean;
begin
  return table[w].valid & !table[w].bad & !table[w].rec.ending
    & onchip(wayflow[w]) = 0 & !has_entry(wayflow[w]);
end;

ruleset i: rsi_t do
  rule "response"
    rs[i].valid
      & (rs[i].op = FULL | rs[i].op = WERR -> fqn < QD)
      & ((rs[i].op = HIT | rs[i].op = INSERTED) -> room(rs[i].ent, ent[rs[i].ent].np))
  ==>
    alias r: rs[i] do
      switch r.op
      case HIT:
        assert alive[r.rec.flow] & r.rec.last = latest[r.rec.flow] "stale record read";
        go_live(r.ent, r.rec);
        release_parked(r.ent);
      case INSERTED:
        ent[r.ent].cell.rec.flow := ent[r.ent].flow;
        ent[r.ent].cell.rec.last := 0;
        ent[r.ent].cell.rec.ending := false;
        go_live(r.ent, ent[r.ent].cell.rec);
        ent[r.ent].cell.rec.dirty := true;
        release_parked(r.ent);
      case RERR, ABSENT:
        drop_parked(r.ent);
        free_ent(r.ent);
      case FULL:
        -- ways that are live, loading, cached, marked or bad are never replaced
        if exists w: way_t do victim_ok(w) end then
          for w: way_t do
            if victim_ok(w) & !(exists v: way_t do v < w & victim_ok(v) end) then
              ftab_push_read(REP, ent[r.ent].flow, r.ent, ent[r.ent].cell.rec);
              fq[fqn - 1].victim := wayflow[w];
            end;
          end;
        else
          -- the insert fails and the packets go on untracked
          drop_parked(r.ent);
          free_ent(r.ent);
        end;
      case WOK:
        undefine wbuf[r.wb];
        wbuf[r.wb].valid := false;
      case WERR:
        if !wbuf[r.wb].taken then
          -- the flow ends from the copy still held, untracked, and its way is freed
          assert !has_entry(wbuf[r.wb].rec.flow) "write error on a flow with an entry";
          alive[wbuf[r.wb].rec.flow] := false;
          ftab_push(DELW, wbuf[r.wb].rec.flow, wbuf[r.wb].rec);
        end;
        undefine wbuf[r.wb];
        wbuf[r.wb].valid := false;
      end;
      undefine rs[i];
      rs[i].valid := false;
    end;
  end;
end;

-- engine input, either finished in order or sent to the out-of-order path
ruleset e: ent_t; to_reasm: boolean do
  rule "engine"
    eq[e].n > 0 & rq[e].n < QD
      & (to_reasm -> (eq[e].q[0].d.kind = PKT & eq[e].q[0].d.flow = OOO_FLOW
                      | ent[eq[e].q[0].ent].cell.ooo))
      & (!to_reasm -> !ent[eq[e].q[0].ent].cell.ooo & rt[e].n < RQD)
  ==>
    alias it: eq[e].q[0] do
      assert ent[it.ent].st = LIVE & ent[it.ent].flow = it.d.flow "descriptor for a context that is not live";
      if to_reasm then
        ent[it.ent].cell.ooo := true;
        eq_push(rq[e], it.ent, it.d, false);
      else
        finish(it.ent, it.d);
      end;
    end;
    eq_pop(eq[e]);
  end;

  rule "reassembly"
    rq[e].n > 0 & !to_reasm
  ==>
    eq_push(ret[e], rq[e].q[0].ent, rq[e].q[0].d, false);
    eq_pop(rq[e]);
    -- hand back with the last segment the path holds for this flow
    ret[e].q[ret[e].n - 1].handback := !in_reasm(e, ret[e].q[ret[e].n - 1].ent);
  end;

  -- the engine waits while its retire queue is full
  rule "engine return"
    ret[e].n > 0 & !to_reasm & rt[e].n < RQD
  ==>
    alias it: ret[e].q[0] do
      assert ent[it.ent].st = LIVE & ent[it.ent].cell.ooo "return for a context that is not out of order";
      -- sent count must equal processed count, or a later segment is on its way
      if it.handback & !in_reasm(e, it.ent) & !later_return(e, it.ent) then
        ent[it.ent].cell.ooo := false;
      end;
      finish(it.ent, it.d);
    end;
    eq_pop(ret[e]);
  end;

  rule "retire"
    rt[e].n > 0 & !to_reasm
  ==>
    x_rt := rt[e].q[0];
    assert ent[x_rt].st = LIVE & ent[x_rt].ref > 0 "retire for a context that is not live";
    ent[x_rt].ref := ent[x_rt].ref - 1;
    if ent[x_rt].ref = 0 then
      ent[x_rt].st := DRAINING;
    end;
    for i: qi_t do
      if i < rt[e].n - 1 then
        rt[e].q[i] := rt[e].q[i + 1];
      end;
    end;
    rt[e].n := rt[e].n - 1;
    undefine rt[e].q[rt[e].n];
    undefine x_rt;
  end;
end;

-- write the cell back once, into the cache or as a delete
ruleset x: ent_t do
  rule "drain"
    ent[x].st = DRAINING & can_drain(x) & room(x, ent[x].np)
  ==>
    if ent[x].cell.ended then
      ftab_push(DELW, ent[x].flow, ent[x].cell.rec);
      if ent[x].np > 0 then
        ent[x].st := LOADING;
        ftab_push_read(RDI, ent[x].flow, x, ent[x].cell.rec);
      end;
    else
      if line[0].valid then
        if line[0].rec.dirty then
          for w: wb_t do
            if !wbuf[w].valid & line[0].valid then
              wbuf[w].valid := true;
              wbuf[w].taken := false;
              wbuf[w].rec := line[0].rec;
              ftab_push_write(line[0].rec.flow, w, line[0].rec);
              undefine line[0];
              line[0].valid := false;
            end;
          end;
        end;
        undefine line[0];
        line[0].valid := false;
      end;
      line[0].valid := true;
      line[0].rec := ent[x].cell.rec;
      if ent[x].np > 0 then
        -- a descriptor parked during the drain reloads from the cache
        take_onchip(x, ent[x].flow);
        release_parked(x);
      end;
    end;
    if ent[x].np = 0 & ent[x].st = DRAINING then
      free_ent(x);
    end;
  end;
end;

rule "output queue drains"
  hostq > 0
==>
  hostq := hostq - 1;
end;

rule "finished"
  ops = MAXOPS & quiet()
==>
  rest := !rest;
end;

startstate
begin
  undefine arr;
  undefine done;
  undefine latest;
  undefine emitted;
  for f: flow_t do
    arr[f] := 0;
    done[f] := 0;
    emitted[f] := 0;
    alive[f] := f < WAYS;
    if f < WAYS then
      latest[f] := 0;
    end;
  end;
  ops := 0;
  inq_valid := false;
  undefine inq;
  undefine ent;
  for x: ent_t do
    ent[x].st := FREE;
    ent[x].np := 0;
  end;
  slots_used := 0;
  undefine line;
  for l: line_t do
    line[l].valid := false;
  end;
  undefine wbuf;
  for w: wb_t do
    wbuf[w].valid := false;
  end;
  undefine table;
  undefine wayflow;
  for w: way_t do
    table[w].valid := true;
    table[w].bad := false;
    wayflow[w] := w;
    table[w].rec.flow := w;
    table[w].rec.last := 0;
    table[w].rec.ending := false;
    table[w].rec.dirty := false;
  end;
  undefine fq;
  fqn := 0;
  undefine rs;
  for i: rsi_t do
    rs[i].valid := false;
  end;
  undefine eq;
  undefine rq;
  undefine ret;
  undefine rt;
  for e: ent_t do
    eq[e].n := 0;
    rq[e].n := 0;
    ret[e].n := 0;
    rt[e].n := 0;
  end;
  hostq := 0;
  rest := false;
  errs := 0;
  retries := 0;
  undefine x_rt;
end;

-- properties

invariant "one copy of a record"
  forall f: flow_t do onchip(f) <= 1 end;

invariant "latest copy"
  forall f: flow_t do
    alive[f] -> copy_last(f) = latest[f]
  end;

invariant "an off-chip record is readable"
  forall f: flow_t do
    (alive[f] & onchip(f) = 0) ->
      exists w: way_t do table[w].valid & wayflow[w] = f & !table[w].bad end
  end;

invariant "transaction memory count"
  slots_used = sum_parked();

invariant "reference counts"
  forall x: ent_t do
    (ent[x].st = LIVE -> ent[x].ref = queued(x))
    & (ent[x].st != LIVE -> queued(x) = 0)
  end;

invariant "every descriptor accounted once"
  (ops = MAXOPS & quiet()) -> forall f: flow_t do done[f] = arr[f] end;
