-- Flow cache protocol: context cache, MSHRs, write-back buffer and its merge,
-- aging sweep and DRAM, with AXI reads and writes unordered against each other.
--
-- Left out: the lookup pipeline and parked packets (flow_pipeline.m), the
-- hash (flows map to buckets by a fixed table), IPv6 key_rest mismatches,
-- time and LRU (victims and retired ways are chosen freely, which covers
-- every policy), the two-beat split of bursts, table clear and reset.
-- Data is one bit per copy, set while the copy holds the newest write.

const
  BUCKETS: 2;
  DWAYS: 1;           -- DRAM ways a bucket
  FLOWS: 3;           -- the last flow maps to bucket 1, the others to bucket 0
  CWAYS: 2;           -- one cache set shared by both buckets
  MSHRS: 2;
  WB_SLOTS: 1;
  READ_SNOOP: true;   -- false reproduces counterexample P1
  WB_SAME_WAY_WAIT: true; -- false reproduces counterexample P2 (WB_SLOTS >= 2)
  SKIP_CACHED_SYN_ONLY: true; -- false reproduces counterexample P0
  SWEEP: true;
  MERGE: true;        -- false: a miss reads its bucket and takes the buffered copy at the response

type
  bucket_t: 0..BUCKETS-1;
  dway_t: 0..DWAYS-1;
  flow_t: 0..FLOWS-1;
  cway_t: scalarset(CWAYS);
  mshr_t: scalarset(MSHRS);
  slot_t: 0..WB_SLOTS-1;

  state_e: enum { FREE, SYN_ONLY, EST };

  tag_t: record
    st: state_e;
    flow: flow_t;     -- undefined while FREE
  end;

  rec_t: record
    flow: flow_t;
    fresh: boolean;
  end;

  entry_t: record
    valid: boolean;
    flow: flow_t;
    way: dway_t;
    st: state_e;
    fresh: boolean;
    dirty: boolean;
    pinned: boolean;
  end;

  mshr_e: enum { M_IDLE, M_WAIT_WR, M_RD_BKT, M_RD_REC, M_INSTALL };
  rd_e: enum { RD_NONE, RD_BKT_REQ, RD_BKT_RSP, RD_REC_REQ, RD_REC_RSP };

  mshr_rec_t: record
    st: mshr_e;
    sweep: boolean;
    bkt: bucket_t;
    flow: flow_t;
    syn: boolean;
    way: dway_t;
    fresh: boolean;
    new_flow: boolean;
    stale: boolean;                       -- a way of the bucket was written back during the read
    merge: boolean;                       -- record taken from the write-back buffer
    merge_st: state_e;
    rd: rd_e;
    rd_way: dway_t;
    rsp_tags: array [dway_t] of tag_t;    -- bucket read data
    rsp_rec: rec_t;                       -- record read data
    cursor: dway_t;                       -- sweep: way being judged
    was_cached: array [dway_t] of boolean; -- sweep: way cached at the bucket read
  end;

  wr_e: enum { W_PENDING, W_APPLIED, W_DONE };

  wb_rec_t: record
    valid: boolean;
    retire: boolean;  -- sweep tag write of a free tag, no record
    bkt: bucket_t;
    flow: flow_t;     -- undefined for a retire write
    way: dway_t;
    st: state_e;
    fresh: boolean;
    rec_wr: wr_e;
    tag_wr: wr_e;
  end;

var
  dram_tag: array [bucket_t] of array [dway_t] of tag_t;
  dram_rec: array [bucket_t] of array [dway_t] of rec_t;
  cache: array [cway_t] of entry_t;
  mshr: array [mshr_t] of mshr_rec_t;
  wb: array [slot_t] of wb_rec_t;
  live: array [flow_t] of boolean;        -- ghost: the flow holds a way
  live_way: array [flow_t] of dway_t;

-- HELPERS
function bucket_of(f: flow_t): bucket_t;
begin
  if f = FLOWS-1 then return BUCKETS-1; endif;
  return 0;
end;

function cached(f: flow_t): boolean;
begin
  for e: cway_t do
    if cache[e].valid & cache[e].flow = f then return true; endif;
  endfor;
  return false;
end;

function bucket_busy(b: bucket_t): boolean;
begin
  for m: mshr_t do
    if mshr[m].st != M_IDLE & mshr[m].bkt = b then return true; endif;
  endfor;
  return false;
end;

function wb_holds(b: bucket_t; w: dway_t): boolean;
begin
  for s: slot_t do
    if wb[s].valid & wb[s].bkt = b & wb[s].way = w then return true; endif;
  endfor;
  return false;
end;

function cache_holds(b: bucket_t; w: dway_t): boolean;
begin
  for e: cway_t do
    if cache[e].valid & bucket_of(cache[e].flow) = b & cache[e].way = w then return true; endif;
  endfor;
  return false;
end;

function tag_write_in_flight(b: bucket_t): boolean;
begin
  for s: slot_t do
    if wb[s].valid & wb[s].bkt = b & wb[s].tag_wr != W_DONE then return true; endif;
  endfor;
  return false;
end;

function bucket_in_wb(b: bucket_t): boolean;
begin
  for s: slot_t do
    if wb[s].valid & wb[s].bkt = b then return true; endif;
  endfor;
  return false;
end;

function wb_slot_of(f: flow_t): slot_t;
begin
  for s: slot_t do
    if wb[s].valid & !wb[s].retire then
      if wb[s].flow = f then return s; endif;
    endif;
  endfor;
  return 0;
end;

function wb_has_flow(f: flow_t): boolean;
begin
  for s: slot_t do
    if wb[s].valid & !wb[s].retire then
      if wb[s].flow = f then return true; endif;
    endif;
  endfor;
  return false;
end;

-- A TCP write leaves every other copy of the flow stale.
procedure stale_copies(f: flow_t);
begin
  for s: slot_t do
    if wb[s].valid & !wb[s].retire then
      if wb[s].flow = f then wb[s].fresh := false; endif;
    endif;
  endfor;
  for b: bucket_t do
    for w: dway_t do
      if !isundefined(dram_rec[b][w].flow) then
        if dram_rec[b][w].flow = f then dram_rec[b][w].fresh := false; endif;
      endif;
    endfor;
  endfor;
end;

procedure clear_mshr(m: mshr_t);
begin
  undefine mshr[m];
  mshr[m].st := M_IDLE;
  mshr[m].rd := RD_NONE;
end;

procedure clear_entry(e: cway_t);
begin
  undefine cache[e];
  cache[e].valid := false;
end;

-- Overlay the on-chip copies on the bucket read data.
procedure overlay(m: mshr_t);
var b: bucket_t;
begin
  b := mshr[m].bkt;
  for s: slot_t do
    if wb[s].valid & wb[s].bkt = b then
      assert !wb[s].retire "bucket read while a retire write is in flight";
      mshr[m].rsp_tags[wb[s].way].st := wb[s].st;
      mshr[m].rsp_tags[wb[s].way].flow := wb[s].flow;
    endif;
  endfor;
  for e: cway_t do
    if cache[e].valid & bucket_of(cache[e].flow) = b then
      mshr[m].rsp_tags[cache[e].way].st := cache[e].st;
      mshr[m].rsp_tags[cache[e].way].flow := cache[e].flow;
    endif;
  endfor;
end;

-- HITS AND THE TCP WRITER
ruleset e: cway_t do
  rule "pin"
    cache[e].valid & !cache[e].pinned
  ==>
    cache[e].pinned := true;
  endrule;

  rule "tcp write"
    cache[e].valid & cache[e].pinned
  ==>
    stale_copies(cache[e].flow);
    cache[e].fresh := true;
    cache[e].st := EST;
    cache[e].dirty := true;
  endrule;

  rule "release"
    cache[e].valid & cache[e].pinned
  ==>
    cache[e].pinned := false;
  endrule;
endruleset;

-- MISS AND SWEEP START
ruleset f: flow_t; syn: boolean; m: mshr_t do
  rule "miss"
    mshr[m].st = M_IDLE & !cached(f) & !bucket_busy(bucket_of(f))
  ==>
    var s: slot_t;
  begin
    mshr[m].sweep := false;
    mshr[m].bkt := bucket_of(f);
    mshr[m].flow := f;
    mshr[m].syn := syn;
    mshr[m].stale := false;
    mshr[m].merge := false;
    if MERGE & wb_has_flow(f) then
      -- merge: the buffered copy is installed at its way, no DRAM read
      s := wb_slot_of(f);
      mshr[m].merge := true;
      mshr[m].merge_st := wb[s].st;
      mshr[m].way := wb[s].way;
      mshr[m].fresh := wb[s].fresh;
      mshr[m].new_flow := false;
      mshr[m].st := M_INSTALL;
    else
      mshr[m].st := M_WAIT_WR;
    endif;
  endrule;
endruleset;

ruleset b: bucket_t; m: mshr_t do
  rule "sweep"
    SWEEP & mshr[m].st = M_IDLE & !bucket_busy(b)
  ==>
    mshr[m].st := M_WAIT_WR;
    mshr[m].sweep := true;
    mshr[m].merge := false;
    mshr[m].bkt := b;
    mshr[m].stale := false;
  endrule;
endruleset;

-- BUCKET READ
ruleset m: mshr_t do
  rule "bucket read issue"
    mshr[m].st = M_WAIT_WR & !tag_write_in_flight(mshr[m].bkt) &
    (!mshr[m].sweep | !bucket_in_wb(mshr[m].bkt))
  ==>
    mshr[m].st := M_RD_BKT;
    mshr[m].rd := RD_BKT_REQ;
    mshr[m].stale := false;
  endrule;

  rule "dram serves read"
    mshr[m].rd = RD_BKT_REQ | mshr[m].rd = RD_REC_REQ
  ==>
    if mshr[m].rd = RD_BKT_REQ then
      mshr[m].rsp_tags := dram_tag[mshr[m].bkt];
      mshr[m].rd := RD_BKT_RSP;
    else
      mshr[m].rsp_rec := dram_rec[mshr[m].bkt][mshr[m].rd_way];
      mshr[m].rd := RD_REC_RSP;
    endif;
  endrule;

  rule "bucket read response"
    mshr[m].rd = RD_BKT_RSP
  ==>
    var found: boolean;
    var fw: dway_t;
    var b: bucket_t;
  begin
    assert mshr[m].st = M_RD_BKT "bucket data in an unexpected state";
    b := mshr[m].bkt;
    mshr[m].rd := RD_NONE;

    if READ_SNOOP & mshr[m].stale then
      -- re-read after the write-back that raced this read
      undefine mshr[m].rsp_tags;
      mshr[m].st := M_WAIT_WR;
      mshr[m].stale := false;
    else
      overlay(m);

      if mshr[m].sweep then
        for w: dway_t do
          mshr[m].was_cached[w] := cache_holds(b, w);
        endfor;
        mshr[m].cursor := 0;
        mshr[m].st := M_INSTALL;    -- the sweep judges each way in "sweep retire"
      else
        found := false;
        for w: dway_t do
          if mshr[m].rsp_tags[w].st != FREE & mshr[m].rsp_tags[w].flow = mshr[m].flow then
            assert !found "flow found in two ways";
            found := true;
            fw := w;
          endif;
        endfor;

        if found then
          assert live[mshr[m].flow] & live_way[mshr[m].flow] = fw "found a retired or moved flow";
          assert !cache_holds(b, fw) "miss found its flow cached";
          mshr[m].way := fw;
          mshr[m].new_flow := false;
          if wb_holds(b, fw) then
            -- take the newest copy from the write-back buffer
            assert !MERGE "flow entered the write-back buffer during its miss";
            for s: slot_t do
              if wb[s].valid & wb[s].bkt = b & wb[s].way = fw then
                mshr[m].fresh := wb[s].fresh;
              endif;
            endfor;
            mshr[m].st := M_INSTALL;
          else
            mshr[m].st := M_RD_REC;
            mshr[m].rd := RD_REC_REQ;
            mshr[m].rd_way := fw;
          endif;
          undefine mshr[m].rsp_tags;
        else
          assert !live[mshr[m].flow] "live flow not found, it would be allocated twice";
          mshr[m].new_flow := true;
          mshr[m].st := M_INSTALL;  -- way chosen in "allocate"
        endif;
      endif;
    endif;
  endrule;

  rule "record read response"
    mshr[m].rd = RD_REC_RSP
  ==>
    assert mshr[m].st = M_RD_REC "record data in an unexpected state";
    assert mshr[m].rsp_rec.flow = mshr[m].flow "record belongs to another flow";
    assert mshr[m].rsp_rec.fresh "stale record read from DRAM";
    mshr[m].fresh := true;
    undefine mshr[m].rsp_rec;
    undefine mshr[m].rd_way;
    mshr[m].rd := RD_NONE;
    mshr[m].st := M_INSTALL;
  endrule;
endruleset;

-- NEW FLOW ALLOCATION
-- A free way first, else a SYN-only way held in DRAM alone; none: table full.
-- The overlaid state of a cached way goes stale while the MSHR decides, so a
-- cached way is never taken (counterexample P0).
function eligible(m: mshr_t; w: dway_t): boolean;
var b: bucket_t;
var any_free: boolean;
begin
  b := mshr[m].bkt;
  any_free := false;
  for v: dway_t do
    if mshr[m].rsp_tags[v].st = FREE then any_free := true; endif;
  endfor;
  if mshr[m].rsp_tags[w].st = FREE then return true; endif;
  if any_free | mshr[m].rsp_tags[w].st != SYN_ONLY then return false; endif;
  return !SKIP_CACHED_SYN_ONLY | (!wb_holds(b, w) & !cache_holds(b, w));
end;

ruleset m: mshr_t; w: dway_t do
  rule "allocate"
    mshr[m].st = M_INSTALL & !mshr[m].sweep & mshr[m].new_flow & isundefined(mshr[m].way) &
    eligible(m, w)
  ==>
    var b: bucket_t;
  begin
    b := mshr[m].bkt;
    assert !wb_holds(b, w) & !cache_holds(b, w) "way cached or in the write-back buffer reallocated";
    for g: flow_t do
      if live[g] & g != mshr[m].flow & bucket_of(g) = b & live_way[g] = w then
        assert mshr[m].rsp_tags[w].st = SYN_ONLY & mshr[m].rsp_tags[w].flow = g "two flows own one way";
        live[g] := false;
        undefine live_way[g];
      endif;
    endfor;
    mshr[m].way := w;
    mshr[m].fresh := true;
    undefine dram_rec[b][w];
    live[mshr[m].flow] := true;
    live_way[mshr[m].flow] := w;
    undefine mshr[m].rsp_tags;
  endrule;
endruleset;

ruleset m: mshr_t do
  rule "table full"
    mshr[m].st = M_INSTALL & !mshr[m].sweep & mshr[m].new_flow & isundefined(mshr[m].way) &
    forall w: dway_t do !eligible(m, w) endforall
  ==>
    clear_mshr(m);
  endrule;
endruleset;

-- INSTALL
-- Victim: invalid or unpinned; a dirty victim needs a write-back slot.
ruleset m: mshr_t; e: cway_t; s: slot_t do
  rule "install"
    mshr[m].st = M_INSTALL & !mshr[m].sweep & !isundefined(mshr[m].way) &
    (!cache[e].valid | !cache[e].pinned) &
    (!cache[e].valid | !cache[e].dirty | !wb[s].valid) &
    (!WB_SAME_WAY_WAIT | !cache[e].valid | !cache[e].dirty |
     !wb_holds(bucket_of(cache[e].flow), cache[e].way))
  ==>
    var b: bucket_t;
  begin
    assert !cached(mshr[m].flow) "flow installed twice";
    if cache[e].valid & cache[e].dirty then
      wb[s].valid := true;
      wb[s].retire := false;
      wb[s].bkt := bucket_of(cache[e].flow);
      wb[s].flow := cache[e].flow;
      wb[s].way := cache[e].way;
      wb[s].st := cache[e].st;
      wb[s].fresh := cache[e].fresh;
      wb[s].rec_wr := W_PENDING;
      wb[s].tag_wr := W_PENDING;
      -- mark bucket reads in flight as stale
      b := bucket_of(cache[e].flow);
      for k: mshr_t do
        if mshr[k].st = M_RD_BKT & mshr[k].bkt = b then mshr[k].stale := true; endif;
      endfor;
    endif;

    cache[e].valid := true;
    cache[e].flow := mshr[m].flow;
    cache[e].way := mshr[m].way;
    cache[e].fresh := mshr[m].fresh;
    cache[e].pinned := false;
    if mshr[m].new_flow then
      cache[e].dirty := true;
      cache[e].st := mshr[m].syn ? SYN_ONLY : EST;
    elsif mshr[m].merge then
      cache[e].dirty := true;
      cache[e].st := mshr[m].merge_st;
    else
      cache[e].dirty := false;
      cache[e].st := EST;
    endif;
    assert cache[e].fresh "stale record installed";
    clear_mshr(m);
  endrule;
endruleset;

-- AGING SWEEP
-- The visit judges its ways in order. A way is retired or skipped freely
-- (time is left out); a retire needs a free write-back slot for its tag
-- write, and the MSHR is freed after the last way, before the B responses.
procedure sweep_next(m: mshr_t);
begin
  if mshr[m].cursor = DWAYS-1 then
    clear_mshr(m);
  else
    mshr[m].cursor := mshr[m].cursor + 1;
  endif;
end;

function sweep_may_retire(m: mshr_t): boolean;
var b: bucket_t;
var w: dway_t;
begin
  b := mshr[m].bkt;
  w := mshr[m].cursor;
  if mshr[m].rsp_tags[w].st = FREE then return false; endif;
  -- evicted since the read: its read tag is out of date
  if mshr[m].was_cached[w] & !cache_holds(b, w) then return false; endif;
  for e: cway_t do
    if cache[e].valid & bucket_of(cache[e].flow) = b & cache[e].way = w & cache[e].pinned then
      return false;
    endif;
  endfor;
  return true;
end;

ruleset m: mshr_t; s: slot_t do
  rule "sweep retire"
    mshr[m].st = M_INSTALL & mshr[m].sweep & sweep_may_retire(m) & !wb[s].valid
  ==>
    var b: bucket_t;
    var w: dway_t;
  begin
    b := mshr[m].bkt;
    w := mshr[m].cursor;
    assert !wb_holds(b, w) "sweep retires a way in the write-back buffer";
    for e: cway_t do
      if cache[e].valid & bucket_of(cache[e].flow) = b & cache[e].way = w then
        clear_entry(e);
      endif;
    endfor;
    for g: flow_t do
      if live[g] & bucket_of(g) = b & live_way[g] = w then
        live[g] := false;
        undefine live_way[g];
      endif;
    endfor;
    undefine wb[s];
    wb[s].valid := true;
    wb[s].retire := true;
    wb[s].bkt := b;
    wb[s].way := w;
    wb[s].st := FREE;
    wb[s].rec_wr := W_DONE;
    wb[s].tag_wr := W_PENDING;
    sweep_next(m);
  endrule;
endruleset;

ruleset m: mshr_t do
  rule "sweep skip"
    mshr[m].st = M_INSTALL & mshr[m].sweep
  ==>
    sweep_next(m);
  endrule;
endruleset;

-- WRITE-BACK
ruleset s: slot_t do
  rule "record write applied"
    wb[s].valid & wb[s].rec_wr = W_PENDING
  ==>
    dram_rec[wb[s].bkt][wb[s].way].flow := wb[s].flow;
    dram_rec[wb[s].bkt][wb[s].way].fresh := wb[s].fresh;
    wb[s].rec_wr := W_APPLIED;
  endrule;

  rule "tag write applied"
    wb[s].valid & wb[s].tag_wr = W_PENDING
  ==>
    dram_tag[wb[s].bkt][wb[s].way].st := wb[s].st;
    if wb[s].retire then
      undefine dram_tag[wb[s].bkt][wb[s].way].flow;
    else
      dram_tag[wb[s].bkt][wb[s].way].flow := wb[s].flow;
    endif;
    wb[s].tag_wr := W_APPLIED;
  endrule;

  rule "record write B"
    wb[s].valid & wb[s].rec_wr = W_APPLIED
  ==>
    wb[s].rec_wr := W_DONE;
    if wb[s].tag_wr = W_DONE then undefine wb[s]; wb[s].valid := false; endif;
  endrule;

  rule "tag write B"
    wb[s].valid & wb[s].tag_wr = W_APPLIED
  ==>
    wb[s].tag_wr := W_DONE;
    if wb[s].rec_wr = W_DONE then undefine wb[s]; wb[s].valid := false; endif;
  endrule;
endruleset;

startstate
begin
  for b: bucket_t do
    for w: dway_t do
      dram_tag[b][w].st := FREE;
      undefine dram_tag[b][w].flow;
      undefine dram_rec[b][w];
    endfor;
  endfor;
  for e: cway_t do clear_entry(e); endfor;
  for m: mshr_t do clear_mshr(m); endfor;
  for s: slot_t do undefine wb[s]; wb[s].valid := false; endfor;
  for f: flow_t do
    live[f] := false;
    undefine live_way[f];
  endfor;
end;

-- INVARIANTS
invariant "two cache entries hold one flow"
  forall e1: cway_t do forall e2: cway_t do
    (e1 != e2 & cache[e1].valid & cache[e2].valid) -> cache[e1].flow != cache[e2].flow
  endforall endforall;

invariant "two cache entries hold one way"
  forall e1: cway_t do forall e2: cway_t do
    (e1 != e2 & cache[e1].valid & cache[e2].valid &
     bucket_of(cache[e1].flow) = bucket_of(cache[e2].flow)) -> cache[e1].way != cache[e2].way
  endforall endforall;

invariant "two live flows own one way"
  forall f1: flow_t do forall f2: flow_t do
    (f1 != f2 & live[f1] & live[f2] & bucket_of(f1) = bucket_of(f2)) -> live_way[f1] != live_way[f2]
  endforall endforall;

invariant "cached flow is live at its way with its newest data"
  forall e: cway_t do
    cache[e].valid -> (live[cache[e].flow] & live_way[cache[e].flow] = cache[e].way & cache[e].fresh)
  endforall;

invariant "one MSHR per bucket"
  forall m1: mshr_t do forall m2: mshr_t do
    (m1 != m2 & mshr[m1].st != M_IDLE & mshr[m2].st != M_IDLE) -> mshr[m1].bkt != mshr[m2].bkt
  endforall endforall;

invariant "a retire write frees no live way"
  forall s: slot_t do forall g: flow_t do
    (wb[s].valid & wb[s].retire & wb[s].tag_wr = W_PENDING & live[g] & bucket_of(g) = wb[s].bkt)
      -> live_way[g] != wb[s].way
  endforall endforall;

-- every MSHR and write-back slot drains
liveness "quiescent"
  forall m: mshr_t do mshr[m].st = M_IDLE endforall &
  forall s: slot_t do !wb[s].valid endforall;
