-- Chinon-DMC pick pipeline, cycle model

const
  QD : 2;
  NLINE : 2;
  NBANK : 2;
  WR_HIGH : 2;
  WR_LOW : 0;
  BATCH_MIN : 1;
  BATCH_MAX : 2;
  NARR : 4;
  NMAINT : 1;
  MAXSW : 1;
  -- 0 design, 1 link kept after it is satisfied, 2 admission tag from the
  -- registered bank state, 3 batch ends only at watermarks and lengths,
  -- 4 no staleness rule in stage 2, 5 read linked ahead of a write of the same cycle
  VARIANT : 0;

type
  slot_t : 0..QD-1;
  slot_or_none_t : 0..QD;
  line_t : 0..NLINE-1;
  line_or_none_t : 0..NLINE;
  bank_t : 0..NBANK-1;
  bank_or_none_t : 0..NBANK;
  copy_t : 0..1;
  kind_t : enum { RD, WR };
  ahead_t : 0..2*QD;
  count_t : 0..2*QD;
  batch_t : 0..BATCH_MAX;

  link_r : record
    k : kind_t;
    s : slot_t;
    g : boolean;
  end;

  entry_r : record
    v : boolean;
    g : boolean;
    line : line_t;
    lk : link_r;
    hit : boolean;
    tail : boolean;
    -- Ghost count of older same-line entries of this copy not yet issued
    ahead : ahead_t;
  end;

  cand_r : record
    v : boolean;
    s : slot_t;
    g : boolean;
    hit : boolean;
  end;

  col_r : record
    v : boolean;
    k : kind_t;
    s : slot_t;
    b : bank_t;
  end;

var
  e : array [copy_t] of array [kind_t] of array [slot_t] of entry_r;
  cand : array [bank_t] of array [kind_t] of cand_r;
  prevcol : col_r;
  prevrow_v : boolean;
  prevrow_b : bank_t;
  bank_open : array [bank_t] of boolean;
  spill : boolean;
  dir : kind_t;
  cnt : batch_t;
  mpend : boolean;
  armed : boolean;
  act : copy_t;
  narr : 0..NARR;
  nmaint : 0..NMAINT;
  nsw : 0..MAXSW;
  finished : boolean;

-- Helpers

function BankOf(l : line_t) : bank_t;
begin
  return l;
end;

function Other(k : kind_t) : kind_t;
begin
  if k = RD then
    return WR;
  end;
  return RD;
end;

function Pending(c : copy_t; k : kind_t; s : slot_t) : boolean;
begin
  if !e[c][k][s].v then
    return false;
  end;
  if isundefined(e[c][k][s].lk.k) then
    return false;
  end;
  return e[c][e[c][k][s].lk.k][e[c][k][s].lk.s].v
         & e[c][e[c][k][s].lk.k][e[c][k][s].lk.s].g = e[c][k][s].lk.g;
end;

function Eligible(c : copy_t; k : kind_t; s : slot_t) : boolean;
begin
  return e[c][k][s].v & !Pending(c, k, s);
end;

function EligibleCount(k : kind_t) : count_t;
var n : count_t;
begin
  n := 0;
  for s : slot_t do
    if Eligible(act, k, s) then
      n := n + 1;
    end;
  end;
  return n;
end;

function QueuedCount(k : kind_t) : count_t;
var n : count_t;
begin
  n := 0;
  for s : slot_t do
    if e[act][k][s].v then
      n := n + 1;
    end;
  end;
  return n;
end;

function CopyEmpty(c : copy_t) : boolean;
begin
  return forall k : kind_t do forall s : slot_t do !e[c][k][s].v end end;
end;

function FreeSlot(c : copy_t; k : kind_t) : slot_or_none_t;
begin
  for s : slot_t do
    if !e[c][k][s].v then
      return s;
    end;
  end;
  return QD;
end;

function Stale(b : bank_t; k : kind_t) : boolean;
begin
  if VARIANT = 4 then
    return false;
  end;
  if prevcol.v then
    if prevcol.b = b then
      return true;
    end;
    if cand[b][k].v then
      if prevcol.k = k & prevcol.s = cand[b][k].s then
        return true;
      end;
    end;
  end;
  return prevrow_v & prevrow_b = b;
end;

function ColumnReady(b : bank_t) : boolean;
begin
  return !mpend & cand[b][dir].v & cand[b][dir].hit & !Stale(b, dir) & bank_open[b];
end;

function ActNeeded(b : bank_t) : boolean;
begin
  return (cand[b][RD].v & !cand[b][RD].hit) | (cand[b][WR].v & !cand[b][WR].hit);
end;

function ActReady(b : bank_t; cb : bank_or_none_t) : boolean;
begin
  if mpend | bank_open[b] | !ActNeeded(b) | Stale(b, RD) | Stale(b, WR) then
    return false;
  end;
  if cb = NBANK then
    return true;
  end;
  -- ACT-1 and ACT-2 need two consecutive free phases after the column command
  return cb != b & !spill;
end;

function OtherSameBank(b : bank_t; k : kind_t; s : slot_t) : boolean;
begin
  return exists k2 : kind_t do exists s2 : slot_t do
    e[act][k2][s2].v & BankOf(e[act][k2][s2].line) = b & !(k2 = k & s2 = s)
  end end;
end;

function TailOf(c : copy_t; l : line_t; var tk : kind_t; var ts : slot_t) : boolean;
var found : boolean;
begin
  found := false;
  for k : kind_t do
    for s : slot_t do
      if e[c][k][s].v then
        if e[c][k][s].line = l & e[c][k][s].tail then
          assert !found "two tails for one line";
          found := true;
          tk := k;
          ts := s;
        end;
      end;
    end;
  end;
  return found;
end;

function SameLineCount(c : copy_t; l : line_t) : ahead_t;
var n : ahead_t;
begin
  n := 0;
  for k : kind_t do
    for s : slot_t do
      if e[c][k][s].v then
        if e[c][k][s].line = l then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

-- Allocate one entry, link it behind the tail of its line and tag it
procedure Allocate(c : copy_t; k : kind_t; l : line_t; ahead : ahead_t; tag : boolean);
var s : slot_or_none_t;
    tk : kind_t;
    ts : slot_t;
    found : boolean;
begin
  s := FreeSlot(c, k);
  assert s < QD "allocation without a free slot";
  found := TailOf(c, l, tk, ts);
  e[c][k][s].v := true;
  e[c][k][s].g := !e[c][k][s].g;
  e[c][k][s].line := l;
  e[c][k][s].hit := tag;
  e[c][k][s].ahead := ahead;
  if found then
    e[c][k][s].lk.k := tk;
    e[c][k][s].lk.s := ts;
    e[c][k][s].lk.g := e[c][tk][ts].g;
    e[c][tk][ts].tail := false;
  else
    undefine e[c][k][s].lk;
  end;
  e[c][k][s].tail := true;
end;

procedure Free(c : copy_t; k : kind_t; s : slot_t);
var g : boolean;
begin
  g := e[c][k][s].g;
  undefine e[c][k][s];
  e[c][k][s].v := false;
  e[c][k][s].g := g;
end;

startstate "reset"
begin
  for c : copy_t do
    for k : kind_t do
      for s : slot_t do
        undefine e[c][k][s];
        e[c][k][s].v := false;
        e[c][k][s].g := false;
      end;
    end;
  end;
  for b : bank_t do
    for k : kind_t do
      undefine cand[b][k];
      cand[b][k].v := false;
    end;
    bank_open[b] := false;
  end;
  undefine prevcol;
  prevcol.v := false;
  prevrow_v := false;
  undefine prevrow_b;
  spill := false;
  dir := RD;
  cnt := 0;
  mpend := false;
  armed := false;
  act := 0;
  narr := 0;
  nmaint := 0;
  nsw := 0;
  finished := false;
end;

-- One controller cycle. The parameters are the requests arriving, the
-- switch and maintenance inputs and the global pick among ready candidates.
ruleset ar : line_or_none_t; aw : line_or_none_t; arm : boolean; mrq : boolean;
        cb : bank_or_none_t; rb : bank_or_none_t do
  rule "cycle"
    (cb = NBANK | ColumnReady(cb)) & (rb = NBANK | ActReady(rb, cb))
    & (ar = NLINE | FreeSlot(armed ? 1 - act : act, RD) < QD)
    & (aw = NLINE | FreeSlot(armed ? 1 - act : act, WR) < QD)
    & (narr + (ar = NLINE ? 0 : 1) + (aw = NLINE ? 0 : 1) <= NARR)
    & (!arm | (!armed & nsw < MAXSW))
    & (!mrq | (!mpend & nmaint < NMAINT))
  ==>
  var
    nc : copy_t;
    s : slot_t;
    line : line_t;
    open_next : array [bank_t] of boolean;
    newcand : array [bank_t] of array [kind_t] of cand_r;
    er : count_t;
    ew : count_t;
    spill_next : boolean;
    satisfied : array [kind_t] of array [slot_t] of boolean;
    swap : boolean;
    wahead : ahead_t;
    rahead : ahead_t;
    wtag : boolean;
    rtag : boolean;
  begin
    -- Sample the registered state
    er := EligibleCount(RD);
    ew := EligibleCount(WR);
    swap := armed & CopyEmpty(act);
    for k : kind_t do
      for s2 : slot_t do
        satisfied[k][s2] := e[act][k][s2].v & !Pending(act, k, s2);
        if satisfied[k][s2] then
          satisfied[k][s2] := !isundefined(e[act][k][s2].lk.k);
        end;
      end;
    end;

    -- Stage 1 from the registered queue
    for b : bank_t do
      for k : kind_t do
        undefine newcand[b][k];
        newcand[b][k].v := false;
        for s2 : slot_t do
          if !newcand[b][k].v & Eligible(act, k, s2) then
            if BankOf(e[act][k][s2].line) = b then
              newcand[b][k].v := true;
              newcand[b][k].s := s2;
              newcand[b][k].g := e[act][k][s2].g;
              newcand[b][k].hit := e[act][k][s2].hit;
            end;
          end;
        end;
      end;
    end;

    for b : bank_t do
      open_next[b] := bank_open[b];
    end;
    spill_next := false;

    -- Maintenance command alone in its cycle
    if mpend then
      assert cb = NBANK & rb = NBANK "maintenance shares its cycle";
      mpend := false;
    end;

    -- Check the column candidate and decide auto-precharge
    if cb != NBANK then
      s := cand[cb][dir].s;
      if !e[act][dir][s].v | e[act][dir][s].g != cand[cb][dir].g then
        error "stale candidate no longer queued";
      end;
      if Pending(act, dir, s) then
        error "candidate waits on a link";
      end;
      if BankOf(e[act][dir][s].line) != cb | !e[act][dir][s].hit then
        error "candidate tag does not match its bank";
      end;
      if e[act][dir][s].ahead != 0 then
        error "same-line entries issued out of admission order";
      end;
      line := e[act][dir][s].line;
      if !OtherSameBank(cb, dir, s) then
        open_next[cb] := false;
      end;
    end;

    -- Row command, ACT-2 spilling into the next cycle when on phase 1
    if rb != NBANK then
      if cb != NBANK then
        assert !spill & cb != rb "ACT placed against the column command";
      end;
      if cb != NBANK | spill then
        spill_next := true;
      end;
      open_next[rb] := true;
    end;

    -- Links satisfied this cycle are cleared for good
    if VARIANT != 1 then
      for k : kind_t do
        for s2 : slot_t do
          if satisfied[k][s2] then
            undefine e[act][k][s2].lk;
          end;
        end;
      end;
    end;

    -- Tags of queued entries follow this cycle's commands
    for c : copy_t do
      for k : kind_t do
        for s2 : slot_t do
          if e[c][k][s2].v then
            e[c][k][s2].hit := open_next[BankOf(e[c][k][s2].line)];
          end;
        end;
      end;
    end;

    -- Admission from the registered slots and tails, the write ordered first
    nc := armed ? 1 - act : act;
    if aw != NLINE then
      wahead := SameLineCount(nc, aw);
      wtag := VARIANT = 2 ? bank_open[BankOf(aw)] : open_next[BankOf(aw)];
    end;
    if ar != NLINE then
      rahead := SameLineCount(nc, ar);
      if aw = ar then
        rahead := rahead + 1;
      end;
      rtag := VARIANT = 2 ? bank_open[BankOf(ar)] : open_next[BankOf(ar)];
    end;
    if VARIANT = 5 then
      if ar != NLINE then
        Allocate(nc, RD, ar, rahead, rtag);
      end;
      if aw != NLINE then
        Allocate(nc, WR, aw, wahead, wtag);
      end;
    else
      if aw != NLINE then
        Allocate(nc, WR, aw, wahead, wtag);
      end;
      if ar != NLINE then
        Allocate(nc, RD, ar, rahead, rtag);
      end;
    end;

    -- Issue the column command
    if cb != NBANK then
      for k : kind_t do
        for s2 : slot_t do
          if e[act][k][s2].v then
            if e[act][k][s2].line = line & !(k = dir & s2 = s) then
              e[act][k][s2].ahead := e[act][k][s2].ahead - 1;
            end;
          end;
        end;
      end;
      Free(act, dir, s);
      prevcol.v := true;
      prevcol.k := dir;
      prevcol.s := s;
      prevcol.b := cb;
      if cnt < BATCH_MAX then
        cnt := cnt + 1;
      end;
    else
      undefine prevcol;
      prevcol.v := false;
    end;
    if rb != NBANK then
      prevrow_v := true;
      prevrow_b := rb;
    else
      prevrow_v := false;
      undefine prevrow_b;
    end;

    -- Batch direction from the registered eligible counts
    if VARIANT = 3 then
      if dir = RD & (QueuedCount(WR) >= WR_HIGH | cnt >= BATCH_MAX) then
        dir := WR;
        cnt := 0;
      elsif dir = WR & (QueuedCount(WR) <= WR_LOW | cnt >= BATCH_MAX) then
        dir := RD;
        cnt := 0;
      end;
    else
      if dir = RD & ((ew >= WR_HIGH & cnt >= BATCH_MIN) | (er = 0 & ew > 0) | (cnt >= BATCH_MAX & ew > 0)) then
        dir := WR;
        cnt := 0;
      elsif dir = WR & (ew <= WR_LOW | cnt >= BATCH_MAX) & er > 0 then
        dir := RD;
        cnt := 0;
      end;
    end;

    -- Switch and maintenance inputs
    if swap then
      act := 1 - act;
      armed := false;
    elsif arm then
      armed := true;
      nsw := nsw + 1;
    end;
    if mrq then
      mpend := true;
      nmaint := nmaint + 1;
    end;
    narr := narr + (ar = NLINE ? 0 : 1) + (aw = NLINE ? 0 : 1);

    cand := newcand;
    bank_open := open_next;
    spill := spill_next;
  end;
endruleset;

invariant "tags match the bank state"
  forall c : copy_t do forall k : kind_t do forall s : slot_t do
    !e[c][k][s].v | e[c][k][s].hit = bank_open[BankOf(e[c][k][s].line)]
  end end end;

invariant "one tail for each queued line"
  forall c : copy_t do forall l : line_t do
    (SameLineCount(c, l) = 0)
    | (exists k : kind_t do exists s : slot_t do
         e[c][k][s].v & e[c][k][s].line = l & e[c][k][s].tail end end)
  end end;

invariant "the shadow copy is empty while no switch is armed"
  armed | CopyEmpty(1 - act);

-- Once every request has arrived the queues drain and the switch ends. The
-- verifier reports any other state that cycles cannot change.
rule "all requests done"
  narr = NARR & nmaint = NMAINT & nsw = MAXSW & !armed & CopyEmpty(0) & CopyEmpty(1)
==>
begin
  finished := !finished;
end;

-- Situations the run must reach
cover "requests in both copies"
  armed & !CopyEmpty(act) & !CopyEmpty(1 - act);

cover "a read linked behind a write of its line"
  exists c : copy_t do exists s : slot_t do
    e[c][RD][s].v & !isundefined(e[c][RD][s].lk.k) & e[c][RD][s].lk.k = WR
  end end;

cover "two links waiting in one copy"
  exists c : copy_t do
    (exists s : slot_t do e[c][RD][s].v & !isundefined(e[c][RD][s].lk.k) end)
    & (exists s : slot_t do e[c][WR][s].v & !isundefined(e[c][WR][s].lk.k) end)
  end;

cover "an ACT spilling into the next cycle"
  spill;

cover "a write batch"
  dir = WR;

cover "a maintenance command waiting"
  mpend;
