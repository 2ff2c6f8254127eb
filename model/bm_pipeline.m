-- Blida-MEE metadata-cache lookup pipeline, cycle by cycle

const
  LINE_COUNT: 3;
  WAY_COUNT: 2;
  MSHR_COUNT: 2;
  EVICT_ENTRIES: 2;
  REQUESTERS: 2;
  REQUEST_BUDGET: 5;

  -- Hazard logic of stage 1 and the eviction buffer. Setting one of them
  -- false brings its counterexample back.
  TAG_BYPASS: true;
  STAGE_COMPARE: true;
  TAKE_BACK_RECHECK: true;

  EVENT_COUNT: 1 + MSHR_COUNT + 2 * EVICT_ENTRIES;

type
  Line: 0..LINE_COUNT - 1;
  Way: 0..WAY_COUNT - 1;
  MshrIndex: 0..MSHR_COUNT - 1;
  EvictIndex: 0..EVICT_ENTRIES - 1;
  Requester: 0..REQUESTERS - 1;
  NewRequest: 0..REQUESTERS;
  Event: 0..EVENT_COUNT - 1;
  Value: 0..1;
  Count: 0..WAY_COUNT + MSHR_COUNT + EVICT_ENTRIES;

  Op: enum {OP_READ, OP_WRITE};
  Kind: enum {K_REQUEST, K_FILL};
  Action: enum {A_HIT, A_MERGE, A_MISS, A_TAKE, A_BOUNCE, A_FILL};
  RequesterState: enum {Q_IDLE, Q_READY, Q_PIPE, Q_WAIT, Q_REPLAY};
  EvictState: enum {E_FREE, E_QUEUED, E_INFLIGHT};

  TagEntry: record
    valid: boolean;
    line: Line;
    dirty: boolean;
    filling: boolean;
  end;

  Lookup: record
    valid: boolean;
    kind: Kind;
    who: Requester;
    line: Line;
    op: Op;
    mshr: MshrIndex;
    tags: array [Way] of TagEntry;
  end;

  Execute: record
    valid: boolean;
    kind: Kind;
    who: Requester;
    line: Line;
    op: Op;
    action: Action;
    way: Way;
    mshr: MshrIndex;
    entry: EvictIndex;
  end;

  Mshr: record
    valid: boolean;
    line: Line;
    way: Way;
    returned: boolean;
    injected: boolean;
    data: Value;
    waiter: array [Requester] of boolean;
  end;

  EvictEntry: record
    state: EvictState;
    line: Line;
    data: Value;
  end;

var
  tag: array [Way] of TagEntry;
  data: array [Way] of Value;
  mshr: array [MshrIndex] of Mshr;
  evict: array [EvictIndex] of EvictEntry;
  mem: array [Line] of Value;
  ghost: array [Line] of Value;
  stage1: Lookup;
  stage2: Execute;
  requester: array [Requester] of RequesterState;
  request_line: array [Requester] of Line;
  request_op: array [Requester] of Op;
  budget: 0..REQUEST_BUDGET;
  done: boolean;

-- table counts

function mshrs_free(): Count;
var n: Count;
begin
  n := 0;
  for m: MshrIndex do
    if !mshr[m].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function evicts_free(): Count;
var n: Count;
begin
  n := 0;
  for e: EvictIndex do
    if evict[e].state = E_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

-- stage 1 decision

function tag_view(w: Way): TagEntry;
begin
  if TAG_BYPASS then
    return tag[w];
  else
    return stage1.tags[w];
  endif;
end;

function view_hit(w: Way): boolean;
var t: TagEntry;
begin
  t := tag_view(w);
  return t.valid & !t.filling & t.line = stage1.line;
end;

function hit_exists(): boolean;
begin
  return exists w: Way do view_hit(w) endexists;
end;

function mshr_match(): boolean;
begin
  return exists m: MshrIndex do mshr[m].valid & mshr[m].line = stage1.line endexists;
end;

function evict_match(s: EvictState): boolean;
begin
  return exists e: EvictIndex do
           evict[e].state = s & evict[e].line = stage1.line
         endexists;
end;

-- A request needs a way when it misses everywhere or takes an entry back.
function needs_way(): boolean;
begin
  return stage1.valid & stage1.kind = K_REQUEST & !hit_exists() & !mshr_match()
         & !evict_match(E_INFLIGHT);
end;

function way_usable(v: Way): boolean;
var t: TagEntry;
begin
  t := tag_view(v);
  return !t.filling;
end;

-- the operation in stage 2 this cycle, as stage 1 sees it
function stage2_claims_mshr(): boolean;
begin
  return STAGE_COMPARE & stage2.valid & stage2.action = A_MISS;
end;

function stage2_claims_evict(): boolean;
begin
  return STAGE_COMPARE & stage2.valid & (stage2.action = A_MISS | stage2.action = A_TAKE)
         & tag[stage2.way].valid & tag[stage2.way].dirty & !tag[stage2.way].filling;
end;

function stage2_collides(w: Way; uses_way: boolean): boolean;
begin
  if !STAGE_COMPARE | !stage2.valid | stage2.action = A_BOUNCE then
    return false;
  endif;
  if stage2.line = stage1.line then
    return true;
  endif;
  return uses_way & stage2.action != A_MERGE & stage2.way = w;
end;

procedure decide(victim: Way; var next: Execute);
var t: TagEntry; reserved: Count;
begin
  next.valid := stage1.valid;
  if !stage1.valid then
    return;
  endif;
  next.kind := stage1.kind;
  next.line := stage1.line;
  if stage1.kind = K_FILL then
    next.action := A_FILL;
    next.mshr := stage1.mshr;
    next.way := mshr[stage1.mshr].way;
    return;
  endif;
  next.who := stage1.who;
  next.op := stage1.op;
  next.action := A_BOUNCE;

  -- hit
  for w: Way do
    if view_hit(w) then
      if !stage2_collides(w, true) then
        next.action := A_HIT;
        next.way := w;
      endif;
      return;
    endif;
  endfor;

  -- merge into the line's MSHR
  for m: MshrIndex do
    if mshr[m].valid & mshr[m].line = stage1.line then
      if !stage2_collides(0, false) then
        next.action := A_MERGE;
        next.mshr := m;
      endif;
      return;
    endif;
  endfor;

  -- a write-back in flight holds the line until its B
  if evict_match(E_INFLIGHT) then
    return;
  endif;

  -- take back or miss, both into the victim way
  if !way_usable(victim) | stage2_collides(victim, true) then
    return;
  endif;
  t := tag_view(victim);
  reserved := 0;
  if stage2_claims_evict() then reserved := 1; endif;
  if evict_match(E_QUEUED) then
    for e: EvictIndex do
      if evict[e].state = E_QUEUED & evict[e].line = stage1.line then
        next.entry := e;
      endif;
    endfor;
    next.action := A_TAKE;
    next.way := victim;
    return;
  endif;
  if t.valid & t.dirty & evicts_free() <= reserved then
    return;
  endif;
  reserved := 0;
  if stage2_claims_mshr() then reserved := 1; endif;
  if mshrs_free() <= reserved then
    return;
  endif;
  next.action := A_MISS;
  next.way := victim;
end;

-- stage 2 execution

procedure evict_way(w: Way);
var placed: boolean;
begin
  if tag[w].valid & tag[w].dirty then
    placed := false;
    for e: EvictIndex do
      if !placed & evict[e].state = E_FREE then
        evict[e].state := E_QUEUED;
        evict[e].line := tag[w].line;
        evict[e].data := data[w];
        placed := true;
      endif;
    endfor;
    if !placed then
      error "dirty victim with no eviction-buffer entry";
    endif;
  endif;
end;

procedure access(w: Way; who: Requester; l: Line; op: Op);
begin
  if op = OP_READ then
    if data[w] != ghost[l] then
      error "read returned stale data";
    endif;
  else
    ghost[l] := 1 - ghost[l];
    data[w] := ghost[l];
    tag[w].dirty := true;
  endif;
  requester[who] := Q_IDLE;
  undefine request_line[who];
  undefine request_op[who];
end;

procedure execute(var taken: boolean; var taken_entry: EvictIndex);
var w: Way; l: Line; placed: boolean; value: Value;
begin
  taken := false;
  if !stage2.valid then
    return;
  endif;
  l := stage2.line;
  if stage2.action != A_MERGE & stage2.action != A_BOUNCE then
    w := stage2.way;
  endif;
  switch stage2.action
  case A_HIT:
    if !tag[w].valid | tag[w].filling | tag[w].line != l then
      error "hit on a way that changed under it";
    endif;
    access(w, stage2.who, l, stage2.op);

  case A_MERGE:
    if !mshr[stage2.mshr].valid | mshr[stage2.mshr].line != l then
      error "merge into an MSHR that was freed";
    endif;
    mshr[stage2.mshr].waiter[stage2.who] := true;
    requester[stage2.who] := Q_WAIT;

  case A_BOUNCE:
    requester[stage2.who] := Q_READY;

  case A_TAKE:
    if evict[stage2.entry].state != E_QUEUED | evict[stage2.entry].line != l then
      if TAKE_BACK_RECHECK then
        requester[stage2.who] := Q_READY;
        return;
      endif;
      error "take-back of an entry whose write has left";
    endif;
    if tag[w].filling then
      error "two lookups took one way";
    endif;
    value := evict[stage2.entry].data;
    evict[stage2.entry].state := E_FREE;
    undefine evict[stage2.entry].line;
    undefine evict[stage2.entry].data;
    taken := true;
    taken_entry := stage2.entry;
    evict_way(w);
    tag[w].valid := true;
    tag[w].line := l;
    tag[w].dirty := true;
    tag[w].filling := false;
    data[w] := value;
    access(w, stage2.who, l, stage2.op);

  case A_MISS:
    if tag[w].filling then
      error "two lookups took one way";
    endif;
    evict_way(w);
    placed := false;
    for m: MshrIndex do
      if !placed & !mshr[m].valid then
        mshr[m].valid := true;
        mshr[m].line := l;
        mshr[m].way := w;
        mshr[m].returned := false;
        mshr[m].injected := false;
        for r: Requester do mshr[m].waiter[r] := r = stage2.who; endfor;
        placed := true;
      endif;
    endfor;
    if !placed then
      error "miss with no free MSHR";
    endif;
    tag[w].valid := true;
    tag[w].line := l;
    tag[w].dirty := false;
    tag[w].filling := true;
    undefine data[w];
    requester[stage2.who] := Q_WAIT;

  case A_FILL:
    if !tag[w].filling | tag[w].line != l then
      error "fill into a way that changed";
    endif;
    tag[w].filling := false;
    data[w] := mshr[stage2.mshr].data;
    for r: Requester do
      if mshr[stage2.mshr].waiter[r] then
        requester[r] := Q_REPLAY;
      endif;
    endfor;
    undefine mshr[stage2.mshr];
    mshr[stage2.mshr].valid := false;
  endswitch;
end;

-- stage 0 arbitration: fills, then replays, then requests

procedure select(var next: Lookup);
var picked: boolean;
begin
  next.valid := false;
  for m: MshrIndex do
    if !next.valid & mshr[m].valid & mshr[m].returned & !mshr[m].injected then
      next.valid := true;
      next.kind := K_FILL;
      next.line := mshr[m].line;
      next.mshr := m;
      mshr[m].injected := true;
    endif;
  endfor;
  for r: Requester do
    if !next.valid & requester[r] = Q_REPLAY then
      next.valid := true;
      next.kind := K_REQUEST;
      next.who := r;
      requester[r] := Q_PIPE;
    endif;
  endfor;
  for r: Requester do
    if !next.valid & requester[r] = Q_READY then
      next.valid := true;
      next.kind := K_REQUEST;
      next.who := r;
      requester[r] := Q_PIPE;
    endif;
  endfor;
  if next.valid & next.kind = K_REQUEST then
    next.line := request_line[next.who];
    next.op := request_op[next.who];
  endif;
end;

function quiescent(): boolean;
begin
  return budget = 0 & !stage1.valid & !stage2.valid
         & (forall r: Requester do requester[r] = Q_IDLE endforall)
         & (forall m: MshrIndex do !mshr[m].valid endforall)
         & (forall e: EvictIndex do evict[e].state = E_FREE endforall);
end;

function event_ok(ev: Event): boolean;
var k: 0..EVENT_COUNT;
begin
  if ev = 0 then
    return true;
  elsif ev <= MSHR_COUNT then
    k := ev - 1;
    return mshr[k].valid & !mshr[k].returned;
  elsif ev <= MSHR_COUNT + EVICT_ENTRIES then
    k := ev - 1 - MSHR_COUNT;
    return evict[k].state = E_QUEUED
           & !(TAKE_BACK_RECHECK & stage2.valid & stage2.action = A_TAKE & stage2.entry = k);
  else
    k := ev - 1 - MSHR_COUNT - EVICT_ENTRIES;
    return evict[k].state = E_INFLIGHT;
  endif;
end;

startstate
begin
  for w: Way do
    tag[w].valid := false;
    undefine tag[w].line;
    tag[w].dirty := false;
    tag[w].filling := false;
  endfor;
  undefine data;
  undefine mshr;
  for m: MshrIndex do mshr[m].valid := false; endfor;
  undefine evict;
  for e: EvictIndex do evict[e].state := E_FREE; endfor;
  for l: Line do
    mem[l] := 0;
    ghost[l] := 0;
  endfor;
  undefine stage1;
  stage1.valid := false;
  undefine stage2;
  stage2.valid := false;
  for r: Requester do requester[r] := Q_IDLE; endfor;
  undefine request_line;
  undefine request_op;
  budget := REQUEST_BUDGET;
  done := false;
end;

-- One rule firing is one clock cycle. The parameters are this cycle's inputs:
-- a new request, a memory event, and the victim way that replacement offers.
ruleset incoming: NewRequest; l: Line; op: Op; ev: Event; victim: Way do
  rule "cycle"
    !done
    & (incoming = REQUESTERS
       | (budget > 0 & requester[incoming] = Q_IDLE))
    & (incoming < REQUESTERS | (l = 0 & op = OP_READ))
    & event_ok(ev)
    & (needs_way() | victim = 0)
  ==>
  var next2: Execute; next1: Lookup; taken: boolean; taken_entry: EvictIndex; k: 0..EVENT_COUNT;
  begin
    -- stage 1 decides from the tables as they stand at the start of the cycle
    undefine next2;
    decide(victim, next2);

    -- new request
    if incoming < REQUESTERS then
      budget := budget - 1;
      requester[incoming] := Q_READY;
      request_line[incoming] := l;
      request_op[incoming] := op;
    endif;

    -- stage 0 reads the tag arrays before this cycle's writes
    undefine next1;
    select(next1);
    if next1.valid then
      next1.tags := tag;
    endif;

    -- stage 2
    execute(taken, taken_entry);

    -- memory
    if ev >= 1 & ev <= MSHR_COUNT then
      k := ev - 1;
      mshr[k].returned := true;
      mshr[k].data := mem[mshr[k].line];
    elsif ev > MSHR_COUNT & ev <= MSHR_COUNT + EVICT_ENTRIES then
      k := ev - 1 - MSHR_COUNT;
      if taken & taken_entry = k then
        error "take-back in the cycle its write-back was issued";
      endif;
      evict[k].state := E_INFLIGHT;
    elsif ev > MSHR_COUNT + EVICT_ENTRIES then
      k := ev - 1 - MSHR_COUNT - EVICT_ENTRIES;
      mem[evict[k].line] := evict[k].data;
      evict[k].state := E_FREE;
      undefine evict[k].line;
      undefine evict[k].data;
    endif;

    stage2 := next2;
    if !stage2.valid then undefine stage2; stage2.valid := false; endif;
    stage1 := next1;
    if !stage1.valid then undefine stage1; stage1.valid := false; endif;
  endrule;
endruleset;

-- Once everything has drained the model toggles this flag, so the stuttering
-- check flags only a pipeline that is stuck with work left.
rule "finished"
  quiescent()
==>
begin
  done := !done;
endrule;

-- properties

function newest(l: Line): Value;
begin
  for w: Way do
    if tag[w].valid & !tag[w].filling & tag[w].line = l then
      return data[w];
    endif;
  endfor;
  for e: EvictIndex do
    if evict[e].state != E_FREE & evict[e].line = l then
      return evict[e].data;
    endif;
  endfor;
  for m: MshrIndex do
    if mshr[m].valid & mshr[m].line = l & mshr[m].returned then
      return mshr[m].data;
    endif;
  endfor;
  return mem[l];
end;

invariant "newest copy of every line is the last value written"
  forall l: Line do newest(l) = ghost[l] endforall;

invariant "a line has at most one way"
  forall v: Way do forall w: Way do
    v = w | !(tag[v].valid & tag[w].valid & tag[v].line = tag[w].line)
  endforall endforall;

invariant "a line has at most one MSHR"
  forall m: MshrIndex do forall n: MshrIndex do
    m = n | !(mshr[m].valid & mshr[n].valid & mshr[m].line = mshr[n].line)
  endforall endforall;

invariant "a line is in the cache or the eviction buffer, not both"
  forall e: EvictIndex do
    evict[e].state = E_FREE
    | ((forall w: Way do !(tag[w].valid & tag[w].line = evict[e].line) endforall)
       & (forall f: EvictIndex do
            e = f | evict[f].state = E_FREE | evict[f].line != evict[e].line
          endforall))
  endforall;

invariant "a waiting request is in exactly one MSHR"
  forall r: Requester do
    requester[r] != Q_WAIT
    | exists m: MshrIndex do mshr[m].valid & mshr[m].waiter[r] endexists
  endforall;

-- scenarios that must stay reachable

cover "take-back from the eviction buffer"
  stage2.valid & stage2.action = A_TAKE;

cover "merge into an MSHR"
  stage2.valid & stage2.action = A_MERGE;

cover "bounce"
  stage2.valid & stage2.action = A_BOUNCE;

cover "write-back in flight"
  exists e: EvictIndex do evict[e].state = E_INFLIGHT endexists;

cover "every MSHR busy"
  forall m: MshrIndex do mshr[m].valid endforall;

cover "eviction buffer full"
  forall e: EvictIndex do evict[e].state != E_FREE endforall;
