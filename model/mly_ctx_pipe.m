-- Lookup pipeline of mly_ctxm, one rule firing per clock cycle

const
  NF: 3;          -- three flows in one cache set
  NENT: 3;        -- in-flight entries
  NSLOT: 3;       -- transaction-memory slots
  MAXD: 5;        -- descriptors over the run
  FQD: 3;         -- table queue depth
  EQD: 10;        -- engine queue depth

type
  flow_t: 0..NF-1;
  ent_t: 0..NENT-1;
  entx_t: 0..NENT;          -- NENT means none
  seq_t: 0..MAXD;
  pn_t: 0..NSLOT;
  fqi_t: 0..FQD-1;
  eqi_t: 0..EQD-1;

  est_t: enum {FREE, LOADING, RELEASING, LIVE, DRAINING};

  desc_t: record
    flow: flow_t;
    seq: seq_t;
  end;

  -- stage register: descriptor and what was read for it on its way to stage 4
  stage_t: record
    valid: boolean;
    d: desc_t;
    cam: entx_t;            -- signature match taken in stage 2
    tag_hit: boolean;       -- cache tags read in stage 1
    ahead: entx_t;          -- entry forwarded from an older same-flow descriptor
    fwd: boolean;
  end;

  -- dispatch decided in stage 4, waiting for the cache record until stage 7
  wait_t: record
    valid: boolean;
    ent: ent_t;
    d: desc_t;
  end;

  ent_rec: record
    st: est_t;
    flow: flow_t;
    ref: 0..EQD+1;
    park: array [pn_t] of desc_t;
    np: pn_t;
    dwait: boolean;         -- draining, the out-of-order path has not answered yet
  end;

  fop_t: enum {RD, WR};
  freq_t: record
    op: fop_t;
    flow: flow_t;
    ent: ent_t;
  end;

  eitem_t: record
    ent: ent_t;
    d: desc_t;
  end;

var
  arrived: seq_t;
  nextseq: array [flow_t] of seq_t;
  applied: array [flow_t] of seq_t;

  s0: stage_t;
  s1: stage_t;
  s2: stage_t;
  s3: stage_t;
  s4: stage_t;
  -- decisions of the last two cycles, for the same-flow interlock
  h1: stage_t;
  h2: stage_t;
  -- dispatches in stages 5 to 7, and the one stage 4 decides in this cycle
  p5: wait_t;
  p6: wait_t;
  p7: wait_t;
  pd: wait_t;

  ent: array [ent_t] of ent_rec;
  slots: pn_t;

  line_valid: boolean;      -- one cache line for the set
  line_flow: flow_t;
  line_dirty: boolean;
  wb_valid: boolean;        -- one write buffer entry
  wb_flow: flow_t;

  fq: array [fqi_t] of freq_t;
  fqn: 0..FQD;

  eq: array [eqi_t] of eitem_t;
  eqn: 0..EQD;
  rt_valid: boolean;        -- retire waiting for the retire port
  rt_ent: ent_t;

  -- releaser: jobs waiting, the job in R0, the descriptor in R1
  jq: array [ent_t] of ent_t;
  jqn: 0..NENT;
  rj: entx_t;
  r1_valid: boolean;
  r1_ent: ent_t;
  r1_d: desc_t;

  rest: boolean;
  drained: boolean;

-- helpers

function entry_of(f: flow_t): entx_t;
begin
  for x: ent_t do
    if ent[x].st != FREE & ent[x].flow = f then
      return x;
    end;
  end;
  return NENT;
end;

function free_entry(): entx_t;
begin
  for x: ent_t do
    if ent[x].st = FREE then
      return x;
    end;
  end;
  return NENT;
end;

function live_copies(f: flow_t): 0..NENT+2;
var c: 0..NENT+2;
begin
  c := 0;
  for x: ent_t do
    if (ent[x].st = LIVE | ent[x].st = RELEASING | ent[x].st = DRAINING) & ent[x].flow = f then
      c := c + 1;
    end;
  end;
  if line_valid & line_flow = f then
    c := c + 1;
  end;
  if wb_valid & wb_flow = f then
    c := c + 1;
  end;
  return c;
end;

function entries_of(f: flow_t): 0..NENT;
var c: 0..NENT;
begin
  c := 0;
  for x: ent_t do
    if ent[x].st != FREE & ent[x].flow = f then
      c := c + 1;
    end;
  end;
  return c;
end;

function set_busy(): boolean;
begin
  -- every flow shares the one set, so any lookup in the stages blocks a fill
  return s1.valid | s2.valid | s3.valid | s4.valid;
end;

function parked_total(): 0..NENT*NSLOT;
var c: 0..NENT*NSLOT;
begin
  c := 0;
  for x: ent_t do
    c := c + ent[x].np;
  end;
  return c;
end;

function refs_queued(x: ent_t): 0..EQD+1;
var c: 0..EQD+1;
begin
  c := 0;
  for i: eqi_t do
    if i < eqn & eq[i].ent = x then
      c := c + 1;
    end;
  end;
  if rt_valid & rt_ent = x then
    c := c + 1;
  end;
  if r1_valid & r1_ent = x then
    c := c + 1;
  end;
  if p5.valid & p5.ent = x then c := c + 1; end;
  if p6.valid & p6.ent = x then c := c + 1; end;
  if p7.valid & p7.ent = x then c := c + 1; end;
  return c;
end;

procedure enqueue(x: ent_t; d: desc_t);
begin
  assert eqn < EQD "engine queue overflow";
  assert d.seq = applied[d.flow] + 1 "descriptor dispatched out of order";
  applied[d.flow] := d.seq;
  eq[eqn].ent := x;
  eq[eqn].d := d;
  eqn := eqn + 1;
end;

-- a decision takes its reference at once and reaches the engine queue from stage 7
procedure dispatch(x: ent_t; d: desc_t);
begin
  ent[x].ref := ent[x].ref + 1;
  pd.valid := true;
  pd.ent := x;
  pd.d := d;
end;

procedure job_push(x: ent_t);
begin
  assert jqn < NENT "release job queue overflow";
  assert rj != x & !(exists i: ent_t do i < jqn & jq[i] = x end) "two jobs for one entry";
  jq[jqn] := x;
  jqn := jqn + 1;
end;

procedure park(x: ent_t; d: desc_t);
begin
  assert slots < NSLOT "transaction memory overflow";
  slots := slots + 1;
  ent[x].park[ent[x].np] := d;
  ent[x].np := ent[x].np + 1;
end;

procedure fq_push(op: fop_t; f: flow_t; x: ent_t);
begin
  assert fqn < FQD "table queue overflow";
  fq[fqn].op := op;
  fq[fqn].flow := f;
  fq[fqn].ent := x;
  fqn := fqn + 1;
end;

procedure clear_stage(var s: stage_t);
begin
  undefine s;
  s.valid := false;
end;

procedure clear_wait(var w: wait_t);
begin
  undefine w;
  w.valid := false;
end;

-- stage 4: act on the entry state as it is now, with the match taken from
-- the interlock when an older descriptor of the flow was in the stages
procedure decide(var s: stage_t);
var x: entx_t;
begin
  if s.fwd then
    x := s.ahead;
  elsif s.cam != NENT & ent[s.cam].st != FREE & ent[s.cam].flow = s.d.flow then
    -- full-key confirm against the entry
    x := s.cam;
  else
    x := NENT;
  end;

  if x != NENT then
    assert ent[x].st != FREE & ent[x].flow = s.d.flow "forwarded entry is gone";
    -- an entry walked by the releaser (its job in R0, or its descriptor in R1) takes no join
    if ent[x].st = LIVE & rj != x & !(r1_valid & r1_ent = x) then
      dispatch(x, s.d);
    else
      assert !(ent[x].st = LIVE & rj = x) "walked entry is live";
      -- a park behind a descriptor that only R1 still holds needs a walk of its own
      if ent[x].st = LIVE then
        ent[x].st := RELEASING;
        job_push(x);
      end;
      park(x, s.d);
    end;
  else
    x := free_entry();
    assert x != NENT "no entry although admission reserved one";
    ent[x].flow := s.d.flow;
    ent[x].np := 0;
    ent[x].ref := 0;
    ent[x].dwait := false;
    if s.tag_hit then
      assert line_valid & line_flow = s.d.flow "cache hit on a line that changed";
      line_valid := false;
      undefine line_flow;
      undefine line_dirty;
      ent[x].st := LIVE;
      dispatch(x, s.d);
    elsif wb_valid & wb_flow = s.d.flow then
      wb_valid := false;
      undefine wb_flow;
      ent[x].st := LIVE;
      dispatch(x, s.d);
    else
      assert live_copies(s.d.flow) = 0 "miss on a flow held on chip";
      ent[x].st := LOADING;
      park(x, s.d);
      fq_push(RD, s.d.flow, x);
    end;
  end;
  s.ahead := x;
end;

-- Admission needs a free entry and a free slot for the worst case of each
-- descriptor in the stages, so a decision never fails.
function admit_ok(): boolean;
var need: 0..5;
var waiting: 0..3;
var freeent: 0..NENT;
begin
  need := 0;
  if s0.valid then need := need + 1; end;
  if s1.valid then need := need + 1; end;
  if s2.valid then need := need + 1; end;
  if s3.valid then need := need + 1; end;
  if s4.valid then need := need + 1; end;
  waiting := 0;
  if p5.valid then waiting := waiting + 1; end;
  if p6.valid then waiting := waiting + 1; end;
  if p7.valid then waiting := waiting + 1; end;
  freeent := 0;
  for x: ent_t do
    if ent[x].st = FREE then freeent := freeent + 1; end;
  end;
  return freeent > need & NSLOT - slots > need & fqn + need < FQD & eqn + need + waiting < EQD;
end;

-- one clock

ruleset inflow: 0..NF; resp: boolean; ret: boolean; eng: boolean; dans: entx_t do
  rule "clock"
    -- only fire when something can change
    (inflow != NF -> arrived < MAXD)
    & (resp -> fqn > 0)
    & (ret -> rt_valid)
    & (eng -> eqn > 0)
    & (dans != NENT -> ent[dans].st = DRAINING & ent[dans].dwait)
  ==>
    -- the out-of-order path answers one drain, any number of cycles after it was sent
    if dans != NENT then
      ent[dans].dwait := false;
    end;

    -- retire port, ahead of everything else
    if ret then
      assert (ent[rt_ent].st = LIVE | ent[rt_ent].st = RELEASING) & ent[rt_ent].ref > 0
        "retire for a context that is not live";
      ent[rt_ent].ref := ent[rt_ent].ref - 1;
      -- a context still releasing parked descriptors does not drain yet
      if ent[rt_ent].ref = 0 & ent[rt_ent].st = LIVE then
        assert !(r1_valid & r1_ent = rt_ent) "drain with a descriptor in R1";
        ent[rt_ent].st := DRAINING;
        ent[rt_ent].dwait := true;
      end;
      rt_valid := false;
      undefine rt_ent;
    end;

    -- engine finishes its oldest descriptor; it retires next cycle
    if eng & !rt_valid then
      rt_valid := true;
      rt_ent := eq[0].ent;
      for i: eqi_t do
        if i < eqn - 1 then eq[i] := eq[i + 1]; end;
      end;
      eqn := eqn - 1;
      undefine eq[eqn];
    end;

    -- table answers its oldest request
    if resp then
      alias r: fq[0] do
        if r.op = RD then
          assert live_copies(r.flow) = 0 "live context re-read from memory";
          assert ent[r.ent].st = LOADING & ent[r.ent].flow = r.flow "fill for no loading entry";
          ent[r.ent].st := RELEASING;
          job_push(r.ent);
        end;
      end;
      for i: fqi_t do
        if i < fqn - 1 then fq[i] := fq[i + 1]; end;
      end;
      fqn := fqn - 1;
      undefine fq[fqn];
    end;

    -- stage 7 enters the engine queue, ahead of the releaser
    if p7.valid then
      enqueue(p7.ent, p7.d);
    end;

    -- stage 4 decides on the entry state and the releaser stages as they stand
    clear_wait(pd);
    if s4.valid then
      decide(s4);
    end;

    -- R1 enters the engine queue in a cycle that stage 7 leaves free, leaving it room for what
    -- admission reserved
    if r1_valid & !p7.valid & eqn + 8 < EQD then
      enqueue(r1_ent, r1_d);
      r1_valid := false;
      undefine r1_ent;
      undefine r1_d;
    end;

    -- R0 reads one parked descriptor of its job into R1. The job ends with the entry's last
    -- descriptor (a park of this cycle is already in the list), and the next job starts.
    if rj != NENT & !r1_valid then
      alias x: rj do
        assert ent[x].st = RELEASING & ent[x].np > 0 "job for an entry with nothing parked";
        r1_valid := true;
        r1_ent := x;
        r1_d := ent[x].park[0];
        for i: pn_t do
          if i < ent[x].np - 1 then ent[x].park[i] := ent[x].park[i + 1]; end;
        end;
        ent[x].np := ent[x].np - 1;
        undefine ent[x].park[ent[x].np];
        slots := slots - 1;
        ent[x].ref := ent[x].ref + 1;
        if ent[x].np = 0 then
          ent[x].st := LIVE;
          rj := NENT;
        end;
      end;
    end;
    if rj = NENT & jqn > 0 then
      rj := jq[0];
      for i: ent_t do
        if i < jqn - 1 then jq[i] := jq[i + 1]; end;
      end;
      jqn := jqn - 1;
      undefine jq[jqn];
    end;

    -- drain: write the cell back into the cache once no lookup of the set is
    -- in the stages; a dirty victim goes to the table queue
    drained := false;
    for x: ent_t do
      if !drained & ent[x].st = DRAINING & !ent[x].dwait & !s3.valid & !s2.valid & !s1.valid
         & fqn + (s0.valid ? 1 : 0) < FQD
         & (!line_valid | !line_dirty | !wb_valid) then
        if line_valid & line_dirty then
          wb_valid := true;
          wb_flow := line_flow;
          fq_push(WR, line_flow, x);
        end;
        drained := true;
        line_valid := true;
        line_flow := ent[x].flow;
        line_dirty := true;
        if ent[x].np > 0 then
          -- reload from the line just written
          line_valid := false;
          undefine line_flow;
          undefine line_dirty;
          ent[x].st := RELEASING;
          job_push(x);
        else
          undefine ent[x];
          ent[x].st := FREE;
          ent[x].np := 0;
          ent[x].dwait := false;
        end;
      end;
    end;

    -- write buffer frees once its write has left the queue
    if wb_valid & !(exists i: fqi_t do i < fqn & fq[i].op = WR end) then
      wb_valid := false;
      undefine wb_flow;
    end;

    -- shift
    p7 := p6;
    p6 := p5;
    p5 := pd;
    clear_wait(pd);
    if !p5.valid then clear_wait(p5); end;
    if !p6.valid then clear_wait(p6); end;
    if !p7.valid then clear_wait(p7); end;
    h2 := h1;
    h1 := s4;
    s4 := s3;
    s3 := s2;
    s2 := s1;
    s1 := s0;

    -- stage 1 reads the cache tags, stage 2 searches the signatures, interlocked against the two
    -- older stages
    if s1.valid then
      s1.tag_hit := line_valid & line_flow = s1.d.flow;
    end;
    if s2.valid then
      s2.cam := entry_of(s2.d.flow);
      s2.fwd := s3.valid & s3.d.flow = s2.d.flow | s4.valid & s4.d.flow = s2.d.flow;
    end;

    -- stage 0 admission, held while an answered drain waits for its set; a drain that waits for
    -- the out-of-order path holds nothing up
    if inflow != NF & admit_ok()
       & !(exists x: ent_t do ent[x].st = DRAINING & !ent[x].dwait end) then
      arrived := arrived + 1;
      nextseq[inflow] := nextseq[inflow] + 1;
      s0.valid := true;
      s0.d.flow := inflow;
      s0.d.seq := nextseq[inflow];
      undefine s0.cam;
      s0.tag_hit := false;
      s0.fwd := false;
      undefine s0.ahead;
    else
      clear_stage(s0);
    end;

    -- forward the entry an older same-flow descriptor decided on
    if s4.valid & s4.fwd & h1.valid & h1.d.flow = s4.d.flow then
      s4.ahead := h1.ahead;
    elsif s4.valid & s4.fwd & h2.valid & h2.d.flow = s4.d.flow then
      s4.ahead := h2.ahead;
    end;
    if !h1.valid then clear_stage(h1); end;
    if !h2.valid then clear_stage(h2); end;
    drained := false;
  end;
end;

rule "finished"
  arrived = MAXD & !s0.valid & !s1.valid & !s2.valid & !s3.valid & !s4.valid
    & !p5.valid & !p6.valid & !p7.valid & eqn = 0 & !rt_valid & fqn = 0
    & rj = NENT & jqn = 0 & !r1_valid
    & forall x: ent_t do ent[x].st = FREE end
==>
  rest := !rest;
end;

startstate
begin
  arrived := 0;
  for f: flow_t do
    nextseq[f] := 0;
    applied[f] := 0;
  end;
  clear_stage(s0);
  clear_stage(s1);
  clear_stage(s2);
  clear_stage(s3);
  clear_stage(s4);
  clear_stage(h1);
  clear_stage(h2);
  clear_wait(p5);
  clear_wait(p6);
  clear_wait(p7);
  clear_wait(pd);
  undefine ent;
  for x: ent_t do
    ent[x].st := FREE;
    ent[x].np := 0;
    ent[x].dwait := false;
  end;
  slots := 0;
  line_valid := false;
  undefine line_flow;
  undefine line_dirty;
  wb_valid := false;
  undefine wb_flow;
  undefine fq;
  fqn := 0;
  undefine eq;
  eqn := 0;
  rt_valid := false;
  undefine rt_ent;
  undefine jq;
  jqn := 0;
  rj := NENT;
  r1_valid := false;
  undefine r1_ent;
  undefine r1_d;
  rest := false;
  drained := false;
end;

invariant "one entry per flow"
  forall f: flow_t do entries_of(f) <= 1 end;

invariant "one copy of a record"
  forall f: flow_t do live_copies(f) <= 1 end;

invariant "slots match parked lists"
  slots = parked_total();

invariant "reference counts"
  forall x: ent_t do
    ((ent[x].st = LIVE | ent[x].st = RELEASING) -> ent[x].ref = refs_queued(x))
    & ((ent[x].st = FREE | ent[x].st = LOADING | ent[x].st = DRAINING) -> refs_queued(x) = 0)
  end;

liveness "progress"
  !s0.valid & !s1.valid & !s2.valid & !s3.valid & !s4.valid & !p5.valid & !p6.valid & !p7.valid
    & eqn = 0 & !rt_valid & fqn = 0 & !r1_valid
    & forall x: ent_t do ent[x].st = FREE end;
