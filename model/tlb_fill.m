-- SIZES
const
  PORTS: 2;
  WALKS: 2;
  WAYS: 2;

-- PROTOCOL CHOICES
-- Each of these is set as the specification requires. run.sh flips them in a
-- copy to reproduce the counterexample that led to each rule.
  STOP_NEW_MISSES: true;   -- no miss enters the arbiter from acceptance until the L2's done
  WALKER_MARKS: true;      -- the walker marks its walks and the result at its output
  TABLE_MARKS: true;       -- the mark sets a flag on every miss-table entry
  MARK_PIPELINE: true;     -- the mark reaches the op being arbitrated and every stage
  WAIT_FOR_IDLE: true;     -- the fence is applied only once the pipeline is empty
  WAITERS_AT_FILL: true;   -- a walk result reads its waiting ports in the fill stage
  RETRY_WHEN_FULL: true;   -- a miss that finds the table full is answered RETRY

type
  Port: 0..PORTS-1;
  Walk: 0..WALKS-1;
  Way: 0..WAYS-1;
  Stage: 1..3;
  Page: scalarset(2);

  -- Ghost state of a translation: STALE once a fence for its page is accepted
  -- after it was read, DEAD once that fence's L1 compare has run.
  Ghost: enum { FRESH, STALE, DEAD };
  OpKind: enum { OP_LOOKUP, OP_DONE };
  FillKind: enum { FILL_INSTALL, FILL_FAULT, FILL_RETRY };
  MissState: enum { MS_NONE, MS_QUEUED, MS_ACCEPTED };
  FencePhase: enum { FP_IDLE, FP_WAIT, FP_APPLY, FP_READ, FP_CLEAR, FP_DONE };
  Ports: array[Port] of boolean;

  Op: record
    valid: boolean;
    kind: OpKind;
    page: Page;
    port: Port;       -- lookup
    walk: Walk;       -- walk result
    marked: boolean;
    found: boolean;   -- lookup hit, or walk result is a translation
    ghost: Ghost;     -- of the translation read
    ports: Ports;     -- waiters taken at arbitration (WAITERS_AT_FILL false)
  end;

  Entry: record
    valid: boolean;
    page: Page;
    wait: Ports;
    issued: boolean;
    marked: boolean;
  end;

  WalkState: record
    busy: boolean;
    ready: boolean;   -- result read and waiting in the walker
    found: boolean;
    ghost: Ghost;
    marked: boolean;
  end;

  Way2: record
    valid: boolean;
    page: Page;
    ghost: Ghost;
  end;

  Slot: record
    valid: boolean;   -- translation or buffered fault
    ghost: Ghost;
  end;

var
  -- PORTS AND THEIR L1S
  miss: array[Port] of MissState;
  miss_page: array[Port] of Page;
  l1: array[Port] of array[Page] of Slot;

  -- L2
  ram: array[Way] of Way2;
  plru: Way;
  pipe: array[Stage] of Op;
  table: array[Walk] of Entry;
  rr: Port;

  -- WALKER
  walk: array[Walk] of WalkState;
  out_valid: boolean;
  out_id: Walk;

  -- FENCE
  fence_req: boolean;
  fence_all: boolean;
  fence_page: Page;
  phase: FencePhase;
  inval_ways: array[Way] of boolean;   -- ways matched by the set read
  fences_over: boolean;                -- no further fence is sent

-- HELPERS
function matches(p: Page): boolean;
begin
  return fence_all | p = fence_page;
end;

procedure stale(var g: Ghost; p: Page);
begin
  if g = FRESH & matches(p) then
    g := STALE;
  endif;
end;

procedure kill(var g: Ghost);
begin
  if g = STALE then
    g := DEAD;
  endif;
end;

procedure clear_op(var o: Op);
begin
  undefine o;
  o.valid := false;
end;

procedure clear_entry(w: Walk);
begin
  undefine table[w];
  table[w].valid := false;
end;

procedure clear_walk(w: Walk);
begin
  undefine walk[w];
  walk[w].busy := false;
end;

procedure no_ports(var s: Ports);
begin
  for p: Port do
    s[p] := false;
  endfor;
end;

function pipe_empty(): boolean;
begin
  return forall s: Stage do !pipe[s].valid endforall;
end;

-- A walk result writes the RAM in the cycle after its arbitration, so that
-- cycle is given to no other op.
function installing(o: Op): boolean;
begin
  return o.valid & o.kind = OP_DONE & o.found & !o.marked;
end;

procedure retry(p: Port; pg: Page);
begin
  assert miss[p] = MS_ACCEPTED & miss_page[p] = pg "fill without a miss";
  miss[p] := MS_NONE;
  undefine miss_page[p];
end;

-- A fault goes to the fault buffer, which every fence clears like an entry.
procedure deliver(p: Port; pg: Page; g: Ghost);
begin
  retry(p, pg);
  assert g != DEAD "a translation read before a fence is used after its L1 compare";
  l1[p][pg].valid := true;
  l1[p][pg].ghost := g;
end;

procedure install(pg: Page; g: Ghost);
var w: Way;
var found: boolean;
begin
  assert g != DEAD "a translation read before a fence is installed in the L2 after its L1 compare";
  found := false;
  for x: Way do
    if ram[x].valid & ram[x].page = pg then
      found := true;
      w := x;
    endif;
  endfor;
  if !found then
    w := plru;
    for x: Way do
      if !ram[x].valid then
        w := x;
      endif;
    endfor;
  endif;
  ram[w].valid := true;
  ram[w].page := pg;
  ram[w].ghost := g;
  plru := (w = 0) ? 1 : 0;
end;

-- ENVIRONMENT
ruleset p: Port; pg: Page do
  rule "a port misses"
    miss[p] = MS_NONE
  ==>
  begin
    miss[p] := MS_QUEUED;
    miss_page[p] := pg;
  end;
end;

ruleset w: Walk; found: boolean do
  rule "a walk reads its last PTE"
    walk[w].busy & !walk[w].ready
  ==>
  begin
    walk[w].ready := true;
    walk[w].found := found;
  end;
end;

ruleset w: Walk do
  rule "the walker offers a result"
    walk[w].busy & walk[w].ready & !out_valid
  ==>
  begin
    out_valid := true;
    out_id := w;
  end;
end;

ruleset all: boolean; pg: Page do
  rule "the core sends a fence"
    !fence_req & phase = FP_IDLE & !fences_over
  ==>
  begin
    fence_req := true;
    fence_all := all;
    fence_page := pg;
    if all then
      undefine fence_page;
    endif;
  end;
end;

-- A hang that only a fence would end is still a hang, so the model may stop
-- sending fences at any point.
rule "fences stop"
  !fences_over & !fence_req & phase = FP_IDLE
==>
begin
  fences_over := true;
end;

-- CLOCK
rule "clock"
  true
==>
var
  accept: boolean;
  stop: boolean;
  mark: boolean;
  blocked: boolean;
  stall: boolean;
  next: Op;
  s3: Op;
  e: Walk;
  free: boolean;
  kind: FillKind;
  granted: boolean;
  waiting: boolean;
  p: Port;
  idle: boolean;
  reading: boolean;
begin
  idle := pipe_empty();

  -- FENCE INPUTS OF THIS CYCLE
  accept := fence_req & phase = FP_IDLE;
  mark := accept;
  stop := accept | phase != FP_IDLE;

  -- FILL STAGE
  stall := false;
  s3 := pipe[3];
  if s3.valid & s3.kind = OP_LOOKUP then
    if s3.marked then
      retry(s3.port, s3.page);
    elsif s3.found then
      deliver(s3.port, s3.page, s3.ghost);
    elsif exists x: Walk do table[x].valid & table[x].page = s3.page endexists then
      for x: Walk do
        if table[x].valid & table[x].page = s3.page then
          table[x].wait[s3.port] := true;
        endif;
      endfor;
    elsif exists x: Walk do !table[x].valid endexists then
      free := false;
      for x: Walk do
        if !free & !table[x].valid then
          free := true;
          table[x].valid := true;
          table[x].page := s3.page;
          no_ports(table[x].wait);
          table[x].wait[s3.port] := true;
          table[x].issued := false;
          table[x].marked := false;
        endif;
      endfor;
    elsif RETRY_WHEN_FULL then
      retry(s3.port, s3.page);
    else
      stall := true;
    endif;
  elsif s3.valid then
    e := s3.walk;
    if s3.marked | (TABLE_MARKS & table[e].marked) then
      kind := FILL_RETRY;
    elsif s3.found then
      kind := FILL_INSTALL;
    else
      kind := FILL_FAULT;
    endif;
    for x: Port do
      if WAITERS_AT_FILL then
        waiting := table[e].wait[x];
      else
        waiting := s3.ports[x];
      endif;
      if waiting & kind = FILL_RETRY then
        retry(x, s3.page);
      elsif waiting then
        deliver(x, s3.page, s3.ghost);
      endif;
    endfor;
    clear_entry(e);
  endif;

  -- INSTALL OF A WALK RESULT
  -- The write is dropped in the cycle of a mark.
  if installing(pipe[1]) & !mark then
    install(pipe[1].page, pipe[1].ghost);
  endif;

  -- L2 INVALIDATION
  -- The set read waits for a walk result that writes the RAM in this cycle.
  -- A fence of everything clears the valid bits over that write.
  reading := (phase = FP_APPLY & !fence_all & !installing(pipe[1])) | phase = FP_READ;
  blocked := phase = FP_APPLY | phase = FP_READ | phase = FP_CLEAR | installing(pipe[1]) | stall;
  if phase = FP_APPLY & fence_all then
    for x: Way do
      undefine ram[x];
      ram[x].valid := false;
    endfor;
  elsif reading then
    for x: Way do
      inval_ways[x] := ram[x].valid & ram[x].page = fence_page;
    endfor;
  elsif phase = FP_CLEAR then
    for x: Way do
      if inval_ways[x] then
        undefine ram[x];
        ram[x].valid := false;
      endif;
    endfor;
    for x: Way do
      undefine inval_ways[x];
    endfor;
  endif;

  -- ARBITER
  clear_op(next);
  if !blocked & out_valid then
    next.valid := true;
    next.kind := OP_DONE;
    next.walk := out_id;
    next.page := table[out_id].page;
    next.found := walk[out_id].found;
    next.ghost := walk[out_id].ghost;
    next.marked := (WALKER_MARKS & walk[out_id].marked) | (TABLE_MARKS & table[out_id].marked) |
                   (MARK_PIPELINE & mark);
    if !WAITERS_AT_FILL then
      next.ports := table[out_id].wait;
    endif;
    clear_walk(out_id);
    out_valid := false;
    undefine out_id;
  elsif !blocked & !(STOP_NEW_MISSES & stop) then
    granted := false;
    for i: 0..PORTS-1 do
      p := (rr + i) % PORTS;
      if !granted & miss[p] = MS_QUEUED then
        granted := true;
        miss[p] := MS_ACCEPTED;
        next.valid := true;
        next.kind := OP_LOOKUP;
        next.port := p;
        next.page := miss_page[p];
        next.marked := MARK_PIPELINE & mark;
        next.found := false;
        for x: Way do
          if ram[x].valid & ram[x].page = miss_page[p] then
            next.found := true;
            next.ghost := ram[x].ghost;
          endif;
        endfor;
        rr := (p + 1) % PORTS;
      endif;
    endfor;
  endif;

  -- PIPELINE ADVANCE
  if stall then
    assert !next.valid "arbitration during a stall";
  else
    pipe[3] := pipe[2];
    pipe[2] := pipe[1];
    pipe[1] := next;
  endif;

  -- WALK START
  -- The walker takes one walk a cycle and its walk id is the entry's.
  free := false;
  for x: Walk do
    if !free & table[x].valid & !table[x].issued then
      free := true;
      table[x].issued := true;
      assert !walk[x].busy "walk id in use";
      walk[x].busy := true;
      walk[x].ready := false;
      walk[x].ghost := FRESH;
      walk[x].marked := false;
    endif;
  endfor;

  -- MARK AND GHOST STATE AT ACCEPTANCE
  if mark then
    for s: Stage do
      if MARK_PIPELINE & pipe[s].valid then
        pipe[s].marked := true;
      endif;
    endfor;
    for x: Walk do
      if TABLE_MARKS & table[x].valid then
        table[x].marked := true;
      endif;
      if WALKER_MARKS & walk[x].busy then
        walk[x].marked := true;
      endif;
    endfor;
  endif;
  if accept then
    for s: Stage do
      if pipe[s].valid & (pipe[s].kind = OP_DONE | pipe[s].found) then
        stale(pipe[s].ghost, pipe[s].page);
      endif;
    endfor;
    for x: Walk do
      if walk[x].busy then
        stale(walk[x].ghost, table[x].page);
      endif;
    endfor;
    for x: Way do
      if ram[x].valid then
        stale(ram[x].ghost, ram[x].page);
      endif;
    endfor;
    for x: Port do
      for pg: Page do
        if l1[x][pg].valid then
          stale(l1[x][pg].ghost, pg);
        endif;
      endfor;
    endfor;
  endif;

  -- FENCE SEQUENCE
  switch phase
    case FP_IDLE:
      if accept then
        fence_req := false;
        phase := WAIT_FOR_IDLE ? FP_WAIT : FP_APPLY;
      endif;
    case FP_WAIT:
      if idle then
        phase := FP_APPLY;
      endif;
    case FP_APPLY:
      -- L1 compare
      for x: Port do
        for pg: Page do
          if l1[x][pg].valid & matches(pg) then
            undefine l1[x][pg];
            l1[x][pg].valid := false;
          endif;
        endfor;
      endfor;
      for s: Stage do
        if pipe[s].valid & (pipe[s].kind = OP_DONE | pipe[s].found) then
          kill(pipe[s].ghost);
        endif;
      endfor;
      for x: Walk do
        if walk[x].busy then
          kill(walk[x].ghost);
        endif;
      endfor;
      for x: Way do
        if ram[x].valid then
          kill(ram[x].ghost);
        endif;
      endfor;
      if fence_all then
        phase := FP_DONE;
      elsif reading then
        phase := FP_CLEAR;
      else
        phase := FP_READ;
      endif;
    case FP_READ:
      phase := FP_CLEAR;
    case FP_CLEAR:
      phase := FP_DONE;
    case FP_DONE:
      phase := FP_IDLE;
      undefine fence_all;
      undefine fence_page;
  endswitch;
end;

startstate
begin
  for p: Port do
    miss[p] := MS_NONE;
    undefine miss_page[p];
    for pg: Page do
      undefine l1[p][pg];
      l1[p][pg].valid := false;
    endfor;
  endfor;
  for x: Way do
    undefine ram[x];
    ram[x].valid := false;
    undefine inval_ways[x];
  endfor;
  plru := 0;
  for s: Stage do
    clear_op(pipe[s]);
  endfor;
  for x: Walk do
    clear_entry(x);
    clear_walk(x);
  endfor;
  rr := 0;
  out_valid := false;
  undefine out_id;
  fence_req := false;
  undefine fence_all;
  undefine fence_page;
  phase := FP_IDLE;
  fences_over := false;
end;

-- PROPERTIES
invariant "a page is valid in at most one way"
  forall x: Way do forall y: Way do
    (x != y & ram[x].valid & ram[y].valid) -> ram[x].page != ram[y].page
  endforall endforall;

invariant "one walk per page"
  forall x: Walk do forall y: Walk do
    (x != y & table[x].valid & table[y].valid) -> table[x].page != table[y].page
  endforall endforall;

invariant "no L1 holds a translation past the L1 compare of its fence"
  forall p: Port do forall pg: Page do
    l1[p][pg].valid -> l1[p][pg].ghost != DEAD
  endforall endforall;

invariant "no L2 entry survives its fence"
  phase = FP_IDLE -> forall x: Way do ram[x].valid -> ram[x].ghost != DEAD endforall;

invariant "a walk runs only for a table entry"
  forall x: Walk do walk[x].busy -> (table[x].valid & table[x].issued) endforall;

liveness "every accepted miss gets its fill"
  forall p: Port do miss[p] != MS_ACCEPTED endforall;

-- REACHED RACES
cover "a walk result is taken in the cycle of a mark"
  phase = FP_WAIT & pipe[1].valid & pipe[1].kind = OP_DONE & pipe[1].marked & pipe[1].ghost = STALE;

cover "a lookup that read a stale entry is in the pipeline at the mark"
  phase = FP_WAIT & exists s: Stage do
    pipe[s].valid & pipe[s].kind = OP_LOOKUP & pipe[s].found & pipe[s].ghost = STALE
  endexists;

cover "a marked walk result reaches the fill stage after the L1 compare"
  pipe[3].valid & pipe[3].kind = OP_DONE & pipe[3].ghost = DEAD;

cover "a lookup merges into a marked walk after the fence is done"
  phase = FP_IDLE & pipe[3].valid & pipe[3].kind = OP_LOOKUP & !pipe[3].found & !pipe[3].marked &
  exists x: Walk do table[x].valid & table[x].marked & table[x].page = pipe[3].page endexists;

cover "two ports wait on one walk"
  exists x: Walk do forall p: Port do table[x].valid & table[x].wait[p] endforall endexists;

cover "a lookup merges while the walk result is in the pipeline"
  pipe[3].valid & pipe[3].kind = OP_LOOKUP & !pipe[3].found &
  exists s: Stage do pipe[s].valid & pipe[s].kind = OP_DONE & pipe[s].page = pipe[3].page endexists;
