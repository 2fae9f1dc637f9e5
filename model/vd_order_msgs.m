-- =============================================================================
-- vd_order_msgs.m : soft-rank ordering across ports, IDs and RMW
-- =============================================================================
--
-- Two soft ports share one 64-byte line, cut to two bytes. Each port issues
-- up to two transactions on one AXI ID, so same-ID order, cross-port order,
-- partial writes with RMW, posted writes and withdrawn writes all meet on the
-- same line. The pool keeps same-line accesses in arrival order and frees an
-- entry when its CAS issues. A read CAS takes the DRAM contents in CAS order.

const
  NumPorts   : 2;
  NumTxn     : 2;       -- per port
  NumBytes   : 2;
  PoolDepth  : 3;
  MaxArrival : 4;       -- NumPorts * NumTxn

type
  port_t    : 0..NumPorts-1;
  txn_t     : 0..NumTxn-1;
  byte_t    : 0..NumBytes-1;
  entry_t   : 0..PoolDepth-1;
  arrival_t : 0..MaxArrival;
  tag_t     : 0..MaxArrival;      -- 0: initial contents, else writer arrival
  kind_t    : enum { KindRead, KindWrite, KindPartial };
  resp_t    : enum { RespNone, RespOkay, RespSlvErr };
  phase_t   : enum { TxnIdle, TxnAtPort, TxnInPool, TxnDone, TxnResponded };
  stage_t   : enum { StageWait, StageRmwRead, StageRmwStored };

  txn_rec : record
    phase   : phase_t;
    kind    : kind_t;
    mask    : array [byte_t] of boolean;   -- bytes written
    arrival : arrival_t;
    resp    : resp_t;
    data    : array [byte_t] of tag_t;     -- read result
  end;

  entry_rec : record
    valid   : boolean;
    port    : port_t;
    txn     : txn_t;
    stage   : stage_t;
    old     : array [byte_t] of tag_t;     -- RMW line storage
  end;

var
  txns        : array [port_t] of array [txn_t] of txn_rec;
  pool        : array [entry_t] of entry_rec;
  memory      : array [byte_t] of tag_t;
  next_arrival: arrival_t;
  rmw_busy    : boolean;                   -- an RMW holds the line

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
function older_pending(p : port_t; t : txn_t) : boolean;
begin
  for e : entry_t do
    if pool[e].valid & !(pool[e].port = p & pool[e].txn = t) then
      if txns[pool[e].port][pool[e].txn].arrival < txns[p][t].arrival then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function free_entry() : boolean;
begin
  for e : entry_t do
    if !pool[e].valid then return true; endif;
  endfor;
  return false;
end;

procedure retire(e : entry_t);
begin
  undefine pool[e];
  pool[e].valid := false;
end;

-- -----------------------------------------------------------------------------
-- Port issues a transaction: read, full write or partial write
-- -----------------------------------------------------------------------------
ruleset p : port_t; t : txn_t; k : kind_t; m : byte_t do
  rule "issue"
    txns[p][t].phase = TxnIdle & (t = 0 | txns[p][t-1].phase != TxnIdle)
    & (k = KindPartial | m = 0)
  ==>
  begin
    txns[p][t].phase := TxnAtPort;
    txns[p][t].kind  := k;
    for b : byte_t do
      txns[p][t].mask[b] := (k = KindWrite) | (k = KindPartial & b = m);
      txns[p][t].data[b] := 0;
    endfor;
    txns[p][t].resp := RespNone;
    txns[p][t].arrival := 0;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Pool insertion. Reads and writes of one port leave in their own order, and
-- a read may pass a write still waiting for data.
-- -----------------------------------------------------------------------------
ruleset p : port_t; t : txn_t do
  rule "insert"
    txns[p][t].phase = TxnAtPort & free_entry()
    & !exists u : txn_t do
         u < t & txns[p][u].phase = TxnAtPort
         & ((txns[p][u].kind = KindRead) = (txns[p][t].kind = KindRead))
       endexists
  ==>
  var placed : boolean;
  begin
    next_arrival := next_arrival + 1;
    txns[p][t].arrival := next_arrival;
    txns[p][t].phase := TxnInPool;
    placed := false;
    for e : entry_t do
      if !placed & !pool[e].valid then
        pool[e].valid := true;
        pool[e].port  := p;
        pool[e].txn   := t;
        pool[e].stage := StageWait;
        undefine pool[e].old;
        placed := true;
      endif;
    endfor;
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- CAS issue of an eligible entry
-- -----------------------------------------------------------------------------
ruleset e : entry_t do
  rule "read cas"
    pool[e].valid & pool[e].stage = StageWait
    & txns[pool[e].port][pool[e].txn].kind = KindRead
    & !older_pending(pool[e].port, pool[e].txn)
  ==>
  var p : port_t; t : txn_t;
  begin
    p := pool[e].port;
    t := pool[e].txn;
    -- Every older write is in memory and no younger one is
    for b : byte_t do
      assert memory[b] <= txns[p][t].arrival "read sees a younger write";
      txns[p][t].data[b] := memory[b];
    endfor;
    txns[p][t].resp  := RespOkay;
    txns[p][t].phase := TxnDone;
    retire(e);
  end;

  rule "write cas"
    pool[e].valid & pool[e].stage = StageWait
    & txns[pool[e].port][pool[e].txn].kind = KindWrite
    & !older_pending(pool[e].port, pool[e].txn)
  ==>
  var p : port_t; t : txn_t;
  begin
    p := pool[e].port;
    t := pool[e].txn;
    for b : byte_t do
      memory[b] := txns[p][t].arrival;
    endfor;
    txns[p][t].resp  := RespOkay;
    txns[p][t].phase := TxnDone;
    retire(e);
  end;

  rule "rmw read cas"
    pool[e].valid & pool[e].stage = StageWait
    & txns[pool[e].port][pool[e].txn].kind = KindPartial
    & !older_pending(pool[e].port, pool[e].txn)
  ==>
  begin
    assert !rmw_busy "two RMW sequences on one line";
    rmw_busy := true;
    pool[e].stage := StageRmwRead;
    for b : byte_t do
      pool[e].old[b] := memory[b];
    endfor;
  end;

  rule "rmw read good"
    pool[e].valid & pool[e].stage = StageRmwRead
  ==>
  begin
    pool[e].stage := StageRmwStored;
  end;

  rule "rmw read uncorrectable"
    pool[e].valid & pool[e].stage = StageRmwRead
  ==>
  var p : port_t; t : txn_t;
  begin
    p := pool[e].port;
    t := pool[e].txn;
    txns[p][t].resp  := RespSlvErr;
    txns[p][t].phase := TxnDone;
    rmw_busy := false;
    retire(e);
  end;

  rule "rmw write cas"
    pool[e].valid & pool[e].stage = StageRmwStored
  ==>
  var p : port_t; t : txn_t;
  begin
    p := pool[e].port;
    t := pool[e].txn;
    for b : byte_t do
      assert memory[b] = pool[e].old[b] "line changed inside an RMW";
      if txns[p][t].mask[b] then
        memory[b] := txns[p][t].arrival;
      endif;
    endfor;
    txns[p][t].resp  := RespOkay;
    txns[p][t].phase := TxnDone;
    rmw_busy := false;
    retire(e);
  end;
endruleset;

-- -----------------------------------------------------------------------------
-- Responses leave each port in per-ID order
-- -----------------------------------------------------------------------------
ruleset p : port_t; t : txn_t do
  rule "respond"
    txns[p][t].phase = TxnDone
    & (t = 0 | txns[p][t-1].phase = TxnResponded)
  ==>
  begin
    assert txns[p][t].resp != RespNone "response without a code";
    txns[p][t].phase := TxnResponded;
  end;
endruleset;

-- Every transaction answered: the run is over, which is no deadlock
rule "finished"
  forall p : port_t do forall t : txn_t do txns[p][t].phase = TxnResponded endforall endforall
==>
begin
end;

-- -----------------------------------------------------------------------------
-- Start and properties
-- -----------------------------------------------------------------------------
startstate
begin
  for p : port_t do
    for t : txn_t do
      undefine txns[p][t];
      txns[p][t].phase := TxnIdle;
    endfor;
  endfor;
  for e : entry_t do
    undefine pool[e];
    pool[e].valid := false;
  endfor;
  for b : byte_t do
    memory[b] := 0;
  endfor;
  next_arrival := 0;
  rmw_busy := false;
end;

-- A read returns, byte by byte, the last write that arrived before it and
-- was not withdrawn
invariant "read data in arrival order"
  forall p : port_t do forall t : txn_t do forall b : byte_t do
    (txns[p][t].phase = TxnResponded & txns[p][t].kind = KindRead)
    ->
    (txns[p][t].data[b] = 0
     | (exists q : port_t do exists u : txn_t do
          txns[q][u].phase != TxnIdle
          & txns[q][u].arrival = txns[p][t].data[b]
          & txns[q][u].mask[b] & txns[q][u].resp = RespOkay
          & txns[q][u].kind != KindRead
        endexists endexists))
    &
    !(exists q : port_t do exists u : txn_t do
        txns[q][u].phase != TxnIdle
        & txns[q][u].kind != KindRead & txns[q][u].mask[b]
        & txns[q][u].resp = RespOkay & (txns[q][u].phase = TxnDone | txns[q][u].phase = TxnResponded)
        & txns[q][u].arrival < txns[p][t].arrival
        & txns[q][u].arrival > txns[p][t].data[b]
      endexists endexists)
  endforall endforall endforall;

-- A withdrawn write leaves no trace in memory
invariant "withdrawn write invisible"
  forall p : port_t do forall t : txn_t do forall b : byte_t do
    (txns[p][t].phase != TxnIdle & txns[p][t].resp = RespSlvErr)
    -> (memory[b] != txns[p][t].arrival | txns[p][t].arrival = 0)
  endforall endforall endforall;

-- Same-ID responses in issue order
invariant "per-ID order"
  forall p : port_t do forall t : txn_t do
    (t > 0 & txns[p][t].phase = TxnResponded) -> txns[p][t-1].phase = TxnResponded
  endforall endforall;
