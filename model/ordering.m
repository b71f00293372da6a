-- Chinon-DMC ordering protocol, message model

const
  NPORT : 2;
  NID : 2;
  NLINE : 2;
  QD : 2;
  CAP : 1;
  NTX : 3;
  NROB : 2;
  PIPE : 1;
  RETQ : 1;
  MAXSW : 1;
  ERRORS : true;
  LIMIT : true;
  LIMITED_PORT : 1;
  -- 0 design, 1 write row freed at issue, 2 no hard-limit exceptions,
  -- 3 error responses not held in ID order, 4 no links across read and write queues
  VARIANT : 0;

type
  port_t : 0..NPORT-1;
  id_t : scalarset(NID);
  line_t : scalarset(NLINE);
  slot_t : 0..QD-1;
  slot_or_none_t : 0..QD;
  copy_t : 0..1;
  txn_t : 1..NTX;
  val_t : 0..NTX;
  rob_t : 0..NROB-1;
  rob_or_none_t : 0..NROB;
  pipe_t : 0..PIPE-1;
  retq_t : 0..RETQ-1;
  kind_t : enum { RD, WR };
  state_t : enum { T_NEW, R_PORT, R_QUEUED, R_ISSUED, R_FILLED, W_PORT, W_QUEUED, T_DONE };

  txn_r : record
    st : state_t;
    kind : kind_t;
    port : port_t;
    id : id_t;
    line : line_t;
    err : boolean;
    rob : rob_t;
    val : val_t;
    executed : boolean;
    -- Values a read may not return, or the writes ordered before a write
    mask : array [txn_t] of boolean;
    mask0 : boolean;
  end;

  link_r : record
    k : kind_t;
    s : slot_t;
  end;

  entry_r : record
    tx : val_t;
    lk : link_r;
  end;

  row_r : record
    held : boolean;
    val : val_t;
  end;

  copy_r : record
    q : array [kind_t] of array [slot_t] of entry_r;
    row : array [slot_t] of row_r;
  end;

  cmd_r : record
    kind : kind_t;
    tx : txn_t;
    c : copy_t;
    s : slot_t;
  end;

  ret_r : record
    port : port_t;
    rob : rob_t;
    val : val_t;
  end;

var
  tx : array [txn_t] of txn_r;
  ntx : 0..NTX;
  dom : array [txn_t] of boolean;
  initdead : array [line_t] of boolean;
  rob : array [port_t] of array [rob_t] of val_t;
  cp : array [copy_t] of copy_r;
  act : copy_t;
  armed : boolean;
  nsw : 0..MAXSW;
  finished : boolean;
  limited : boolean;
  pipe : array [pipe_t] of cmd_r;
  npipe : 0..PIPE;
  retq : array [retq_t] of ret_r;
  nret : 0..RETQ;
  mem : array [line_t] of val_t;

-- Helpers

function OldestOutstanding(p : port_t; i : id_t; k : kind_t) : val_t;
begin
  for t : txn_t do
    if t <= ntx then
      if tx[t].port = p & tx[t].id = i & tx[t].kind = k & tx[t].st != T_DONE then
        return t;
      end;
    end;
  end;
  return 0;
end;

function HeadPort(p : port_t; k : kind_t) : val_t;
begin
  for t : txn_t do
    if t <= ntx then
      if tx[t].port = p & (tx[t].st = R_PORT | tx[t].st = W_PORT) & tx[t].kind = k then
        return t;
      end;
    end;
  end;
  return 0;
end;

function AdmCopy() : copy_t;
begin
  if armed then
    return 1 - act;
  end;
  return act;
end;

function FreeSlot(c : copy_t; k : kind_t) : slot_or_none_t;
begin
  for s : slot_t do
    if cp[c].q[k][s].tx = 0 & (k = RD | !cp[c].row[s].held) then
      return s;
    end;
  end;
  return QD;
end;

function PortCount(c : copy_t; k : kind_t; p : port_t) : 0..QD;
var n : 0..QD;
begin
  n := 0;
  for s : slot_t do
    if cp[c].q[k][s].tx != 0 then
      if tx[cp[c].q[k][s].tx].port = p then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function CanAdmit(k : kind_t; p : port_t) : boolean;
begin
  return PortCount(AdmCopy(), k, p) < CAP & FreeSlot(AdmCopy(), k) < QD;
end;

function LinkedTo(c : copy_t; k : kind_t; s : slot_t; k2 : kind_t; s2 : slot_t) : boolean;
begin
  if cp[c].q[k2][s2].tx = 0 then
    return false;
  end;
  if isundefined(cp[c].q[k2][s2].lk.k) then
    return false;
  end;
  return cp[c].q[k2][s2].lk.k = k & cp[c].q[k2][s2].lk.s = s;
end;

function HasFollower(c : copy_t; k : kind_t; s : slot_t) : boolean;
begin
  return exists k2 : kind_t do exists s2 : slot_t do LinkedTo(c, k, s, k2, s2) end end;
end;

function ActiveEmpty() : boolean;
begin
  return forall k : kind_t do forall s : slot_t do cp[act].q[k][s].tx = 0 end end;
end;

function LimitAllows(k : kind_t; s : slot_t) : boolean;
begin
  if !limited | tx[cp[act].q[k][s].tx].port != LIMITED_PORT then
    return true;
  end;
  if VARIANT = 2 then
    return false;
  end;
  return armed | HasFollower(act, k, s);
end;

function Older(a : txn_t; b : txn_t) : boolean;
begin
  return a < b;
end;

function RobUsed(p : port_t) : rob_or_none_t;
var n : rob_or_none_t;
begin
  n := 0;
  for r : rob_t do
    if rob[p][r] != 0 then
      n := n + 1;
    end;
  end;
  return n;
end;

function Occurrences(t : txn_t) : 0..12;
var n : 0..12;
begin
  n := 0;
  for c : copy_t do
    for k : kind_t do
      for s : slot_t do
        if cp[c].q[k][s].tx = t then
          n := n + 1;
        end;
      end;
    end;
  end;
  for j : pipe_t do
    if j < npipe then
      if pipe[j].tx = t then
        n := n + 1;
      end;
    end;
  end;
  for j : retq_t do
    if j < nret then
      if rob[retq[j].port][retq[j].rob] = t then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function Expected(t : txn_t) : 0..1;
begin
  if t > ntx then
    return 0;
  end;
  if tx[t].kind = RD then
    if tx[t].st = R_QUEUED | tx[t].st = R_ISSUED then
      return 1;
    end;
    return 0;
  end;
  if tx[t].st = W_PORT | tx[t].executed then
    return 0;
  end;
  return 1;
end;

-- Place one line request in the admission copy behind the youngest
-- entry of the same line
procedure Admit(k : kind_t; t : txn_t);
var c : copy_t;
    s : slot_or_none_t;
    found : boolean;
    tk : kind_t;
    ts : slot_t;
begin
  c := AdmCopy();
  s := FreeSlot(c, k);
  assert s < QD "admission without a free slot";
  found := false;
  for k2 : kind_t do
    for s2 : slot_t do
      if cp[c].q[k2][s2].tx != 0 & (VARIANT != 4 | k2 = k) then
        if tx[cp[c].q[k2][s2].tx].line = tx[t].line & !HasFollower(c, k2, s2) then
          assert !found "two tails for one line";
          found := true;
          tk := k2;
          ts := s2;
        end;
      end;
    end;
  end;
  cp[c].q[k][s].tx := t;
  if found then
    cp[c].q[k][s].lk.k := tk;
    cp[c].q[k][s].lk.s := ts;
  else
    undefine cp[c].q[k][s].lk;
  end;
  if k = WR then
    cp[c].row[s].held := true;
    cp[c].row[s].val := t;
    tx[t].st := W_QUEUED;
  else
    tx[t].st := R_QUEUED;
  end;
end;

-- Master checks on a read response
procedure CheckRead(t : txn_t);
var v : val_t;
begin
  if OldestOutstanding(tx[t].port, tx[t].id, RD) != t then
    error "R burst out of AXI order for its ID";
  end;
  v := tx[t].val;
  if tx[t].err then
    if v != 0 then
      error "error read returned data";
    end;
    return;
  end;
  if v = 0 then
    if tx[t].mask0 then
      error "read missed a write whose B preceded its AR";
    end;
  else
    if tx[v].kind != WR | tx[v].line != tx[t].line then
      error "read returned data of another line";
    end;
    if tx[t].mask[v] then
      error "read returned data overwritten before its AR";
    end;
  end;
end;

startstate "reset"
begin
  for t : txn_t do
    tx[t].st := T_NEW;
    undefine tx[t].kind;
    undefine tx[t].port;
    undefine tx[t].id;
    undefine tx[t].line;
    undefine tx[t].err;
    undefine tx[t].rob;
    undefine tx[t].val;
    undefine tx[t].executed;
    undefine tx[t].mask;
    undefine tx[t].mask0;
    dom[t] := false;
  end;
  ntx := 0;
  for l : line_t do
    initdead[l] := false;
    mem[l] := 0;
  end;
  for p : port_t do
    for r : rob_t do
      rob[p][r] := 0;
    end;
  end;
  for c : copy_t do
    for k : kind_t do
      for s : slot_t do
        cp[c].q[k][s].tx := 0;
        undefine cp[c].q[k][s].lk;
      end;
    end;
    for s : slot_t do
      cp[c].row[s].held := false;
      undefine cp[c].row[s].val;
    end;
  end;
  act := 0;
  armed := false;
  nsw := 0;
  finished := false;
  limited := false;
  undefine pipe;
  npipe := 0;
  undefine retq;
  nret := 0;
end;

-- Create one burst, reserving reorder space for a read
procedure Accept(p : port_t; i : id_t; k : kind_t; e : boolean; l : line_t);
var t : txn_t;
    r : rob_or_none_t;
begin
  ntx := ntx + 1;
  t := ntx;
  tx[t].kind := k;
  tx[t].port := p;
  tx[t].id := i;
  tx[t].err := e;
  if e then
    undefine tx[t].line;
  else
    tx[t].line := l;
  end;
  if k = RD then
    r := NROB;
    for j : rob_t do
      if r = NROB & rob[p][j] = 0 then
        r := j;
      end;
    end;
    rob[p][r] := t;
    tx[t].rob := r;
    if e then
      tx[t].val := 0;
      tx[t].st := R_FILLED;
    else
      tx[t].st := R_PORT;
      for w : txn_t do
        tx[t].mask[w] := false;
        if w < t then
          if tx[w].kind = WR & !tx[w].err then
            if tx[w].line = l & dom[w] then
              tx[t].mask[w] := true;
            end;
          end;
        end;
      end;
      tx[t].mask0 := initdead[l];
    end;
  else
    if e then
      tx[t].st := W_QUEUED;
      tx[t].executed := true;
    else
      tx[t].st := W_PORT;
      tx[t].executed := false;
      for w : txn_t do
        tx[t].mask[w] := false;
        if w < t then
          if tx[w].kind = WR & !tx[w].err then
            if tx[w].line = l & (tx[w].st = T_DONE | (tx[w].port = p & tx[w].id = i)) then
              tx[t].mask[w] := true;
            end;
          end;
        end;
      end;
    end;
  end;
end;

-- Accept one burst of one line
ruleset p : port_t; i : id_t; l : line_t; k : kind_t do
  rule "accept burst"
    ntx < NTX & (k = WR | RobUsed(p) < NROB)
  ==>
  begin
    Accept(p, i, k, false, l);
  end;
endruleset;

-- Accept one error burst, which has no line
ruleset p : port_t; i : id_t; k : kind_t do
  rule "accept error burst"
    ERRORS & ntx < NTX & (k = WR | RobUsed(p) < NROB)
  ==>
  var l : line_t;
  begin
    undefine l;
    Accept(p, i, k, true, l);
  end;
endruleset;

-- Admit the head line request of a port
ruleset p : port_t; k : kind_t do
  rule "admit"
    HeadPort(p, k) != 0 & CanAdmit(k, p)
  ==>
  begin
    Admit(k, HeadPort(p, k));
  end;
endruleset;

-- Issue from the active copy
ruleset k : kind_t; s : slot_t do
  rule "issue"
    cp[act].q[k][s].tx != 0 & isundefined(cp[act].q[k][s].lk.k) & npipe < PIPE & LimitAllows(k, s)
  ==>
  var t : txn_t;
  begin
    t := cp[act].q[k][s].tx;
    pipe[npipe].kind := k;
    pipe[npipe].tx := t;
    pipe[npipe].c := act;
    pipe[npipe].s := s;
    npipe := npipe + 1;
    for k2 : kind_t do
      for s2 : slot_t do
        if LinkedTo(act, k, s, k2, s2) then
          undefine cp[act].q[k2][s2].lk;
        end;
      end;
    end;
    cp[act].q[k][s].tx := 0;
    undefine cp[act].q[k][s].lk;
    if k = RD then
      tx[t].st := R_ISSUED;
    elsif VARIANT = 1 then
      cp[act].row[s].held := false;
    end;
  end;
endruleset;

-- Execute in the DRAM, in issue order for one line
ruleset j : pipe_t do
  rule "execute"
    j < npipe
    & (forall i : pipe_t do i >= j | tx[pipe[i].tx].line != tx[pipe[j].tx].line end)
    & (pipe[j].kind = WR | nret < RETQ)
  ==>
  var t : txn_t;
  begin
    t := pipe[j].tx;
    if pipe[j].kind = WR then
      if tx[t].executed then
        error "write executed twice";
      end;
      mem[tx[t].line] := cp[pipe[j].c].row[pipe[j].s].val;
      tx[t].executed := true;
      if VARIANT != 1 then
        cp[pipe[j].c].row[pipe[j].s].held := false;
        undefine cp[pipe[j].c].row[pipe[j].s].val;
      end;
    else
      if tx[t].st != R_ISSUED then
        error "DRAM read for a request that was not issued";
      end;
      retq[nret].port := tx[t].port;
      retq[nret].rob := tx[t].rob;
      retq[nret].val := mem[tx[t].line];
      nret := nret + 1;
    end;
    for i : pipe_t do
      if i >= j & i + 1 < npipe then
        pipe[i] := pipe[i + 1];
      end;
    end;
    npipe := npipe - 1;
    undefine pipe[npipe];
  end;
endruleset;

-- Return read data into the reorder buffer
rule "return line"
  nret > 0
==>
var t : val_t;
begin
  t := rob[retq[0].port][retq[0].rob];
  if t = 0 then
    error "read data for a free reorder slot";
  end;
  if tx[t].st != R_ISSUED then
    error "read data for a slot that expects none";
  end;
  tx[t].val := retq[0].val;
  tx[t].st := R_FILLED;
  for i : retq_t do
    if i + 1 < nret then
      retq[i] := retq[i + 1];
    end;
  end;
  nret := nret - 1;
  undefine retq[nret];
end;

-- Send an R burst from the reorder buffer
ruleset p : port_t; r : rob_t do
  rule "R burst"
    rob[p][r] != 0 & tx[rob[p][r]].st = R_FILLED
    & (OldestOutstanding(p, tx[rob[p][r]].id, RD) = rob[p][r] | (VARIANT = 3 & tx[rob[p][r]].err))
  ==>
  var t : txn_t;
  begin
    t := rob[p][r];
    CheckRead(t);
    rob[p][r] := 0;
    tx[t].st := T_DONE;
    undefine tx[t].rob;
    undefine tx[t].val;
    undefine tx[t].mask;
    undefine tx[t].mask0;
  end;
endruleset;

-- Send B once the line is admitted
ruleset t : txn_t do
  rule "B response"
    t <= ntx & tx[t].st = W_QUEUED
    & (OldestOutstanding(tx[t].port, tx[t].id, WR) = t | (VARIANT = 3 & tx[t].err))
  ==>
  begin
    if OldestOutstanding(tx[t].port, tx[t].id, WR) != t then
      error "B out of AXI order for its ID";
    end;
    tx[t].st := T_DONE;
    if !tx[t].err then
      for w : txn_t do
        if tx[t].mask[w] then
          dom[w] := true;
        end;
      end;
      initdead[tx[t].line] := true;
    end;
    undefine tx[t].mask;
  end;
endruleset;

-- Arm a switch, and swap once the active copy is empty
rule "arm switch"
  !armed & nsw < MAXSW
==>
begin
  armed := true;
end;

rule "swap copies"
  armed & ActiveEmpty()
==>
begin
  act := 1 - act;
  armed := false;
  nsw := nsw + 1;
end;

-- Best-effort port runs out of tokens at rate zero
rule "tokens run out"
  LIMIT & !limited
==>
begin
  limited := true;
end;

invariant "every admitted request is held exactly once"
  forall t : txn_t do Occurrences(t) = Expected(t) end;

invariant "shadow copy holds nothing while no switch is armed"
  armed | forall k : kind_t do forall s : slot_t do cp[1 - act].q[k][s].tx = 0 end end;

invariant "a queued write owns its data row"
  forall c : copy_t do forall s : slot_t do
    cp[c].q[WR][s].tx = 0 | (cp[c].row[s].held & cp[c].row[s].val = cp[c].q[WR][s].tx)
  end end;

-- Every request of a port not throttled at rate zero completes and the switch
-- ends. The verifier reports any other state that it cannot leave.
function AllDone() : boolean;
begin
  return !armed & forall t : txn_t do
    t > ntx | tx[t].st = T_DONE | (limited & tx[t].port = LIMITED_PORT)
  end;
end;

rule "all requests done"
  AllDone() & ntx = NTX & nsw = MAXSW
==>
begin
  finished := !finished;
end;

-- Situations each run must reach
cover "requests in both copies"
  MAXSW = 0 | (armed & !ActiveEmpty()
               & exists k : kind_t do exists s : slot_t do cp[1 - act].q[k][s].tx != 0 end end);

cover "a read linked behind a write"
  exists c : copy_t do exists s : slot_t do
    cp[c].q[RD][s].tx != 0 & !isundefined(cp[c].q[RD][s].lk.k) & cp[c].q[RD][s].lk.k = WR
  end end;

cover "a write linked behind a read"
  exists c : copy_t do exists s : slot_t do
    cp[c].q[WR][s].tx != 0 & !isundefined(cp[c].q[WR][s].lk.k) & cp[c].q[WR][s].lk.k = RD
  end end;

cover "a data row held after its write issued"
  exists c : copy_t do exists s : slot_t do
    cp[c].row[s].held & cp[c].q[WR][s].tx = 0
  end end;

cover "an error read waiting behind an older read of its ID"
  !ERRORS | exists t : txn_t do
    t <= ntx & tx[t].kind = RD & tx[t].st = R_FILLED & tx[t].err
    & OldestOutstanding(tx[t].port, tx[t].id, RD) != t
  end;

cover "a held entry with a request linked behind it"
  !LIMIT | (limited & exists k : kind_t do exists s : slot_t do
    cp[act].q[k][s].tx != 0 & HasFollower(act, k, s)
  end end
  & exists k : kind_t do exists s : slot_t do
    cp[act].q[k][s].tx != 0 & tx[cp[act].q[k][s].tx].port = LIMITED_PORT & HasFollower(act, k, s)
  end end);

