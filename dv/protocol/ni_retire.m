-- Retirement over two meshes

-- Tiles: R retires and formation disables N with it, A and B stay live until B
-- asks to retire as well. A sends to R and to N, R and N send to B. B has no
-- master and A takes no requests. Every transaction is one packet each way,
-- tracked by where it is, and is answered DECERR exactly when its request was
-- refused. A mesh epoch is pause, drain, then map and resume in one step
-- (recompute changes nothing another rule could observe). The refusal echo is
-- local to the ingress and is not network traffic. No timer is modeled,
-- because a graceful retirement must finish without one.
--
-- R's master keeps one request outstanding while R waits for its acknowledge:
-- it issues the next request in the cycle the previous one is answered. The
-- masters of A and N issue a bounded number of requests, so the run ends.

const
  BUDGET: 2;

  -- Step 2 waits only for the chunks an NI sent into the request mesh while
  -- its tile was still enabled there. With false it waits for the initiator to
  -- have no allocated slot, as first decided, which R's master can hold off
  -- forever.
  STEP2_SENT_BEFORE: true;

type
  Tile: enum { T_R, T_N, T_A, T_B };
  Mesh: enum { REQ, RSP };
  Txn: enum { A_TO_R, A_TO_N, R_TO_B, N_TO_B };
  Where: enum { IDLE, WAIT_REQ, IN_REQ, AT_TARGET, WAIT_RSP, IN_RSP, ECHO };
  Phase: enum { RUN, DRAIN };
  Step: enum { S_IDLE, S_REQ, S_WAIT, S_RSP };

  Transaction: record
    where: Where;
    budget: 0..BUDGET;
    while_enabled: boolean;
  end;

var
  txn: array [Txn] of Transaction;
  phase: array [Mesh] of Phase;
  disabled: array [Mesh] of array [Tile] of boolean;
  mesh_req: array [Mesh] of array [Tile] of boolean;
  mesh_ack: array [Mesh] of array [Tile] of boolean;
  retire_req: array [Tile] of boolean;
  retire_ack: array [Tile] of boolean;
  step: Step;
  serving: Tile;
  before: array [Tile] of boolean;
  waiting: array [Tile] of boolean;

-- Endpoints
function source(x: Txn): Tile;
begin
  switch x
  case A_TO_R, A_TO_N: return T_A;
  case R_TO_B: return T_R;
  else return T_N;
  end;
end;

function target(x: Txn): Tile;
begin
  switch x
  case A_TO_R: return T_R;
  case A_TO_N: return T_N;
  else return T_B;
  end;
end;

function requestable(t: Tile): boolean;
begin
  return t = T_R | t = T_B;
end;

-- Formation: N falls with R
function falls_with(t: Tile; u: Tile): boolean;
begin
  return u = t | (t = T_R & u = T_N);
end;

function in_network(m: Mesh): boolean;
begin
  for x: Txn do
    if m = REQ & txn[x].where = IN_REQ then return true; end;
    if m = RSP & txn[x].where = IN_RSP then return true; end;
  end;
  return false;
end;

-- Step 2 condition of one NI
function ni_idle(t: Tile): boolean;
begin
  for x: Txn do
    if target(x) = t & (txn[x].where = IN_REQ | txn[x].where = AT_TARGET | txn[x].where = WAIT_RSP) then
      return false;
    end;
    if source(x) = t & txn[x].where != IDLE then
      if !STEP2_SENT_BEFORE then return false; end;
      if txn[x].where != WAIT_REQ & txn[x].while_enabled then return false; end;
    end;
  end;
  return true;
end;

-- Any rule but "finished" enabled
function can_move(): boolean;
begin
  for x: Txn do
    switch txn[x].where
    case IDLE:
      if txn[x].budget > 0 then return true; end;
    case WAIT_REQ:
      if phase[REQ] = RUN then return true; end;
    case WAIT_RSP:
      if phase[RSP] = RUN then return true; end;
    else
      return true;
    end;
  end;
  for t: Tile do
    if requestable(t) & !retire_req[t] then return true; end;
    for m: Mesh do
      if mesh_req[m][t] & !mesh_ack[m][t] then
        if phase[m] = RUN | !in_network(m) then return true; end;
      end;
    end;
  end;
  switch step
  case S_IDLE:
    return exists t: Tile do retire_req[t] & !retire_ack[t] end;
  case S_REQ:
    return mesh_ack[REQ][serving];
  case S_WAIT:
    return forall t: Tile do waiting[t] -> ni_idle(t) end;
  case S_RSP:
    return mesh_ack[RSP][serving];
  end;
  return false;
end;

function keeps_issuing(x: Txn): boolean;
begin
  return x = R_TO_B & retire_req[T_R] & !retire_ack[T_R];
end;

-- Answer toward the master
procedure answer(x: Txn);
begin
  undefine txn[x].while_enabled;
  if keeps_issuing(x) then
    txn[x].where := WAIT_REQ;
  else
    txn[x].where := IDLE;
  end;
end;

startstate
begin
  for x: Txn do
    txn[x].where := IDLE;
    txn[x].budget := BUDGET;
    undefine txn[x].while_enabled;
  end;
  txn[R_TO_B].budget := 1;
  for m: Mesh do
    phase[m] := RUN;
    for t: Tile do
      disabled[m][t] := false;
      mesh_req[m][t] := false;
      mesh_ack[m][t] := false;
    end;
  end;
  for t: Tile do
    retire_req[t] := false;
    retire_ack[t] := false;
  end;
  step := S_IDLE;
  undefine serving;
  undefine before;
  undefine waiting;
end;

-- Masters
ruleset x: Txn do
  rule "issue"
    txn[x].where = IDLE & txn[x].budget > 0
  ==>
    txn[x].where := WAIT_REQ;
    txn[x].budget := txn[x].budget - 1;
  end;

  rule "request enters the request mesh"
    txn[x].where = WAIT_REQ & phase[REQ] = RUN
  ==>
    txn[x].while_enabled := !disabled[REQ][source(x)];
    if disabled[REQ][source(x)] | disabled[REQ][target(x)] then
      txn[x].where := ECHO;
    else
      txn[x].where := IN_REQ;
    end;
  end;

  rule "target takes the request"
    txn[x].where = IN_REQ
  ==>
    txn[x].where := AT_TARGET;
  end;

  rule "slave answers"
    txn[x].where = AT_TARGET
  ==>
    txn[x].where := WAIT_RSP;
  end;

  rule "response enters the response mesh"
    txn[x].where = WAIT_RSP & phase[RSP] = RUN
  ==>
    assert !disabled[RSP][target(x)] "response refused at its source, transaction lost";
    assert !disabled[RSP][source(x)] "response refused at its destination, transaction lost";
    txn[x].where := IN_RSP;
  end;

  rule "response answers the master"
    txn[x].where = IN_RSP
  ==>
    answer(x);
  end;

  rule "echo answers the master with DECERR"
    txn[x].where = ECHO
  ==>
    answer(x);
  end;
end;

-- Retirement requests
ruleset t: Tile do
  rule "tile asks to retire"
    requestable(t) & !retire_req[t]
  ==>
    retire_req[t] := true;
  end;
end;

-- Mesh epochs
ruleset m: Mesh; t: Tile do
  rule "epoch starts"
    phase[m] = RUN & mesh_req[m][t] & !mesh_ack[m][t]
  ==>
    if disabled[m][t] then
      mesh_ack[m][t] := true;
    else
      phase[m] := DRAIN;
    end;
  end;

  rule "epoch maps and resumes"
    phase[m] = DRAIN & mesh_req[m][t] & !mesh_ack[m][t] & !in_network(m)
  ==>
    for u: Tile do
      if falls_with(t, u) then disabled[m][u] := true; end;
    end;
    phase[m] := RUN;
    mesh_ack[m][t] := true;
  end;
end;

-- Sequencer
rule "step 1: request mesh"
  step = S_IDLE & exists t: Tile do retire_req[t] & !retire_ack[t] end
==>
var found: boolean;
begin
  found := false;
  for t: Tile do
    if !found & retire_req[t] & !retire_ack[t] then
      found := true;
      serving := t;
    end;
  end;
  before := disabled[REQ];
  mesh_req[REQ][serving] := true;
  step := S_REQ;
end;

rule "step 2: wait for the NIs"
  step = S_REQ & mesh_ack[REQ][serving]
==>
  for t: Tile do
    waiting[t] := disabled[REQ][t] & !before[t];
  end;
  undefine before;
  step := S_WAIT;
end;

rule "step 3: response mesh"
  step = S_WAIT & forall t: Tile do waiting[t] -> ni_idle(t) end
==>
  undefine waiting;
  mesh_req[RSP][serving] := true;
  step := S_RSP;
end;

rule "step 4: acknowledge"
  step = S_RSP & mesh_ack[RSP][serving]
==>
  assert disabled[REQ] = disabled[RSP] "disabled sets differ after step 3";
  retire_ack[serving] := true;
  undefine serving;
  step := S_IDLE;
end;

rule "finished"
  step = S_IDLE
  & forall t: Tile do retire_req[t] = requestable(t) & retire_ack[t] = retire_req[t] end
  & forall x: Txn do txn[x].where = IDLE & txn[x].budget = 0 end
==>
end;

-- Checks
invariant "one retirement at a time"
  forall m: Mesh do forall t: Tile do
    mesh_req[m][t] -> (retire_ack[t] | (step != S_IDLE & serving = t))
  end end;

invariant "disabled sets equal outside steps 1 to 3"
  step = S_IDLE -> disabled[REQ] = disabled[RSP];

invariant "no request in flight to a disabled tile after its epoch"
  forall x: Txn do
    (txn[x].where = IN_REQ & phase[REQ] = RUN) -> !disabled[REQ][target(x)]
  end;

invariant "a block that cannot move has finished"
  !can_move() ->
    (step = S_IDLE
     & forall t: Tile do retire_req[t] -> retire_ack[t] end
     & forall x: Txn do txn[x].where = IDLE end);

liveness "every retirement is acknowledged"
  forall t: Tile do retire_req[t] -> retire_ack[t] end;
