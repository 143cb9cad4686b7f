-- Lookup pipeline of mly_ctxm, one rule firing per clock cycle

const
  NF: 3;          -- three flows in one cache set
  NENT: 3;        -- in-flight entries
  NSLOT: 3;       -- transaction-memory slots
  MAXD: 4;        -- descriptors over the run
  MAXEND: 1;      -- flow ends over the run
  FQD: 4;         -- table queue depth
  EQD: 10;        -- engine queue depth
  RQD: 2;         -- retire queue depth

type
  flow_t: 0..NF-1;
  ent_t: 0..NENT-1;
  entx_t: 0..NENT;          -- NENT means none
  seq_t: 0..MAXD;
  pn_t: 0..NSLOT;
  fqi_t: 0..FQD-1;
  eqi_t: 0..EQD-1;
  rqi_t: 0..RQD-1;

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
    ended: boolean;         -- end flag of the last retired record
    step: boolean;          -- drain of an ended flow: delete sent, lookup again next
  end;

  fop_t: enum {RD, WR, DEL};
  freq_t: record
    op: fop_t;
    flow: flow_t;
    ent: ent_t;
  end;

  eitem_t: record
    ent: ent_t;
    d: desc_t;
  end;

  ritem_t: record
    ent: ent_t;
    ended: boolean;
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
  ends: 0..MAXEND;

  -- retires: the engine's queue, and the one taken, which takes effect in the next cycle
  rq: array [rqi_t] of ritem_t;
  rqn: 0..RQD;
  rx_valid: boolean;
  rx: ritem_t;

  -- table request and release job of stage 4, one cycle in front of their queues
  pf_valid: boolean;
  pf: freq_t;
  pj_valid: boolean;
  pj_ent: ent_t;

  -- releaser: jobs waiting, the job in R0, the descriptor in R1
  jq: array [ent_t] of ent_t;
  jqn: 0..NENT;
  rj: entx_t;
  r1_valid: boolean;
  r1_ent: ent_t;
  r1_d: desc_t;

  -- drain stage D1: cycles waited, and the line as a fill reads it after a take or fill of the
  -- cycle before (valid bits are written a cycle late)
  dwaited: 0..2;
  tf_prev: boolean;
  lag_valid: boolean;
  lag_flow: flow_t;
  lag_dirty: boolean;

  rest: boolean;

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

function parked_total(): 0..NENT*NSLOT;
var c: 0..NENT*NSLOT;
begin
  c := 0;
  for x: ent_t do
    c := c + ent[x].np;
  end;
  return c;
end;

function refs_queued(x: ent_t): 0..EQD+RQD+5;
var c: 0..EQD+RQD+5;
begin
  c := 0;
  for i: eqi_t do
    if i < eqn & eq[i].ent = x then
      c := c + 1;
    end;
  end;
  for i: rqi_t do
    if i < rqn & rq[i].ent = x then
      c := c + 1;
    end;
  end;
  if rx_valid & rx.ent = x then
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

function jobs_of(x: ent_t): 0..NENT+2;
var c: 0..NENT+2;
begin
  c := 0;
  if rj = x then
    c := c + 1;
  end;
  for i: ent_t do
    if i < jqn & jq[i] = x then
      c := c + 1;
    end;
  end;
  if pj_valid & pj_ent = x then
    c := c + 1;
  end;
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
  jq[jqn] := x;
  jqn := jqn + 1;
end;

-- stage 4's job waits a cycle in its register
procedure job_reg(x: ent_t);
begin
  assert !pj_valid "stage 4 job register busy";
  pj_valid := true;
  pj_ent := x;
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

procedure free_entry_rec(x: ent_t);
begin
  undefine ent[x];
  ent[x].st := FREE;
  ent[x].np := 0;
  ent[x].dwait := false;
  ent[x].step := false;
end;

-- stage 4: act on the entry state as it is now, with the match taken from the interlock when an
-- older descriptor of the flow was in the stages. r0_last says that R0 reads its entry's last
-- descriptor in this cycle, so its job ends whatever is decided here.
procedure decide(var s: stage_t; r0_last: boolean; var took: boolean);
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
      if ent[x].st = LIVE then
        -- behind a descriptor that only R1 still holds: a walk of its own
        ent[x].st := RELEASING;
        job_reg(x);
      elsif rj = x & r0_last then
        -- onto the walk as it ends: a continuation job
        job_reg(x);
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
    ent[x].step := false;
    if s.tag_hit then
      assert line_valid & line_flow = s.d.flow "cache hit on a line that changed";
      line_valid := false;
      undefine line_flow;
      undefine line_dirty;
      took := true;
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
      -- the table request waits a cycle in its register
      pf_valid := true;
      pf.op := RD;
      pf.flow := s.d.flow;
      pf.ent := x;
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
  -- A request in stage 4's register counts as queued. One place is kept for a drain's request,
  -- which may go in while the new descriptor is still in stage 0.
  return freeent > need & NSLOT - slots > need
    & fqn + (pf_valid ? 1 : 0) + need + 1 < FQD & eqn + need + waiting < EQD;
end;

-- one clock

ruleset inflow: 0..NF; resp: boolean; ret: boolean; eng: boolean; fend: boolean;
        dans: entx_t do
  rule "clock"
    -- only fire when something can change
    (inflow != NF -> arrived < MAXD)
    & (resp -> fqn > 0)
    & (ret -> rqn > 0)
    & (eng -> eqn > 0 & rqn < RQD)
    & (fend -> eng & ends < MAXEND)
    & (dans != NENT -> ent[dans].st = DRAINING & ent[dans].dwait)
  ==>
  var
    busy: boolean;
    pf_was: boolean;
    pj_was: boolean;
    pj_was_ent: ent_t;
    tf_was: boolean;
    held: boolean;
    r1_go: boolean;
    r0_issue: boolean;
    r0_last: boolean;
    took: boolean;
    filled: boolean;
    pushed: boolean;
    dx: entx_t;
    done: boolean;
    v_valid: boolean;
    v_flow: flow_t;
    v_dirty: boolean;
    o_valid: boolean;
    o_flow: flow_t;
    o_dirty: boolean;
  begin
    -- registers as the cycle starts
    busy := s1.valid | s2.valid | s3.valid | s4.valid;
    pf_was := pf_valid;
    pj_was := pj_valid;
    if pj_valid then
      pj_was_ent := pj_ent;
    end;
    pj_valid := false;
    undefine pj_ent;
    tf_was := tf_prev;
    held := dwaited = 2;
    o_valid := line_valid;
    if line_valid then
      o_flow := line_flow;
      o_dirty := line_dirty;
    end;
    r1_go := r1_valid & !p7.valid & eqn + 8 < EQD;
    r0_issue := rj != NENT & (!r1_valid | r1_go);
    r0_last := r0_issue & ent[rj].np = 1;
    took := false;
    filled := false;
    pushed := false;

    -- the out-of-order path answers one drain, any number of cycles after it was sent
    if dans != NENT then
      ent[dans].dwait := false;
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

    -- stage 4's request of the cycle before enters the table queue
    if pf_valid then
      fq_push(pf.op, pf.flow, pf.ent);
      pushed := true;
      pf_valid := false;
      undefine pf;
    end;

    -- stage 4 decides on the entry state and the releaser stages as they stand
    clear_wait(pd);
    if s4.valid then
      decide(s4, r0_last, took);
    end;

    -- R1 enters the engine queue in a cycle that stage 7 leaves free, leaving it room for what
    -- admission reserved
    if r1_go then
      enqueue(r1_ent, r1_d);
      r1_valid := false;
      undefine r1_ent;
      undefine r1_d;
    end;

    -- R0 reads one parked descriptor of its job into R1. The job ends with what was the entry's
    -- last descriptor as the cycle started; a park of this cycle has its own job.
    if r0_issue then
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
        if r0_last & ent[x].np = 0 then
          ent[x].st := LIVE;
        end;
      end;
      if r0_last then
        rj := NENT;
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

    -- stage 4's job of the cycle before enters the job queue
    if pj_was then
      job_push(pj_was_ent);
    end;

    -- a retire taken in the cycle before takes effect, after this cycle's grants
    if rx_valid then
      alias x: rx.ent do
        assert (ent[x].st = LIVE | ent[x].st = RELEASING) & ent[x].ref > 0
          "retire for a context that is not live";
        ent[x].ref := ent[x].ref - 1;
        ent[x].ended := rx.ended;
        if ent[x].ref = 0 & ent[x].st = LIVE then
          assert !(r1_valid & r1_ent = x) "drain with a descriptor in R1";
          ent[x].st := DRAINING;
          ent[x].dwait := true;
          ent[x].step := false;
        end;
      end;
      rx_valid := false;
      undefine rx;
    end;

    -- the retire port takes the head of the engine's retire queue
    if ret then
      rx_valid := true;
      rx := rq[0];
      for i: rqi_t do
        if i < rqn - 1 then rq[i] := rq[i + 1]; end;
      end;
      rqn := rqn - 1;
      undefine rq[rqn];
    end;

    -- drain stage D1, once no lookup of the set is in stages 1 to 4
    dx := NENT;
    for x: ent_t do
      if dx = NENT & ent[x].st = DRAINING & !ent[x].dwait then
        dx := x;
      end;
    end;
    done := false;
    if dx != NENT & !busy then
      alias x: dx do
        if ent[x].ended then
          -- delete, then look the flow up again for descriptors that parked meanwhile; the
          -- request goes in only while stage 4 has nothing in front of the queue
          if !pf_was & fqn < FQD then
            assert !pushed "two requests into the table queue in one cycle";
            if ent[x].step then
              fq_push(RD, ent[x].flow, x);
              ent[x].st := LOADING;
              ent[x].step := false;
              done := true;
            else
              fq_push(DEL, ent[x].flow, x);
              if ent[x].np = 0 then
                free_entry_rec(x);
                done := true;
              else
                ent[x].step := true;
              end;
            end;
          end;
        elsif ent[x].np > 0 then
          -- straight back to the releaser
          if jqn < NENT then
            ent[x].st := RELEASING;
            job_push(x);
            done := true;
          end;
        elsif !tf_was then
          -- the fill reads the valid bit as it stood a cycle ago
          if tf_prev then
            v_valid := lag_valid;
            if lag_valid then
              v_flow := lag_flow;
              v_dirty := lag_dirty;
            end;
          else
            v_valid := line_valid;
            if line_valid then
              v_flow := line_flow;
              v_dirty := line_dirty;
            end;
          end;
          if !v_valid | !v_dirty | !wb_valid then
            assert !line_valid | v_valid "fill over a cached record";
            if v_valid & v_dirty then
              wb_valid := true;
              wb_flow := v_flow;
              fq_push(WR, v_flow, x);
            end;
            line_valid := true;
            line_flow := ent[x].flow;
            line_dirty := true;
            filled := true;
            free_entry_rec(x);
            done := true;
          end;
        end;
      end;
    end;
    if dx = NENT | done then
      dwaited := 0;
    elsif dwaited < 2 then
      dwaited := dwaited + 1;
    end;

    -- write buffer frees once its write has left the queue
    if wb_valid & !(exists i: fqi_t do i < fqn & fq[i].op = WR end) then
      wb_valid := false;
      undefine wb_flow;
    end;

    -- engine finishes its oldest descriptor into its retire queue
    if eng then
      rq[rqn].ent := eq[0].ent;
      rq[rqn].ended := fend;
      rqn := rqn + 1;
      if fend then
        ends := ends + 1;
      end;
      for i: eqi_t do
        if i < eqn - 1 then eq[i] := eq[i + 1]; end;
      end;
      eqn := eqn - 1;
      undefine eq[eqn];
    end;

    -- valid bits take this cycle's take or fill one cycle late
    tf_prev := took | filled;
    if tf_prev then
      lag_valid := o_valid;
      if o_valid then
        lag_flow := o_flow;
        lag_dirty := o_dirty;
      else
        undefine lag_flow;
        undefine lag_dirty;
      end;
    else
      undefine lag_valid;
      undefine lag_flow;
      undefine lag_dirty;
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

    -- stage 0 admission, held once a drain has waited two cycles in D1
    if inflow != NF & admit_ok() & !held then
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
  end;
end;

rule "finished"
  arrived = MAXD & !s0.valid & !s1.valid & !s2.valid & !s3.valid & !s4.valid
    & !p5.valid & !p6.valid & !p7.valid & eqn = 0 & rqn = 0 & !rx_valid & fqn = 0
    & !pf_valid & !pj_valid & rj = NENT & jqn = 0 & !r1_valid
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
    free_entry_rec(x);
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
  ends := 0;
  undefine rq;
  rqn := 0;
  rx_valid := false;
  undefine rx;
  pf_valid := false;
  undefine pf;
  pj_valid := false;
  undefine pj_ent;
  undefine jq;
  jqn := 0;
  rj := NENT;
  r1_valid := false;
  undefine r1_ent;
  undefine r1_d;
  dwaited := 0;
  tf_prev := false;
  undefine lag_valid;
  undefine lag_flow;
  undefine lag_dirty;
  rest := false;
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

invariant "one release job per entry"
  forall x: ent_t do jobs_of(x) <= 1 end;

invariant "a releasing entry has its job"
  forall x: ent_t do
    (ent[x].st = RELEASING & ent[x].np > 0) -> jobs_of(x) = 1
  end;

liveness "progress"
  !s0.valid & !s1.valid & !s2.valid & !s3.valid & !s4.valid & !p5.valid & !p6.valid & !p7.valid
    & eqn = 0 & rqn = 0 & !rx_valid & fqn = 0 & !pf_valid & !pj_valid & !r1_valid
    & forall x: ent_t do ent[x].st = FREE end;
