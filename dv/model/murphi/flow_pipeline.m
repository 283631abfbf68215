-- ndp_flow lookup and ndp_tcp read-modify-write pipeline, cycle by cycle.
-- One "clock" rule moves every stage; the other rules are the environment
-- (arrivals, DRAM fill latency, pin releases, holds, re-entries, resets),
-- which may act between any two clock edges.
--
-- Stages: L0 reads the set tags, L1 compares, takes the pin and reads the
-- TCP part, T is ndp_tcp, W writes the TCP part and the cell count.
--
-- Left out: DRAM messages and the write-back buffer (flow_protocol.m; a
-- fill and a write-back are single steps here), new flows and table full
-- (every flow exists in DRAM), the scan context, and TCP content (the TCP
-- part is a count of operations modulo 4). One cell a packet.

const
  CWAYS: 2;            -- one cache set
  FLOWS: 3;            -- all in the set; one MSHR, so buckets do not matter
  MAX_OUT: 2;          -- packets of a flow between arrival and pin release
  PARK: 1;
  SLOTS: 3;            -- packets in flight, which bounds those holding pins
  FWD_DEPTH: 2;        -- writes ndp_tcp keeps for forwarding
  TAG_BYPASS: true;    -- false, with REPLAY_GUARD false and PARK 2, reproduces Q1
  REPLAY_GUARD: true;  -- false with PARK 2 reproduces counterexample Q2
  RESET_PIN: true;     -- false reproduces counterexample Q3
  -- FWD_DEPTH 1 reproduces counterexample Q4
  HOLD_TIMEOUT: true;  -- false: a gap never filled holds its pin for good
  PARK_CREDIT: true;   -- false reproduces counterexample Q7
  HOLDS: true;         -- run.sh checks holds and resets in separate runs
  RESETS: true;

type
  cway_t: scalarset(CWAYS);
  flow_t: scalarset(FLOWS);
  count_t: 0..1;
  pin_t: 0..SLOTS+2;
  park_t: 0..PARK-1;
  slot_t: scalarset(SLOTS);
  fwd_t: 0..FWD_DEPTH-1;

  kind_e: enum { K_DESC, K_REPLAY, K_REENTER, K_RESET };

  op_t: record
    valid: boolean;
    kind: kind_e;
    flow: flow_t;
    seq: count_t;
    entry: cway_t;
    hit: boolean;      -- L0 tag result
    slot: slot_t;      -- re-entering packet
    ctx: count_t;      -- TCP part read at L1
  end;

  tag_t: record
    valid: boolean;
    flow: flow_t;
    replay: boolean;   -- parked packets of this flow still to replay
  end;

  pkt_t: record
    valid: boolean;
    flow: flow_t;
    seq: count_t;
  end;

  slot_rec_t: record
    valid: boolean;
    flow: flow_t;
    entry: cway_t;
    counted: boolean;
    held: boolean;
    filled: boolean;   -- a later packet of the flow passed ndp_tcp
    busy: boolean;     -- re-entering
    reset: boolean;    -- reset verdict given
  end;

  wr_t: record
    valid: boolean;
    entry: cway_t;
    flow: flow_t;
    ctx: count_t;
    slot: slot_t;
    count: boolean;    -- add the packet's cell
    reenter: boolean;
    unpin: boolean;    -- reset command returns its pin
  end;

  fwd_rec_t: record
    valid: boolean;
    entry: cway_t;
    ctx: count_t;
  end;

  mshr_e: enum { M_IDLE, M_READ, M_VICTIM, M_REPLAY };

var
  tags: array [cway_t] of tag_t;
  ctx: array [cway_t] of count_t;
  pins: array [cway_t] of pin_t;
  cells: array [cway_t] of pin_t;
  dram_ctx: array [flow_t] of count_t;

  mshr_st: mshr_e;
  mshr_flow: flow_t;
  mshr_entry: cway_t;

  park: array [park_t] of pkt_t;       -- arrival order, index 0 oldest
  input: pkt_t;
  reset_q: op_t;
  reenter_q: op_t;

  l0: op_t;
  l1: op_t;                            -- lookup result register
  t: op_t;
  w: wr_t;
  fwd: array [fwd_t] of fwd_rec_t;     -- index 0 newest

  slots: array [slot_t] of slot_rec_t;

  next_seq: array [flow_t] of count_t; -- ghost
  tcp_seq: array [flow_t] of count_t;
  ops: array [flow_t] of count_t;
  outstanding: array [flow_t] of 0..MAX_OUT;

-- HELPERS
function find(f: flow_t): cway_t;
var r: cway_t;
begin
  undefine r;
  for e: cway_t do
    if tags[e].valid & tags[e].flow = f then r := e; endif;
  endfor;
  return r;
end;

function is_cached(f: flow_t): boolean;
begin
  return exists e: cway_t do tags[e].valid & tags[e].flow = f endexists;
end;

function park_count(): 0..PARK;
var n: 0..PARK;
begin
  n := 0;
  for p: park_t do if park[p].valid then n := n + 1; endif; endfor;
  return n;
end;

function parked(f: flow_t): boolean;
begin
  return exists p: park_t do park[p].valid & park[p].flow = f endexists;
end;

procedure clear_op(var o: op_t);
begin
  undefine o;
  o.valid := false;
end;

procedure clear_wr(var x: wr_t);
begin
  undefine x;
  x.valid := false;
end;

procedure park_push(f: flow_t; s: count_t);
var done: boolean;
begin
  done := false;
  for p: park_t do
    if !done & !park[p].valid then
      park[p].valid := true;
      park[p].flow := f;
      park[p].seq := s;
      done := true;
    endif;
  endfor;
  assert done "park store overflow";
end;

procedure park_remove(q: park_t);
begin
  for p: park_t do
    if p >= q & p < PARK-1 then park[p] := park[p+1]; endif;
  endfor;
  undefine park[PARK-1];
  park[PARK-1].valid := false;
end;

function in_flight(): 0..FLOWS*MAX_OUT;
var n: 0..FLOWS*MAX_OUT;
begin
  n := 0;
  for f: flow_t do n := n + outstanding[f]; endfor;
  return n;
end;

-- oldest parked packet whose flow is installed and replaying
function replay_ready(): 0..PARK;
var r: 0..PARK;
var e: cway_t;
begin
  r := PARK;
  for p: park_t do
    if r = PARK & park[p].valid then
      if is_cached(park[p].flow) then
        e := find(park[p].flow);
        if tags[e].replay then r := p; endif;
      endif;
    endif;
  endfor;
  return r;
end;

-- ENVIRONMENT
ruleset f: flow_t do
  rule "arrive"
    !input.valid & outstanding[f] < MAX_OUT & in_flight() < SLOTS
  ==>
    input.valid := true;
    input.flow := f;
    input.seq := next_seq[f];
    next_seq[f] := (next_seq[f] + 1) % 2;
    outstanding[f] := outstanding[f] + 1;
  endrule;
endruleset;

rule "dram read returns"
  mshr_st = M_READ
==>
  mshr_st := M_VICTIM;
endrule;

ruleset s: slot_t do
  rule "release"
    slots[s].valid & !slots[s].held & !slots[s].busy & slots[s].counted
  ==>
    var e: cway_t;
  begin
    e := slots[s].entry;
    assert tags[e].valid & tags[e].flow = slots[s].flow "pin released on another flow's entry";
    assert pins[e] > 0 "pin underflow";
    pins[e] := pins[e] - 1;
    if slots[s].counted then
      assert cells[e] > 0 "cell underflow";
      cells[e] := cells[e] - 1;
    endif;
    outstanding[slots[s].flow] := outstanding[slots[s].flow] - 1;
    undefine slots[s];
    slots[s].valid := false;
  endrule;

  rule "hold"
    HOLDS & slots[s].valid & !slots[s].held & !slots[s].busy & slots[s].counted
  ==>
    slots[s].held := true;
    slots[s].filled := false;
  endrule;

  rule "re-enter"
    slots[s].valid & slots[s].held & slots[s].filled & !reenter_q.valid
  ==>
    reenter_q.valid := true;
    reenter_q.kind := K_REENTER;
    reenter_q.flow := slots[s].flow;
    reenter_q.entry := slots[s].entry;
    reenter_q.slot := s;
    slots[s].held := false;
    slots[s].busy := true;
  endrule;

  rule "hold timeout"
    HOLD_TIMEOUT & slots[s].valid & slots[s].held
  ==>
    slots[s].held := false;
  endrule;

  rule "reset verdict"
    RESETS & slots[s].valid & !slots[s].held & !slots[s].busy & slots[s].counted & !slots[s].reset &
    !reset_q.valid
  ==>
    slots[s].reset := true;
    reset_q.valid := true;
    reset_q.kind := K_RESET;
    reset_q.flow := slots[s].flow;
    reset_q.entry := slots[s].entry;
    -- the command's own pin is taken as the port accepts it (counterexample Q3)
    if RESET_PIN then pins[slots[s].entry] := pins[slots[s].entry] + 1; endif;
  endrule;
endruleset;

-- CLOCK
ruleset v: cway_t do
  rule "clock"
    true
  ==>
    var stall: boolean;
    var e: cway_t;
    var f: flow_t;
    var cur: count_t;
    var n: slot_t;
    var found: boolean;
    var r: 0..PARK;
    var hit: boolean;
  begin
    -- W: write the TCP part and the cell count
    if w.valid then
      assert tags[w.entry].valid & tags[w.entry].flow = w.flow "TCP part written to another flow's entry";
      ctx[w.entry] := w.ctx;
      if w.reenter then slots[w.slot].busy := false; endif;
      if w.count then
        cells[w.entry] := cells[w.entry] + 1;
        slots[w.slot].counted := true;
      endif;
      if w.unpin then
        assert pins[w.entry] > 0 "pin underflow";
        pins[w.entry] := pins[w.entry] - 1;
      endif;
    endif;

    -- T: ndp_tcp, forwarding the newest write of the entry
    clear_wr(w);
    if t.valid then
      e := t.entry;
      f := t.flow;
      assert tags[e].valid & tags[e].flow = f "operation on another flow's entry";
      cur := t.ctx;
      for k := FWD_DEPTH-1 to 0 by -1 do
        if fwd[k].valid & fwd[k].entry = e then cur := fwd[k].ctx; endif;
      endfor;
      assert cur = ops[f] "stale TCP part used";
      ops[f] := (ops[f] + 1) % 2;

      w.valid := true;
      w.entry := e;
      w.flow := f;
      w.reenter := false;
      w.ctx := ops[f];
      w.count := false;
      w.unpin := false;
      if t.kind = K_DESC | t.kind = K_REPLAY then
        assert t.seq = tcp_seq[f] "packets of one flow out of order";
        tcp_seq[f] := (tcp_seq[f] + 1) % 2;
        found := false;
        for s: slot_t do
          if !found & !slots[s].valid then n := s; found := true; endif;
        endfor;
        assert found "downstream slots overflow";
        slots[n].valid := true;
        slots[n].flow := f;
        slots[n].entry := e;
        slots[n].counted := false;
        slots[n].held := false;
        slots[n].filled := false;
        slots[n].busy := false;
        slots[n].reset := false;
        w.slot := n;
        w.count := true;
        for s: slot_t do
          if slots[s].valid & slots[s].held & slots[s].flow = f then slots[s].filled := true; endif;
        endfor;
      elsif t.kind = K_REENTER then
        w.slot := t.slot;
        w.reenter := true;
      else
        w.unpin := RESET_PIN;
      endif;
    endif;
    for k := FWD_DEPTH-1 to 0 by -1 do
      if k > 0 then fwd[k] := fwd[k-1]; endif;
    endfor;
    undefine fwd[0];
    fwd[0].valid := w.valid;
    if w.valid then
      fwd[0].entry := w.entry;
      fwd[0].ctx := w.ctx;
    endif;

    -- T takes the lookup result
    t := l1;
    clear_op(l1);

    -- L1: compare, pin, read the TCP part
    stall := false;
    if l0.valid then
      f := l0.flow;
      if l0.kind = K_DESC then
        if TAG_BYPASS then
          hit := is_cached(f);
          if hit then e := find(f); endif;
        else
          hit := l0.hit;
          if hit then e := l0.entry; endif;
        endif;
        if hit & REPLAY_GUARD then
          if tags[e].replay then hit := false; endif;
        endif;
        if hit then
          l1 := l0;
          l1.entry := e;
        elsif park_count() = PARK then
          stall := true;
        else
          park_push(f, l0.seq);
          if mshr_st = M_IDLE & !is_cached(f) then
            mshr_st := M_READ;
            mshr_flow := f;
          endif;
        endif;
      else
        l1 := l0;
      endif;

      if l1.valid then
        e := l1.entry;
        if l1.kind = K_DESC | l1.kind = K_REPLAY then
          pins[e] := pins[e] + 1;
        endif;
        l1.ctx := ctx[e];
      endif;
      if !stall then clear_op(l0); endif;
    endif;

    -- L0: arbiter (replay, reset, re-entry, new packet) and tag read
    if !stall then
      r := replay_ready();
      if r < PARK then
        l0.valid := true;
        l0.kind := K_REPLAY;
        l0.flow := park[r].flow;
        l0.seq := park[r].seq;
        l0.entry := find(park[r].flow);
        park_remove(r);
      elsif reset_q.valid then
        l0 := reset_q;
        clear_op(reset_q);
      elsif reenter_q.valid then
        l0 := reenter_q;
        clear_op(reenter_q);
      elsif input.valid & (!PARK_CREDIT | park_count() < PARK) then
        l0.valid := true;
        l0.kind := K_DESC;
        l0.flow := input.flow;
        l0.seq := input.seq;
        l0.hit := is_cached(input.flow);
        if l0.hit then l0.entry := find(input.flow); endif;
        undefine input;
        input.valid := false;
      endif;
    endif;

    -- MSHR: install into victim v, replay, next resolution
    if mshr_st = M_VICTIM & (!tags[v].valid | (pins[v] = 0 & !tags[v].replay)) then
      if tags[v].valid then
        dram_ctx[tags[v].flow] := ctx[v];
      endif;
      tags[v].valid := true;
      tags[v].flow := mshr_flow;
      tags[v].replay := true;
      ctx[v] := dram_ctx[mshr_flow];
      undefine dram_ctx[mshr_flow];
      assert cells[v] = 0 "cells left on a refilled entry";
      mshr_entry := v;
      mshr_st := M_REPLAY;
    elsif mshr_st = M_REPLAY & !parked(mshr_flow) then
      tags[mshr_entry].replay := false;
      mshr_st := M_IDLE;
      undefine mshr_flow;
      undefine mshr_entry;
    endif;
    if mshr_st = M_IDLE then
      for p: park_t do
        if mshr_st = M_IDLE & park[p].valid then
          if !is_cached(park[p].flow) then
            mshr_st := M_READ;
            mshr_flow := park[p].flow;
          endif;
        endif;
      endfor;
    endif;
  endrule;
endruleset;

startstate
begin
  for e: cway_t do
    tags[e].valid := false;
    undefine tags[e].flow;
    tags[e].replay := false;
    undefine ctx[e];
    pins[e] := 0;
    cells[e] := 0;
  endfor;
  for f: flow_t do
    dram_ctx[f] := 0;
    next_seq[f] := 0;
    tcp_seq[f] := 0;
    ops[f] := 0;
    outstanding[f] := 0;
  endfor;
  mshr_st := M_IDLE;
  undefine mshr_flow;
  undefine mshr_entry;
  for p: park_t do undefine park[p]; park[p].valid := false; endfor;
  undefine input;
  input.valid := false;
  clear_op(reset_q);
  clear_op(reenter_q);
  clear_op(l0);
  clear_op(l1);
  clear_op(t);
  clear_wr(w);
  for k: fwd_t do undefine fwd[k]; fwd[k].valid := false; endfor;
  for s: slot_t do undefine slots[s]; slots[s].valid := false; endfor;
end;

-- INVARIANTS
invariant "two entries hold one flow"
  forall e1: cway_t do forall e2: cway_t do
    (e1 != e2 & tags[e1].valid & tags[e2].valid) -> tags[e1].flow != tags[e2].flow
  endforall endforall;

invariant "pinned entry evicted"
  forall s: slot_t do
    slots[s].valid -> (tags[slots[s].entry].valid & tags[slots[s].entry].flow = slots[s].flow)
  endforall;

invariant "ctx of an uncached flow is in DRAM"
  forall f: flow_t do !is_cached(f) -> !isundefined(dram_ctx[f]) endforall;

liveness "every packet leaves"
  forall f: flow_t do outstanding[f] = 0 endforall;
