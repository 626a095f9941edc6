-- Initiator slot pipelines

-- The rule "cycle" is one clock cycle. Every stage reads the flops of the
-- previous cycle (the copy in prev) and writes the next value, as the RTL does
-- at the clock edge. The mesh event of the cycle is latched by the rule "mesh"
-- just before it, and the inputs that are legal in the next cycle are worked
-- out at the end of the edge (legal, may_*). Both keep the number of rule
-- combinations per state small.
--
-- Deadlock freedom is checked by draining: the master stops issuing, the
-- timers stop firing, and every offered handshake and chunk is taken. Every
-- slot must then become free with nothing owed. A slot that can never free
-- (a stuck dep bit, a read waiting for nothing) leaves a state with no
-- successor, which the verifier reports as a deadlock.
--
-- Left out: read blocks and the R start condition on them (every read has its
-- blocks), W data, the ordering check on destinations, local answers, the
-- timer count (a timeout may fire on any cycle it is allowed), dead list,
-- release and response codes. Only slot 0 times out. The first chunk is sent
-- in the allocation cycle. A write response, an echo and a late completion are
-- one flit each and may be taken while a read-data packet is part way in. The
-- pick takes the lowest eligible slot instead of round robin.

const
  SLOTS: 3;

  -- Only the slots below this one time out. Each slot's timeout rules stand
  -- alone, and slot 0 is the one the allocator tries first.
  TIMEOUT_SLOTS: 1;

  -- Mark a read chunk complete at its last flit and hold its timeout from head
  -- to tail. With false it completes at the head flit as first decided, and R
  -- can then read a beat before its data flit is written.
  COMPLETE_AT_TAIL: true;

  -- Take a completion as the slot's own only while the slot is live and has
  -- not timed out. With false the tag alone decides, and a completion owed
  -- from two timeouts back is taken as the slot's own.
  OWN_NEEDS_LIVE: true;

  -- Build the answer pick and the R delivery as bk_ni_rob does. A pick is
  -- made while the previous one is still delivered, a read is ready once the
  -- head of its first chunk is taken, and a beat leaves once its data flit is
  -- written. With false the model keeps the rule of the specification: no
  -- pick while delivery is busy and a read ready at its first chunk's tail.
  RTL_PICK: false;

  -- Mask the slot picked in the previous cycle, whose registered candidate
  -- bit is still set (RTL_PICK only)
  PICK_MASK: true;

type
  Slot: 0..SLOTS-1;
  Id: scalarset(2);
  Gen: 0..1;
  Chunk: 0..1;
  Count: 0..2;
  Kind: enum { RD, WR };
  Request: enum { A_NONE, A_WRITE, A_READ, A_READ_LONG };

  -- Mesh events of one cycle:
  --   0 none, 1 tail flit of a read-data packet
  --   2..4 read-data head of chunk 0 of slot 0..2, 5 of the second chunk
  --   6..8 one-flit completion of chunk 0, 9 of the second chunk
  --   10..12 late completion of tag 0, 13..15 of tag 1
  --   16..18 timeout, 19..21 timeout with a late tag 0, 22..24 with tag 1
  Event: 0..24;
  Ready: 0..3;

  SlotEntry: record
    live: boolean;
    kind: Kind;
    id: Id;
    long: boolean;
    sent2: boolean;
    done: array [Chunk] of boolean;
    timed_out: boolean;
    picked: boolean;
    dep: array [Slot] of boolean;
    gen: Gen;
    owed: array [Gen] of Count;
    -- checker state, not in the RTL
    data: array [Chunk] of boolean;
    older: array [Slot] of boolean;
    late: array [Gen] of Count;
  end;

  Channel: record
    cand: array [Slot] of boolean;
    valid: boolean;
    slot: Slot;
    beat: Chunk;
    masked: boolean;
    mask: Slot;
  end;

  -- Burst cursor and output register of bk_ni_rob_rd (RTL_PICK only). A
  -- running burst always reads beat 1 next.
  Stream: record
    run: boolean;
    run_slot: Slot;
    out: boolean;
    out_slot: Slot;
    out_beat: Chunk;
  end;

  Intake: record
    busy: boolean;
    slot: Slot;
    chunk: Chunk;
  end;

var
  slots: array [Slot] of SlotEntry;
  chan: array [Kind] of Channel;
  eject: Intake;
  stream: Stream;
  legal: array [Event] of boolean;
  may_alloc: boolean;
  may_long: boolean;
  may_send: boolean;
  may_beat: boolean;
  may_clock: boolean;
  latched: boolean;
  event: Event;
  draining: boolean;

-- Slot conditions
function chunks(s: Slot): Count;
begin
  return slots[s].long ? 2 : 1;
end;

function sent(s: Slot): Count;
begin
  return slots[s].sent2 ? 2 : 1;
end;

function all_done(s: Slot): boolean;
begin
  return slots[s].done[0] & (!slots[s].long | slots[s].done[1]);
end;

-- Head of the first chunk taken (open_q)
function opened(s: Slot): boolean;
begin
  return slots[s].done[0] | (eject.busy & eject.slot = s & eject.chunk = 0);
end;

function ready(s: Slot): boolean;
begin
  if !slots[s].live then return false; end;
  if slots[s].timed_out then return true; end;
  if slots[s].kind = WR then return all_done(s); end;
  if RTL_PICK then return opened(s); end;
  return slots[s].done[0];
end;

function candidate(c: Kind; s: Slot): boolean;
begin
  if !ready(s) then return false; end;
  return !slots[s].picked & slots[s].kind = c
         & !slots[s].dep[0] & !slots[s].dep[1] & !slots[s].dep[2];
end;

-- R beat that bk_ni_rob_rd can issue now, from the running burst first. A
-- chunk is one data flit, so the block's arrived count moves with done.
function beat_available(): boolean;
var s: Slot; b: Chunk;
begin
  if stream.run then
    s := stream.run_slot;
    b := 1;
  elsif chan[RD].valid then
    s := chan[RD].slot;
    b := 0;
  else
    return false;
  end;
  return slots[s].done[b] | slots[s].timed_out;
end;

function in_delivery(s: Slot): boolean;
begin
  if exists c: Kind do chan[c].valid & chan[c].slot = s end then return true; end;
  if !RTL_PICK then return false; end;
  return (stream.run & stream.run_slot = s) | (stream.out & stream.out_slot = s);
end;

function allocatable(s: Slot): boolean;
begin
  return !slots[s].live & slots[s].owed[slots[s].gen] = 0;
end;

function long_slot(s: Slot): boolean;
begin
  return slots[s].live & slots[s].long;
end;

function sending(s: Slot): boolean;
begin
  return long_slot(s) & !slots[s].timed_out & !slots[s].sent2;
end;

-- Chunk of the current transaction still owed a completion
function in_flight(s: Slot; c: Chunk): boolean;
begin
  if !slots[s].live | slots[s].timed_out | slots[s].done[c] then
    return false;
  end;
  if c = 1 & !(slots[s].long & slots[s].sent2) then return false; end;
  return !(eject.busy & eject.slot = s & eject.chunk = c);
end;

function long_index(): Slot;
var r: Slot;
begin
  r := 0;
  for s: Slot do
    if long_slot(s) then r := s; end;
  end;
  return r;
end;

function event_slot(e: Event): Slot;
begin
  if e = 5 | e = 9 then return long_index(); end;
  if e >= 6 then return e - 6; end;
  return e - 2;
end;

function timeout_allowed(s: Slot): boolean;
begin
  if s >= TIMEOUT_SLOTS | !slots[s].live | slots[s].timed_out | all_done(s) then
    return false;
  end;
  return !(COMPLETE_AT_TAIL & eject.busy & eject.slot = s);
end;

-- Legal inputs of the next cycle
procedure update_legal();
var s: Slot;
begin
  legal[0] := true;
  legal[1] := eject.busy;
  for j: Slot do
    legal[2 + j] := !eject.busy & in_flight(j, 0);
    if legal[2 + j] then legal[2 + j] := slots[j].kind = RD; end;
    legal[6 + j] := in_flight(j, 0);
    legal[10 + j] := slots[j].late[0] > 0;
    legal[13 + j] := slots[j].late[1] > 0;
    legal[16 + j] := timeout_allowed(j);
    legal[19 + j] := legal[16 + j] & legal[10 + j];
    legal[22 + j] := legal[16 + j] & legal[13 + j];
  end;
  s := long_index();
  legal[5] := !eject.busy & in_flight(s, 1);
  legal[9] := in_flight(s, 1);

  may_alloc := false;
  may_long := true;
  may_send := false;
  for j: Slot do
    if allocatable(j) then may_alloc := true; end;
    if long_slot(j) then may_long := false; end;
    if sending(j) then may_send := true; end;
  end;
  may_beat := false;
  if RTL_PICK then
    may_beat := stream.out;
  elsif chan[RD].valid then
    s := chan[RD].slot;
    may_beat := slots[s].timed_out | slots[s].done[chan[RD].beat];
  end;

  may_clock := may_send | may_beat | chan[WR].valid;
  if RTL_PICK then
    -- Clock while draining only when the cycle changes a stage. A pick held
    -- behind a beat that never becomes available must leave a state without a
    -- successor, not one that repeats itself.
    if beat_available() then may_clock := true; end;
    for c: Kind do
      if chan[c].masked then may_clock := true; end;
      for j: Slot do
        if chan[c].cand[j] != candidate(c, j) then may_clock := true; end;
        if chan[c].cand[j] & !chan[c].valid & !(c = RD & stream.run & stream.run_slot = j) then
          may_clock := true;
        end;
      end;
    end;
  else
    for j: Slot do
      if chan[RD].cand[j] | chan[WR].cand[j] then may_clock := true; end;
      if ready(j) then
        if !slots[j].picked & !slots[j].dep[0] & !slots[j].dep[1] & !slots[j].dep[2] then
          may_clock := true;
        end;
      end;
    end;
  end;
end;

-- Rename the tags of a slot so that its current generation reads 0. Only tag
-- equality with gen matters, so both namings behave alike, and the slot then
-- has half as many states.
procedure rename_gen(s: Slot);
var o: Count;
begin
  if slots[s].gen = 1 then
    o := slots[s].owed[0];
    slots[s].owed[0] := slots[s].owed[1];
    slots[s].owed[1] := o;
    o := slots[s].late[0];
    slots[s].late[0] := slots[s].late[1];
    slots[s].late[1] := o;
    slots[s].gen := 0;
  end;
end;

-- Clock edge
procedure clock(req: Request; aid: Id; e: Event; send: boolean; rdy: Ready);
var
  prev: array [Slot] of SlotEntry;
  pch: array [Kind] of Channel;
  pin: Intake;
  pst: Stream;
  freed: array [Slot] of boolean;
  cand: array [Kind] of array [Slot] of boolean;
  s: Slot;
  b: Chunk;
  g: Gen;
  hit: boolean;
  n: Count;
  kind: Kind;
  flit: 0..15;
  timeout: boolean;
  load: boolean;
  r_take: boolean;
begin
  prev := slots;
  pch := chan;
  pin := eject;
  pst := stream;
  r_take := false;
  for j: Slot do freed[j] := false; end;

  -- Split the mesh event
  timeout := e >= 16;
  if e >= 22 then
    flit := 13 + (e - 22);
  elsif e >= 19 then
    flit := 10 + (e - 19);
  elsif e >= 16 then
    flit := 0;
  else
    flit := e;
  end;

  -- Register the candidates of the next cycle
  for c: Kind do
    for j: Slot do
      cand[c][j] := candidate(c, j);
    end;
  end;

  -- Deliver B
  if rdy >= 2 then
    s := pch[WR].slot;
    assert prev[s].live & prev[s].kind = WR & prev[s].picked "B from a slot not picked";
    assert ready(s) "B before the write is ready";
    for j: Slot do
      assert !prev[s].older[j] "B overtakes an older write of its ID";
    end;
    freed[s] := true;
    chan[WR].valid := false;
    undefine chan[WR].slot;
  end;

  -- Deliver one R beat
  if !RTL_PICK & rdy % 2 = 1 then
    s := pch[RD].slot;
    b := pch[RD].beat;
    assert prev[s].live & prev[s].kind = RD & prev[s].picked "R from a slot not picked";
    assert prev[s].timed_out | prev[s].done[b] "R beat before its chunk";
    if b = 0 then
      for j: Slot do
        assert !prev[s].older[j] "R overtakes an older read of its ID";
      end;
    end;
    if prev[s].done[b] & !prev[s].data[b] then
      error "R beat read before its data flit was written";
    end;
    if b + 1 = chunks(s) then
      assert prev[s].timed_out | all_done(s) "slot freed with a chunk owed";
      freed[s] := true;
      chan[RD].valid := false;
      undefine chan[RD].slot;
      undefine chan[RD].beat;
    else
      chan[RD].beat := 1;
    end;
  end;

  -- Hand over the R beat on offer
  if RTL_PICK & rdy % 2 = 1 then
    s := pst.out_slot;
    b := pst.out_beat;
    assert prev[s].live & prev[s].kind = RD & prev[s].picked "R from a slot not picked";
    assert prev[s].timed_out | prev[s].done[b] "R beat before its chunk";
    if b = 0 then
      for j: Slot do
        assert !prev[s].older[j] "R overtakes an older read of its ID";
      end;
    end;
    if b + 1 = chunks(s) then
      assert prev[s].timed_out | all_done(s) "slot freed with a chunk owed";
      freed[s] := true;
    end;
    stream.out := false;
    undefine stream.out_slot;
    undefine stream.out_beat;
  end;

  -- Issue the next beat into the output register. The reorder RAM is read
  -- here, so the data flit must have been written at an earlier edge.
  if RTL_PICK & (pst.run | pch[RD].valid) & (!pst.out | rdy % 2 = 1) then
    if pst.run then
      s := pst.run_slot;
      b := 1;
    else
      s := pch[RD].slot;
      b := 0;
    end;
    assert prev[s].live & prev[s].kind = RD & prev[s].picked "R from a slot not picked";
    if prev[s].done[b] | prev[s].timed_out then
      if !prev[s].timed_out & !prev[s].data[b] then
        error "R beat read before its data flit was written";
      end;
      r_take := !pst.run;
      if r_take then
        chan[RD].valid := false;
        undefine chan[RD].slot;
      end;
      stream.out := true;
      stream.out_slot := s;
      stream.out_beat := b;
      stream.run := b + 1 < chunks(s);
      if stream.run then
        stream.run_slot := s;
      else
        undefine stream.run_slot;
      end;
    end;
  end;

  -- Allocate the lowest free slot
  if req != A_NONE then
    hit := false;
    for j: Slot do
      if !hit & allocatable(j) then
        hit := true;
        s := j;
      end;
    end;
    kind := (req = A_WRITE) ? WR : RD;
    slots[s].live := true;
    slots[s].kind := kind;
    slots[s].id := aid;
    slots[s].long := req = A_READ_LONG;
    slots[s].sent2 := false;
    slots[s].timed_out := false;
    slots[s].picked := false;
    for c: Chunk do
      slots[s].done[c] := false;
      slots[s].data[c] := false;
    end;
    for j: Slot do
      hit := prev[j].live & prev[j].kind = kind & prev[j].id = aid;
      slots[s].dep[j] := hit & !freed[j];
      slots[s].older[j] := hit & !freed[j];
    end;
  end;

  -- Send the second chunk
  if send then
    for j: Slot do
      if sending(j) then slots[j].sent2 := true; end;
    end;
  end;

  -- Take one flit
  if flit = 1 then
    slots[pin.slot].data[pin.chunk] := true;
    if COMPLETE_AT_TAIL then
      slots[pin.slot].done[pin.chunk] := true;
    end;
    eject.busy := false;
    undefine eject.slot;
    undefine eject.chunk;
  elsif flit >= 10 then
    s := (flit - 10) % 3;
    g := (flit >= 13) ? 1 : 0;
    if g = prev[s].gen & !(OWN_NEEDS_LIVE & (!prev[s].live | prev[s].timed_out)) then
      error "late completion taken as the slot's own";
    end;
    assert prev[s].owed[g] > 0 "owed underflow";
    slots[s].owed[g] := slots[s].owed[g] - 1;
    slots[s].late[g] := slots[s].late[g] - 1;
  elsif flit >= 2 then
    s := event_slot(flit);
    b := (flit = 5 | flit = 9) ? 1 : 0;
    if flit >= 6 then
      slots[s].done[b] := true;
      slots[s].data[b] := true;
    else
      if !COMPLETE_AT_TAIL then
        slots[s].done[b] := true;
      end;
      eject.busy := true;
      eject.slot := s;
      eject.chunk := b;
    end;
  end;

  -- Time out
  if timeout then
    s := (e - 16) % 3;
    g := prev[s].gen;
    assert prev[s].owed[g] = 0 "timeout over owed completions";
    n := prev[s].sent2 ? 2 : 1;
    if prev[s].done[0] then n := n - 1; end;
    if prev[s].long & prev[s].done[1] then n := n - 1; end;
    slots[s].owed[g] := n;
    n := 0;
    for c: Chunk do
      if c < sent(s) & !slots[s].done[c] then n := n + 1; end;
    end;
    if eject.busy & eject.slot = s & !slots[s].done[eject.chunk] then n := n - 1; end;
    slots[s].late[g] := slots[s].late[g] + n;
    slots[s].gen := 1 - g;
    slots[s].timed_out := true;

    -- Forget what a timed-out slot no longer reads
    slots[s].sent2 := false;
    if prev[s].kind = WR then
      for c: Chunk do
        slots[s].done[c] := false;
        slots[s].data[c] := false;
      end;
    end;
  end;

  -- Pick per channel as bk_ni_rob_pick does. The pick register loads when
  -- it is empty or taken, and the registered candidates are masked with the
  -- previous pick and the running burst.
  if RTL_PICK then
    for c: Kind do
      load := !pch[c].valid | ((c = WR) ? rdy >= 2 : r_take);
      hit := false;
      if load then
        for j: Slot do
          if !hit & pch[c].cand[j]
             & !(pch[c].masked & pch[c].mask = j)
             & !(c = RD & pst.run & pst.run_slot = j) then
            hit := true;
            s := j;
          end;
        end;
      end;
      if hit then
        if !prev[s].live | prev[s].picked then
          error "slot picked twice";
        end;
        chan[c].valid := true;
        chan[c].slot := s;
        slots[s].picked := true;
      elsif load then
        chan[c].valid := false;
        undefine chan[c].slot;
      end;
      chan[c].masked := hit & PICK_MASK;
      if chan[c].masked then
        chan[c].mask := s;
      else
        undefine chan[c].mask;
      end;
      chan[c].cand := cand[c];
    end;
  end;

  -- Pick per channel. The slot picked in the previous cycle is always the
  -- one in delivery, so pick_mask reduces to the delivery slot, and the
  -- stage does not pick while delivery is busy.
  for c: Kind do
    if !RTL_PICK & !pch[c].valid then
      hit := false;
      for j: Slot do
        if !hit & pch[c].cand[j] & !(pch[c].valid & pch[c].slot = j) then
          hit := true;
          s := j;
          assert prev[s].live & !prev[s].picked "slot picked twice";
          chan[c].valid := true;
          chan[c].slot := s;
          if c = RD then chan[c].beat := 0; end;
          slots[s].picked := true;
        end;
      end;
    end;
    if !RTL_PICK then
      chan[c].cand := cand[c];
    end;
  end;

  -- Free at the end of delivery
  for j: Slot do
    if freed[j] then
      slots[j].live := false;
      undefine slots[j].kind;
      undefine slots[j].id;
      undefine slots[j].long;
      undefine slots[j].sent2;
      undefine slots[j].done;
      undefine slots[j].data;
      undefine slots[j].timed_out;
      undefine slots[j].picked;
      undefine slots[j].dep;
      undefine slots[j].older;
      for i: Slot do
        if prev[i].live & !freed[i] then
          slots[i].dep[j] := false;
          slots[i].older[j] := false;
        end;
      end;
    end;
  end;

  for j: Slot do rename_gen(j); end;
  update_legal();
end;

-- Reset
startstate
begin
  for s: Slot do
    undefine slots[s];
    slots[s].live := false;
    slots[s].gen := 0;
    for g: Gen do
      slots[s].owed[g] := 0;
      slots[s].late[g] := 0;
    end;
  end;
  for c: Kind do
    undefine chan[c];
    chan[c].valid := false;
    chan[c].masked := false;
    for s: Slot do chan[c].cand[s] := false; end;
  end;
  undefine stream;
  stream.run := false;
  stream.out := false;
  undefine eject;
  eject.busy := false;
  latched := false;
  undefine event;
  draining := false;
  update_legal();
end;

-- Latch the mesh event of this cycle. A cycle without one is clocked
-- directly. While draining it is clocked only when a stage has work, so that
-- a slot that can never free leaves a state with no successor.
ruleset e: Event do
  rule "mesh"
    !latched & e != 0 & legal[e] & (!draining | e < 16)
  ==>
    latched := true;
    event := e;
  end;
end;

-- Clock one cycle with every legal master input. Ready bit 0 is RREADY,
-- bit 1 BREADY.
ruleset req: Request; aid: Id; send: boolean; rdy: Ready do
  rule "cycle"
    (latched | !draining | may_clock)
    & (rdy < 2 | chan[WR].valid)
    & (rdy % 2 = 0 | may_beat)
    & (!send | may_send)
    & (req = A_NONE | (may_alloc & !draining))
    & (!draining | (send = may_send & (rdy >= 2) = chan[WR].valid & (rdy % 2 = 1) = may_beat))
    & (req != A_READ_LONG | may_long)
    & !(send & latched & event >= 16 & (event - 16) % 3 = long_index())
  ==>
    clock(req, aid, latched ? event : 0, send, rdy);
    latched := false;
    undefine event;
  end;
end;

-- Stop the master and the timers. A slot that cannot free stays so, so the
-- drain need only start between packets with both answer channels idle. The
-- RTL pick also waits until no candidate is registered.
rule "drain"
  !latched & !draining & !eject.busy
  & !chan[RD].valid & !chan[WR].valid & !stream.run & !stream.out
  & (!RTL_PICK | forall c: Kind do forall s: Slot do !chan[c].cand[s] end end)
==>
  draining := true;
end;

rule "drained"
  !latched & draining
  & forall s: Slot do !slots[s].live & slots[s].owed[0] = 0 & slots[s].owed[1] = 0 end
==>
  draining := false;
end;

-- Checks
invariant "owed equals the late completions in flight"
  forall s: Slot do forall g: Gen do
    slots[s].owed[g] = slots[s].late[g]
  end end;

invariant "dependency bits follow allocation order"
  forall s: Slot do slots[s].live ->
    forall j: Slot do
      slots[s].dep[j] = slots[s].older[j]
      & (slots[s].dep[j] -> slots[j].live & slots[j].kind = slots[s].kind & slots[j].id = slots[s].id)
    end
  end;

invariant "a live slot owes nothing in its own generation"
  forall s: Slot do (slots[s].live & !slots[s].timed_out) -> slots[s].owed[slots[s].gen] = 0 end;

invariant "picked slot is in delivery"
  forall s: Slot do (slots[s].live & slots[s].picked) -> in_delivery(s) end;

invariant "slot held by two answer stages"
  RTL_PICK ->
    forall s: Slot do
      !(chan[WR].valid & chan[WR].slot = s
        & ((chan[RD].valid & chan[RD].slot = s) | (stream.out & stream.out_slot = s)))
      & !(chan[RD].valid & chan[RD].slot = s
          & ((stream.run & stream.run_slot = s) | (stream.out & stream.out_slot = s)))
    end;
