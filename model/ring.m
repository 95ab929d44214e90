-- ============================================================================
-- ring.m  Ring request, retry and sequence protocol
-- ============================================================================

const
  NODES           : 2;
  SEQ_MOD         : 4;
  RETRY_LIMIT     : 3;
  LINK_DOWN_LIMIT : 3;

type
  NodeId   : 0..NODES-1;
  LinkId   : 0..NODES;
  Seq      : 0..SEQ_MOD-1;
  Attempt  : 0..RETRY_LIMIT;
  DownCnt  : 0..LINK_DOWN_LIMIT;
  ExecCnt  : 0..2;

  PktKind  : enum { REQ, RSP };
  Status   : enum { ST_OK, ST_NOT_READY };
  MstPhase : enum { M_IDLE, M_WAIT };

  Packet : record
    kind    : PktKind;
    node    : NodeId;
    seq     : Seq;
    retry   : boolean;
    pop     : boolean;
    status  : Status;
    bad     : boolean;
    current : boolean;   -- ghost: response produced by the access in progress
  end;

  Link : record
    full : boolean;
    pkt  : Packet;
  end;

  Node : record
    cache_valid   : boolean;
    cache_seq     : Seq;
    cache_current : boolean;   -- ghost
    rsp_pending   : boolean;
    rsp           : Packet;
  end;

  Master : record
    phase    : MstPhase;
    node     : NodeId;
    pop      : boolean;
    attempts : Attempt;
    executed : ExecCnt;        -- ghost
  end;

var
  link       : array [LinkId] of Link;
  node       : array [NodeId] of Node;
  mst        : Master;
  next_seq   : array [NodeId] of Seq;
  link_fails : array [NodeId] of DownCnt;
  down       : array [NodeId] of boolean;

-- ============================================================================
-- Functions and procedures
-- ============================================================================

function ring_busy() : boolean;
begin
  for l : LinkId do
    if link[l].full then return true; endif;
  endfor;
  for n : NodeId do
    if node[n].rsp_pending then return true; endif;
  endfor;
  return false;
end;

procedure load(l : LinkId; p : Packet);
begin
  assert !link[l].full "packet sent into an occupied link stage";
  link[l].full := true;
  link[l].pkt  := p;
end;

procedure unload(l : LinkId);
begin
  link[l].full := false;
  undefine link[l].pkt;
end;

procedure send_request(retry : boolean);
var p : Packet;
begin
  undefine p;
  p.kind  := REQ;
  p.node  := mst.node;
  p.seq   := next_seq[mst.node];
  p.retry := retry;
  p.pop   := mst.pop;
  p.bad   := false;
  load(0, p);
end;

procedure end_access(advance : boolean);
begin
  if advance then
    next_seq[mst.node] := (next_seq[mst.node] + 1) % SEQ_MOD;
  endif;
  mst.phase := M_IDLE;
  undefine mst.node;
  undefine mst.pop;
  undefine mst.attempts;
  undefine mst.executed;
end;

-- A good request reaches its own node
procedure serve(n : NodeId; p : Packet);
var r : Packet;
begin
  assert mst.phase = M_WAIT & p.node = mst.node & p.seq = next_seq[n]
    "request on the ring that is not the access in progress";
  assert !node[n].rsp_pending "request while a response is pending";

  undefine r;
  r.kind   := RSP;
  r.node   := n;
  r.seq    := p.seq;
  r.bad    := false;
  r.status := ST_OK;

  if p.retry & node[n].cache_valid & node[n].cache_seq = p.seq then
    r.current := node[n].cache_current;
  elsif p.retry & !node[n].cache_valid then
    -- The first attempt may have executed before a reset, so a retry
    -- that finds no cache is refused rather than executed.
    r.status  := ST_NOT_READY;
    r.current := true;
  else
    if p.pop & mst.executed = 1 then
      error "destructive request executed twice";
    endif;
    mst.executed := mst.executed + 1;
    node[n].cache_valid   := true;
    node[n].cache_seq     := p.seq;
    node[n].cache_current := true;
    r.current := true;
  endif;

  node[n].rsp_pending := true;
  node[n].rsp         := r;
end;

-- ============================================================================
-- Start state
-- ============================================================================

procedure core_reset();
begin
  for l : LinkId do
    link[l].full := false;
    undefine link[l].pkt;
  endfor;
  for n : NodeId do
    node[n].cache_valid := false;
    undefine node[n].cache_seq;
    undefine node[n].cache_current;
    node[n].rsp_pending := false;
    undefine node[n].rsp;
    next_seq[n]   := 0;
    link_fails[n] := 0;
    down[n]       := false;
  endfor;
  mst.phase := M_IDLE;
  undefine mst.node;
  undefine mst.pop;
  undefine mst.attempts;
  undefine mst.executed;
end;

startstate "reset"
  core_reset();
end;

-- ============================================================================
-- Master
-- ============================================================================

ruleset n : NodeId; pop : boolean do
  rule "master starts an access"
    mst.phase = M_IDLE
  ==>
  begin
    assert !ring_busy() "ring not empty between accesses";
    for m : NodeId do
      if !isundefined(node[m].cache_current) then
        node[m].cache_current := false;
      endif;
    endfor;
    mst.phase    := M_WAIT;
    mst.node     := n;
    mst.pop      := pop;
    mst.attempts := 0;
    mst.executed := 0;
    if down[n] then
      end_access(false);
    else
      send_request(false);
    endif;
  end;
endruleset;

-- The timer only expires once nothing of this access is left on the ring.
rule "master timeout"
  mst.phase = M_WAIT & !ring_busy()
==>
begin
  if mst.attempts < RETRY_LIMIT then
    mst.attempts := mst.attempts + 1;
    send_request(true);
  else
    assert mst.executed <= 1 "LINK error after more than one execution";
    if link_fails[mst.node] + 1 = LINK_DOWN_LIMIT then
      down[mst.node] := true;
    else
      link_fails[mst.node] := link_fails[mst.node] + 1;
    endif;
    end_access(true);
  endif;
end;

rule "master receives"
  link[NODES].full
==>
var p : Packet;
begin
  p := link[NODES].pkt;
  unload(NODES);
  if !p.bad then
    if p.kind = REQ then
      error "good request came back to the master";
    endif;
    if mst.phase != M_WAIT | p.node != mst.node | p.seq != next_seq[p.node] then
      error "good response that does not match the access in progress";
    endif;
    assert p.current "access completed with the response of another access";
    if p.status = ST_OK then
      assert mst.executed = 1 "OK completion without exactly one execution";
    else
      assert mst.executed <= 1 "NOT_READY completion after two executions";
    endif;
    link_fails[mst.node] := 0;
    end_access(true);
  endif;
end;

-- A node marked down stays down until a reset of the whole core, which also
-- clears every node cache and restarts the sequence numbers.
rule "core reset"
  exists n : NodeId do down[n] endexists
==>
begin
  core_reset();
end;

-- ============================================================================
-- Nodes
-- ============================================================================

ruleset n : NodeId do

  rule "node receives"
    link[n].full
  ==>
  var p : Packet;
  begin
    p := link[n].pkt;
    unload(n);
    if p.bad then
      -- a corrupted header may name any destination
      load(n + 1, p);
    elsif p.kind = REQ & p.node = n then
      serve(n, p);
    else
      load(n + 1, p);
    endif;
  end;

  rule "node drops a corrupted packet"
    link[n].full & link[n].pkt.bad
  ==>
  begin
    unload(n);
  end;

  rule "node sends its response"
    node[n].rsp_pending & !link[n].full & !link[n + 1].full
  ==>
  begin
    load(n + 1, node[n].rsp);
    node[n].rsp_pending := false;
    undefine node[n].rsp;
  end;

  rule "node reset"
    node[n].cache_valid | node[n].rsp_pending
  ==>
  begin
    node[n].cache_valid := false;
    undefine node[n].cache_seq;
    undefine node[n].cache_current;
    node[n].rsp_pending := false;
    undefine node[n].rsp;
  end;

endruleset;

-- ============================================================================
-- Link faults
-- ============================================================================

ruleset l : LinkId do

  rule "packet corrupted"
    link[l].full & !link[l].pkt.bad
  ==>
  begin
    link[l].pkt.bad := true;
  end;

  rule "packet lost"
    link[l].full
  ==>
  begin
    unload(l);
  end;

endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "master waits only on a live node"
  mst.phase = M_WAIT -> !down[mst.node];

liveness "every access ends"
  mst.phase = M_IDLE;

cover "retry answered from the cache"
  link[0].full & !link[0].pkt.bad & link[0].pkt.retry
  & node[link[0].pkt.node].cache_valid
  & node[link[0].pkt.node].cache_seq = link[0].pkt.seq;

cover "retry refused after a node reset"
  exists l : LinkId do
    link[l].full & link[l].pkt.kind = RSP & link[l].pkt.status = ST_NOT_READY
  endexists;

cover "node marked down"
  down[0] & down[1];
