-- SIZES
const
  NODES: 3;
  CAP: 3;       -- output buffer of a ring stop, in messages
  ORIGINS: 2;   -- nodes 0 to ORIGINS-1 send broadcasts
  RESETS: 1;    -- node resets in one run

-- PROTOCOL CHOICES
-- Each of these is set as the specification requires. run.sh flips them in a
-- copy to reproduce the counterexample that led to each rule.
  RESET_PASSES: true;         -- a stop whose node is in reset passes messages on
  RESET_REMOVES_OWN: true;    -- and still removes its own INVAL and SYNC
  RESET_RELEASES: true;       -- a node reset releases every parked SYNC
  BUSY_KEPT_IN_RESET: true;   -- the own-broadcast flag lives in the ring reset
  DRAIN_AFTER_APPLY: true;    -- the drain request rises after the INVAL is applied
  DONE_AFTER_LOCAL: true;     -- the origin is done only once its own application is finished
  THROUGH_FIRST: false;       -- through traffic always wins over local messages
  DRAIN_WAITS_FOR_FENCE: false;  -- a core answers a drain only with no fence of its own

type
  Node: 0..NODES-1;
  Count: 0..NODES;
  Kind: enum { INVAL, SYNC };
  Msg: record
    kind: Kind;
    origin: Node;
  end;
  Phase: enum { F_IDLE, F_REQ, F_RUN };  -- core's broadcast fence
  Local: enum { L_WAIT, L_DONE };        -- its local application
  Seq: enum { S_IDLE, S_DRAIN };
  Inject: enum { I_NONE, I_INVAL, I_SYNC };
  Flags: array[Node] of boolean;

  Stop: record
    -- core side, cleared by the node reset
    rst: boolean;
    phase: Phase;
    local: Local;
    home: boolean;
    seq: Seq;
    -- ring stop, kept over the node reset
    out: array[0..CAP-1] of Msg;
    out_count: 0..CAP;
    inject: Inject;
    busy: boolean;
    queue: array[0..NODES-1] of Msg;
    queue_count: Count;
    in_service: boolean;
    parked: Flags;
    wait: array[Node] of Count;
    turn_local: boolean;
    lost_turns: 0..2;
    -- checks, per origin
    seen: Flags;      -- this broadcast's INVAL has passed
    applied: Flags;   -- applied here, or the node was reset since it started
    covered: Flags;   -- applied when the running drain request rose
    drained: Flags;   -- a drain that started after the application has ended
  end;

var
  node: array[Node] of Stop;
  resets_left: 0..RESETS;
  held: boolean;

-- HELPERS
function next(n: Node): Node;
begin
  if n = NODES - 1 then
    return 0;
  endif;
  return n + 1;
end;

procedure push_out(var s: Stop; k: Kind; o: Node);
begin
  assert s.out_count < CAP "ring buffer overflow";
  s.out[s.out_count].kind := k;
  s.out[s.out_count].origin := o;
  s.out_count := s.out_count + 1;
end;

procedure pop_out(var s: Stop);
begin
  for i: 0..CAP-1 do
    if i + 1 < s.out_count then
      s.out[i] := s.out[i + 1];
    endif;
  endfor;
  s.out_count := s.out_count - 1;
  undefine s.out[s.out_count];
end;

procedure pop_queue(var s: Stop);
begin
  for i: 0..NODES-2 do
    if i + 1 < s.queue_count then
      s.queue[i] := s.queue[i + 1];
    endif;
  endfor;
  s.queue_count := s.queue_count - 1;
  undefine s.queue[s.queue_count];
end;

function released(s: Stop; o: Node): boolean;
begin
  return s.parked[o] & s.wait[o] = 0;
end;

function local_pending(s: Stop): boolean;
begin
  return s.inject != I_NONE | exists o: Node do released(s, o) endexists;
end;

-- the stop may take a message from the ring that it must forward
function through_allowed(s: Stop): boolean;
begin
  return s.out_count < CAP & (THROUGH_FIRST | !(local_pending(s) & s.turn_local));
end;

procedure local_sent(var s: Stop);
begin
  s.turn_local := false;
  s.lost_turns := 0;
end;

procedure through_sent(var s: Stop);
begin
  if local_pending(s) then
    assert s.lost_turns < 1 "injection starved behind through traffic";
    s.turn_local := true;
    s.lost_turns := s.lost_turns + 1;
  else
    s.turn_local := false;
    s.lost_turns := 0;
  endif;
end;

-- an INVAL application or a drain has ended
procedure inval_done(var s: Stop);
begin
  for o: Node do
    if s.wait[o] > 0 then
      s.wait[o] := s.wait[o] - 1;
    endif;
  endfor;
end;

function messages(o: Node): 0..NODES * (CAP + 1);
var count: 0..NODES * (CAP + 1);
begin
  count := 0;
  for n: Node do
    for i: 0..CAP-1 do
      if i < node[n].out_count then
        if node[n].out[i].origin = o then
          count := count + 1;
        endif;
      endif;
    endfor;
    if node[n].parked[o] then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function queued(o: Node): boolean;
begin
  return exists n: Node do exists i: 0..NODES-1 do
    i < node[n].queue_count & node[n].queue[i].origin = o
  endexists endexists;
end;

procedure clear_core(var s: Stop);
begin
  s.phase := F_IDLE;
  undefine s.local;
  undefine s.home;
  s.seq := S_IDLE;
end;

procedure snapshot_drain(var s: Stop);
begin
  for o: Node do
    s.covered[o] := s.applied[o];
  endfor;
end;

-- the broadcast of origin n can no longer complete
procedure forget(n: Node);
begin
  for m: Node do
    node[m].applied[n] := false;
    node[m].drained[n] := false;
    node[m].covered[n] := false;
  endfor;
end;

procedure start_broadcast(n: Node);
begin
  assert messages(n) = 0 & !queued(n) "broadcast started while an earlier one is on the ring";
  node[n].phase := F_RUN;
  node[n].local := L_WAIT;
  node[n].home := false;
  node[n].busy := true;
  node[n].inject := I_INVAL;
  for m: Node do
    node[m].seen[n] := false;
    node[m].applied[n] := node[m].rst;
    node[m].drained[n] := node[m].rst;
    node[m].covered[n] := false;
  endfor;
end;

-- RING
-- A message moves from stop p to the next stop n, which forwards, queues,
-- parks or removes it.
ruleset p: Node do
  rule "deliver"
    node[p].out_count > 0 &
    (RESET_PASSES | !node[next(p)].rst) &
    (node[p].out[0].origin = next(p) & (!node[next(p)].rst | RESET_REMOVES_OWN) |
     node[p].out[0].kind = SYNC & !node[next(p)].rst |
     through_allowed(node[next(p)]))
  ==>
  var m: Msg;
      n: Node;
  begin
    m := node[p].out[0];
    n := next(p);
    pop_out(node[p]);

    if m.origin = n & (!node[n].rst | RESET_REMOVES_OWN) then
      if m.kind = SYNC then
        assert node[n].seen[n] "own SYNC returned ahead of its INVAL";
        node[n].busy := false;
        for k: Node do
          node[k].seen[n] := false;
        endfor;
        if node[n].phase = F_RUN then
          node[n].home := true;
        endif;
      else
        assert node[n].busy & !node[n].seen[n] "own INVAL returned twice";
        node[n].seen[n] := true;
      endif;

    elsif m.kind = INVAL then
      assert !node[n].seen[m.origin] "INVAL seen twice";
      node[n].seen[m.origin] := true;
      through_sent(node[n]);
      push_out(node[n], INVAL, m.origin);
      if node[n].rst then
        if node[m.origin].phase = F_RUN then
          node[n].applied[m.origin] := true;
          node[n].drained[m.origin] := true;
        endif;
      else
        assert node[n].queue_count < NODES "INVAL queue overflow";
        node[n].queue[node[n].queue_count] := m;
        node[n].queue_count := node[n].queue_count + 1;
      endif;

    elsif node[n].rst then
      assert node[n].seen[m.origin] "SYNC overtook its INVAL";
      through_sent(node[n]);
      push_out(node[n], SYNC, m.origin);

    else
      assert node[n].seen[m.origin] "SYNC overtook its INVAL";
      assert !node[n].parked[m.origin] "two SYNCs of one origin parked";
      node[n].parked[m.origin] := true;
      node[n].wait[m.origin] := node[n].queue_count + (node[n].in_service ? 1 : 0);
    endif;
  end;
end;

-- Local messages enter the output buffer: the own INVAL, then the own SYNC,
-- or a parked SYNC that is due.
ruleset n: Node do
  rule "inject"
    node[n].inject != I_NONE & node[n].out_count < CAP
  ==>
  begin
    if node[n].inject = I_INVAL then
      push_out(node[n], INVAL, n);
      node[n].inject := I_SYNC;
    else
      push_out(node[n], SYNC, n);
      node[n].inject := I_NONE;
    endif;
    local_sent(node[n]);
  end;
end;

ruleset n: Node; o: Node do
  rule "release parked SYNC"
    released(node[n], o) & node[n].out_count < CAP
  ==>
  begin
    push_out(node[n], SYNC, o);
    node[n].parked[o] := false;
    node[n].wait[o] := 0;
    local_sent(node[n]);
  end;
end;

-- CORE AND SEQUENCER
ruleset n: Node do
  rule "core sends a broadcast fence"
    n < ORIGINS & !node[n].rst & node[n].phase = F_IDLE
  ==>
  begin
    node[n].phase := F_REQ;
    if !node[n].busy & node[n].inject = I_NONE then
      start_broadcast(n);
    endif;
  end;

  rule "ring stop takes the broadcast"
    !node[n].rst & node[n].phase = F_REQ & !node[n].busy & node[n].inject = I_NONE
  ==>
  begin
    start_broadcast(n);
  end;

  rule "local application"
    !node[n].rst & node[n].seq = S_IDLE & node[n].phase = F_RUN & node[n].local = L_WAIT
  ==>
  begin
    node[n].local := L_DONE;
    node[n].applied[n] := true;
    node[n].drained[n] := true;
  end;

  -- The drain request rises in the cycle after the application, and the
  -- covered flags record what it covers.
  rule "apply a remote INVAL"
    !node[n].rst & node[n].seq = S_IDLE & node[n].queue_count > 0
  ==>
  var m: Msg;
  begin
    m := node[n].queue[0];
    pop_queue(node[n]);
    node[n].in_service := true;
    node[n].seq := S_DRAIN;
    if !DRAIN_AFTER_APPLY then
      snapshot_drain(node[n]);
    endif;
    if node[m.origin].phase = F_RUN then
      node[n].applied[m.origin] := true;
    endif;
    if DRAIN_AFTER_APPLY then
      snapshot_drain(node[n]);
    endif;
  end;

  rule "core answers the drain"
    !node[n].rst & node[n].seq = S_DRAIN &
    (!DRAIN_WAITS_FOR_FENCE | node[n].phase = F_IDLE)
  ==>
  begin
    for o: Node do
      if node[n].covered[o] then
        node[n].drained[o] := true;
      endif;
      node[n].covered[o] := false;
    endfor;
    node[n].seq := S_IDLE;
    node[n].in_service := false;
    inval_done(node[n]);
  end;

  rule "fence done"
    !node[n].rst & node[n].phase = F_RUN & node[n].home &
    (node[n].local = L_DONE | !DONE_AFTER_LOCAL)
  ==>
  begin
    for m: Node do
      assert node[m].applied[n] "fence done before every node applied it";
      assert node[m].drained[n] "fence done before every other core drained";
    endfor;
    node[n].phase := F_IDLE;
    undefine node[n].local;
    undefine node[n].home;
    forget(n);
  end;

end;

-- RESET OF ONE NODE
-- A held reset never ends, as for a core that is switched off.
ruleset n: Node; hold: boolean do
  rule "node reset"
    !node[n].rst & resets_left > 0
  ==>
  begin
    resets_left := resets_left - 1;
    node[n].rst := true;
    held := hold;
    if node[n].phase = F_RUN then
      forget(n);
    endif;
    clear_core(node[n]);
    for o: Node do
      if node[o].phase = F_RUN then
        node[n].applied[o] := true;
        node[n].drained[o] := true;
      endif;
      node[n].covered[o] := false;
      if RESET_RELEASES then
        node[n].wait[o] := 0;
      endif;
      undefine node[n].queue[o];
    endfor;
    node[n].queue_count := 0;
    node[n].in_service := false;
    if !BUSY_KEPT_IN_RESET then
      node[n].busy := false;
      node[n].inject := I_NONE;
    endif;
  end;
end;

ruleset n: Node do
  rule "node reset ends"
    node[n].rst & !held
  ==>
  begin
    node[n].rst := false;
  end;
end;

startstate "cluster reset"
begin
  for n: Node do
    node[n].rst := false;
    clear_core(node[n]);
    undefine node[n].out;
    node[n].out_count := 0;
    node[n].inject := I_NONE;
    node[n].busy := false;
    undefine node[n].queue;
    node[n].queue_count := 0;
    node[n].in_service := false;
    node[n].turn_local := false;
    node[n].lost_turns := 0;
    for o: Node do
      node[n].parked[o] := false;
      node[n].wait[o] := 0;
      node[n].seen[o] := false;
      node[n].applied[o] := false;
      node[n].covered[o] := false;
      node[n].drained[o] := false;
    endfor;
  endfor;
  resets_left := RESETS;
  held := false;
end;

-- PROPERTIES
invariant "at most two messages per origin on the ring"
  forall o: Node do messages(o) <= 2 endforall;

invariant "a parked SYNC waits for no more INVALs than are outstanding"
  forall n: Node do forall o: Node do
    node[n].wait[o] <= node[n].queue_count + (node[n].in_service ? 1 : 0)
  endforall endforall;

liveness "every broadcast can finish"
  forall n: Node do node[n].phase != F_RUN endforall;

-- REACHED RACES
-- A cover that is never reached fails the run.
cover "every origin has a broadcast on the ring"
  forall n: Node do n < ORIGINS -> node[n].busy endforall;

cover "a SYNC waits behind two INVALs"
  exists n: Node do exists o: Node do node[n].wait[o] = 2 endexists endexists;

cover "two SYNCs parked at one stop"
  exists n: Node do exists a: Node do exists b: Node do
    a != b & node[n].parked[a] & node[n].parked[b]
  endexists endexists endexists;

cover "a node is reset with a SYNC parked"
  exists n: Node do node[n].rst & exists o: Node do node[n].parked[o] endexists endexists;

cover "an origin is reset with its broadcast on the ring"
  exists n: Node do node[n].rst & node[n].busy endexists;

cover "a full output buffer"
  exists n: Node do node[n].out_count = CAP endexists;
