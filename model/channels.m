-- SIZES
const
  CAP: 4;   -- messages a channel holds
  WIN: 2;   -- LR probe window, in ticks
  LOOP: 1;  -- ticks between two LRs of a spin loop

-- PROTOCOL CHOICES
-- Each of these is set as the specification requires. run.sh flips them in a
-- copy to reproduce the counterexample that led to each rule.
  CSB_IN_ORDER: false;          -- a CSB entry may use its line only when it is the oldest
  HOLD_ACK_FOR_HEAD: true;      -- the CSB head, an LR and a load send CompAck after their next attempt
  HOLD_ACK_FOR_ALL: false;      -- every requester sends CompAck only after it has used the line
  WB_BEFORE_LATER_READ: true;   -- the L2 processes a Writeback before a later request for its line
  LR_YIELDS_TO_PROBE: true;     -- an LR does not restart the window while a probe waits
  UPGRADE_DATA_IF_LOST: true;   -- the L2 answers an Upgrade from a non-sharer with GrantData
  UPGRADE_RESERVES_WAY: true;   -- a shared line with an Upgrade outstanding is never a victim

type
  Line: scalarset(2);
  Val: scalarset(2);
  CState: enum { I, S, E, M };
  DirState: enum { DN, DS, DX };
  AgState: enum { AN, AS, AX };
  AKind: enum { READ_SHARED, READ_UNIQUE, UPGRADE };
  OpKind: enum { OP_LOAD, OP_CSB, OP_LR };
  MPhase: enum { MP_SEND, MP_WAIT, MP_USE, MP_ACK };
  Busy: enum { FREE, L1_ACK, AG_READ_PROBE, AG_WRITE_PROBE, AG_USE };
  MsgKind: enum {
    A_READ_SHARED, A_READ_UNIQUE, A_UPGRADE,
    B_PROBE_INV, B_PROBE_SHARED,
    C_WRITEBACK, C_PROBE_ACK, C_PROBE_ACK_DATA,
    D_GRANT_DATA, D_GRANT, D_WB_ACK,
    E_COMP_ACK
  };

  Msg: record
    kind: MsgKind;
    line: Line;
    val: Val;       -- data messages only
    excl: boolean;  -- GrantData only
  end;

  Chan: record
    count: 0..CAP;
    slot: array[0..CAP-1] of Msg;
  end;

  LineFlags: array[Line] of boolean;

  Mshr: record
    valid: boolean;
    kind: AKind;
    op: OpKind;
    phase: MPhase;
    head: boolean;  -- allocated for the CSB head
  end;

var
  -- L1
  l1_state: array[Line] of CState;
  l1_val: array[Line] of Val;
  mshr: array[Line] of Mshr;        -- one line never has two MSHRs, so they are indexed by line
  csb: LineFlags;                   -- committed store waiting to be written
  csb_oldest: Line;
  wb_valid: boolean;                -- writeback buffer holds data not yet sent
  wb_line: Line;
  wb_val: Val;
  wb_pending: array[Line] of boolean;  -- evicted dirty, WbAck not yet received
  window: 0..WIN;                   -- LR probe window on the spin line, 0 when closed
  spin: boolean;                    -- a loop spins on LR until the value changes
  spin_line: Line;
  spin_old: Val;
  spin_due: 0..LOOP;
  head_granted: boolean;            -- the CSB head holds a grant it requested as head

  -- L2 AND SECOND AGENT
  dir_l1: array[Line] of DirState;
  busy: array[Line] of Busy;
  mem: array[Line] of Val;
  ag_state: array[Line] of AgState;
  ag_val: array[Line] of Val;
  ag_csb: LineFlags;
  ag_oldest: Line;

  -- CHANNELS
  ch_a: Chan;
  ch_b: Chan;
  ch_c: Chan;
  ch_d: Chan;
  ch_e: Chan;

  -- last value written to each line in the global order
  last_val: array[Line] of Val;

-- CHANNEL HELPERS
procedure push(var c: Chan; kind: MsgKind; line: Line);
begin
  assert c.count < CAP "channel overflow";
  c.slot[c.count].kind := kind;
  c.slot[c.count].line := line;
  undefine c.slot[c.count].val;
  undefine c.slot[c.count].excl;
  c.count := c.count + 1;
end;

procedure push_data(var c: Chan; kind: MsgKind; line: Line; val: Val; excl: boolean);
begin
  push(c, kind, line);
  c.slot[c.count - 1].val := val;
  if kind = D_GRANT_DATA then
    c.slot[c.count - 1].excl := excl;
  endif;
end;

procedure pop(var c: Chan);
begin
  for i: 0..CAP-2 do
    if i + 1 < c.count then
      c.slot[i] := c.slot[i + 1];
    endif;
  endfor;
  c.count := c.count - 1;
  undefine c.slot[c.count];
end;

function has_room(c: Chan): boolean;
begin
  return c.count < CAP;
end;

function probe_waiting(l: Line): boolean;
begin
  return ch_b.count > 0 & ch_b.slot[0].line = l;
end;

-- from B valid until the answer has been taken by the L2
function probe_unanswered(l: Line): boolean;
begin
  return exists i: 0..CAP-1 do
    (i < ch_b.count & ch_b.slot[i].line = l) |
    (i < ch_c.count & ch_c.slot[i].kind != C_WRITEBACK & ch_c.slot[i].line = l)
  endexists;
end;

function writeback_on_c(l: Line): boolean;
begin
  return exists i: 0..CAP-1 do
    i < ch_c.count & ch_c.slot[i].kind = C_WRITEBACK & ch_c.slot[i].line = l
  endexists;
end;

procedure free_mshr(l: Line);
begin
  mshr[l].valid := false;
  undefine mshr[l].kind;
  undefine mshr[l].op;
  undefine mshr[l].phase;
  undefine mshr[l].head;
end;

procedure alloc_mshr(l: Line; kind: AKind; op: OpKind);
begin
  assert !mshr[l].valid "two MSHRs for one line";
  mshr[l].valid := true;
  mshr[l].kind := kind;
  mshr[l].op := op;
  mshr[l].phase := MP_SEND;
  mshr[l].head := false;
  if op = OP_CSB then
    mshr[l].head := csb_oldest = l;
  endif;
end;

-- CompAck waits for the requester's next attempt
function holds_grant(l: Line): boolean;
begin
  return HOLD_ACK_FOR_ALL | (HOLD_ACK_FOR_HEAD & (mshr[l].op != OP_CSB | mshr[l].head));
end;

procedure set_oldest_after_write(var oldest: Line; var pending: LineFlags; l: Line);
begin
  pending[l] := false;
  for o: Line do
    if pending[o] then
      oldest := o;
    endif;
  endfor;
  if !pending[oldest] then
    undefine oldest;
  endif;
end;

procedure add_entry(var oldest: Line; var pending: LineFlags; l: Line);
begin
  if isundefined(oldest) then
    oldest := l;
  endif;
  pending[l] := true;
end;

function may_use(oldest: Line; pending: LineFlags; l: Line): boolean;
begin
  return !CSB_IN_ORDER | oldest = l;
end;

function agent_holds(l: Line): boolean;
begin
  return HOLD_ACK_FOR_ALL | (HOLD_ACK_FOR_HEAD & ag_oldest = l);
end;

function lr_ready(l: Line): boolean;
begin
  return (l1_state[l] = E | l1_state[l] = M) &
         (!mshr[l].valid | (mshr[l].op = OP_LR & mshr[l].phase = MP_USE));
end;

procedure l1_write(l: Line; v: Val);
begin
  l1_state[l] := M;
  l1_val[l] := v;
  last_val[l] := v;
end;

-- INITIAL STATE
ruleset v: Val do
  startstate "init"
  begin
    for l: Line do
      l1_state[l] := I;
      undefine l1_val[l];
      free_mshr(l);
      csb[l] := false;
      wb_pending[l] := false;
      dir_l1[l] := DN;
      busy[l] := FREE;
      mem[l] := v;
      ag_state[l] := AN;
      undefine ag_val[l];
      ag_csb[l] := false;
      last_val[l] := v;
    endfor;
    undefine csb_oldest;
    undefine ag_oldest;
    wb_valid := false;
    undefine wb_line;
    undefine wb_val;
    window := 0;
    spin := false;
    undefine spin_line;
    undefine spin_old;
    undefine spin_due;
    head_granted := false;
    undefine ch_a;
    undefine ch_b;
    undefine ch_c;
    undefine ch_d;
    undefine ch_e;
    ch_a.count := 0;
    ch_b.count := 0;
    ch_c.count := 0;
    ch_d.count := 0;
    ch_e.count := 0;
  end;
end;

-- L1 CORE SIDE
ruleset l: Line do

  rule "load miss"
    l1_state[l] = I & !mshr[l].valid & !csb[l] & !spin
  ==>
  begin
    alloc_mshr(l, READ_SHARED, OP_LOAD);
  end;

  rule "load uses its fill"
    mshr[l].valid & mshr[l].op = OP_LOAD & mshr[l].phase = MP_USE
  ==>
  begin
    assert l1_state[l] != I "filled line gone before use";
    assert l1_val[l] = last_val[l] "load returned a stale value";
    mshr[l].phase := MP_ACK;
  end;

  rule "store commits to the CSB"
    !csb[l] & !spin
  ==>
  begin
    add_entry(csb_oldest, csb, l);
  end;

  rule "CSB requests ownership"
    csb[l] & (l1_state[l] = I | l1_state[l] = S) & !mshr[l].valid
  ==>
  begin
    if l1_state[l] = S then
      alloc_mshr(l, UPGRADE, OP_CSB);
    else
      alloc_mshr(l, READ_UNIQUE, OP_CSB);
    endif;
  end;

  ruleset v: Val do
    rule "CSB writes the line"
      csb[l] & (l1_state[l] = E | l1_state[l] = M) & may_use(csb_oldest, csb, l) &
      (!mshr[l].valid | mshr[l].phase = MP_USE | mshr[l].phase = MP_ACK)
    ==>
    begin
      l1_write(l, v);
      if csb_oldest = l then
        head_granted := false;
      endif;
      set_oldest_after_write(csb_oldest, csb, l);
      if mshr[l].valid & mshr[l].op = OP_CSB then
        mshr[l].phase := MP_ACK;
      endif;
    end;
  end;

  rule "MSHR sends its request"
    mshr[l].valid & mshr[l].phase = MP_SEND & !(wb_valid & wb_line = l) & has_room(ch_a)
  ==>
  begin
    switch mshr[l].kind
      case READ_SHARED: push(ch_a, A_READ_SHARED, l);
      case READ_UNIQUE: push(ch_a, A_READ_UNIQUE, l);
      case UPGRADE:     push(ch_a, A_UPGRADE, l);
    endswitch;
    mshr[l].phase := MP_WAIT;
  end;

  rule "MSHR sends CompAck"
    mshr[l].valid & mshr[l].phase = MP_ACK & has_room(ch_e)
  ==>
  begin
    push(ch_e, E_COMP_ACK, l);
    free_mshr(l);
  end;

  rule "evict"
    l1_state[l] != I &
    (!mshr[l].valid |
     (!UPGRADE_RESERVES_WAY & mshr[l].kind = UPGRADE & mshr[l].phase != MP_USE &
      mshr[l].phase != MP_ACK)) &
    !(window > 0 & spin_line = l) &
    (l1_state[l] != M | !wb_valid)
  ==>
  begin
    if l1_state[l] = M then
      assert !wb_pending[l] "second Writeback of a line before its WbAck";
      wb_valid := true;
      wb_line := l;
      wb_val := l1_val[l];
      wb_pending[l] := true;
    endif;
    l1_state[l] := I;
    undefine l1_val[l];
  end;

  -- LR SPIN LOOP
  -- The loop starts only with an empty CSB, which keeps the model within its time.
  rule "spin starts"
    !spin & forall o: Line do !csb[o] endforall
  ==>
  begin
    spin := true;
    spin_line := l;
    spin_old := last_val[l];
    spin_due := LOOP;
  end;

end;

rule "LR misses"
  spin & !mshr[spin_line].valid &
  (l1_state[spin_line] = I | l1_state[spin_line] = S)
==>
begin
  if l1_state[spin_line] = S then
    alloc_mshr(spin_line, UPGRADE, OP_LR);
  else
    alloc_mshr(spin_line, READ_UNIQUE, OP_LR);
  endif;
end;

rule "LR reads"
  spin & lr_ready(spin_line)
==>
var l: Line;
begin
  l := spin_line;
  assert l1_val[l] = last_val[l] "LR returned a stale value";
  if mshr[l].valid then
    mshr[l].phase := MP_ACK;
  endif;
  if !LR_YIELDS_TO_PROBE | !probe_waiting(l) then
    window := WIN;
  endif;
  -- The SC that would follow is not modelled, so the window closes with the loop.
  if l1_val[l] != spin_old then
    window := 0;
    spin := false;
    undefine spin_line;
    undefine spin_old;
    undefine spin_due;
  else
    spin_due := LOOP;
  endif;
end;

-- Time passes only for the window and the loop. The loop must issue its next
-- LR before more than LOOP ticks have passed whenever the LR could run.
rule "tick"
  window > 0 & !(spin & spin_due = 0 & lr_ready(spin_line))
==>
begin
  window := window - 1;
  if spin_due > 0 then
    spin_due := spin_due - 1;
  endif;
end;

-- L1 CHANNEL SIDE
rule "writeback leaves on C"
  wb_valid & has_room(ch_c)
==>
begin
  push_data(ch_c, C_WRITEBACK, wb_line, wb_val, false);
  wb_valid := false;
  undefine wb_line;
  undefine wb_val;
end;

rule "L1 takes a probe"
  ch_b.count > 0 &
  !(window > 0 & spin_line = ch_b.slot[0].line) &
  !(wb_valid & wb_line = ch_b.slot[0].line) &
  has_room(ch_c)
==>
var l: Line;
    inv: boolean;
begin
  l := ch_b.slot[0].line;
  inv := ch_b.slot[0].kind = B_PROBE_INV;
  pop(ch_b);
  assert !(mshr[l].valid & (mshr[l].phase = MP_USE | mshr[l].phase = MP_ACK))
    "probe between grant and CompAck";
  assert !(head_granted & csb_oldest = l & (l1_state[l] = E | l1_state[l] = M))
    "a probe took the line granted to the CSB head";
  if l1_state[l] = M then
    push_data(ch_c, C_PROBE_ACK_DATA, l, l1_val[l], false);
  else
    push(ch_c, C_PROBE_ACK, l);
  endif;
  if inv then
    l1_state[l] := I;
    undefine l1_val[l];
  elsif l1_state[l] != I then
    l1_state[l] := S;
  endif;
end;

rule "L1 takes a D message"
  ch_d.count > 0
==>
var m: Msg;
begin
  m := ch_d.slot[0];
  pop(ch_d);
  assert m.kind = D_WB_ACK | !probe_unanswered(m.line) "grant while a probe is unanswered";
  switch m.kind
    case D_GRANT_DATA:
      assert mshr[m.line].valid & mshr[m.line].phase = MP_WAIT "GrantData without a request";
      assert mshr[m.line].kind != READ_UNIQUE | m.excl "ReadUnique granted shared";
      assert mshr[m.line].kind != UPGRADE | l1_state[m.line] = I
        "GrantData for an Upgrade that kept its copy";
      assert mshr[m.line].kind = READ_SHARED | m.excl "ownership request granted shared";
      if m.excl then
        l1_state[m.line] := E;
      else
        l1_state[m.line] := S;
      endif;
      l1_val[m.line] := m.val;
    case D_GRANT:
      assert mshr[m.line].valid & mshr[m.line].phase = MP_WAIT &
             mshr[m.line].kind = UPGRADE "Grant without an Upgrade";
      assert l1_state[m.line] = S "dataless Grant after the copy was lost";
      l1_state[m.line] := E;
    case D_WB_ACK:
      assert wb_pending[m.line] "WbAck without a Writeback";
      wb_pending[m.line] := false;
  endswitch;
  if m.kind != D_WB_ACK then
    if mshr[m.line].head then
      head_granted := true;
    endif;
    if holds_grant(m.line) then
      mshr[m.line].phase := MP_USE;
    else
      mshr[m.line].phase := MP_ACK;
    endif;
  endif;
end;

-- L2
rule "L2 takes a request"
  ch_a.count > 0 & busy[ch_a.slot[0].line] = FREE & has_room(ch_d) &
  (!WB_BEFORE_LATER_READ | !writeback_on_c(ch_a.slot[0].line))
==>
var l: Line;
    k: MsgKind;
    excl: boolean;
begin
  l := ch_a.slot[0].line;
  k := ch_a.slot[0].kind;
  pop(ch_a);

  -- the second agent answers its own probe at once
  if ag_state[l] = AX then
    mem[l] := ag_val[l];
  endif;
  if k = A_READ_SHARED & ag_state[l] != AN then
    ag_state[l] := AS;
  else
    ag_state[l] := AN;
    undefine ag_val[l];
  endif;
  excl := ag_state[l] = AN;

  -- a Writeback or ProbeAckData for the line has reached memory by now
  assert mem[l] = last_val[l] "grant carries a stale value";

  switch k
    case A_READ_SHARED:
      push_data(ch_d, D_GRANT_DATA, l, mem[l], excl);
    case A_READ_UNIQUE:
      push_data(ch_d, D_GRANT_DATA, l, mem[l], true);
    case A_UPGRADE:
      assert dir_l1[l] != DX "Upgrade from an owner";
      if dir_l1[l] = DN & UPGRADE_DATA_IF_LOST then
        push_data(ch_d, D_GRANT_DATA, l, mem[l], true);
      else
        push(ch_d, D_GRANT, l);
      endif;
  endswitch;
  if excl then
    dir_l1[l] := DX;
  else
    dir_l1[l] := DS;
  endif;
  busy[l] := L1_ACK;
end;

rule "L2 takes CompAck"
  ch_e.count > 0
==>
var l: Line;
begin
  l := ch_e.slot[0].line;
  pop(ch_e);
  assert busy[l] = L1_ACK "CompAck without a grant";
  busy[l] := FREE;
end;

rule "L2 takes a C message"
  ch_c.count > 0 & (ch_c.slot[0].kind != C_WRITEBACK | has_room(ch_d))
==>
var m: Msg;
begin
  m := ch_c.slot[0];
  pop(ch_c);
  switch m.kind
    case C_WRITEBACK:
      assert dir_l1[m.line] = DX "Writeback from a non-owner";
      mem[m.line] := m.val;
      dir_l1[m.line] := DN;
      push(ch_d, D_WB_ACK, m.line);
    case C_PROBE_ACK, C_PROBE_ACK_DATA:
      assert busy[m.line] = AG_READ_PROBE | busy[m.line] = AG_WRITE_PROBE "ProbeAck without a probe";
      if m.kind = C_PROBE_ACK_DATA then
        mem[m.line] := m.val;
      endif;
      if busy[m.line] = AG_READ_PROBE then
        dir_l1[m.line] := DS;
        ag_state[m.line] := AS;
        ag_val[m.line] := mem[m.line];
        busy[m.line] := FREE;
      else
        dir_l1[m.line] := DN;
        ag_state[m.line] := AX;
        ag_val[m.line] := mem[m.line];
        if agent_holds(m.line) then
          busy[m.line] := AG_USE;
        else
          busy[m.line] := FREE;
        endif;
      endif;
  endswitch;
end;

-- SECOND AGENT
ruleset l: Line do

  rule "agent reads"
    ag_state[l] = AN & busy[l] = FREE & has_room(ch_b)
  ==>
  begin
    if dir_l1[l] = DX then
      push(ch_b, B_PROBE_SHARED, l);
      busy[l] := AG_READ_PROBE;
    else
      ag_state[l] := AS;
      ag_val[l] := mem[l];
    endif;
  end;

  rule "agent store commits"
    !ag_csb[l]
  ==>
  begin
    add_entry(ag_oldest, ag_csb, l);
  end;

  rule "agent requests ownership"
    ag_csb[l] & ag_state[l] != AX & busy[l] = FREE & has_room(ch_b)
  ==>
  begin
    if dir_l1[l] != DN then
      push(ch_b, B_PROBE_INV, l);
      busy[l] := AG_WRITE_PROBE;
    else
      ag_state[l] := AX;
      ag_val[l] := mem[l];
      if agent_holds(l) then
        busy[l] := AG_USE;
      endif;
    endif;
  end;

  ruleset v: Val do
    rule "agent writes"
      ag_csb[l] & ag_state[l] = AX & may_use(ag_oldest, ag_csb, l)
    ==>
    begin
      ag_val[l] := v;
      last_val[l] := v;
      set_oldest_after_write(ag_oldest, ag_csb, l);
      if busy[l] = AG_USE then
        busy[l] := FREE;
      endif;
    end;
  end;

  rule "agent evicts"
    ag_state[l] != AN & busy[l] = FREE
  ==>
  begin
    if ag_state[l] = AX then
      mem[l] := ag_val[l];
    endif;
    ag_state[l] := AN;
    undefine ag_val[l];
  end;

end;

-- PROPERTIES
invariant "one writer per line"
  forall l: Line do
    ((l1_state[l] = E | l1_state[l] = M) -> ag_state[l] = AN) &
    (ag_state[l] = AX -> l1_state[l] = I)
  endforall;

invariant "every copy holds the last value written"
  forall l: Line do
    (l1_state[l] != I -> l1_val[l] = last_val[l]) &
    (ag_state[l] != AN -> ag_val[l] = last_val[l])
  endforall;

liveness "every operation can finish"
  !spin &
  forall l: Line do
    !mshr[l].valid & !csb[l] & !ag_csb[l] & busy[l] = FREE & !wb_pending[l]
  endforall &
  !wb_valid & ch_a.count = 0 & ch_b.count = 0 & ch_c.count = 0 & ch_d.count = 0 &
  ch_e.count = 0;

-- REACHED RACES
-- A cover that is never reached fails the run, so the races below are known
-- to occur in the checked state space.
cover "an Upgrade loses its copy to a ProbeInvalidate"
  exists l: Line do
    mshr[l].valid & mshr[l].kind = UPGRADE & mshr[l].phase = MP_WAIT & l1_state[l] = I
  endexists;

cover "a probe meets a read in flight"
  exists l: Line do
    probe_waiting(l) & mshr[l].valid & mshr[l].kind != UPGRADE & mshr[l].phase = MP_WAIT
  endexists;

cover "a probe waits for the writeback buffer"
  wb_valid & probe_waiting(wb_line);

cover "a Writeback and a ProbeAck for one line are both on C"
  ch_c.count >= 2 &
  exists i: 0..CAP-2 do
    i + 1 < ch_c.count & ch_c.slot[i].kind = C_WRITEBACK & ch_c.slot[i + 1].kind = C_PROBE_ACK &
    ch_c.slot[i].line = ch_c.slot[i + 1].line
  endexists;

cover "a probe is held by the LR window"
  window > 0 & probe_waiting(spin_line);

cover "a request waits behind a line the L2 is busy with"
  ch_a.count > 0 & busy[ch_a.slot[0].line] != FREE;

cover "the L1 reads a line the directory still lists it as owning"
  exists l: Line do
    dir_l1[l] = DX & l1_state[l] = I & mshr[l].valid & mshr[l].kind = READ_SHARED &
    mshr[l].phase = MP_WAIT
  endexists;

cover "a read leaves before the WbAck of its line"
  exists l: Line do
    mshr[l].valid & mshr[l].kind != UPGRADE & mshr[l].phase = MP_WAIT & wb_pending[l]
  endexists;

cover "a read waits on A behind the Writeback of its line"
  ch_a.count > 0 & writeback_on_c(ch_a.slot[0].line);

cover "a grant for a younger CSB entry is acknowledged at once"
  exists l: Line do
    mshr[l].valid & mshr[l].op = OP_CSB & !mshr[l].head & mshr[l].phase = MP_ACK
  endexists;

cover "the CSB head loses write permission to a probe"
  exists l: Line do
    csb[l] & csb_oldest = l & (l1_state[l] = E | l1_state[l] = M) & probe_waiting(l)
  endexists;
