-- ============================================================================
-- sideband.m  Hub to controller admission and result channel
-- ============================================================================

const
  CTRLS       : 2;
  COLLARS     : 2;                    -- per controller
  FIFO_DEPTH  : 2;
  BUDGET      : 1;

type
  CtrlId     : 0..CTRLS-1;
  LocalId    : 0..COLLARS-1;
  CollarId   : 0..CTRLS*COLLARS-1;
  CollarNext : 0..COLLARS;
  Weight     : 0..2;
  WeightSum  : 0..BUDGET;
  FifoCount  : 0..FIFO_DEPTH;
  FifoSlot   : 0..FIFO_DEPTH-1;
  QueueCount : 0..CTRLS;
  QueueSlot  : 0..CTRLS-1;

  DownKind : enum { SB_START, SB_ABORT, SB_GRANT, SB_DENY,
                    SB_PAUSE, SB_RESUME, SB_ABORT_COLLAR };
  UpKind   : enum { SB_ADMIT, SB_RESULT, SB_DONE };
  Reason   : enum { ERR_BUDGET, ERR_QUIESCE_TIMEOUT, ERR_ABORTED };
  -- FAIL travels exactly like PASS, so it is left out
  Verdict  : enum { VERDICT_PASS, VERDICT_ABORTED };

  DownMsg : record
    kind   : DownKind;
    collar : LocalId;
    reason : Reason;
  end;

  UpMsg : record
    kind    : UpKind;
    collar  : LocalId;
    verdict : Verdict;
  end;

  DownFifo : record
    count : FifoCount;
    slot  : array [FifoSlot] of DownMsg;
  end;

  UpFifo : record
    count : FifoCount;
    slot  : array [FifoSlot] of UpMsg;
  end;

  -- hub view of one collar
  HubCollar : enum { H_IDLE, H_QUEUED, H_QUIESCE, H_GRANT_OWED, H_GRANTED,
                     H_ABORT_OWED, H_ABORT_SENT, H_DENY_OWED };
  HubRun    : enum { R_IDLE, R_START_OWED, R_RUNNING };
  HubAbort  : enum { A_NONE, A_OWED, A_SENT };

  -- controller view of its current collar
  CtrlPhase  : enum { K_IDLE, K_RUN };
  CtrlCollar : enum { K_NONE, K_ADMIT_SENT, K_TESTING, K_PAUSED,
                      K_RESULT_OWED };

  Collar : record
    state      : HubCollar;
    told_pause : boolean;
    reason     : Reason;
    quiesce    : boolean;
    ack        : boolean;
    admit_open : boolean;   -- ghost: admission not yet answered
    grant_open : boolean;   -- ghost: grant not yet closed by a result
  end;

  Hub : record
    run       : array [CtrlId] of HubRun;
    abort     : array [CtrlId] of HubAbort;
    may_abort : boolean;    -- ghost: runs without abort must end too
  end;

  Ctrl : record
    phase   : CtrlPhase;
    aborted : boolean;
    next    : CollarNext;
    state   : CtrlCollar;
    verdict : Verdict;
  end;

var
  down       : array [CtrlId] of DownFifo;
  up         : array [CtrlId] of UpFifo;
  collar     : array [CollarId] of Collar;
  hub        : Hub;
  queue      : array [QueueSlot] of CollarId;
  queued     : QueueCount;
  weight_sum : WeightSum;
  ctrl       : array [CtrlId] of Ctrl;

-- ============================================================================
-- Functions and procedures
-- ============================================================================

function weight(c : CollarId) : Weight;
begin
  -- the last collar is heavier than the budget
  if c = CTRLS*COLLARS-1 then return 2; endif;
  return 1;
end;

function global(k : CtrlId; i : LocalId) : CollarId;
begin
  return k*COLLARS + i;
end;

function holds_weight(c : CollarId) : boolean;
begin
  switch collar[c].state
    case H_QUIESCE, H_GRANT_OWED, H_GRANTED, H_ABORT_OWED, H_ABORT_SENT:
      return true;
    else
      return false;
  endswitch;
end;

function held_weight() : 0..CTRLS*COLLARS*2;
var total : 0..CTRLS*COLLARS*2;
begin
  total := 0;
  for c : CollarId do
    if holds_weight(c) then total := total + weight(c); endif;
  endfor;
  return total;
end;

procedure push_down(k : CtrlId; kind : DownKind; i : LocalId; r : Reason);
var m : DownMsg;
begin
  assert down[k].count < FIFO_DEPTH "hub sent into a full channel";
  undefine m;
  m.kind := kind;
  if kind != SB_START & kind != SB_ABORT then m.collar := i; endif;
  if kind = SB_DENY | kind = SB_ABORT_COLLAR then m.reason := r; endif;
  down[k].slot[down[k].count] := m;
  down[k].count := down[k].count + 1;
end;

procedure pop_down(k : CtrlId);
begin
  for s : FifoSlot do
    if s + 1 < down[k].count then
      down[k].slot[s] := down[k].slot[s + 1];
    endif;
  endfor;
  down[k].count := down[k].count - 1;
  undefine down[k].slot[down[k].count];
end;

procedure push_up(k : CtrlId; kind : UpKind; i : LocalId; v : Verdict);
var m : UpMsg;
begin
  assert up[k].count < FIFO_DEPTH "controller sent into a full channel";
  undefine m;
  m.kind := kind;
  if kind != SB_DONE then m.collar := i; endif;
  if kind = SB_RESULT then m.verdict := v; endif;
  up[k].slot[up[k].count] := m;
  up[k].count := up[k].count + 1;
end;

procedure pop_up(k : CtrlId);
begin
  for s : FifoSlot do
    if s + 1 < up[k].count then
      up[k].slot[s] := up[k].slot[s + 1];
    endif;
  endfor;
  up[k].count := up[k].count - 1;
  undefine up[k].slot[up[k].count];
end;

-- Weight and quiesce are released here and nowhere else
procedure release(c : CollarId);
begin
  assert holds_weight(c) "release of a collar that holds nothing";
  weight_sum := weight_sum - weight(c);
  collar[c].quiesce := false;
end;

procedure deny(c : CollarId; r : Reason);
begin
  collar[c].state  := H_DENY_OWED;
  collar[c].reason := r;
end;

procedure dequeue(c : CollarId);
var j : QueueCount;
begin
  j := 0;
  for s : QueueSlot do
    if s < queued & queue[s] != c then
      queue[j] := queue[s];
      j := j + 1;
    endif;
  endfor;
  assert j + 1 = queued "collar missing from the admission queue";
  queued := j;
  undefine queue[queued];
end;

procedure ctrl_next(k : CtrlId);
begin
  ctrl[k].state := K_NONE;
  ctrl[k].next  := ctrl[k].next + 1;
  undefine ctrl[k].verdict;
end;

procedure ctrl_result(k : CtrlId; v : Verdict);
begin
  ctrl[k].state   := K_RESULT_OWED;
  ctrl[k].verdict := v;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "reset"
  for k : CtrlId do
    down[k].count := 0;
    undefine down[k].slot;
    up[k].count := 0;
    undefine up[k].slot;
    hub.run[k]   := R_IDLE;
    hub.abort[k] := A_NONE;
    ctrl[k].phase := K_IDLE;
    undefine ctrl[k].aborted;
    undefine ctrl[k].next;
    undefine ctrl[k].state;
    undefine ctrl[k].verdict;
  endfor;
  for c : CollarId do
    collar[c].state := H_IDLE;
    undefine collar[c].told_pause;
    undefine collar[c].reason;
    collar[c].quiesce    := false;
    collar[c].ack        := false;
    collar[c].admit_open := false;
    collar[c].grant_open := false;
  endfor;
  hub.may_abort := false;
  undefine queue;
  queued     := 0;
  weight_sum := 0;
end;

-- ============================================================================
-- Hub
-- ============================================================================

ruleset may_abort : boolean do
rule "hub starts a run"
  forall k : CtrlId do hub.run[k] = R_IDLE endforall
==>
begin
  hub.may_abort := may_abort;
  for k : CtrlId do
    hub.run[k] := R_START_OWED;
  endfor;
end;
endruleset;

rule "hub aborts the run"
  hub.may_abort
  & exists k : CtrlId do hub.run[k] != R_IDLE endexists
  & forall k : CtrlId do hub.abort[k] = A_NONE endforall
==>
begin
  for k : CtrlId do
    if hub.run[k] != R_IDLE then
      hub.abort[k] := A_OWED;
      for i : LocalId do
        switch collar[global(k, i)].state
          case H_QUEUED:
            dequeue(global(k, i));
            deny(global(k, i), ERR_ABORTED);
          case H_QUIESCE, H_GRANT_OWED:
            release(global(k, i));
            deny(global(k, i), ERR_ABORTED);
        endswitch;
      endfor;
    endif;
  endfor;
end;

rule "hub admits the oldest request"
  queued > 0
  & weight_sum + weight(queue[0]) <= BUDGET
  & !collar[queue[0]].ack
==>
var c : CollarId;
begin
  c := queue[0];
  dequeue(c);
  collar[c].state   := H_QUIESCE;
  collar[c].quiesce := true;
  weight_sum := weight_sum + weight(c);
end;

ruleset c : CollarId do

  rule "acknowledge rises"
    collar[c].quiesce & !collar[c].ack
  ==>
  begin
    collar[c].ack := true;
  end;

  rule "acknowledge falls"
    collar[c].ack
  ==>
  begin
    collar[c].ack := false;
  end;

  rule "hub sees the acknowledge"
    collar[c].state = H_QUIESCE & collar[c].ack
  ==>
  begin
    collar[c].state := H_GRANT_OWED;
  end;

  rule "quiesce timeout before the grant"
    collar[c].state = H_QUIESCE
  ==>
  begin
    release(c);
    deny(c, ERR_QUIESCE_TIMEOUT);
  end;

  rule "quiesce timeout during the test"
    collar[c].state = H_GRANTED & !collar[c].ack
  ==>
  begin
    collar[c].state := H_ABORT_OWED;
    undefine collar[c].told_pause;
  end;

endruleset;

-- Replies are sent from collar state when the channel has room, so the hub
-- never stops reading its input while its output is full.
ruleset k : CtrlId; i : LocalId do

  rule "hub sends GRANT"
    collar[global(k, i)].state = H_GRANT_OWED & down[k].count < FIFO_DEPTH
  ==>
  begin
    assert collar[global(k, i)].admit_open "grant without a request";
    push_down(k, SB_GRANT, i, ERR_ABORTED);
    collar[global(k, i)].admit_open := false;
    collar[global(k, i)].grant_open := true;
    collar[global(k, i)].state      := H_GRANTED;
    collar[global(k, i)].told_pause := false;
  end;

  rule "hub sends DENY"
    collar[global(k, i)].state = H_DENY_OWED & down[k].count < FIFO_DEPTH
  ==>
  begin
    assert collar[global(k, i)].admit_open "denial without a request";
    push_down(k, SB_DENY, i, collar[global(k, i)].reason);
    collar[global(k, i)].admit_open := false;
    collar[global(k, i)].state      := H_IDLE;
    undefine collar[global(k, i)].reason;
  end;

  rule "hub sends PAUSE"
    collar[global(k, i)].state = H_GRANTED
    & !collar[global(k, i)].ack & !collar[global(k, i)].told_pause
    & down[k].count < FIFO_DEPTH
  ==>
  begin
    push_down(k, SB_PAUSE, i, ERR_ABORTED);
    collar[global(k, i)].told_pause := true;
  end;

  rule "hub sends RESUME"
    collar[global(k, i)].state = H_GRANTED
    & collar[global(k, i)].ack & collar[global(k, i)].told_pause
    & down[k].count < FIFO_DEPTH
  ==>
  begin
    push_down(k, SB_RESUME, i, ERR_ABORTED);
    collar[global(k, i)].told_pause := false;
  end;

  rule "hub sends ABORT_COLLAR"
    collar[global(k, i)].state = H_ABORT_OWED & down[k].count < FIFO_DEPTH
  ==>
  begin
    push_down(k, SB_ABORT_COLLAR, i, ERR_QUIESCE_TIMEOUT);
    collar[global(k, i)].state := H_ABORT_SENT;
  end;

endruleset;

ruleset k : CtrlId do

  rule "hub sends START"
    hub.run[k] = R_START_OWED & down[k].count < FIFO_DEPTH
  ==>
  begin
    push_down(k, SB_START, 0, ERR_ABORTED);
    hub.run[k] := R_RUNNING;
  end;

  rule "hub sends ABORT"
    hub.run[k] = R_RUNNING & hub.abort[k] = A_OWED & down[k].count < FIFO_DEPTH
  ==>
  begin
    push_down(k, SB_ABORT, 0, ERR_ABORTED);
    hub.abort[k] := A_SENT;
  end;

  rule "hub receives"
    up[k].count > 0
  ==>
  var m : UpMsg;
  var c : CollarId;
  begin
    m := up[k].slot[0];
    pop_up(k);
    if hub.run[k] != R_RUNNING then
      error "controller message outside a run";
    endif;

    switch m.kind

      case SB_ADMIT:
        c := global(k, m.collar);
        if collar[c].state != H_IDLE | collar[c].admit_open then
          error "second admission request for one collar";
        endif;
        collar[c].admit_open := true;
        if hub.abort[k] != A_NONE then
          deny(c, ERR_ABORTED);
        elsif weight(c) > BUDGET then
          deny(c, ERR_BUDGET);
        else
          collar[c].state := H_QUEUED;
          queue[queued] := c;
          queued := queued + 1;
        endif;

      case SB_RESULT:
        c := global(k, m.collar);
        switch collar[c].state
          case H_GRANTED, H_ABORT_OWED, H_ABORT_SENT:
            assert collar[c].grant_open "result without an open grant";
            release(c);
            collar[c].grant_open := false;
            collar[c].state      := H_IDLE;
            undefine collar[c].told_pause;
          else
            error "result for a collar that was not granted";
        endswitch;

      case SB_DONE:
        for i : LocalId do
          assert collar[global(k, i)].state = H_IDLE
            & !collar[global(k, i)].admit_open
            & !collar[global(k, i)].grant_open
            "DONE with an exchange still open";
        endfor;
        hub.run[k]   := R_IDLE;
        hub.abort[k] := A_NONE;

    endswitch;
  end;

endruleset;

-- ============================================================================
-- Controllers
-- ============================================================================

ruleset k : CtrlId do

  rule "controller sends ADMIT"
    ctrl[k].phase = K_RUN & ctrl[k].state = K_NONE & !ctrl[k].aborted
    & ctrl[k].next < COLLARS & up[k].count < FIFO_DEPTH
  ==>
  begin
    push_up(k, SB_ADMIT, ctrl[k].next, VERDICT_PASS);
    ctrl[k].state := K_ADMIT_SENT;
  end;

  rule "controller finishes the test"
    ctrl[k].phase = K_RUN & ctrl[k].state = K_TESTING
  ==>
  begin
    ctrl_result(k, VERDICT_PASS);
  end;

  rule "controller sends RESULT"
    ctrl[k].phase = K_RUN & ctrl[k].state = K_RESULT_OWED
    & up[k].count < FIFO_DEPTH
  ==>
  begin
    push_up(k, SB_RESULT, ctrl[k].next, ctrl[k].verdict);
    ctrl_next(k);
  end;

  rule "controller sends DONE"
    ctrl[k].phase = K_RUN & ctrl[k].state = K_NONE
    & (ctrl[k].aborted | ctrl[k].next = COLLARS)
    & up[k].count < FIFO_DEPTH
  ==>
  begin
    push_up(k, SB_DONE, 0, VERDICT_PASS);
    ctrl[k].phase := K_IDLE;
    undefine ctrl[k].aborted;
    undefine ctrl[k].next;
    undefine ctrl[k].state;
  end;

  rule "controller receives"
    down[k].count > 0
  ==>
  var m      : DownMsg;
  var holds  : boolean;
  var closed : boolean;
  begin
    m := down[k].slot[0];
    pop_down(k);

    -- collar messages: held now, or closed earlier and to be ignored
    holds  := false;
    closed := true;
    if ctrl[k].phase = K_RUN & m.kind != SB_START & m.kind != SB_ABORT then
      holds  := m.collar = ctrl[k].next
                & (ctrl[k].state = K_TESTING | ctrl[k].state = K_PAUSED
                   | ctrl[k].state = K_RESULT_OWED);
      closed := m.collar < ctrl[k].next;
    endif;

    switch m.kind

      case SB_START:
        if ctrl[k].phase != K_IDLE then
          error "START during a run";
        endif;
        ctrl[k].phase   := K_RUN;
        ctrl[k].aborted := false;
        ctrl[k].next    := 0;
        ctrl[k].state   := K_NONE;

      case SB_ABORT:
        if ctrl[k].phase = K_RUN then
          ctrl[k].aborted := true;
          if ctrl[k].state = K_TESTING | ctrl[k].state = K_PAUSED then
            ctrl_result(k, VERDICT_ABORTED);
          endif;
        endif;

      case SB_GRANT:
        if ctrl[k].phase != K_RUN | ctrl[k].state != K_ADMIT_SENT
           | m.collar != ctrl[k].next then
          error "unexpected GRANT";
        endif;
        -- the hub turns a grant it has not sent into DENY on abort
        if ctrl[k].aborted then
          error "GRANT after ABORT";
        endif;
        ctrl[k].state := K_TESTING;

      case SB_DENY:
        if ctrl[k].phase != K_RUN | ctrl[k].state != K_ADMIT_SENT
           | m.collar != ctrl[k].next then
          error "unexpected DENY";
        endif;
        ctrl_next(k);

      case SB_PAUSE:
        if holds then
          switch ctrl[k].state
            case K_TESTING:     ctrl[k].state := K_PAUSED;
            case K_PAUSED:      error "PAUSE while paused";
            case K_RESULT_OWED: -- result already decided
          endswitch;
        elsif !closed then
          error "PAUSE for a collar not granted";
        endif;

      case SB_RESUME:
        if holds then
          switch ctrl[k].state
            case K_PAUSED:      ctrl[k].state := K_TESTING;
            case K_TESTING:     error "RESUME without PAUSE";
            case K_RESULT_OWED: -- result already decided
          endswitch;
        elsif !closed then
          error "RESUME for a collar not granted";
        endif;

      case SB_ABORT_COLLAR:
        if holds then
          if ctrl[k].state != K_RESULT_OWED then
            ctrl_result(k, VERDICT_ABORTED);
          endif;
        elsif !closed then
          error "ABORT_COLLAR for a collar not granted";
        endif;

    endswitch;
  end;

endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "weight sum equals the weight of the collars that hold it"
  weight_sum = held_weight() & weight_sum <= BUDGET;

invariant "quiesce is requested exactly while weight is held"
  forall c : CollarId do collar[c].quiesce = holds_weight(c) endforall;

invariant "an open grant keeps its weight and quiesce"
  forall c : CollarId do
    collar[c].grant_open ->
      (collar[c].quiesce
       & (collar[c].state = H_GRANTED | collar[c].state = H_ABORT_OWED
          | collar[c].state = H_ABORT_SENT))
  endforall;

invariant "a collar is tested only under an open grant"
  forall k : CtrlId do
    (ctrl[k].phase = K_RUN
     & (ctrl[k].state = K_TESTING | ctrl[k].state = K_PAUSED))
    -> collar[global(k, ctrl[k].next)].grant_open
  endforall;

liveness "every run ends with DONE"
  forall k : CtrlId do hub.run[k] = R_IDLE endforall;

cover "ABORT queued behind a GRANT"
  exists k : CtrlId do
    down[k].count = 2 & down[k].slot[0].kind = SB_GRANT
    & down[k].slot[1].kind = SB_ABORT
  endexists;

cover "ABORT crosses a RESULT"
  exists k : CtrlId do
    up[k].count > 0 & up[k].slot[0].kind = SB_RESULT
    & up[k].slot[0].verdict = VERDICT_PASS & hub.abort[k] = A_SENT
    & ctrl[k].phase = K_RUN & ctrl[k].aborted
  endexists;

cover "PAUSE crosses a RESULT"
  exists k : CtrlId do
    down[k].count > 0 & down[k].slot[0].kind = SB_PAUSE
    & ctrl[k].phase = K_RUN & ctrl[k].next > down[k].slot[0].collar
  endexists;

cover "ABORT_COLLAR crosses a RESULT"
  exists k : CtrlId do
    down[k].count > 0 & down[k].slot[0].kind = SB_ABORT_COLLAR
    & ctrl[k].phase = K_RUN & ctrl[k].next > down[k].slot[0].collar
  endexists;

cover "two collars waiting for the budget"
  queued = 2;
