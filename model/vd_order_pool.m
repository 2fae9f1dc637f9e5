-- =============================================================================
-- vd_order_pool.m : soft pool pipeline, one rule firing per cycle
-- =============================================================================
--
-- Each firing of "cycle" is one controller cycle. Inside it, in order: the
-- registered candidates of the previous cycle are filtered (an entry that
-- issued in the previous cycle is dropped), at most one CAS issues, the RMW
-- read of the previous cycle returns, a new line may be inserted with its
-- dependency vector, and two new candidates are registered from the pool as it
-- stood at the start of the cycle. The scheduler's choice of candidates is
-- left free; only eligibility is fixed. An age matrix, kept apart from the
-- dependency vectors, checks the order.
--
-- Eligibility covers one rank with its write drain, the read and write holds,
-- the pass count and the age block. The design registers the holds a cycle
-- late; here they follow the pool at the start of the cycle, which changes
-- no stable state and so no deadlock.

const
  PoolDepth : 3;
  NumLines  : 2;
  AgeLimit  : 2;
  WrHigh    : 2;
  WrLow     : 0;

type
  entry_t : 0..PoolDepth-1;
  slot_t  : 0..PoolDepth;          -- PoolDepth: no candidate
  line_t  : 0..NumLines-1;
  pass_t  : 0..AgeLimit;
  kind_t  : enum { KindRead, KindWrite, KindPartial };
  stage_t : enum { StageWait, StageRmwRead, StageRmwStored };
  ins_t   : enum { InsNone, InsRead, InsWrite, InsPartial };

  entry_rec : record
    valid : boolean;
    line  : line_t;
    kind  : kind_t;
    stage : stage_t;
    dep   : array [entry_t] of boolean;
    left  : pass_t;                       -- passes left before aging
  end;

var
  pool        : array [entry_t] of entry_rec;
  cand        : array [0..1] of slot_t;
  issued_last : slot_t;
  rmw_return  : slot_t;                     -- RMW read whose data returns now
  drain       : boolean;
  offer       : array [entry_t] of boolean;   -- eligible(), kept to speed up the guard
  older       : array [entry_t] of array [entry_t] of boolean;   -- [o][e]: o older
  locked_by   : array [line_t] of slot_t;                        -- ghost

-- -----------------------------------------------------------------------------
-- Eligibility as the design computes it
-- -----------------------------------------------------------------------------
function order_free(e : entry_t) : boolean;
begin
  for o : entry_t do
    if pool[e].dep[o] then return false; endif;
  endfor;
  return true;
end;

function aged(e : entry_t) : boolean;
begin
  return pool[e].valid & pool[e].stage = StageWait & pool[e].left = 0;
end;

function startable(e : entry_t) : boolean;
begin
  if !pool[e].valid then return false; endif;
  if pool[e].stage = StageRmwRead then return false; endif;
  if pool[e].stage = StageWait then return order_free(e); endif;
  return true;
end;

-- Only lines that could take their CAS if not held count as waiting
function waiting(write : boolean) : boolean;
begin
  for e : entry_t do
    if pool[e].valid & pool[e].stage = StageWait & order_free(e)
       & (pool[e].kind != KindRead) = write then
      return true;
    endif;
  endfor;
  return false;
end;

function held(e : entry_t) : boolean;
begin
  if aged(e) | pool[e].stage = StageRmwStored then return false; endif;
  if pool[e].kind = KindRead then
    return drain & waiting(true);
  else
    return !drain & waiting(false);
  endif;
end;

-- An aged line that cannot go on stops every younger line
function blocked(e : entry_t) : boolean;
begin
  for o : entry_t do
    if older[o][e] & aged(o) & !startable(o) then return true; endif;
  endfor;
  return false;
end;

function eligible(e : entry_t) : boolean;
begin
  return startable(e) & !held(e) & !blocked(e);
end;

procedure update_offer();
begin
  for e : entry_t do
    offer[e] := eligible(e);
  endfor;
end;

function write_count() : 0..PoolDepth;
var n : 0..PoolDepth;
begin
  n := 0;
  for e : entry_t do
    if pool[e].valid & pool[e].kind != KindRead then n := n + 1; endif;
  endfor;
  return n;
end;

procedure free(e : entry_t);
begin
  for o : entry_t do
    pool[o].dep[e] := false;
    older[o][e] := false;
    older[e][o] := false;
  endfor;
  undefine pool[e];
  pool[e].valid := false;
  for o : entry_t do
    pool[e].dep[o] := false;
  endfor;
end;

-- Ghost order check at every CAS
procedure check_issue(e : entry_t);
begin
  for o : entry_t do
    if o != e & pool[o].valid & pool[o].line = pool[e].line then
      assert !older[o][e] | pool[e].stage = StageRmwStored
        "CAS overtakes an older access to its line";
    endif;
  endfor;
  assert locked_by[pool[e].line] = PoolDepth | locked_by[pool[e].line] = e
    "access inside another entry's RMW";
end;

-- -----------------------------------------------------------------------------
-- One controller cycle
-- -----------------------------------------------------------------------------
ruleset go : boolean; pick : 0..1; ue : boolean; ins : ins_t; ln : line_t;
        c0 : slot_t; c1 : slot_t do
  rule "cycle"
    -- new candidates: eligible at the start of the cycle, distinct, ordered
    (c0 = PoolDepth | offer[c0]) & (c1 = PoolDepth | offer[c1])
    & (go | pick = 0) & (ins != InsNone | ln = 0)
    & (c1 = PoolDepth | (c0 != PoolDepth & c0 != c1))
    & (ue = false | rmw_return != PoolDepth)
  ==>
  var chosen : slot_t;
      placed : boolean;
      start  : array [entry_t] of boolean;
      fresh  : slot_t;
  begin
    -- Entries valid at the start of the cycle
    for e : entry_t do
      start[e] := pool[e].valid;
    endfor;

    -- Candidate filter and issue
    chosen := PoolDepth;
    if go then
      if cand[pick] != PoolDepth & cand[pick] != issued_last then
        chosen := cand[pick];
      endif;
    endif;

    issued_last := chosen;
    if chosen != PoolDepth then
      assert pool[chosen].valid "candidate names a free entry";
      check_issue(chosen);

      -- Older lines waiting for their first CAS are passed
      for o : entry_t do
        if older[o][chosen] & pool[o].stage = StageWait & pool[o].left != 0 then
          pool[o].left := pool[o].left - 1;
        endif;
      endfor;

      if pool[chosen].kind = KindPartial & pool[chosen].stage = StageWait then
        pool[chosen].stage := StageRmwRead;
        locked_by[pool[chosen].line] := chosen;
      elsif pool[chosen].kind = KindPartial then
        assert pool[chosen].stage = StageRmwStored "RMW write before its data";
        locked_by[pool[chosen].line] := PoolDepth;
        free(chosen);
      else
        free(chosen);
      endif;
    endif;

    -- RMW read data of the previous cycle
    if rmw_return != PoolDepth then
      if ue then
        locked_by[pool[rmw_return].line] := PoolDepth;
        free(rmw_return);
      else
        pool[rmw_return].stage := StageRmwStored;
      endif;
    endif;
    rmw_return := PoolDepth;
    if chosen != PoolDepth then
      if pool[chosen].valid & pool[chosen].stage = StageRmwRead then
        rmw_return := chosen;
      endif;
    endif;

    -- Insertion into the first free entry
    fresh := PoolDepth;
    if ins != InsNone then
      placed := false;
      for e : entry_t do
        if !placed & !pool[e].valid then
          placed := true;
          fresh := e;
          pool[e].valid := true;
          pool[e].line  := ln;
          pool[e].stage := StageWait;
          pool[e].left  := AgeLimit;
          switch ins
            case InsRead:    pool[e].kind := KindRead;
            case InsWrite:   pool[e].kind := KindWrite;
            case InsPartial: pool[e].kind := KindPartial;
          endswitch;
          for o : entry_t do
            pool[e].dep[o] := o != e & pool[o].valid & pool[o].line = ln;
            older[o][e] := o != e & pool[o].valid;
            older[e][o] := false;
          endfor;
        endif;
      endfor;
    endif;

    -- Drain between the watermarks
    if drain then
      drain := write_count() > WrLow;
    else
      drain := write_count() >= WrHigh;
    endif;

    -- Candidates computed from the start-of-cycle pool. A slot that was free
    -- at the start cannot be named even if this cycle filled it.
    if c0 != PoolDepth then assert start[c0] "candidate from a free slot"; endif;
    cand[0] := c0;
    cand[1] := c1;
    update_offer();
  end;
endruleset;

startstate
begin
  for e : entry_t do
    undefine pool[e];
    pool[e].valid := false;
    for o : entry_t do
      pool[e].dep[o] := false;
      older[e][o] := false;
    endfor;
  endfor;
  cand[0] := PoolDepth;
  cand[1] := PoolDepth;
  issued_last := PoolDepth;
  rmw_return := PoolDepth;
  drain := false;
  for l : line_t do
    locked_by[l] := PoolDepth;
  endfor;
  update_offer();
end;

-- Some line can always be offered, or an RMW read is on its way back
invariant "pool makes progress"
  (forall e : entry_t do !pool[e].valid endforall)
  | rmw_return != PoolDepth
  | (exists e : entry_t do eligible(e) endexists);

invariant "dependency only on same-line older entries"
  forall e : entry_t do forall o : entry_t do
    (pool[e].valid & pool[e].dep[o]) -> (pool[o].valid & pool[o].line = pool[e].line & older[o][e])
  endforall endforall;
