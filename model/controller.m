-- SIZES AND SCOPE
const
  DRAIN_LIMIT: 50;             -- cycles allowed to empty the model once new work stops
  -- run.sh checks the model as written and again with PREFETCH_SCOPE set,
  -- which adds ownership prefetches and leaves out agent writes, stores that
  -- do not cover the loaded bytes and channel C stalls, so that each run
  -- stays small.
  PREFETCH_SCOPE: false;

-- PROTOCOL CHOICES
-- Each of these is set as the specification requires. run.sh flips one at a
-- time in a copy to reproduce the counterexample that led to the rule.
  STATE_AFTER_TAG: 2;          -- cycles from a fill's tag write until its state is visible
  BUSY_UNTIL_FILL: true;       -- an MSHR stops being busy when its fill completes
  PREFETCH_ACK_AT_FILL: true;  -- a prefetch's CompAck leaves when its fill completes
  PREFETCH_CHECKS_OWED: true;  -- a prefetch sends no Upgrade for a line that owes its CompAck
  PREFETCH_FREE: 2;            -- free MSHRs a prefetch needs, leaving those kept for the load and CSB

type
  Line: scalarset(2);
  Val: scalarset(2);
  Way: scalarset(2);
  Midx: scalarset(2);
  CState: enum { I, S, E, M };
  AKind: enum { READ_SHARED, READ_UNIQUE, UPGRADE };
  Owner: enum { OWN_LOAD, OWN_CSB, OWN_PREFETCH };
  MPhase: enum { MP_SEND, MP_WAIT, MP_BEAT, MP_FILL, MP_FILLING, MP_USE, MP_ACK, MP_WB_ACK };
  LdStage: enum { LD_IDLE, LD_E1, LD_E2, LD_E3, LD_MISS, LD_SLEEP, LD_FULL };
  CsbState: enum { CS_CLOSED, CS_SENT, CS_WAIT };
  OpKind: enum { OP_FILL, OP_LOAD, OP_PROBE, OP_CSB, OP_EVICT, OP_PREFETCH };
  DKind: enum { D_BEAT1, D_BEAT2, D_GRANT, D_WB_ACK };
  View: enum { VN, VS, VX };
  Event: enum { EV_NONE, EV_STORE, EV_STORE_OTHER, EV_EVICT, EV_C_STALL, EV_SERVE, EV_DELIVER, EV_PROBE_INV, EV_PROBE_SHARED,
                EV_AGENT_WRITE, EV_PREFETCH };
  Stage: 1..3;

  Mshr: record
    valid: boolean;
    line: Line;
    kind: AKind;
    way: Way;
    owner: Owner;
    phase: MPhase;
    excl: boolean;     -- state the fill installs
    ev_wait: boolean;  -- holds the evicted line until WbAck
    ev_line: Line;
  end;

  DMsg: record
    kind: DKind;
    m: Midx;
    line: Line;
    val: Val;
  end;

var
  -- TABLES
  tag: array[Way] of Line;
  state: array[Way] of CState;
  data: array[Way] of Val;
  mshr: array[Midx] of Mshr;
  wb_valid: boolean;
  wb_line: Line;
  wb_val: Val;

  -- A miss to a line outside the model takes a way. Its MSHR is not modelled,
  -- only the victim it evicts and holds until WbAck.
  evict_req: boolean;
  evict_line: Line;
  outside_wait: boolean;
  outside_line: Line;

  -- CONTROLLER PIPELINE (one set, so at most one operation)
  op_valid: boolean;
  op_kind: OpKind;
  op_stage: Stage;
  op_m: Midx;
  op_line: Line;
  op_inv: boolean;              -- probe invalidates
  op_val: Val;                  -- probe data to return, or victim data
  op_data: boolean;             -- op_val is valid
  op_state_pending: boolean;    -- fill state write still to come

  -- LOAD
  ld_stage: LdStage;
  ld_line: Line;
  ld_tag: array[Way] of Line;   -- tag row read in E1
  ld_val: Val;
  ld_expect: Val;
  ld_m: Midx;

  -- CSB ENTRY
  csb_valid: boolean;
  csb_line: Line;
  csb_val: Val;
  csb_cover: boolean;           -- the store covers the bytes that loads read
  csb_state: CsbState;
  csb_m: Midx;

  -- L2
  a_count: 0..2;
  a_q: array[0..1] of Midx;
  d_count: 0..5;
  d_q: array[0..4] of DMsg;
  view: array[Line] of View;    -- what the L2 believes the L1 holds
  ack_pending: array[Line] of boolean;
  mem: array[Line] of Val;
  b_valid: boolean;             -- probe offered on channel B
  b_line: Line;
  b_inv: boolean;
  p_out: boolean;               -- probe taken, answer not yet received (b_line kept)

  -- last value written to each line in the global order
  last_val: array[Line] of Val;

-- HELPERS
function busy(m: Midx): boolean;
begin
  if !mshr[m].valid then
    return false;
  endif;
  if BUSY_UNTIL_FILL then
    return mshr[m].phase = MP_SEND | mshr[m].phase = MP_WAIT | mshr[m].phase = MP_BEAT |
           mshr[m].phase = MP_FILL | mshr[m].phase = MP_FILLING;
  endif;
  return true;
end;

-- A way stays reserved until its MSHR frees, so a filled line waits for its
-- first use.
function reserved(w: Way): boolean;
begin
  return exists m: Midx do mshr[m].valid & mshr[m].way = w endexists;
end;

function free_mshrs(): 0..2;
var n: 0..2;
begin
  n := 0;
  for m: Midx do
    if !mshr[m].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function writeback_open(l: Line): boolean;
begin
  return (wb_valid & wb_line = l) | (outside_wait & outside_line = l) |
         exists m: Midx do mshr[m].valid & mshr[m].ev_wait & mshr[m].ev_line = l endexists;
end;

procedure free_mshr(m: Midx);
begin
  undefine mshr[m];
  mshr[m].valid := false;
  mshr[m].ev_wait := false;
end;

procedure d_push(kind: DKind; m: Midx; line: Line);
begin
  assert d_count < 5 "D queue overflow";
  undefine d_q[d_count];
  d_q[d_count].kind := kind;
  d_q[d_count].m := m;
  d_q[d_count].line := line;
  d_count := d_count + 1;
end;

procedure d_push_wb_ack(line: Line);
begin
  assert d_count < 5 "D queue overflow";
  undefine d_q[d_count];
  d_q[d_count].kind := D_WB_ACK;
  d_q[d_count].line := line;
  d_count := d_count + 1;
end;

procedure d_pop();
begin
  for i: 0..3 do
    if i + 1 < d_count then
      d_q[i] := d_q[i + 1];
    endif;
  endfor;
  d_count := d_count - 1;
  undefine d_q[d_count];
end;

-- Victim for a new MSHR: an invalid way that no MSHR has reserved. With two
-- lines a load or CSB miss never needs to evict a valid way, and the outside
-- miss names the line it evicts.
procedure pick_victim(var ok: boolean; var w: Way);
begin
  ok := false;
  for x: Way do
    if !reserved(x) & state[x] = I then
      ok := true;
      w := x;
    endif;
  endfor;
end;

-- The way an outside miss may evict: valid, unreserved, not the CSB line,
-- with the writeback buffer free if dirty, and only when no invalid way is free.
function evictable(l: Line): boolean;
var ok: boolean;
    w: Way;
begin
  pick_victim(ok, w);
  if ok then
    return false;
  endif;
  return exists x: Way do
    state[x] != I & tag[x] = l & !reserved(x) & !(csb_valid & csb_line = l) &
    (state[x] != M | !wb_valid)
  endexists;
end;

procedure find_way(l: Line; var ok: boolean; var w: Way);
begin
  ok := false;
  for x: Way do
    if state[x] != I & tag[x] = l then
      ok := true;
      w := x;
    endif;
  endfor;
end;

procedure find_mshr(l: Line; var ok: boolean; var m: Midx);
begin
  ok := false;
  for x: Midx do
    if mshr[x].valid & mshr[x].line = l then
      ok := true;
      m := x;
    endif;
  endfor;
end;

procedure find_free(var ok: boolean; var m: Midx);
begin
  ok := false;
  for x: Midx do
    if !mshr[x].valid then
      ok := true;
      m := x;
    endif;
  endfor;
end;

-- Allocation with eviction, in P2. got is false when the request must come
-- back later.
procedure allocate(l: Line; kind: AKind; owner: Owner; var got: boolean; var m: Midx;
                   var data_read: boolean);
var w: Way;
    have_way: boolean;
begin
  find_free(got, m);
  if kind = UPGRADE then
    find_way(l, have_way, w);
  else
    pick_victim(have_way, w);
  endif;
  if !got | !have_way then
    got := false;
    return;
  endif;
  mshr[m].valid := true;
  mshr[m].line := l;
  mshr[m].kind := kind;
  mshr[m].way := w;
  mshr[m].owner := owner;
  mshr[m].phase := MP_SEND;
  mshr[m].excl := kind != READ_SHARED;
  mshr[m].ev_wait := false;
  undefine mshr[m].ev_line;
  if kind != UPGRADE & state[w] != I then
    if state[w] = M then
      -- victim data is read now and reaches the writeback buffer in P3
      data_read := true;
      op_val := data[w];
      op_data := true;
      op_line := tag[w];
      mshr[m].ev_wait := true;
      mshr[m].ev_line := tag[w];
    endif;
    state[w] := I;
  endif;
end;

-- The load's own grant is acknowledged after its next attempt, used or not.
procedure load_attempted(l: Line);
var ok: boolean;
    m: Midx;
begin
  find_mshr(l, ok, m);
  if ok then
    if mshr[m].owner = OWN_LOAD & mshr[m].phase = MP_USE then
      mshr[m].phase := MP_ACK;
    endif;
  endif;
end;

-- ONE CLOCK CYCLE
-- Every block reads the flops as they were at the start of the cycle (the *0
-- copies) and writes their next values.
procedure cycle(ld_go: boolean; ld_new: Line; ev: Event; e_line: Line; e_val: Val);
var
  state0: array[Way] of CState;
  tag0: array[Way] of Line;
  data0: array[Way] of Val;
  mshr0: array[Midx] of Mshr;
  busy0: array[Midx] of boolean;
  free0: 0..2;
  last_val0: array[Line] of Val;
  op_valid0: boolean;
  wb_valid0: boolean;
  ld_stage0: LdStage;
  csb_valid0: boolean;
  csb_line0: Line;
  csb_val0: Val;
  csb_hit0: boolean;       -- the CSB entry holds the bytes that loads read
  csb_state0: CsbState;
  ctl_read: boolean;       -- controller reads the data array in this cycle
  c_ready: boolean;
  w: Way;
  m: Midx;
  have_way: boolean;
  have_mshr: boolean;
  got: boolean;
  reserved: boolean;
  beats: boolean;
  msg: DMsg;
  next_ld: LdStage;
begin
  state0 := state;
  tag0 := tag;
  data0 := data;
  mshr0 := mshr;
  for x: Midx do
    busy0[x] := busy(x);
  endfor;
  free0 := free_mshrs();
  last_val0 := last_val;
  op_valid0 := op_valid;
  wb_valid0 := wb_valid;
  ld_stage0 := ld_stage;
  csb_valid0 := csb_valid;
  csb_hit0 := false;
  if csb_valid then
    csb_line0 := csb_line;
    csb_state0 := csb_state;
    if csb_cover then
      csb_val0 := csb_val;
      csb_hit0 := true;
    else
      undefine csb_val0;
    endif;
  else
    undefine csb_line0;
    undefine csb_val0;
    undefine csb_state0;
  endif;
  ctl_read := false;
  c_ready := ev != EV_C_STALL;
  next_ld := ld_stage;

  -- CONTROLLER P3
  if op_valid & op_stage = 3 then
    switch op_kind
      case OP_FILL:
        if op_state_pending then
          if mshr[op_m].excl then
            state[mshr[op_m].way] := E;
          else
            state[mshr[op_m].way] := S;
          endif;
        endif;
        -- A prefetch that no requester has joined has no attempt to wait for.
        if mshr[op_m].owner = OWN_PREFETCH & PREFETCH_ACK_AT_FILL then
          mshr[op_m].phase := MP_ACK;
        else
          mshr[op_m].phase := MP_USE;
        endif;
        op_valid := false;
      case OP_LOAD, OP_CSB, OP_EVICT, OP_PREFETCH:
        if op_data then
          assert !wb_valid "writeback buffer taken twice";
          wb_valid := true;
          wb_line := op_line;
          wb_val := op_val;
        endif;
        op_valid := false;
      case OP_PROBE:
        -- the answer waits for channel C, and a writeback goes first
        if c_ready & !wb_valid0 then
          if op_data then
            mem[op_line] := op_val;
          endif;
          assert mem[op_line] = last_val[op_line] "probe answer left the L2 with a stale value";
          if op_inv then
            view[op_line] := VN;
          elsif view[op_line] = VX then
            view[op_line] := VS;
          endif;
          p_out := false;
          undefine b_line;
          undefine b_inv;
          op_valid := false;
        endif;
    endswitch;
    if !op_valid then
      undefine op_kind;
      undefine op_stage;
      undefine op_m;
      undefine op_line;
      undefine op_inv;
      undefine op_val;
      undefine op_data;
      undefine op_state_pending;
    endif;
  endif;

  -- CONTROLLER P2
  if op_valid & op_stage = 2 then
    op_stage := 3;
    op_data := false;
    switch op_kind
      case OP_FILL:
        m := op_m;
        w := mshr[m].way;
        if mshr[m].kind != UPGRADE | state0[w] = I then
          assert state0[w] = I "tag written while the way is valid";
          tag[w] := mshr[m].line;
          op_state_pending := STATE_AFTER_TAG = 2;
          if STATE_AFTER_TAG = 1 then
            if mshr[m].excl then
              state[w] := E;
            else
              state[w] := S;
            endif;
          endif;
        else
          assert state0[w] = S "dataless Grant after the copy was lost";
          op_state_pending := true;
        endif;

      case OP_PROBE:
        find_mshr(op_line, have_mshr, m);
        if have_mshr then
          assert mshr[m].phase = MP_SEND | mshr[m].phase = MP_WAIT | mshr[m].phase = MP_WB_ACK
            "probe between grant and CompAck";
        endif;
        find_way(op_line, have_way, w);
        if have_way then
          if state0[w] = M then
            ctl_read := true;
            op_val := data0[w];
            op_data := true;
          endif;
          if op_inv then
            state[w] := I;
          else
            state[w] := S;
          endif;
        endif;

      case OP_CSB:
        find_way(op_line, have_way, w);
        find_mshr(op_line, have_mshr, m);
        -- the entry's own grant is acknowledged after this attempt, whatever its answer
        if have_mshr & mshr[m].owner = OWN_CSB & mshr[m].phase = MP_USE then
          mshr[m].phase := MP_ACK;
        endif;
        if have_way & (state0[w] = E | state0[w] = M) then
          -- written at the end of this cycle, which is also the answer cycle
          if csb_cover then
            data[w] := csb_val;
            last_val[op_line] := csb_val;
          endif;
          state[w] := M;
          csb_valid := false;
          undefine csb_line;
          undefine csb_val;
          undefine csb_cover;
          undefine csb_state;
          undefine csb_m;
        elsif have_mshr then
          csb_state := CS_WAIT;
          csb_m := m;
        elsif free0 = 2 then
          -- the CSB head may take an MSHR only while the last one stays free
          if have_way then
            allocate(op_line, UPGRADE, OWN_CSB, got, m, ctl_read);
          else
            allocate(op_line, READ_UNIQUE, OWN_CSB, got, m, ctl_read);
          endif;
          if got then
            csb_state := CS_WAIT;
            csb_m := m;
          else
            csb_state := CS_CLOSED;
          endif;
        else
          csb_state := CS_CLOSED;
        endif;

      case OP_EVICT:
        have_way := evictable(op_line);
        if have_way then
          find_way(op_line, have_way, w);
        endif;
        if have_way then
          if state0[w] = M then
            ctl_read := true;
            op_val := data0[w];
            op_data := true;
            op_line := tag0[w];
            outside_wait := true;
            outside_line := tag0[w];
          endif;
          state[w] := I;
        endif;

      case OP_PREFETCH:
        -- Dropped for a line held unique, merged into a busy MSHR of its
        -- line, and dropped for a line whose grant owes its CompAck.
        find_way(op_line, have_way, w);
        find_mshr(op_line, have_mshr, m);
        if have_way & (state0[w] = E | state0[w] = M) then
        elsif have_mshr & busy0[m] then
        elsif have_mshr & PREFETCH_CHECKS_OWED then
        elsif free0 >= PREFETCH_FREE then
          if have_way then
            allocate(op_line, UPGRADE, OWN_PREFETCH, got, m, ctl_read);
          else
            allocate(op_line, READ_UNIQUE, OWN_PREFETCH, got, m, ctl_read);
          endif;
        endif;

      case OP_LOAD:
        find_way(ld_line, have_way, w);
        find_mshr(ld_line, have_mshr, m);
        if have_way then
          next_ld := LD_E1;
        elsif have_mshr then
          next_ld := LD_SLEEP;
          ld_m := m;
          -- the oldest load that joins a prefetch before its fill holds its CompAck
          if mshr[m].owner = OWN_PREFETCH & busy0[m] then
            mshr[m].owner := OWN_LOAD;
          endif;
        elsif free0 = 0 then
          next_ld := LD_FULL;
        else
          allocate(ld_line, READ_SHARED, OWN_LOAD, got, m, ctl_read);
          if got then
            next_ld := LD_SLEEP;
            ld_m := m;
          else
            next_ld := LD_E1;
          endif;
        endif;
    endswitch;
  endif;

  -- CONTROLLER P1
  if op_valid & op_stage = 1 then
    op_stage := 2;
  endif;

  -- ARBITER
  -- An operation enters only when the pipeline was empty at the start of the
  -- cycle, because every operation is to the one set. The load goes first,
  -- then fill completions, then probes, then the CSB, then victims of
  -- outside misses, then a prefetch. From the first beat of the grant of the
  -- MSHR that the load sleeps on until its fill enters, the set is reserved
  -- for the load and fills, and other fills wait until that fill is ready.
  -- A probe respects the reservation only once the last beat is in, because
  -- the L2 may hold the last beat for any time. The RTL also holds a probe in
  -- the first cycles of the beats, which this model leaves out.
  reserved := false;
  beats := false;
  if ld_stage0 = LD_SLEEP then
    reserved := mshr0[ld_m].phase = MP_BEAT | mshr0[ld_m].phase = MP_FILL;
    beats := mshr0[ld_m].phase = MP_BEAT;
  endif;
  if !op_valid0 then
    got := false;
    for x: Midx do
      if mshr0[x].valid & mshr0[x].phase = MP_FILL & !beats then
        got := true;
        m := x;
      endif;
    endfor;
    if ld_stage0 = LD_MISS then
      op_valid := true;
      op_kind := OP_LOAD;
      op_line := ld_line;
    elsif got then
      op_valid := true;
      op_kind := OP_FILL;
      op_m := m;
      mshr[m].phase := MP_FILLING;
    elsif reserved & !beats then
    elsif b_valid & !(wb_valid0 & wb_line = b_line) then
      -- a probe to a line still in the writeback buffer waits for the Writeback
      op_valid := true;
      op_kind := OP_PROBE;
      op_line := b_line;
      op_inv := b_inv;
      b_valid := false;
      p_out := true;
    elsif reserved then
    elsif csb_valid0 & csb_state0 = CS_CLOSED then
      op_valid := true;
      op_kind := OP_CSB;
      op_line := csb_line0;
      csb_state := CS_SENT;
    elsif evict_req then
      op_valid := true;
      op_kind := OP_EVICT;
      op_line := evict_line;
      evict_req := false;
      undefine evict_line;
    elsif ev = EV_PREFETCH then
      -- the prefetch queue is not modelled, and a request that loses the
      -- arbiter is dropped
      op_valid := true;
      op_kind := OP_PREFETCH;
      op_line := e_line;
    endif;
    if op_valid then
      op_stage := 1;
    endif;
  endif;

  -- LOAD PIPE
  switch ld_stage0
    case LD_IDLE:
      if ld_go then
        next_ld := LD_E1;
        ld_line := ld_new;
      endif;
    case LD_E1:
      ld_tag := tag0;
      next_ld := LD_E2;
    case LD_E2:
      -- E1 tag against the state flops, data of the hit way, CSB search
      have_way := false;
      for x: Way do
        if state0[x] != I & ld_tag[x] = ld_line then
          have_way := true;
          w := x;
        endif;
      endfor;
      if csb_hit0 & csb_line0 = ld_line then
        ld_expect := csb_val0;
      else
        ld_expect := last_val0[ld_line];
      endif;
      if csb_hit0 & csb_line0 = ld_line then
        ld_val := csb_val0;
        next_ld := LD_E3;
      elsif !have_way then
        next_ld := LD_MISS;
        load_attempted(ld_line);
      elsif ctl_read then
        next_ld := LD_E1;
        load_attempted(ld_line);
      else
        ld_val := data0[w];
        next_ld := LD_E3;
      endif;
      undefine ld_tag;
    case LD_E3:
      assert ld_val = ld_expect "load returned a stale value";
      load_attempted(ld_line);
      next_ld := LD_IDLE;
    case LD_SLEEP:
      if !busy0[ld_m] then
        next_ld := LD_E1;
      endif;
    case LD_FULL:
      if free0 > 0 then
        next_ld := LD_E1;
      endif;
  endswitch;
  if next_ld != LD_E3 then
    undefine ld_val;
    undefine ld_expect;
  endif;
  if next_ld = LD_IDLE then
    undefine ld_line;
  endif;
  if next_ld != LD_SLEEP then
    undefine ld_m;
  endif;
  ld_stage := next_ld;

  -- CSB ENTRY
  if csb_valid0 & csb_state0 = CS_WAIT then
    if !busy0[csb_m] then
      csb_state := CS_CLOSED;
      undefine csb_m;
    endif;
  endif;
  if ev = EV_STORE | ev = EV_STORE_OTHER then
    csb_valid := true;
    csb_line := e_line;
    csb_cover := ev = EV_STORE;
    if csb_cover then
      csb_val := e_val;
    endif;
    csb_state := CS_CLOSED;
  endif;

  -- MSHR REQUESTS AND COMPACK
  for x: Midx do
    if mshr0[x].valid & mshr0[x].phase = MP_SEND & !writeback_open(mshr[x].line) & a_count < 2 then
      assert !ack_pending[mshr[x].line] "request for a line whose grant is not acknowledged";
      a_q[a_count] := x;
      a_count := a_count + 1;
      mshr[x].phase := MP_WAIT;
    elsif mshr0[x].valid & mshr0[x].phase = MP_ACK then
      ack_pending[mshr[x].line] := false;
      if mshr[x].ev_wait then
        mshr[x].phase := MP_WB_ACK;
      else
        free_mshr(x);
      endif;
    endif;
  endfor;

  -- WRITEBACK ON CHANNEL C
  if wb_valid0 & c_ready then
    assert view[wb_line] = VX "Writeback from a non-owner";
    mem[wb_line] := wb_val;
    view[wb_line] := VN;
    d_push_wb_ack(wb_line);
    wb_valid := false;
    undefine wb_line;
    undefine wb_val;
  endif;

  -- CHANNEL D, ALWAYS ACCEPTED
  if ev = EV_DELIVER then
    msg := d_q[0];
    d_pop();
    switch msg.kind
      case D_BEAT1:
        assert mshr[msg.m].valid & mshr[msg.m].phase = MP_WAIT "beat without a request";
        assert !((b_valid | p_out) & b_line = msg.line) "grant while a probe is unanswered";
        data[mshr[msg.m].way] := msg.val;
        mshr[msg.m].phase := MP_BEAT;
      case D_BEAT2:
        assert mshr[msg.m].valid & mshr[msg.m].phase = MP_BEAT "second beat out of order";
        mshr[msg.m].phase := MP_FILL;
      case D_GRANT:
        assert mshr[msg.m].valid & mshr[msg.m].phase = MP_WAIT "Grant without a request";
        assert !((b_valid | p_out) & b_line = msg.line) "grant while a probe is unanswered";
        mshr[msg.m].phase := MP_FILL;
      case D_WB_ACK:
        if outside_wait & outside_line = msg.line then
          outside_wait := false;
          undefine outside_line;
        endif;
        for x: Midx do
          if mshr[x].valid & mshr[x].ev_wait & mshr[x].ev_line = msg.line then
            mshr[x].ev_wait := false;
            undefine mshr[x].ev_line;
            if mshr[x].phase = MP_WB_ACK then
              free_mshr(x);
            endif;
          endif;
        endfor;
    endswitch;
  endif;

  -- L2 SERVES THE OLDEST REQUEST
  if ev = EV_SERVE then
    m := a_q[0];
    if a_count > 1 then
      a_q[0] := a_q[1];
    else
      undefine a_q[0];
    endif;
    undefine a_q[1];
    a_count := a_count - 1;
    ack_pending[mshr[m].line] := true;
    assert mshr[m].kind != UPGRADE | view[mshr[m].line] != VX "Upgrade from an owner";
    if mshr[m].kind = UPGRADE & view[mshr[m].line] = VS then
      d_push(D_GRANT, m, mshr[m].line);
    else
      d_push(D_BEAT1, m, mshr[m].line);
      d_q[d_count - 1].val := mem[mshr[m].line];
      d_push(D_BEAT2, m, mshr[m].line);
    endif;
    if mshr[m].kind = READ_SHARED then
      view[mshr[m].line] := VS;
    else
      view[mshr[m].line] := VX;
    endif;
  endif;

  -- L2 SENDS A PROBE, OR THE SECOND AGENT WRITES A LINE THE L1 DOES NOT HOLD
  if ev = EV_PROBE_INV | ev = EV_PROBE_SHARED then
    b_valid := true;
    b_line := e_line;
    b_inv := ev = EV_PROBE_INV;
  endif;
  if ev = EV_EVICT then
    evict_req := true;
    evict_line := e_line;
  endif;
  if ev = EV_AGENT_WRITE then
    mem[e_line] := e_val;
    last_val[e_line] := e_val;
  endif;
end;

-- INITIAL STATE
-- Reset clears the state flops. The tag and data RAMs keep whatever they held.
ruleset v: Val; t: Line do
  startstate "reset"
  begin
    undefine data;
    for w: Way do
      tag[w] := t;
    endfor;

    for w: Way do
      state[w] := I;
    endfor;
    for m: Midx do
      free_mshr(m);
    endfor;
    wb_valid := false;
    undefine wb_line;
    undefine wb_val;
    evict_req := false;
    undefine evict_line;
    outside_wait := false;
    undefine outside_line;
    op_valid := false;
    undefine op_kind;
    undefine op_stage;
    undefine op_m;
    undefine op_line;
    undefine op_inv;
    undefine op_val;
    undefine op_data;
    undefine op_state_pending;
    ld_stage := LD_IDLE;
    undefine ld_line;
    undefine ld_tag;
    undefine ld_val;
    undefine ld_expect;
    undefine ld_m;
    csb_valid := false;
    undefine csb_line;
    undefine csb_val;
    undefine csb_cover;
    undefine csb_state;
    undefine csb_m;
    a_count := 0;
    undefine a_q;
    d_count := 0;
    undefine d_q;
    for l: Line do
      view[l] := VN;
      ack_pending[l] := false;
      mem[l] := v;
      last_val[l] := v;
    endfor;
    b_valid := false;
    undefine b_line;
    undefine b_inv;
    p_out := false;
  end;
end;

-- ENVIRONMENT
-- In any cycle the load may issue, and at most one other event happens: a
-- store enters the empty CSB entry, a miss to a line outside the model asks
-- for a victim, channel C is not ready, the L2 serves the
-- oldest request, delivers the next D message or sends a probe, or the second
-- agent writes a line that the L1 does not hold.
function line_quiet(l: Line): boolean;
begin
  return !((b_valid | p_out) & b_line = l) & !ack_pending[l];
end;

function event_allowed(ev: Event; l: Line): boolean;
begin
  switch ev
    case EV_NONE:
      return true;
    case EV_C_STALL:
      return !PREFETCH_SCOPE;
    case EV_STORE:
      return !csb_valid;
    case EV_STORE_OTHER:
      return !csb_valid & !PREFETCH_SCOPE;
    case EV_EVICT:
      return !evict_req & !outside_wait & !(op_valid & op_kind = OP_EVICT) & evictable(l);
    case EV_SERVE:
      return a_count > 0 & line_quiet(mshr[a_q[0]].line);
    case EV_DELIVER:
      return d_count > 0;
    case EV_PROBE_INV, EV_PROBE_SHARED:
      return !b_valid & !p_out & view[l] != VN & !ack_pending[l];
    case EV_AGENT_WRITE:
      return view[l] = VN & line_quiet(l) & !(wb_valid & wb_line = l) & !PREFETCH_SCOPE;
    case EV_PREFETCH:
      -- A prefetch starts while the CSB entry is empty, because its store
      -- reaches the CSB later, and while no probe is offered or answered.
      -- One that would be dropped for lack of an MSHR is left out.
      return PREFETCH_SCOPE & !op_valid & !evict_req & !csb_valid & !b_valid & !p_out &
             (free_mshrs() >= PREFETCH_FREE |
              exists x: Midx do mshr[x].valid & mshr[x].line = l endexists);
  endswitch;
end;

function quiet(): boolean;
begin
  return ld_stage = LD_IDLE & !csb_valid & !op_valid & !wb_valid & a_count = 0 & d_count = 0 &
         !b_valid & !p_out & !evict_req & !outside_wait &
         forall x: Midx do !mshr[x].valid endforall;
end;

-- While draining, the only events are D deliveries, then serving requests,
-- so every cycle is decided.
function drain_event(): Event;
begin
  if d_count > 0 then
    return EV_DELIVER;
  elsif a_count > 0 & line_quiet(mshr[a_q[0]].line) then
    return EV_SERVE;
  endif;
  return EV_NONE;
end;

ruleset ld_go: boolean; ld_new: Line; ev: Event; e_line: Line; e_val: Val do
  rule "cycle"
    (ld_go -> ld_stage = LD_IDLE) & event_allowed(ev, e_line)
  ==>
  begin
    cycle(ld_go, ld_new, ev, e_line, e_val);
  end;
end;

-- PROGRESS
-- From any state that is not idle, new work stops and the L2 answers at once,
-- and the model must be idle within DRAIN_LIMIT cycles. The drain runs as one
-- step, so its cycles add no states. Each state it passes through can also be
-- reached by the rule above, where the invariants are checked.
rule "new work stops"
  !quiet()
==>
var
  cycles: 0..DRAIN_LIMIT;
  any_line: Line;
begin
  -- a defined value for the arguments that drain events do not read
  for x: Way do
    any_line := tag[x];
  endfor;
  cycles := 0;
  while !quiet() do
    assert cycles < DRAIN_LIMIT "no progress once new work stops";
    cycle(false, any_line, drain_event(), any_line, mem[any_line]);
    cycles := cycles + 1;
  end;
end;

-- PROPERTIES
invariant "one way per line"
  forall x: Way do forall y: Way do
    (x != y & state[x] != I & state[y] != I) -> tag[x] != tag[y]
  endforall endforall;

invariant "a valid way holds the last value written"
  forall x: Way do
    state[x] != I -> data[x] = last_val[tag[x]]
  endforall;

invariant "ownership agrees with the L2"
  forall x: Way do
    (state[x] = E | state[x] = M) -> view[tag[x]] = VX
  endforall;

invariant "one MSHR per line"
  forall x: Midx do forall y: Midx do
    (x != y & mshr[x].valid & mshr[y].valid) -> mshr[x].line != mshr[y].line
  endforall endforall;

-- REACHED RACES
-- A cover that is never reached fails the run, so the races below are known
-- to occur in the checked state space.
cover "a load holds a tag that has been rewritten since E1"
  ld_stage = LD_E2 & exists x: Way do ld_tag[x] != tag[x] endexists;

cover "a ProbeInvalidate meets an Upgrade in flight"
  op_valid & op_kind = OP_PROBE & op_inv & op_stage = 2 &
  exists x: Midx do
    mshr[x].valid & mshr[x].kind = UPGRADE & mshr[x].phase = MP_WAIT & mshr[x].line = op_line
  endexists;

cover "an Upgrade that lost its copy gets its data"
  exists x: Midx do mshr[x].valid & mshr[x].kind = UPGRADE & mshr[x].phase = MP_BEAT endexists;

cover "a probe waits for the writeback buffer"
  wb_valid & b_valid & b_line = wb_line;

cover "a request waits for the WbAck of its line"
  exists x: Midx do
    mshr[x].valid & mshr[x].phase = MP_SEND & writeback_open(mshr[x].line)
  endexists;

cover "the CSB entry waits on the load's MSHR"
  csb_valid & csb_state = CS_WAIT & mshr[csb_m].valid & mshr[csb_m].owner = OWN_LOAD;

-- Outside PREFETCH_SCOPE only, because it needs a store that does not cover
-- the load.
cover "the load sleeps on the CSB's MSHR"
  PREFETCH_SCOPE | ld_stage = LD_SLEEP & mshr[ld_m].valid & mshr[ld_m].owner = OWN_CSB;

cover "both MSHRs in use"
  forall x: Midx do mshr[x].valid endforall;

cover "a probe takes dirty data from the line of the CSB entry"
  op_valid & op_kind = OP_PROBE & op_stage = 3 & op_data & csb_valid & csb_line = op_line;

cover "the load's grant is acknowledged after an attempt that did not use it"
  ld_stage = LD_E1 &
  exists x: Midx do
    mshr[x].valid & mshr[x].owner = OWN_LOAD & mshr[x].phase = MP_ACK & mshr[x].line = ld_line
  endexists;

cover "a probe meets a prefetch before its grant"
  !PREFETCH_SCOPE | op_valid & op_kind = OP_PROBE & op_stage = 2 &
  exists x: Midx do
    mshr[x].valid & mshr[x].owner = OWN_PREFETCH & mshr[x].phase = MP_WAIT & mshr[x].line = op_line
  endexists;

cover "a prefetch's Upgrade lost its copy and gets its data"
  !PREFETCH_SCOPE | exists x: Midx do
    mshr[x].valid & mshr[x].owner = OWN_PREFETCH & mshr[x].kind = UPGRADE & mshr[x].phase = MP_BEAT
  endexists;

cover "a prefetch's read waits for the Writeback of its line"
  !PREFETCH_SCOPE | exists x: Midx do
    mshr[x].valid & mshr[x].owner = OWN_PREFETCH & mshr[x].phase = MP_SEND & writeback_open(mshr[x].line)
  endexists;

cover "the CSB entry waits on a prefetch"
  !PREFETCH_SCOPE | csb_valid & csb_state = CS_WAIT & mshr[csb_m].valid & mshr[csb_m].owner = OWN_PREFETCH;

cover "the load sleeps on a prefetch it joined"
  !PREFETCH_SCOPE | ld_stage = LD_SLEEP & mshr[ld_m].valid & mshr[ld_m].owner = OWN_LOAD & mshr[ld_m].kind = READ_UNIQUE;

cover "a prefetch and another MSHR in use"
  !PREFETCH_SCOPE | exists x: Midx do
    mshr[x].valid & mshr[x].owner = OWN_PREFETCH &
    exists y: Midx do y != x & mshr[y].valid & mshr[y].owner != OWN_PREFETCH endexists
  endexists;
