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
  -- 4 no staleness rule for the cycle after an issue, 5 read linked ahead of a
  -- write of the same cycle, 6 issue register left out of the staleness rule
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
  phase_t : 0..1;
  ver_t : 0..NARR;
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
    -- Ghost write version, written by a write and expected by a read
    ver : ver_t;
    -- Ghost mark of an entry that has been picked
    picked : boolean;
  end;

  cand_r : record
    v : boolean;
    s : slot_t;
    g : boolean;
    hit : boolean;
  end;

  -- Column command held in the issue register or issued the cycle before
  col_r : record
    v : boolean;
    k : kind_t;
    c : copy_t;
    s : slot_t;
    g : boolean;
    b : bank_t;
    line : line_t;
    ap : boolean;
    ph : phase_t;
  end;

  -- Row or maintenance command, with its first phase
  row_r : record
    v : boolean;
    b : bank_t;
    ph : phase_t;
  end;

var
  e : array [copy_t] of array [kind_t] of array [slot_t] of entry_r;
  cand : array [bank_t] of array [kind_t] of cand_r;
  icol : col_r;
  irow : row_r;
  imnt : row_r;
  prevcol : col_r;
  prevrow : row_r;
  bank_open : array [bank_t] of boolean;
  lastw : array [line_t] of ver_t;
  mem : array [line_t] of ver_t;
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

-- ACT-2 of the held row command takes phase 0 of the cycle being picked
function Spill() : boolean;
begin
  if irow.v then
    return irow.ph = 1;
  end;
  return false;
end;

-- Entry and bank of a column command, and bank of a row command
function Blocks(b : bank_t; k : kind_t; x : col_r; r : row_r) : boolean;
begin
  if x.v then
    if x.b = b then
      return true;
    end;
    if cand[b][k].v then
      if x.k = k & x.s = cand[b][k].s then
        return true;
      end;
    end;
  end;
  if r.v then
    if r.b = b then
      return true;
    end;
  end;
  return false;
end;

-- Stage-1 results miss the retirement of the commands in the issue register
-- and of those issued the cycle before, so the pick skips their entries and banks
function Stale(b : bank_t; k : kind_t) : boolean;
var none : col_r;
begin
  undefine none;
  none.v := false;
  if VARIANT = 6 then
    if Blocks(b, k, none, irow) then
      return true;
    end;
  elsif Blocks(b, k, icol, irow) then
    return true;
  end;
  if VARIANT = 4 then
    return false;
  end;
  return Blocks(b, k, prevcol, prevrow);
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
  return cb != b & !Spill();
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
procedure Allocate(c : copy_t; k : kind_t; l : line_t; ahead : ahead_t; tag : boolean;
                   ver : ver_t);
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
  e[c][k][s].ver := ver;
  e[c][k][s].picked := false;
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

-- Take one phase of the DFI cycle
procedure Occupy(var busy : array [phase_t] of boolean; p : phase_t);
begin
  if busy[p] then
    error "two commands on one phase";
  end;
  busy[p] := true;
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
  for l : line_t do
    lastw[l] := 0;
    mem[l] := 0;
  end;
  undefine icol;
  icol.v := false;
  undefine irow;
  irow.v := false;
  undefine imnt;
  imnt.v := false;
  undefine prevcol;
  prevcol.v := false;
  undefine prevrow;
  prevrow.v := false;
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
-- The pick goes into the issue register, and every consumer acts in this
-- cycle on the commands the register already holds.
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
    open_next : array [bank_t] of boolean;
    newcand : array [bank_t] of array [kind_t] of cand_r;
    newcol : col_r;
    newrow : row_r;
    newmnt : row_r;
    busy : array [phase_t] of boolean;
    er : count_t;
    ew : count_t;
    satisfied : array [kind_t] of array [slot_t] of boolean;
    swap : boolean;
    wahead : ahead_t;
    rahead : ahead_t;
    wtag : boolean;
    rtag : boolean;
    wver : ver_t;
    rver : ver_t;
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

    -- Check the picked column candidate and decide auto-precharge
    undefine newcol;
    newcol.v := false;
    if cb != NBANK then
      s := cand[cb][dir].s;
      if !e[act][dir][s].v | e[act][dir][s].g != cand[cb][dir].g then
        error "stale candidate no longer queued";
      end;
      if e[act][dir][s].picked then
        error "duplicate issue";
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
      e[act][dir][s].picked := true;
      newcol.v := true;
      newcol.k := dir;
      newcol.c := act;
      newcol.s := s;
      newcol.g := e[act][dir][s].g;
      newcol.b := cb;
      newcol.line := e[act][dir][s].line;
      newcol.ap := !OtherSameBank(cb, dir, s);
      newcol.ph := Spill() ? 1 : 0;
      if cnt < BATCH_MAX then
        cnt := cnt + 1;
      end;
    end;

    -- Row command on two consecutive free phases, ACT-2 spilling on phase 1
    undefine newrow;
    newrow.v := false;
    if rb != NBANK then
      if cb != NBANK then
        assert !Spill() & cb != rb "ACT placed against the column command";
      end;
      newrow.v := true;
      newrow.b := rb;
      newrow.ph := (cb = NBANK & !Spill()) ? 0 : 1;
    end;

    -- Maintenance command alone in its pick
    undefine newmnt;
    newmnt.v := false;
    if mpend then
      assert cb = NBANK & rb = NBANK "maintenance shares its cycle";
      newmnt.v := true;
      newmnt.ph := Spill() ? 1 : 0;
      mpend := false;
    end;

    -- Place the held commands on the DFI phases
    busy[0] := false;
    busy[1] := false;
    if prevrow.v then
      if prevrow.ph = 1 then
        busy[0] := true;
      end;
    end;
    if icol.v then
      Occupy(busy, icol.ph);
    end;
    if irow.v then
      Occupy(busy, irow.ph);
      if irow.ph = 0 then
        Occupy(busy, 1);
      end;
    end;
    if imnt.v then
      Occupy(busy, imnt.ph);
    end;

    -- Execute the held column command on the entry it names
    for b : bank_t do
      open_next[b] := bank_open[b];
    end;
    if icol.v then
      if icol.c != act then
        error "issued entry of a copy that is not active";
      end;
      if !e[icol.c][icol.k][icol.s].v | e[icol.c][icol.k][icol.s].g != icol.g
         | e[icol.c][icol.k][icol.s].line != icol.line then
        error "issued command reads another entry's address";
      end;
      if !bank_open[icol.b] then
        error "column command to a closed bank";
      end;
      if icol.k = WR then
        mem[icol.line] := e[icol.c][icol.k][icol.s].ver;
      elsif mem[icol.line] != e[icol.c][icol.k][icol.s].ver then
        error "read returned data of another write";
      end;
      if icol.ap then
        open_next[icol.b] := false;
      end;
    end;

    -- Execute the held ACT
    if irow.v then
      if bank_open[irow.b] then
        error "ACT to an open bank";
      end;
      open_next[irow.b] := true;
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
      wver := lastw[aw] + 1;
    end;
    if ar != NLINE then
      rahead := SameLineCount(nc, ar);
      rver := lastw[ar];
      if aw = ar then
        rahead := rahead + 1;
        rver := wver;
      end;
      rtag := VARIANT = 2 ? bank_open[BankOf(ar)] : open_next[BankOf(ar)];
    end;
    if aw != NLINE then
      lastw[aw] := wver;
    end;
    if VARIANT = 5 then
      if ar != NLINE then
        Allocate(nc, RD, ar, rahead, rtag, rver);
      end;
      if aw != NLINE then
        Allocate(nc, WR, aw, wahead, wtag, wver);
      end;
    else
      if aw != NLINE then
        Allocate(nc, WR, aw, wahead, wtag, wver);
      end;
      if ar != NLINE then
        Allocate(nc, RD, ar, rahead, rtag, rver);
      end;
    end;

    -- Retire the issued entry
    if icol.v then
      for k : kind_t do
        for s2 : slot_t do
          if e[icol.c][k][s2].v then
            if e[icol.c][k][s2].line = icol.line & !(k = icol.k & s2 = icol.s) then
              e[icol.c][k][s2].ahead := e[icol.c][k][s2].ahead - 1;
            end;
          end;
        end;
      end;
      Free(icol.c, icol.k, icol.s);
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

    -- Advance the pipeline, keeping of the issued commands what the staleness
    -- rule and the phase placement read
    prevcol := icol;
    if prevcol.v then
      undefine prevcol.c;
      undefine prevcol.g;
      undefine prevcol.line;
      undefine prevcol.ap;
      undefine prevcol.ph;
    end;
    prevrow := irow;
    icol := newcol;
    irow := newrow;
    imnt := newmnt;
    cand := newcand;
    bank_open := open_next;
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
  & !icol.v & !irow.v & !imnt.v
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
  Spill();

cover "column commands picked in consecutive cycles"
  icol.v & prevcol.v;

cover "a request linked to the entry in the issue register"
  icol.v & exists k : kind_t do exists s : slot_t do
    e[icol.c][k][s].v & !isundefined(e[icol.c][k][s].lk.k)
    & e[icol.c][k][s].lk.k = icol.k & e[icol.c][k][s].lk.s = icol.s
    & e[icol.c][k][s].lk.g = icol.g
  end end;

cover "a read executed after a write of its line"
  exists l : line_t do mem[l] != 0 end;

cover "a write batch"
  dir = WR;

cover "a maintenance command waiting"
  mpend;
