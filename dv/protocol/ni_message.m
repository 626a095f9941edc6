-- NI message model
--
-- Left out: AXI beats (a read chunk is one R transfer, a write carries its
-- W data with the AW), response codes, the ordering check of plan rule 2
-- and the chunk pacing of rule 3 (every request is modifiable and disjoint,
-- the least ordered case), exclusive accesses, W_BLOCKS, the target staging
-- blocks (TGT_READ_BLOCKS is taken as at least TGT_SLOTS), epoch pauses of
-- the timers, the dead-list overflow (DEAD_ENTRIES is at least the number of
-- targets), ERR_SRC_DISABLED and a second initiator. Acceptance order is
-- read from the ghost transaction number, which grows with every request.
--
-- Cut to fit five minutes: initiator and target timeouts are checked in
-- separate configurations (dv/protocol/run.py), with a target that answers
-- in one step while initiator timeouts are on, and reads of one chunk and no
-- undecoded addresses while target timeouts are on. Software clears, the end
-- of isolation and a tile's disable are taken at the step that sees them.
--
-- With INGRESS 0 a chunk enters a mesh that may refuse it at any time. With
-- INGRESS 1 or 2 it first waits in the request mesh's ingress register stage
-- at the source tile, which the interface cannot see into, and the stage
-- forwards or refuses its oldest request against the disabled state of that
-- moment. BUSY makes the release wait for an empty stage.

-- Defaults are the initiator configuration
const
  SLOTS: 2;
  BLOCKS: 2;
  TGT_SLOTS: 2;
  MAX_TXN: 3;
  READ_CHUNKS: 2;
  INIT_TIMEOUT: true;
  TGT_TIMEOUT: false;
  TGT_TABLE: false;
  FAULTS: true;
  UNDECODED: true;
  WITNESS: false;
  INGRESS: 0;
  BUSY: true;

type
  SlotIndex: 0..SLOTS-1;
  SlotPick: 0..SLOTS;
  BlockIndex: 0..BLOCKS-1;
  BlockPick: 0..BLOCKS;
  Chunk: 0..1;
  Length: 1..2;
  Count: 0..2;
  Gen: 0..1;
  TxnId: 1..MAX_TXN;
  TxnCount: 0..MAX_TXN;
  QueueIndex: 0..TGT_SLOTS-1;
  QueueCount: 0..TGT_SLOTS;
  IngressIndex: 0..1;
  IngressCount: 0..2;
  AxiId: scalarset(2);
  Tile: scalarset(2);
  Kind: enum {READ, WRITE};
  Place: enum {AT_INGRESS, TO_TARGET, TO_INITIATOR, ECHO};
  Slave: enum {ANSWERS, NEVER_ANSWERS, READY_LOW};

  Message: record
    place: Place;
    tile: Tile;
    kind: Kind;
    id: AxiId;
    txn: TxnId;
  end;

  Tag: record
    slot: SlotIndex;
    chunk: Chunk;
    gen: Gen;
  end;

  Slot: record
    live: boolean;
    kind: Kind;
    id: AxiId;
    dest: Tile;
    local: boolean;
    len: Length;
    sent: Count;
    got: array [Chunk] of boolean;
    block: array [Chunk] of BlockIndex;
    timed_out: boolean;
    txn: TxnId;
    gen: Gen;
    owed: array [Gen] of Count;
    owed_dest: array [Gen] of Tile;
  end;

  Block: record
    used: boolean;
    full: boolean;
    txn: TxnId;
  end;

  TargetSlot: record
    slot: SlotIndex;
    chunk: Chunk;
    gen: Gen;
    kind: Kind;
    id: AxiId;
    txn: TxnId;
    issued: boolean;
    answered: boolean;
  end;

  SlaveEntry: record
    kind: Kind;
    id: AxiId;
    txn: TxnId;
    mute: boolean;
  end;

  Target: record
    queue: array [QueueIndex] of TargetSlot;
    count: QueueCount;
    slave: array [QueueIndex] of SlaveEntry;
    slave_count: QueueCount;
    isolated: boolean;
    disabled: boolean;
  end;

  Transaction: record
    kind: Kind;
    id: AxiId;
    len: Length;
    done: boolean;
  end;

var
  slots: array [SlotIndex] of Slot;
  blocks: array [BlockIndex] of Block;
  net: array [SlotIndex] of array [Chunk] of array [Gen] of Message;
  ingress: array [IngressIndex] of Tag;
  ingress_count: IngressCount;
  targets: array [Tile] of Target;
  dead: array [Tile] of boolean;
  issued: TxnCount;
  r_slot: SlotIndex;
  r_chunk: Chunk;
  txns: array [TxnId] of Transaction;
  master_r_txn: TxnId;
  master_r_next: Chunk;
  armed: array [SlotIndex] of boolean;
  n5_seen: boolean;

-- Initiator helpers

function free_slot(): SlotPick;
begin
  for s: SlotIndex do
    if !slots[s].live & slots[s].owed[slots[s].gen] = 0 then
      return s;
    endif;
  endfor;
  return SLOTS;
end;

function free_block(): BlockPick;
begin
  for b: BlockIndex do
    if !blocks[b].used then
      return b;
    endif;
  endfor;
  return BLOCKS;
end;

function older(a: SlotIndex; b: SlotIndex): boolean;
begin
  return slots[a].txn < slots[b].txn;
end;

function sending(s: SlotIndex): boolean;
begin
  return slots[s].live & !slots[s].local & !slots[s].timed_out
         & slots[s].sent < slots[s].len;
end;

-- Pick the oldest read or write that still has a chunk to send
function next_sender(kind: Kind): SlotPick;
var
  pick: SlotPick;
begin
  pick := SLOTS;
  for s: SlotIndex do
    if sending(s) & slots[s].kind = kind then
      if pick = SLOTS then
        pick := s;
      elsif older(s, pick) then
        pick := s;
      endif;
    endif;
  endfor;
  return pick;
end;

function complete(s: SlotIndex): boolean;
begin
  for c: Chunk do
    if c < slots[s].len & !slots[s].got[c] then
      return false;
    endif;
  endfor;
  return true;
end;

function done_chunks(s: SlotIndex): Count;
var
  n: Count;
begin
  n := 0;
  for c: Chunk do
    if c < slots[s].len then
      if slots[s].got[c] then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function oldest_of_id(s: SlotIndex): boolean;
begin
  for o: SlotIndex do
    if o != s & slots[o].live & slots[o].kind = slots[s].kind
       & slots[o].id = slots[s].id & older(o, s) then
      return false;
    endif;
  endfor;
  return true;
end;

function all_reserved(s: SlotIndex): boolean;
begin
  for c: Chunk do
    if c < slots[s].len & isundefined(slots[s].block[c]) then
      return false;
    endif;
  endfor;
  return true;
end;

function may_start_r(s: SlotIndex): boolean;
begin
  if !(slots[s].live & slots[s].kind = READ & oldest_of_id(s)) then
    return false;
  endif;
  -- A timed-out read sends no more chunks and needs no block for them
  if slots[s].local | slots[s].timed_out then
    return true;
  endif;
  if !slots[s].got[0] then
    return false;
  endif;
  return all_reserved(s) | next_sender(READ) = s;
end;

function beat_ready(s: SlotIndex; c: Chunk): boolean;
begin
  return slots[s].local | slots[s].timed_out | slots[s].got[c];
end;

function in_flight(s: SlotIndex; c: Chunk; g: Gen): boolean;
begin
  return !isundefined(net[s][c][g].place);
end;

function toward_initiator(s: SlotIndex; c: Chunk; g: Gen): boolean;
begin
  return in_flight(s, c, g)
         & (net[s][c][g].place = TO_INITIATOR | net[s][c][g].place = ECHO);
end;

procedure post(s: SlotIndex; c: Chunk; g: Gen; place: Place; tile: Tile;
               kind: Kind; id: AxiId; txn: TxnId);
begin
  if in_flight(s, c, g) then
    error "second message with a tag still in flight";
  endif;
  net[s][c][g].place := place;
  net[s][c][g].tile := tile;
  net[s][c][g].kind := kind;
  net[s][c][g].id := id;
  net[s][c][g].txn := txn;
end;

procedure release_slot(s: SlotIndex);
var
  gen: Gen;
  owed: array [Gen] of Count;
  owed_dest: array [Gen] of Tile;
begin
  gen := slots[s].gen;
  owed := slots[s].owed;
  owed_dest := slots[s].owed_dest;
  undefine slots[s];
  slots[s].live := false;
  slots[s].gen := gen;
  slots[s].owed := owed;
  slots[s].owed_dest := owed_dest;
end;

procedure free_block_of(s: SlotIndex; c: Chunk);
begin
  if !isundefined(slots[s].block[c]) then
    undefine blocks[slots[s].block[c]];
    blocks[slots[s].block[c]].used := false;
  endif;
end;

-- Master checks

procedure check_order(txn: TxnId);
begin
  if txns[txn].done then
    error "second completion of a transaction";
  endif;
  for t: TxnId do
    if t < txn & !txns[t].done & txns[t].kind = txns[txn].kind
       & txns[t].id = txns[txn].id then
      error "answer overtakes an older request of its ID";
    endif;
  endfor;
end;

procedure take_b(txn: TxnId);
begin
  if txns[txn].kind != WRITE then
    error "B for a read";
  endif;
  check_order(txn);
  undefine txns[txn];
  txns[txn].done := true;
end;

procedure take_r(txn: TxnId; c: Chunk; last: boolean);
begin
  if txns[txn].kind != READ then
    error "R for a write";
  endif;
  if isundefined(master_r_txn) then
    if c != 0 then
      error "burst starts past its first beat";
    endif;
    check_order(txn);
  else
    if master_r_txn != txn then
      error "R bursts interleaved";
    endif;
    if master_r_next != c then
      error "R beats out of order";
    endif;
  endif;
  if last != (c = txns[txn].len - 1) then
    error "RLAST on the wrong beat";
  endif;
  if last then
    undefine txns[txn];
    txns[txn].done := true;
    undefine master_r_txn;
    undefine master_r_next;
  else
    master_r_txn := txn;
    master_r_next := c + 1;
  endif;
end;

-- Target helpers

procedure remove_queue(t: Tile; j: QueueIndex);
begin
  for k: QueueIndex do
    if k >= j & k < targets[t].count - 1 then
      targets[t].queue[k] := targets[t].queue[k + 1];
    endif;
  endfor;
  undefine targets[t].queue[targets[t].count - 1];
  targets[t].count := targets[t].count - 1;
end;

procedure remove_slave(t: Tile; e: QueueIndex);
begin
  for k: QueueIndex do
    if k >= e & k < targets[t].slave_count - 1 then
      targets[t].slave[k] := targets[t].slave[k + 1];
    endif;
  endfor;
  undefine targets[t].slave[targets[t].slave_count - 1];
  targets[t].slave_count := targets[t].slave_count - 1;
end;

procedure answer(t: Tile; j: QueueIndex);
var
  q: TargetSlot;
begin
  q := targets[t].queue[j];
  post(q.slot, q.chunk, q.gen, TO_INITIATOR, t, q.kind, q.id, q.txn);
end;

procedure issue(t: Tile; j: QueueIndex; mute: boolean);
var
  n: QueueIndex;
begin
  targets[t].queue[j].issued := true;
  n := targets[t].slave_count;
  targets[t].slave[n].kind := targets[t].queue[j].kind;
  targets[t].slave[n].id := targets[t].queue[j].id;
  targets[t].slave[n].txn := targets[t].queue[j].txn;
  targets[t].slave[n].mute := mute;
  targets[t].slave_count := n + 1;
end;

-- Release waits for a drained destination and no refusal still to come
function drained(t: Tile): boolean;
begin
  for q: QueueIndex do
    if q < targets[t].count & !targets[t].queue[q].answered then
      return false;
    endif;
  endfor;
  for s: SlotIndex do
    for c: Chunk do
      for g: Gen do
        if in_flight(s, c, g) & net[s][c][g].tile = t
           & net[s][c][g].place != AT_INGRESS then
          return false;
        endif;
      endfor;
    endfor;
  endfor;
  return true;
end;

function owes_to(t: Tile): boolean;
begin
  for s: SlotIndex do
    for g: Gen do
      if slots[s].owed[g] > 0 & slots[s].owed_dest[g] = t then
        return true;
      endif;
    endfor;
  endfor;
  return false;
end;

startstate
begin
  undefine slots;
  for s: SlotIndex do
    slots[s].live := false;
    slots[s].gen := 0;
    slots[s].owed[0] := 0;
    slots[s].owed[1] := 0;
    armed[s] := false;
  endfor;
  undefine blocks;
  for b: BlockIndex do
    blocks[b].used := false;
  endfor;
  undefine net;
  undefine ingress;
  ingress_count := 0;
  undefine targets;
  for t: Tile do
    targets[t].count := 0;
    targets[t].slave_count := 0;
    targets[t].isolated := false;
    targets[t].disabled := false;
    dead[t] := false;
  endfor;
  issued := 0;
  undefine r_slot;
  undefine r_chunk;
  undefine txns;
  undefine master_r_txn;
  undefine master_r_next;
  n5_seen := false;
end;

-- Master requests

procedure accept(s: SlotIndex; id: AxiId; kind: Kind; len: Length);
begin
  if WITNESS & armed[s] then
    n5_seen := true;
  endif;
  armed[s] := false;
  issued := issued + 1;
  txns[issued].kind := kind;
  txns[issued].id := id;
  txns[issued].len := len;
  txns[issued].done := false;
  slots[s].live := true;
  slots[s].kind := kind;
  slots[s].id := id;
  slots[s].len := len;
  slots[s].sent := 0;
  slots[s].timed_out := false;
  slots[s].txn := issued;
  slots[s].local := false;
  for c: Chunk do
    if c < len then
      slots[s].got[c] := false;
    endif;
  endfor;
end;

-- Drop the dead list after the last request, as nothing reads it then
procedure forget_dead();
begin
  if issued = MAX_TXN then
    for t: Tile do
      dead[t] := false;
    endfor;
  endif;
end;

-- Software clears a dead-list entry just before the request that needs it
ruleset id: AxiId; kind: Kind; len: Length; dest: Tile; cleared: boolean do
  rule "accept request"
    issued < MAX_TXN & free_slot() < SLOTS
    & len <= (kind = READ ? READ_CHUNKS : 1) & (!cleared | dead[dest])
  ==>
  var
    s: SlotIndex;
  begin
    s := free_slot();
    accept(s, id, kind, len);
    if cleared then
      dead[dest] := false;
    endif;
    if dead[dest] then
      slots[s].local := true;
      undefine slots[s].got;
    else
      slots[s].dest := dest;
    endif;
    forget_dead();
  endrule;
endruleset;

ruleset id: AxiId; kind: Kind; len: Length do
  rule "accept request to an undecoded address"
    UNDECODED & issued < MAX_TXN & free_slot() < SLOTS
    & len <= (kind = READ ? READ_CHUNKS : 1)
  ==>
  var
    s: SlotIndex;
  begin
    s := free_slot();
    accept(s, id, kind, len);
    slots[s].local := true;
    undefine slots[s].got;
    forget_dead();
  endrule;
endruleset;

-- Request engines

procedure send_chunk(s: SlotIndex; refuse: boolean);
var
  c: Chunk;
  place: Place;
begin
  c := slots[s].sent;
  if INGRESS > 0 then
    place := AT_INGRESS;
    ingress[ingress_count].slot := s;
    ingress[ingress_count].chunk := c;
    ingress[ingress_count].gen := slots[s].gen;
    ingress_count := ingress_count + 1;
  elsif refuse then
    targets[slots[s].dest].disabled := true;
    place := ECHO;
  else
    place := TO_TARGET;
  endif;
  post(s, c, slots[s].gen, place, slots[s].dest, slots[s].kind, slots[s].id,
       slots[s].txn);
  slots[s].sent := c + 1;
end;

-- A tile is disabled when a refusal first shows it, which loses no case
function may_send(s: SlotPick; refuse: boolean): boolean;
begin
  if s = SLOTS then
    return false;
  endif;
  if INGRESS > 0 then
    return !refuse & ingress_count < INGRESS;
  endif;
  if refuse then
    return INIT_TIMEOUT & FAULTS;
  endif;
  return !targets[slots[s].dest].disabled;
end;

ruleset refuse: boolean do
  rule "send read chunk"
    may_send(next_sender(READ), refuse) & free_block() < BLOCKS
  ==>
  var
    s: SlotIndex;
    b: BlockIndex;
  begin
    s := next_sender(READ);
    b := free_block();
    blocks[b].used := true;
    blocks[b].full := false;
    slots[s].block[slots[s].sent] := b;
    send_chunk(s, refuse);
  endrule;

  rule "send write chunk"
    may_send(next_sender(WRITE), refuse)
  ==>
  begin
    send_chunk(next_sender(WRITE), refuse);
  endrule;
endruleset;

-- Network

ruleset s: SlotIndex; c: Chunk; g: Gen do
  rule "refuse request to a disabled tile"
    INGRESS = 0 & INIT_TIMEOUT & FAULTS & in_flight(s, c, g)
    & net[s][c][g].place = TO_TARGET
  ==>
  begin
    targets[net[s][c][g].tile].disabled := true;
    net[s][c][g].place := ECHO;
  endrule;
endruleset;

-- The ingress stage decides on its oldest request. A tile that is not yet
-- disabled may retire just then, which loses no case
ruleset refuse: boolean do
  rule "ingress forwards or refuses"
    INGRESS > 0 & ingress_count > 0
    & (refuse
       | !targets[net[ingress[0].slot][ingress[0].chunk][ingress[0].gen].tile]
            .disabled)
    & (!refuse | INIT_TIMEOUT & FAULTS)
  ==>
  var
    head: Tag;
  begin
    head := ingress[0];
    if refuse then
      targets[net[head.slot][head.chunk][head.gen].tile].disabled := true;
      net[head.slot][head.chunk][head.gen].place := ECHO;
    else
      net[head.slot][head.chunk][head.gen].place := TO_TARGET;
    endif;
    ingress[0] := ingress[1];
    undefine ingress[1];
    ingress_count := ingress_count - 1;
  endrule;
endruleset;

-- Target intake

function ready_low(t: Tile; kind: Kind): boolean;
begin
  for k: QueueIndex do
    if k < targets[t].count & targets[t].queue[k].kind = kind
       & !targets[t].queue[k].issued then
      return true;
    endif;
  endfor;
  return false;
end;

-- Answer at once when the target table is left out
ruleset s: SlotIndex; c: Chunk; g: Gen do
  rule "target answers at once"
    !TGT_TABLE & in_flight(s, c, g) & net[s][c][g].place = TO_TARGET
  ==>
  begin
    net[s][c][g].place := TO_INITIATOR;
  endrule;
endruleset;

-- Slave behaviour is chosen per request. READY held low stalls its channel
ruleset s: SlotIndex; c: Chunk; g: Gen; slave: Slave; resume: boolean do
  rule "target takes request"
    TGT_TABLE & in_flight(s, c, g) & net[s][c][g].place = TO_TARGET
    & (!resume | targets[net[s][c][g].tile].isolated)
    & (FAULTS | slave = ANSWERS)
    & (slave = READY_LOW
       | !ready_low(net[s][c][g].tile, net[s][c][g].kind))
    & (targets[net[s][c][g].tile].isolated & !resume
       | targets[net[s][c][g].tile].count < TGT_SLOTS
       | targets[net[s][c][g].tile].queue[0].answered)
  ==>
  var
    t: Tile;
    n: QueueIndex;
  begin
    t := net[s][c][g].tile;

    -- Software ends isolation just before this request
    if resume then
      targets[t].isolated := false;
    endif;

    -- Enter isolation on a full table whose oldest slot timed out
    if targets[t].count = TGT_SLOTS then
      targets[t].isolated := true;
    endif;

    if targets[t].isolated then
      net[s][c][g].place := TO_INITIATOR;
    else
      n := targets[t].count;
      targets[t].queue[n].slot := s;
      targets[t].queue[n].chunk := c;
      targets[t].queue[n].gen := g;
      targets[t].queue[n].kind := net[s][c][g].kind;
      targets[t].queue[n].id := net[s][c][g].id;
      targets[t].queue[n].txn := net[s][c][g].txn;
      targets[t].queue[n].issued := false;
      targets[t].queue[n].answered := false;
      targets[t].count := n + 1;
      undefine net[s][c][g];

      if slave != READY_LOW then
        issue(t, n, slave = NEVER_ANSWERS);
      endif;
    endif;
  endrule;
endruleset;

-- Target timeout and slave

-- A slot's timer runs once the slave has taken its request, and in
-- isolation also for a request the slave has not taken
ruleset t: Tile; j: QueueIndex do
  rule "target timeout"
    TGT_TIMEOUT & j < targets[t].count & !targets[t].queue[j].answered
    & (targets[t].queue[j].issued | targets[t].isolated)
  ==>
  begin
    answer(t, j);
    targets[t].queue[j].answered := true;
  endrule;
endruleset;

-- A request that the slave never takes holds READY low against it
ruleset t: Tile do
  rule "target isolates on READY held low"
    TGT_TIMEOUT & !targets[t].isolated
    & exists j: QueueIndex do
        j < targets[t].count & !targets[t].queue[j].issued
      endexists
  ==>
  begin
    targets[t].isolated := true;
  endrule;
endruleset;

ruleset t: Tile; e: QueueIndex do
  rule "slave answers"
    e < targets[t].slave_count & !targets[t].slave[e].mute
    & forall k: QueueIndex do
        k < e -> !(targets[t].slave[k].kind = targets[t].slave[e].kind
                   & targets[t].slave[k].id = targets[t].slave[e].id)
      endforall
  ==>
  var
    j: QueueCount;
    entry: SlaveEntry;
  begin
    entry := targets[t].slave[e];
    remove_slave(t, e);

    -- Pair with the oldest outstanding slot of the same ID
    j := TGT_SLOTS;
    for k: QueueIndex do
      if j = TGT_SLOTS & k < targets[t].count & targets[t].queue[k].issued
         & targets[t].queue[k].kind = entry.kind
         & targets[t].queue[k].id = entry.id then
        j := k;
      endif;
    endfor;
    if j = TGT_SLOTS then
      error "slave answer with no outstanding slot";
    endif;
    if targets[t].queue[j].txn != entry.txn then
      error "slave answer paired with another request";
    endif;

    if !targets[t].queue[j].answered then
      answer(t, j);
    endif;
    remove_queue(t, j);
  endrule;
endruleset;

-- Faults and software

ruleset t: Tile do
  rule "release destination"
    INIT_TIMEOUT & FAULTS & drained(t) & owes_to(t)
    & (!BUSY | ingress_count = 0)
  ==>
  begin
    targets[t].disabled := true;
    for s: SlotIndex do
      for g: Gen do
        if slots[s].owed[g] > 0 & slots[s].owed_dest[g] = t then
          slots[s].owed[g] := 0;
          undefine slots[s].owed_dest[g];
        endif;
      endfor;
    endfor;
  endrule;
endruleset;

-- Initiator completions

ruleset s: SlotIndex; c: Chunk; g: Gen do
  rule "completion reaches initiator"
    toward_initiator(s, c, g)
  ==>
  var
    msg: Message;
  begin
    msg := net[s][c][g];
    undefine net[s][c][g];

    -- Take it as the slot's own only while the slot waits in that generation
    if !slots[s].live | slots[s].timed_out | g != slots[s].gen then
      if slots[s].owed[g] = 0 then
        error "late completion with nothing owed";
      endif;
      if WITNESS & g = slots[s].gen & slots[s].owed[1 - g] > 0
         & msg.place = TO_INITIATOR then
        if slots[s].owed_dest[1 - g] = msg.tile then
          armed[s] := true;
        endif;
      endif;
      slots[s].owed[g] := slots[s].owed[g] - 1;
      if slots[s].owed[g] = 0 then
        undefine slots[s].owed_dest[g];
      endif;
    else
      if msg.txn != slots[s].txn then
        error "completion taken by another transaction";
      endif;
      if msg.kind != slots[s].kind | c >= slots[s].sent | slots[s].got[c] then
        error "unexpected completion";
      endif;
      slots[s].got[c] := true;
      if slots[s].kind = READ then
        blocks[slots[s].block[c]].full := true;
        blocks[slots[s].block[c]].txn := msg.txn;
      endif;
    endif;
  endrule;
endruleset;

-- Initiator timeout

ruleset s: SlotIndex do
  rule "initiator timeout"
    INIT_TIMEOUT & slots[s].live & !slots[s].local & !slots[s].timed_out
    & !complete(s)
  ==>
  var
    g: Gen;
  begin
    g := slots[s].gen;
    if slots[s].owed[g] != 0 then
      error "timeout in a generation that still owes";
    endif;
    slots[s].owed[g] := slots[s].sent - done_chunks(s);
    if slots[s].owed[g] > 0 then
      slots[s].owed_dest[g] := slots[s].dest;
    endif;
    slots[s].gen := 1 - g;
    slots[s].timed_out := true;

    -- Forget what a late completion no longer needs
    for c: Chunk do
      if !TGT_TABLE & in_flight(s, c, g) | toward_initiator(s, c, g) then
        undefine net[s][c][g].kind;
        undefine net[s][c][g].id;
        undefine net[s][c][g].txn;
      endif;
    endfor;
    -- The dead list only steers new requests
    if issued < MAX_TXN then
      dead[slots[s].dest] := true;
    endif;
  endrule;
endruleset;

-- Answers to the master

ruleset s: SlotIndex do
  rule "B to master"
    slots[s].live & slots[s].kind = WRITE & oldest_of_id(s)
    & (slots[s].local | slots[s].timed_out | slots[s].got[0])
  ==>
  begin
    take_b(slots[s].txn);
    release_slot(s);
  endrule;

  rule "R beat to master"
    slots[s].live & slots[s].kind = READ
    & (isundefined(r_slot) ? may_start_r(s) : r_slot = s)
    & beat_ready(s, (isundefined(r_slot) ? 0 : r_chunk))
  ==>
  var
    c: Chunk;
    last: boolean;
  begin
    if isundefined(r_slot) then
      c := 0;
    else
      c := r_chunk;
    endif;
    last := c = slots[s].len - 1;

    if !slots[s].local & slots[s].got[c] then
      if blocks[slots[s].block[c]].txn != slots[s].txn then
        error "read data from another transaction";
      endif;
    endif;
    if !slots[s].local then
      free_block_of(s, c);
    endif;
    take_r(slots[s].txn, c, last);

    if last then
      undefine r_slot;
      undefine r_chunk;
      release_slot(s);
    else
      r_slot := s;
      r_chunk := c + 1;
    endif;
  endrule;
endruleset;

rule "quiescent"
  forall t: TxnId do t <= issued -> txns[t].done endforall
==>
begin
endrule;

invariant "every open transaction holds a slot"
  forall t: TxnId do
    (t <= issued & !txns[t].done) ->
      exists s: SlotIndex do slots[s].live & slots[s].txn = t endexists
  endforall;

invariant "N5 late completion after two timeouts, slot reused"
  !n5_seen;
