-- Blida-MEE ordering, replay and ownership protocol at message level

const
  READ_TRACKERS: 2;
  WRITE_TRACKERS: 2;
  ID_COUNT: 1;
  LINE_COUNT: 3;
  PAGE_COUNT: 2;
  SLOT_COUNT: 2;
  MINOR_MAX: 1;
  MAJOR_MAX: 1;
  CACHE_WAYS: 2;
  MSHR_COUNT: 2;
  EVICT_ENTRIES: 2;
  REQUEST_BUDGET: 2;
  ATTACK_BUDGET: 1;

  -- Each of these rules closes a hazard that the model found. Setting one
  -- false brings its counterexample back.
  HOLD_ISSUED_READS: true;
  RELEASE_ON_CHECK_INPUTS: true;
  SKIP_FAILED_LINES: true;
  PIN_WALK_PARENT: true;
  LOCK_WALKED_ENTRY: true;
  REDO_HELD_MERGE: true;

  META_COUNT: 2 * PAGE_COUNT + 1;
  NODE: 2 * PAGE_COUNT;
  CLIENT_COUNT: 2 * READ_TRACKERS + 2 * WRITE_TRACKERS + 2;
  WRITE_COUNTER_BASE: 2 * READ_TRACKERS;
  WRITE_TAG_BASE: 2 * READ_TRACKERS + WRITE_TRACKERS;
  SEQ_COUNTER_CLIENT: 2 * READ_TRACKERS + 2 * WRITE_TRACKERS;
  SEQ_TAG_CLIENT: 2 * READ_TRACKERS + 2 * WRITE_TRACKERS + 1;
  SOURCE_COUNT: READ_TRACKERS + WRITE_TRACKERS;

type
  ReadIndex: 0..READ_TRACKERS - 1;
  WriteIndex: 0..WRITE_TRACKERS - 1;
  Id: 0..ID_COUNT - 1;
  Line: 0..LINE_COUNT - 1;
  Page: 0..PAGE_COUNT - 1;
  Slot: 0..SLOT_COUNT - 1;
  Meta: 0..META_COUNT - 1;
  Client: 0..CLIENT_COUNT - 1;
  Source: 0..SOURCE_COUNT - 1;
  SourceCount: 0..SOURCE_COUNT;
  WriteCount: 0..WRITE_TRACKERS;
  Value: 0..1;
  Major: 0..MAJOR_MAX;
  Minor: 0..MINOR_MAX;

  -- a ciphertext or a tag, named by the plaintext and the seed it was made
  -- under; corrupt marks bits that no writer produced
  Cipher: record
    value: Value;
    major: Major;
    minor: Minor;
    corrupt: boolean;
  end;

  Counter: record
    major: Major;
    minor: array [Slot] of Minor;
  end;

  -- a tree entry is compared as the content of the child it covers
  Entry: record
    written: boolean;
    block: Counter;
  end;

  Node: array [Page] of Entry;
  MacLine: array [Slot] of Cipher;

  DataState: enum {D_NONE, D_ISSUED, D_STALE, D_GOT};
  ClientState: enum {N_IDLE, N_WANT, N_WAIT, N_REPLAY, N_HELD, N_DONE, N_ERROR};
  CacheState: enum {C_ABSENT, C_FILLING, C_CLEAN, C_DIRTY};
  EvictState: enum {E_NONE, E_QUEUED, E_LOCKED, E_INFLIGHT};
  BufferState: enum {B_NONE, B_FETCH, B_HELD, B_INFLIGHT};
  VerifyState: enum {V_IDLE, V_START, V_NODE_FETCH, V_BLOCK_FETCH};
  UpdateState: enum {U_IDLE, U_WAIT, U_FETCH, U_TAG};
  ParentPlace: enum {P_ROOT, P_CACHE, P_EVICT, P_WALK};
  ReadState: enum {RT_FREE, RT_ORDER, RT_RUN, RT_RESPOND};
  WriteState: enum {WT_FREE, WT_ORDER, WT_MERGE, WT_INCR, WT_TAG, WT_WRITE, WT_RESPOND};
  SeqState: enum {SQ_IDLE, SQ_DRAIN, SQ_PIN, SQ_LINE, SQ_READ, SQ_TAG, SQ_WRITE};

  ReadTracker: record
    state: ReadState;
    line: Line;
    id: Id;
    known: boolean;
    expect: Value;
    after: array [WriteIndex] of boolean;
    ahead: array [ReadIndex] of boolean;
    data: DataState;
    cipher: Cipher;
    major: Major;
    minor: Minor;
    tag: Cipher;
    slverr: boolean;
    value: Value;
  end;

  WriteTracker: record
    state: WriteState;
    line: Line;
    id: Id;
    partial: boolean;
    value: Value;
    after_read: array [ReadIndex] of boolean;
    after_write: array [WriteIndex] of boolean;
    ahead: array [WriteIndex] of boolean;
    data: DataState;
    cipher: Cipher;
    major: Major;
    minor: Minor;
    tag: Cipher;
    slverr: boolean;
  end;

  Queue: record
    count: SourceCount;
    entry: array [Source] of Source;
  end;

  WriteQueue: record
    count: WriteCount;
    entry: array [WriteIndex] of WriteIndex;
  end;

var
  -- memory and attacker
  mem_data: array [Line] of Cipher;
  mem_mac: array [Page] of MacLine;
  mem_block: array [Page] of Counter;
  mem_node: Node;
  attacks: 0..ATTACK_BUDGET;
  attacked: boolean;

  -- upstream
  budget: 0..REQUEST_BUDGET;
  rt: array [ReadIndex] of ReadTracker;
  wt: array [WriteIndex] of WriteTracker;
  read_queue: array [Id] of Queue;
  write_queue: array [Id] of WriteQueue;
  client: array [Client] of ClientState;

  -- metadata cache, eviction buffer and tree
  cache_state: array [Meta] of CacheState;
  cache_block: array [Page] of Counter;
  cache_mac: array [Page] of MacLine;
  cache_node: Node;
  evict_state: array [Meta] of EvictState;
  evict_block: array [Page] of Counter;
  evict_mac: array [Page] of MacLine;
  evict_node: Node;
  walk_state: BufferState;
  walk_node: Node;
  root_written: boolean;
  root_node: Node;
  verify_state: array [Page] of VerifyState;
  verify_entry: array [Page] of Entry;
  update_state: UpdateState;
  update_target: Meta;
  update_place: ParentPlace;

  -- re-encryption sequencer
  seq_state: SeqState;
  seq_page: Page;
  seq_copy: Counter;
  seq_slot: Slot;
  seq_data: DataState;
  seq_cipher: Cipher;
  seq_tag: Cipher;

  -- engine state and checks
  failed: boolean;
  wrapped: boolean;
  used: array [Line] of array [Major] of array [Minor] of boolean;
  ghost_known: array [Line] of boolean;
  ghost_value: array [Line] of Value;

-- address map

function page_of(l: Line): Page;
begin
  return l / SLOT_COUNT;
end;

function slot_of(l: Line): Slot;
begin
  return l % SLOT_COUNT;
end;

function slot_exists(p: Page; s: Slot): boolean;
begin
  return p * SLOT_COUNT + s < LINE_COUNT;
end;

function line_at(p: Page; s: Slot): Line;
begin
  return p * SLOT_COUNT + s;
end;

function mac_of(p: Page): Meta;
begin
  return PAGE_COUNT + p;
end;

function tree_line(m: Meta): boolean;
begin
  return m < PAGE_COUNT | m = NODE;
end;

-- clients of the metadata cache

function client_meta(c: Client): Meta;
begin
  if c < READ_TRACKERS then
    return page_of(rt[c].line);
  elsif c < WRITE_COUNTER_BASE then
    return mac_of(page_of(rt[c - READ_TRACKERS].line));
  elsif c < WRITE_TAG_BASE then
    return page_of(wt[c - WRITE_COUNTER_BASE].line);
  elsif c < SEQ_COUNTER_CLIENT then
    return mac_of(page_of(wt[c - WRITE_TAG_BASE].line));
  elsif c = SEQ_COUNTER_CLIENT then
    return seq_page;
  else
    return mac_of(seq_page);
  endif;
end;

function blocked(p: Page): boolean;
begin
  return seq_state != SQ_IDLE & seq_page = p;
end;

function read_committed(i: ReadIndex): boolean;
begin
  return client[i] = N_DONE;
end;

function write_committed(j: WriteIndex): boolean;
begin
  if wt[j].state = WT_TAG | wt[j].state = WT_WRITE | wt[j].state = WT_RESPOND then
    return true;
  endif;
  if !REDO_HELD_MERGE & wt[j].state != WT_FREE & wt[j].partial then
    return wt[j].state = WT_INCR
           | (wt[j].state = WT_MERGE & client[WRITE_COUNTER_BASE + j] = N_DONE);
  endif;
  return false;
end;

function must_hold(c: Client): boolean;
var i: ReadIndex; j: WriteIndex;
begin
  if c < READ_TRACKERS then
    return blocked(page_of(rt[c].line));
  elsif c < WRITE_COUNTER_BASE then
    i := c - READ_TRACKERS;
    return HOLD_ISSUED_READS & blocked(page_of(rt[i].line)) & !read_committed(i);
  elsif c < WRITE_TAG_BASE then
    j := c - WRITE_COUNTER_BASE;
    return blocked(page_of(wt[j].line)) & !write_committed(j);
  elsif c < SEQ_COUNTER_CLIENT then
    j := c - WRITE_TAG_BASE;
    return REDO_HELD_MERGE & wt[j].state = WT_MERGE & blocked(page_of(wt[j].line))
           & !write_committed(j);
  else
    return false;
  endif;
end;

-- cache occupancy

function present(m: Meta): boolean;
begin
  return cache_state[m] = C_CLEAN | cache_state[m] = C_DIRTY;
end;

function ways_used(): 0..META_COUNT;
var n: 0..META_COUNT;
begin
  n := 0;
  for m: Meta do
    if cache_state[m] != C_ABSENT then n := n + 1; endif;
  endfor;
  return n;
end;

function mshrs_used(): 0..META_COUNT;
var n: 0..META_COUNT;
begin
  n := 0;
  for m: Meta do
    if cache_state[m] = C_FILLING then n := n + 1; endif;
  endfor;
  return n;
end;

function evicts_used(): 0..META_COUNT;
var n: 0..META_COUNT;
begin
  n := 0;
  for m: Meta do
    if evict_state[m] != E_NONE then n := n + 1; endif;
  endfor;
  return n;
end;

function pinned(m: Meta): boolean;
begin
  if m < PAGE_COUNT then
    return (seq_state = SQ_LINE | seq_state = SQ_READ | seq_state = SQ_TAG | seq_state = SQ_WRITE)
           & seq_page = m;
  elsif m = NODE then
    return PIN_WALK_PARENT & update_state = U_TAG & update_place = P_CACHE;
  else
    return false;
  endif;
end;

function replaying(m: Meta): boolean;
begin
  return exists c: Client do client[c] = N_REPLAY & client_meta(c) = m endexists;
end;

function node_on_chip(): boolean;
begin
  return present(NODE) | evict_state[NODE] != E_NONE
         | walk_state = B_HELD | walk_state = B_INFLIGHT;
end;

function node_entry(p: Page): Entry;
begin
  if present(NODE) then
    return cache_node[p];
  elsif evict_state[NODE] != E_NONE then
    return evict_node[p];
  else
    return walk_node[p];
  endif;
end;

-- every counter block that is only in memory matches the newest entry for it
function block_matches_parent(p: Page): boolean;
var e: Entry;
begin
  if present(p) | evict_state[p] != E_NONE then
    return true;
  endif;
  if node_on_chip() then
    e := node_entry(p);
  elsif root_written then
    e := mem_node[p];
  else
    return true;
  endif;
  return !e.written | mem_block[p] = e.block;
end;

-- checks

procedure report_tamper();
begin
  if !attacked then
    error "tamper reported on memory that no one modified";
  endif;
end;

procedure encrypt_with(l: Line; major: Major; minor: Minor);
begin
  if used[l][major][minor] then
    error "seed used twice";
  endif;
  used[l][major][minor] := true;
end;

function check_line(c: Cipher; t: Cipher; major: Major; minor: Minor): boolean;
begin
  return c = t & c.major = major & c.minor = minor;
end;

-- fill and replay

procedure wake(m: Meta; outcome: ClientState);
begin
  for c: Client do
    if client[c] = N_WAIT then
      if client_meta(c) = m then
        client[c] := outcome;
      endif;
    endif;
  endfor;
end;

procedure fill_block(p: Page; b: Counter);
begin
  cache_state[p] := C_CLEAN;
  cache_block[p] := b;
  verify_state[p] := V_IDLE;
  undefine verify_entry[p];
  wake(p, N_REPLAY);
end;

procedure zero_block(var b: Counter);
begin
  b.major := 0;
  for s: Slot do b.minor[s] := 0; endfor;
end;

procedure zero_node(var n: Node);
begin
  for p: Page do
    n[p].written := false;
    zero_block(n[p].block);
  endfor;
end;

procedure fill_zero(p: Page);
var b: Counter;
begin
  zero_block(b);
  fill_block(p, b);
end;

procedure fill_error(p: Page);
begin
  cache_state[p] := C_ABSENT;
  undefine cache_block[p];
  verify_state[p] := V_IDLE;
  undefine verify_entry[p];
  wake(p, N_ERROR);
end;

procedure evict(v: Meta);
begin
  if cache_state[v] = C_DIRTY then
    evict_state[v] := E_QUEUED;
    if v < PAGE_COUNT then
      evict_block[v] := cache_block[v];
    elsif v = NODE then
      evict_node := cache_node;
    else
      evict_mac[v - PAGE_COUNT] := cache_mac[v - PAGE_COUNT];
    endif;
  endif;
  cache_state[v] := C_ABSENT;
  if v < PAGE_COUNT then
    undefine cache_block[v];
  elsif v = NODE then
    undefine cache_node;
  else
    undefine cache_mac[v - PAGE_COUNT];
  endif;
end;

procedure take_back(m: Meta);
begin
  cache_state[m] := C_DIRTY;
  if m < PAGE_COUNT then
    cache_block[m] := evict_block[m];
    undefine evict_block[m];
  elsif m = NODE then
    cache_node := evict_node;
    undefine evict_node;
  else
    cache_mac[m - PAGE_COUNT] := evict_mac[m - PAGE_COUNT];
    undefine evict_mac[m - PAGE_COUNT];
  endif;
  evict_state[m] := E_NONE;
end;

-- re-encryption

procedure block_page(p: Page);
begin
  seq_state := SQ_DRAIN;
  seq_page := p;

  -- Requests that have not read the counter drop what they fetched so far,
  -- because the line and its tag will be rewritten under major + 1.
  if HOLD_ISSUED_READS then
    for i: ReadIndex do
      if rt[i].state = RT_RUN & page_of(rt[i].line) = p & !read_committed(i) then
        if rt[i].data = D_ISSUED then
          rt[i].data := D_STALE;
        elsif rt[i].data = D_GOT then
          rt[i].data := D_NONE;
          undefine rt[i].cipher;
        endif;
        if client[READ_TRACKERS + i] = N_DONE | client[READ_TRACKERS + i] = N_WANT then
          client[READ_TRACKERS + i] := N_HELD;
          undefine rt[i].tag;
        endif;
      endif;
    endfor;
  endif;
  if REDO_HELD_MERGE then
    for j: WriteIndex do
      if (wt[j].state = WT_MERGE | wt[j].state = WT_INCR)
         & wt[j].partial & page_of(wt[j].line) = p then
        wt[j].state := WT_MERGE;
        if wt[j].data = D_ISSUED then
          wt[j].data := D_STALE;
        elsif wt[j].data = D_GOT then
          wt[j].data := D_NONE;
        endif;
        undefine wt[j].cipher;
        undefine wt[j].major;
        undefine wt[j].minor;
        undefine wt[j].tag;
        undefine wt[j].value;
        if client[WRITE_COUNTER_BASE + j] != N_WAIT & client[WRITE_COUNTER_BASE + j] != N_REPLAY then
          client[WRITE_COUNTER_BASE + j] := N_HELD;
        endif;
        if client[WRITE_TAG_BASE + j] != N_WAIT & client[WRITE_TAG_BASE + j] != N_REPLAY then
          client[WRITE_TAG_BASE + j] := N_HELD;
        endif;
      endif;
    endfor;
  endif;
end;

procedure release_page();
begin
  seq_state := SQ_IDLE;
  undefine seq_page;
  undefine seq_copy;
  undefine seq_slot;
  seq_data := D_NONE;
  undefine seq_cipher;
  undefine seq_tag;
  for c: Client do
    if client[c] = N_HELD then client[c] := N_WANT; endif;
  endfor;
end;

procedure next_line();
var p: Page;
begin
  p := seq_page;
  undefine seq_cipher;
  undefine seq_tag;
  seq_data := D_NONE;
  if seq_slot + 1 < SLOT_COUNT & slot_exists(p, seq_slot + 1) then
    seq_slot := seq_slot + 1;
    seq_state := SQ_LINE;
  else
    if !present(p) then
      error "pinned counter block left the cache";
    endif;
    cache_block[p].major := seq_copy.major + 1;
    for s: Slot do cache_block[p].minor[s] := 0; endfor;
    cache_state[p] := C_DIRTY;
    release_page();
  endif;
end;

-- fail state

procedure enter_fail();
begin
  failed := true;
  for m: Meta do
    if cache_state[m] != C_FILLING then
      cache_state[m] := C_ABSENT;
    endif;
    if evict_state[m] = E_QUEUED | evict_state[m] = E_LOCKED then
      evict_state[m] := E_NONE;
    endif;
  endfor;
  undefine cache_block;
  undefine cache_mac;
  undefine cache_node;
  if walk_state = B_HELD then
    walk_state := B_NONE;
    undefine walk_node;
  endif;
  if update_state != U_FETCH then
    update_state := U_IDLE;
    undefine update_target;
    undefine update_place;
  endif;
  for p: Page do
    if verify_state[p] = V_START then
      verify_state[p] := V_IDLE;
      cache_state[p] := C_ABSENT;
    endif;
  endfor;
  if seq_state != SQ_IDLE & seq_data != D_ISSUED & seq_state != SQ_WRITE then
    release_page();
  endif;
  for c: Client do client[c] := N_IDLE; endfor;
end;

procedure finish_update();
begin
  update_state := U_IDLE;
  undefine update_target;
  undefine update_place;
end;

-- serving a cache hit

procedure serve(c: Client);
var m: Meta; p: Page; s: Slot; i: ReadIndex; j: WriteIndex;
begin
  m := client_meta(c);
  if !present(m) then
    error "lookup served without its line";
  endif;

  if c < READ_TRACKERS then
    i := c;
    p := page_of(rt[i].line);
    s := slot_of(rt[i].line);
    if rt[i].state != RT_RUN then error "counter for an idle read"; endif;
    rt[i].major := cache_block[p].major;
    rt[i].minor := cache_block[p].minor[s];
    client[c] := N_DONE;

  elsif c < WRITE_COUNTER_BASE then
    i := c - READ_TRACKERS;
    p := page_of(rt[i].line);
    s := slot_of(rt[i].line);
    if rt[i].state != RT_RUN then error "tag for an idle read"; endif;
    rt[i].tag := cache_mac[p][s];
    client[c] := N_DONE;

  elsif c < WRITE_TAG_BASE then
    j := c - WRITE_COUNTER_BASE;
    p := page_of(wt[j].line);
    s := slot_of(wt[j].line);
    if wt[j].state = WT_MERGE then
      wt[j].major := cache_block[p].major;
      wt[j].minor := cache_block[p].minor[s];
      client[c] := N_DONE;
    elsif wt[j].state = WT_INCR then
      if cache_block[p].minor[s] = MINOR_MAX then
        client[c] := N_HELD;
        if seq_state = SQ_IDLE then
          block_page(p);
        endif;
      else
        cache_block[p].minor[s] := cache_block[p].minor[s] + 1;
        cache_state[p] := C_DIRTY;
        wt[j].major := cache_block[p].major;
        wt[j].minor := cache_block[p].minor[s];
        encrypt_with(wt[j].line, wt[j].major, wt[j].minor);
        wt[j].cipher.value := wt[j].value;
        wt[j].cipher.major := wt[j].major;
        wt[j].cipher.minor := wt[j].minor;
        wt[j].cipher.corrupt := false;
        wt[j].state := WT_TAG;
        client[c] := N_IDLE;
        client[WRITE_TAG_BASE + j] := N_WANT;
      endif;
    else
      error "counter response to a write that did not ask";
    endif;

  elsif c < SEQ_COUNTER_CLIENT then
    j := c - WRITE_TAG_BASE;
    p := page_of(wt[j].line);
    s := slot_of(wt[j].line);
    if wt[j].state = WT_MERGE then
      wt[j].tag := cache_mac[p][s];
      client[c] := N_DONE;
    elsif wt[j].state = WT_TAG then
      cache_mac[p][s] := wt[j].cipher;
      cache_state[m] := C_DIRTY;
      wt[j].state := WT_WRITE;
      client[c] := N_IDLE;
      write_queue[wt[j].id].entry[write_queue[wt[j].id].count] := j;
      write_queue[wt[j].id].count := write_queue[wt[j].id].count + 1;
    else
      error "tag response to a write that did not ask";
    endif;

  elsif c = SEQ_COUNTER_CLIENT then
    if seq_state != SQ_PIN then error "counter response to an idle sequencer"; endif;
    seq_copy := cache_block[seq_page];
    client[c] := N_IDLE;
    if seq_copy.major = MAJOR_MAX then
      wrapped := true;
      enter_fail();
    else
      seq_state := SQ_LINE;
      seq_slot := 0;
      seq_data := D_NONE;
    endif;

  else
    s := seq_slot;
    if seq_state = SQ_READ then
      seq_tag := cache_mac[seq_page][s];
      client[c] := N_DONE;
    elsif seq_state = SQ_TAG then
      cache_mac[seq_page][s] := seq_cipher;
      cache_state[m] := C_DIRTY;
      seq_state := SQ_WRITE;
      client[c] := N_IDLE;
    else
      error "tag response to an idle sequencer";
    endif;
  endif;
end;

procedure lookup(c: Client);
var m: Meta;
begin
  m := client_meta(c);
  if present(m) then
    serve(c);
  elsif cache_state[m] = C_FILLING then
    client[c] := N_WAIT;
  elsif evict_state[m] = E_QUEUED then
    take_back(m);
    serve(c);
  else
    cache_state[m] := C_FILLING;
    if m < PAGE_COUNT then
      verify_state[m] := V_START;
    endif;
    client[c] := N_WAIT;
  endif;
end;

-- A lookup can proceed without evicting when it hits, merges, or finds a free
-- way; a miss also needs an MSHR, and an in-flight or walked entry stalls it.
function lookup_stalls(m: Meta): boolean;
begin
  if present(m) | cache_state[m] = C_FILLING then
    return false;
  endif;
  if evict_state[m] = E_LOCKED | evict_state[m] = E_INFLIGHT then
    return true;
  endif;
  if evict_state[m] = E_NONE & mshrs_used() = MSHR_COUNT then
    return true;
  endif;
  return false;
end;

function needs_way(m: Meta): boolean;
begin
  return !present(m) & cache_state[m] != C_FILLING;
end;

function victim_ok(v: Meta; m: Meta): boolean;
begin
  if !present(v) | pinned(v) | replaying(v) then
    return false;
  endif;
  if cache_state[v] = C_DIRTY & evict_state[m] != E_QUEUED & evicts_used() = EVICT_ENTRIES then
    return false;
  endif;
  return true;
end;

-- request drain

function read_holds_line(i: ReadIndex): boolean;
begin
  if rt[i].state = RT_ORDER then
    return true;
  elsif rt[i].state = RT_RUN then
    return RELEASE_ON_CHECK_INPUTS | rt[i].data != D_GOT;
  else
    return false;
  endif;
end;

function write_holds_line(j: WriteIndex): boolean;
begin
  return wt[j].state != WT_FREE & wt[j].state != WT_RESPOND;
end;

function drained(p: Page): boolean;
begin
  return (forall i: ReadIndex do
            !(rt[i].state = RT_RUN & page_of(rt[i].line) = p & read_committed(i)
              & read_holds_line(i))
          endforall)
         & (forall j: WriteIndex do
              !(write_committed(j) & page_of(wt[j].line) = p & wt[j].state != WT_RESPOND)
            endforall);
end;

function quiescent(): boolean;
begin
  return (forall i: ReadIndex do rt[i].state = RT_FREE endforall)
         & (forall j: WriteIndex do wt[j].state = WT_FREE endforall)
         & seq_state = SQ_IDLE & update_state = U_IDLE & walk_state = B_NONE
         & (forall p: Page do verify_state[p] = V_IDLE endforall)
         & (forall m: Meta do
              cache_state[m] != C_FILLING & evict_state[m] != E_INFLIGHT
              & evict_state[m] != E_LOCKED
            endforall);
end;

procedure free_read(i: ReadIndex);
begin
  for k: ReadIndex do
    if rt[k].state != RT_FREE then rt[k].ahead[i] := false; endif;
  endfor;
  for j: WriteIndex do
    if wt[j].state != WT_FREE then wt[j].after_read[i] := false; endif;
  endfor;
  undefine rt[i];
  rt[i].state := RT_FREE;
  client[i] := N_IDLE;
  client[READ_TRACKERS + i] := N_IDLE;
end;

procedure free_write(j: WriteIndex);
begin
  for k: WriteIndex do
    if wt[k].state != WT_FREE then
      wt[k].ahead[j] := false;
      wt[k].after_write[j] := false;
    endif;
  endfor;
  for i: ReadIndex do
    if rt[i].state != RT_FREE then rt[i].after[j] := false; endif;
  endfor;
  undefine wt[j];
  wt[j].state := WT_FREE;
  client[WRITE_COUNTER_BASE + j] := N_IDLE;
  client[WRITE_TAG_BASE + j] := N_IDLE;
end;

procedure write_failed(j: WriteIndex);
var l: Line;
begin
  l := wt[j].line;
  wt[j].slverr := true;
  wt[j].state := WT_RESPOND;
  client[WRITE_COUNTER_BASE + j] := N_IDLE;
  client[WRITE_TAG_BASE + j] := N_IDLE;
  ghost_known[l] := false;
  for i: ReadIndex do
    if rt[i].state != RT_FREE then
      if rt[i].line = l then rt[i].known := false; endif;
    endif;
  endfor;
end;

procedure push_read(d: Id; s: Source);
begin
  read_queue[d].entry[read_queue[d].count] := s;
  read_queue[d].count := read_queue[d].count + 1;
end;

procedure pop_read(d: Id);
begin
  for k: Source do
    if k + 1 < read_queue[d].count then
      read_queue[d].entry[k] := read_queue[d].entry[k + 1];
    endif;
  endfor;
  read_queue[d].count := read_queue[d].count - 1;
  undefine read_queue[d].entry[read_queue[d].count];
end;

procedure pop_write(d: Id);
begin
  for k: WriteIndex do
    if k + 1 < write_queue[d].count then
      write_queue[d].entry[k] := write_queue[d].entry[k + 1];
    endif;
  endfor;
  write_queue[d].count := write_queue[d].count - 1;
  undefine write_queue[d].entry[write_queue[d].count];
end;

procedure start_read(i: ReadIndex);
begin
  rt[i].state := RT_RUN;
  client[i] := N_WANT;
  client[READ_TRACKERS + i] := N_WANT;
  if !(HOLD_ISSUED_READS & blocked(page_of(rt[i].line))) then
    rt[i].data := D_ISSUED;
    push_read(rt[i].id, i);
  endif;
end;

startstate
begin
  undefine mem_data;
  for l: Line do
    mem_data[l].value := 0;
    mem_data[l].major := 0;
    mem_data[l].minor := 0;
    mem_data[l].corrupt := false;
    ghost_known[l] := true;
    ghost_value[l] := 0;
    for a: Major do
      for b: Minor do used[l][a][b] := false; endfor;
    endfor;
  endfor;
  for p: Page do
    for s: Slot do
      mem_mac[p][s].value := 0;
      mem_mac[p][s].major := 0;
      mem_mac[p][s].minor := 0;
      mem_mac[p][s].corrupt := false;
    endfor;
    zero_block(mem_block[p]);
    verify_state[p] := V_IDLE;
    undefine verify_entry[p];
  endfor;
  zero_node(mem_node);
  zero_node(root_node);
  root_written := false;

  -- Line 1 starts at its last minor, so its next write overflows.
  mem_data[1].minor := MINOR_MAX;
  mem_mac[0][1] := mem_data[1];
  used[1][0][MINOR_MAX] := true;
  mem_block[0].minor[1] := MINOR_MAX;
  mem_node[0].written := true;
  mem_node[0].block := mem_block[0];
  root_written := true;
  root_node := mem_node;

  attacks := ATTACK_BUDGET;
  attacked := false;

  budget := REQUEST_BUDGET;
  undefine rt;
  for i: ReadIndex do rt[i].state := RT_FREE; endfor;
  undefine wt;
  for j: WriteIndex do wt[j].state := WT_FREE; endfor;
  undefine read_queue;
  undefine write_queue;
  for d: Id do
    read_queue[d].count := 0;
    write_queue[d].count := 0;
  endfor;
  for c: Client do client[c] := N_IDLE; endfor;

  for m: Meta do
    cache_state[m] := C_ABSENT;
    evict_state[m] := E_NONE;
  endfor;
  undefine cache_block;
  undefine cache_mac;
  undefine cache_node;
  undefine evict_block;
  undefine evict_mac;
  undefine evict_node;
  walk_state := B_NONE;
  undefine walk_node;
  update_state := U_IDLE;
  undefine update_target;
  undefine update_place;

  seq_state := SQ_IDLE;
  undefine seq_page;
  undefine seq_copy;
  undefine seq_slot;
  seq_data := D_NONE;
  undefine seq_cipher;
  undefine seq_tag;

  failed := false;
  wrapped := false;
end;

-- upstream requests

ruleset l: Line; d: Id do
  rule "AR"
    budget > 0 & exists i: ReadIndex do rt[i].state = RT_FREE endexists
  ==>
  var i: ReadIndex; w: WriteIndex; found: boolean;
  begin
    budget := budget - 1;
    i := 0;
    while rt[i].state != RT_FREE do i := i + 1; end;
    rt[i].line := l;
    rt[i].id := d;
    rt[i].known := ghost_known[l];
    if ghost_known[l] then rt[i].expect := ghost_value[l]; endif;
    for k: ReadIndex do
      rt[i].ahead[k] := k != i & rt[k].state != RT_FREE & rt[k].id = d;
    endfor;
    for k: WriteIndex do rt[i].after[k] := false; endfor;
    rt[i].slverr := false;
    rt[i].data := D_NONE;
    if failed then
      rt[i].slverr := true;
      rt[i].state := RT_RESPOND;
      return;
    endif;

    -- youngest older write to the line still holding it
    found := false;
    for k: WriteIndex do
      if wt[k].state != WT_FREE then
        if wt[k].line = l & write_holds_line(k)
           & !(exists n: WriteIndex do
                 wt[n].state != WT_FREE & n != k & wt[n].line = l & write_holds_line(n)
                 & wt[n].after_write[k]
               endexists) then
          found := true;
          w := k;
        endif;
      endif;
    endfor;

    if found then
      if !wt[w].partial | wt[w].state = WT_INCR | wt[w].state = WT_TAG | wt[w].state = WT_WRITE then
        rt[i].value := wt[w].value;
        rt[i].state := RT_RESPOND;
      else
        rt[i].after[w] := true;
        rt[i].state := RT_ORDER;
      endif;
    else
      start_read(i);
    endif;
  endrule;
endruleset;

ruleset l: Line; d: Id; partial: boolean do
  rule "AW"
    budget > 0 & exists j: WriteIndex do wt[j].state = WT_FREE endexists
  ==>
  var j: WriteIndex;
  begin
    budget := budget - 1;
    j := 0;
    while wt[j].state != WT_FREE do j := j + 1; end;
    wt[j].line := l;
    wt[j].id := d;
    -- Every write changes the line, so a stale read can't pass the check by
    -- chance. A partial write flips the merged line, a full write stores the
    -- complement of the value written last.
    wt[j].partial := partial;
    if !partial then
      if ghost_known[l] then
        wt[j].value := 1 - ghost_value[l];
      else
        wt[j].value := 0;
      endif;
      ghost_value[l] := wt[j].value;
      ghost_known[l] := true;
    elsif ghost_known[l] then
      ghost_value[l] := 1 - ghost_value[l];
    endif;
    for k: WriteIndex do
      wt[j].ahead[k] := k != j & wt[k].state != WT_FREE & wt[k].id = d;
      wt[j].after_write[k] := k != j & wt[k].state != WT_FREE & wt[k].line = l & write_holds_line(k);
    endfor;
    for k: ReadIndex do
      wt[j].after_read[k] := rt[k].state != RT_FREE & rt[k].line = l & read_holds_line(k);
    endfor;
    wt[j].slverr := false;
    wt[j].data := D_NONE;
    wt[j].state := WT_ORDER;
    if failed then
      wt[j].slverr := true;
      wt[j].state := WT_RESPOND;
    endif;
  endrule;
endruleset;

-- read trackers

ruleset i: ReadIndex do
  rule "read ordered"
    rt[i].state = RT_ORDER & !failed
    & forall w: WriteIndex do !(rt[i].after[w] & write_holds_line(w)) endforall
  ==>
  begin
    start_read(i);
  endrule;

  rule "read data reissue"
    rt[i].state = RT_RUN & rt[i].data = D_NONE & !failed
    & !(HOLD_ISSUED_READS & blocked(page_of(rt[i].line)) & !read_committed(i))
  ==>
  begin
    rt[i].data := D_ISSUED;
    push_read(rt[i].id, i);
  endrule;

  rule "read check"
    rt[i].state = RT_RUN & rt[i].data = D_GOT & client[i] = N_DONE
    & client[READ_TRACKERS + i] = N_DONE
  ==>
  begin
    if rt[i].major = 0 & rt[i].minor = 0 then
      rt[i].value := 0;
    elsif check_line(rt[i].cipher, rt[i].tag, rt[i].major, rt[i].minor) then
      if rt[i].cipher.corrupt then
        error "tampered plaintext released with OKAY";
      endif;
      rt[i].value := rt[i].cipher.value;
    else
      report_tamper();
      rt[i].slverr := true;
    endif;
    undefine rt[i].cipher;
    undefine rt[i].tag;
    undefine rt[i].major;
    undefine rt[i].minor;
    rt[i].data := D_NONE;
    client[i] := N_IDLE;
    client[READ_TRACKERS + i] := N_IDLE;
    rt[i].state := RT_RESPOND;
  endrule;

  rule "read metadata error"
    rt[i].state = RT_RUN & client[i] = N_ERROR & rt[i].data != D_ISSUED & rt[i].data != D_STALE
  ==>
  begin
    rt[i].slverr := true;
    rt[i].data := D_NONE;
    undefine rt[i].cipher;
    undefine rt[i].tag;
    undefine rt[i].major;
    undefine rt[i].minor;
    client[i] := N_IDLE;
    client[READ_TRACKERS + i] := N_IDLE;
    rt[i].state := RT_RESPOND;
  endrule;

  rule "read flush on fail"
    failed & (rt[i].state = RT_ORDER | rt[i].state = RT_RUN)
    & rt[i].data != D_ISSUED & rt[i].data != D_STALE
  ==>
  begin
    rt[i].slverr := true;
    rt[i].data := D_NONE;
    undefine rt[i].cipher;
    undefine rt[i].tag;
    undefine rt[i].major;
    undefine rt[i].minor;
    client[i] := N_IDLE;
    client[READ_TRACKERS + i] := N_IDLE;
    rt[i].state := RT_RESPOND;
  endrule;

  rule "R"
    rt[i].state = RT_RESPOND
    & forall k: ReadIndex do !rt[i].ahead[k] endforall
  ==>
  begin
    if failed then rt[i].slverr := true; endif;
    if rt[i].slverr then
      if !attacked & !wrapped then
        error "error response without a fault";
      endif;
    elsif rt[i].known then
      if rt[i].value != rt[i].expect then
        error "read returned stale data";
      endif;
    endif;
    free_read(i);
  endrule;
endruleset;

-- write trackers

ruleset j: WriteIndex do
  rule "write ordered"
    wt[j].state = WT_ORDER & !failed
    & forall w: WriteIndex do !(wt[j].after_write[w] & write_holds_line(w)) endforall
    & forall r: ReadIndex do !(wt[j].after_read[r] & read_holds_line(r)) endforall
  ==>
  begin
    if wt[j].partial then
      wt[j].state := WT_MERGE;
      client[WRITE_COUNTER_BASE + j] := N_WANT;
      client[WRITE_TAG_BASE + j] := N_WANT;
    else
      wt[j].state := WT_INCR;
      client[WRITE_COUNTER_BASE + j] := N_WANT;
    endif;
  endrule;

  rule "merge data issue"
    wt[j].state = WT_MERGE & wt[j].data = D_NONE & !failed
    & !(REDO_HELD_MERGE & blocked(page_of(wt[j].line)))
  ==>
  begin
    wt[j].data := D_ISSUED;
    push_read(wt[j].id, READ_TRACKERS + j);
  endrule;

  rule "merge"
    wt[j].state = WT_MERGE & wt[j].data = D_GOT
    & client[WRITE_COUNTER_BASE + j] = N_DONE & client[WRITE_TAG_BASE + j] = N_DONE
  ==>
  var old: Value; ok: boolean;
  begin
    ok := true;
    if wt[j].major = 0 & wt[j].minor = 0 then
      old := 0;
    elsif check_line(wt[j].cipher, wt[j].tag, wt[j].major, wt[j].minor) then
      if wt[j].cipher.corrupt then
        error "tampered plaintext merged into a write";
      endif;
      old := wt[j].cipher.value;
    else
      report_tamper();
      ok := false;
    endif;
    undefine wt[j].cipher;
    undefine wt[j].tag;
    undefine wt[j].major;
    undefine wt[j].minor;
    wt[j].data := D_NONE;
    if ok then
      wt[j].value := 1 - old;
      wt[j].state := WT_INCR;
      client[WRITE_COUNTER_BASE + j] := N_WANT;
      client[WRITE_TAG_BASE + j] := N_IDLE;
    else
      write_failed(j);
    endif;
  endrule;

  rule "write metadata error"
    (wt[j].state = WT_MERGE | wt[j].state = WT_INCR)
    & client[WRITE_COUNTER_BASE + j] = N_ERROR
    & wt[j].data != D_ISSUED & wt[j].data != D_STALE
  ==>
  begin
    wt[j].data := D_NONE;
    undefine wt[j].cipher;
    undefine wt[j].tag;
    undefine wt[j].major;
    undefine wt[j].minor;
    write_failed(j);
  endrule;

  rule "write flush on fail"
    failed & wt[j].state != WT_FREE & wt[j].state != WT_WRITE & wt[j].state != WT_RESPOND
    & wt[j].data != D_ISSUED & wt[j].data != D_STALE
  ==>
  begin
    wt[j].data := D_NONE;
    undefine wt[j].cipher;
    undefine wt[j].tag;
    undefine wt[j].major;
    undefine wt[j].minor;
    write_failed(j);
  endrule;

  rule "B"
    wt[j].state = WT_RESPOND
    & forall k: WriteIndex do !wt[j].ahead[k] endforall
  ==>
  begin
    if failed then wt[j].slverr := true; endif;
    if wt[j].slverr & !attacked & !wrapped then
      error "error response without a fault";
    endif;
    free_write(j);
  endrule;
endruleset;

-- metadata cache lookups

ruleset c: Client do
  rule "lookup"
    client[c] = N_WANT & !failed
    & (must_hold(c)
       | (!lookup_stalls(client_meta(c))
          & (!needs_way(client_meta(c)) | ways_used() < CACHE_WAYS)))
  ==>
  begin
    if must_hold(c) then
      client[c] := N_HELD;
    else
      lookup(c);
    endif;
  endrule;

  ruleset v: Meta do
    rule "lookup with eviction"
      client[c] = N_WANT & !failed & !must_hold(c)
      & !lookup_stalls(client_meta(c)) & needs_way(client_meta(c))
      & ways_used() = CACHE_WAYS & victim_ok(v, client_meta(c))
    ==>
    begin
      evict(v);
      lookup(c);
    endrule;
  endruleset;

  rule "replay"
    client[c] = N_REPLAY
  ==>
  begin
    if must_hold(c) then
      client[c] := N_HELD;
    else
      serve(c);
    endif;
  endrule;
endruleset;

-- eviction buffer and walks

ruleset p: Page do
  rule "MAC write-back"
    evict_state[mac_of(p)] = E_QUEUED & !failed
  ==>
  begin
    evict_state[mac_of(p)] := E_INFLIGHT;
  endrule;

  rule "verify probe"
    verify_state[p] = V_START & update_state = U_IDLE & !failed
  ==>
  var e: Entry;
  begin
    if node_on_chip() then
      e := node_entry(p);
      if e.written then
        verify_entry[p] := e;
        verify_state[p] := V_BLOCK_FETCH;
      else
        fill_zero(p);
      endif;
    elsif root_written then
      verify_state[p] := V_NODE_FETCH;
    else
      fill_zero(p);
    endif;
  endrule;
endruleset;

ruleset t: Meta do
  rule "update start"
    update_state = U_IDLE & !failed & evict_state[t] = E_QUEUED & tree_line(t)
  ==>
  begin
    update_state := U_WAIT;
    update_target := t;
    if LOCK_WALKED_ENTRY then
      evict_state[t] := E_LOCKED;
    endif;
  endrule;
endruleset;

-- A parent whose write-back has left is frozen: the walk waits for its B and
-- then fetches it again as an off-chip node.
rule "update probe"
  update_state = U_WAIT & !failed
  & (forall p: Page do verify_state[p] = V_IDLE | verify_state[p] = V_START endforall)
  & !(update_target != NODE & (evict_state[NODE] = E_INFLIGHT | walk_state = B_INFLIGHT))
==>
begin
  if update_target = NODE then
    update_place := P_ROOT;
    update_state := U_TAG;
  elsif present(NODE) then
    update_place := P_CACHE;
    update_state := U_TAG;
  elsif evict_state[NODE] = E_QUEUED then
    update_place := P_EVICT;
    update_state := U_TAG;
  elsif !root_written then
    zero_node(walk_node);
    walk_state := B_HELD;
    update_place := P_WALK;
    update_state := U_TAG;
  else
    walk_state := B_FETCH;
    update_state := U_FETCH;
  endif;
endrule;

rule "update tag"
  update_state = U_TAG & !failed
==>
var t: Meta; e: Entry;
begin
  t := update_target;
  if LOCK_WALKED_ENTRY then
    if evict_state[t] != E_LOCKED then error "walked entry left the eviction buffer"; endif;
  else
    if evict_state[t] != E_QUEUED then error "walked entry left the eviction buffer"; endif;
  endif;

  if t = NODE then
    root_written := true;
    root_node := evict_node;
  else
    e.written := true;
    e.block := evict_block[t];
    if update_place = P_CACHE then
      if !present(NODE) then error "first cached ancestor left the cache during the walk"; endif;
      cache_node[t] := e;
      cache_state[NODE] := C_DIRTY;
    elsif update_place = P_EVICT then
      if evict_state[NODE] != E_QUEUED then error "parent left the eviction buffer during the walk"; endif;
      evict_node[t] := e;
    else
      walk_node[t] := e;
      root_written := true;
      root_node := walk_node;
      walk_state := B_INFLIGHT;
    endif;
  endif;
  evict_state[t] := E_INFLIGHT;
  finish_update();
endrule;

-- re-encryption sequencer

rule "sequencer drained"
  seq_state = SQ_DRAIN & !failed & drained(seq_page)
==>
begin
  seq_state := SQ_PIN;
  client[SEQ_COUNTER_CLIENT] := N_WANT;
endrule;

-- A counter block that fails its walk can't be re-encrypted. The sequencer
-- gives the page up, and every held request then meets the fault itself.
rule "sequencer counter error"
  seq_state = SQ_PIN & client[SEQ_COUNTER_CLIENT] = N_ERROR
==>
begin
  client[SEQ_COUNTER_CLIENT] := N_IDLE;
  release_page();
endrule;

rule "sequencer line"
  seq_state = SQ_LINE & !failed
==>
begin
  if seq_copy.major = 0 & seq_copy.minor[seq_slot] = 0 then
    encrypt_with(line_at(seq_page, seq_slot), seq_copy.major + 1, 0);
    seq_cipher.value := 0;
    seq_cipher.major := seq_copy.major + 1;
    seq_cipher.minor := 0;
    seq_cipher.corrupt := false;
    seq_state := SQ_TAG;
    client[SEQ_TAG_CLIENT] := N_WANT;
  else
    seq_data := D_ISSUED;
    seq_state := SQ_READ;
    client[SEQ_TAG_CLIENT] := N_WANT;
  endif;
endrule;

rule "sequencer check"
  seq_state = SQ_READ & seq_data = D_GOT & client[SEQ_TAG_CLIENT] = N_DONE
==>
begin
  client[SEQ_TAG_CLIENT] := N_IDLE;
  if check_line(seq_cipher, seq_tag, seq_copy.major, seq_copy.minor[seq_slot])
     | !SKIP_FAILED_LINES then
    if !check_line(seq_cipher, seq_tag, seq_copy.major, seq_copy.minor[seq_slot]) then
      report_tamper();
    endif;
    encrypt_with(line_at(seq_page, seq_slot), seq_copy.major + 1, 0);
    seq_cipher.major := seq_copy.major + 1;
    seq_cipher.minor := 0;
    undefine seq_tag;
    seq_data := D_NONE;
    seq_state := SQ_TAG;
    client[SEQ_TAG_CLIENT] := N_WANT;
  else
    -- The line keeps its old ciphertext and tag, so later reads fail under
    -- the new counter instead of returning re-encrypted garbage.
    report_tamper();
    next_line();
  endif;
endrule;

-- memory: same-ID data reads and writes keep their order, the rest is free

ruleset d: Id do
  rule "memory read data"
    read_queue[d].count > 0
  ==>
  var s: Source; j: WriteIndex;
  begin
    s := read_queue[d].entry[0];
    pop_read(d);
    if s < READ_TRACKERS then
      if rt[s].data = D_ISSUED then
        rt[s].cipher := mem_data[rt[s].line];
        rt[s].data := D_GOT;
      elsif rt[s].data = D_STALE then
        rt[s].data := D_NONE;
      else
        error "read data for a tracker that did not ask";
      endif;
    else
      j := s - READ_TRACKERS;
      if wt[j].data = D_ISSUED then
        wt[j].cipher := mem_data[wt[j].line];
        wt[j].data := D_GOT;
      elsif wt[j].data = D_STALE then
        wt[j].data := D_NONE;
      else
        error "merge data for a tracker that did not ask";
      endif;
    endif;
  endrule;

  rule "memory write data"
    write_queue[d].count > 0
  ==>
  var j: WriteIndex;
  begin
    j := write_queue[d].entry[0];
    pop_write(d);
    if wt[j].state != WT_WRITE then
      error "write response for a tracker that did not write";
    endif;
    if blocked(page_of(wt[j].line)) & seq_state != SQ_DRAIN then
      error "tracker write overlaps re-encryption";
    endif;
    mem_data[wt[j].line] := wt[j].cipher;
    undefine wt[j].cipher;
    undefine wt[j].major;
    undefine wt[j].minor;
    wt[j].state := WT_RESPOND;
  endrule;
endruleset;

rule "memory sequencer read"
  seq_state = SQ_READ & seq_data = D_ISSUED
==>
begin
  if failed then
    release_page();
  else
    seq_cipher := mem_data[line_at(seq_page, seq_slot)];
    seq_data := D_GOT;
  endif;
endrule;

rule "memory sequencer write"
  seq_state = SQ_WRITE
==>
begin
  mem_data[line_at(seq_page, seq_slot)] := seq_cipher;
  if failed then
    release_page();
  else
    next_line();
  endif;
endrule;

ruleset p: Page do
  rule "memory MAC fill"
    cache_state[mac_of(p)] = C_FILLING
  ==>
  begin
    if failed then
      cache_state[mac_of(p)] := C_ABSENT;
    else
      cache_state[mac_of(p)] := C_CLEAN;
      cache_mac[p] := mem_mac[p];
      wake(mac_of(p), N_REPLAY);
    endif;
  endrule;

  rule "memory verify node"
    verify_state[p] = V_NODE_FETCH
  ==>
  var e: Entry;
  begin
    if failed then
      verify_state[p] := V_IDLE;
      cache_state[p] := C_ABSENT;
    elsif mem_node != root_node then
      report_tamper();
      fill_error(p);
    else
      -- a verified ancestor goes only into a free way and only if no copy is on chip
      if !node_on_chip() & ways_used() < CACHE_WAYS then
        cache_state[NODE] := C_CLEAN;
        cache_node := mem_node;
      endif;
      e := mem_node[p];
      if e.written then
        verify_entry[p] := e;
        verify_state[p] := V_BLOCK_FETCH;
      else
        fill_zero(p);
      endif;
    endif;
  endrule;

  rule "memory verify block"
    verify_state[p] = V_BLOCK_FETCH
  ==>
  begin
    if failed then
      verify_state[p] := V_IDLE;
      undefine verify_entry[p];
      cache_state[p] := C_ABSENT;
    elsif mem_block[p] != verify_entry[p].block then
      report_tamper();
      fill_error(p);
    else
      fill_block(p, mem_block[p]);
    endif;
  endrule;
endruleset;

rule "memory update fetch"
  update_state = U_FETCH
==>
begin
  if failed then
    walk_state := B_NONE;
    finish_update();
  elsif mem_node != root_node then
    -- the dirty line can be neither written nor dropped, so fail whatever FAIL_ON_TAMPER says
    report_tamper();
    walk_state := B_NONE;
    finish_update();
    enter_fail();
  else
    walk_node := mem_node;
    walk_state := B_HELD;
    update_place := P_WALK;
    update_state := U_TAG;
  endif;
endrule;

ruleset m: Meta do
  rule "memory eviction write"
    evict_state[m] = E_INFLIGHT
  ==>
  begin
    if m < PAGE_COUNT then
      mem_block[m] := evict_block[m];
      undefine evict_block[m];
    elsif m = NODE then
      mem_node := evict_node;
      undefine evict_node;
    else
      mem_mac[m - PAGE_COUNT] := evict_mac[m - PAGE_COUNT];
      undefine evict_mac[m - PAGE_COUNT];
    endif;
    evict_state[m] := E_NONE;
  endrule;
endruleset;

rule "memory walk write"
  walk_state = B_INFLIGHT
==>
begin
  mem_node := walk_node;
  undefine walk_node;
  walk_state := B_NONE;
endrule;

-- attacker: one bit flip, or one line rolled back to its reset contents

procedure attack();
begin
  attacks := attacks - 1;
  attacked := true;
end;

ruleset l: Line do
  rule "flip data"
    attacks > 0
  ==>
  begin
    mem_data[l].corrupt := true;
    attack();
  endrule;
endruleset;

ruleset p: Page do
  rule "replay counter block"
    attacks > 0 & (mem_block[p].major != 0 | exists s: Slot do mem_block[p].minor[s] != 0 endexists)
  ==>
  begin
    zero_block(mem_block[p]);
    attack();
  endrule;
endruleset;

rule "replay node"
  attacks > 0 & exists p: Page do mem_node[p].written endexists
==>
begin
  zero_node(mem_node);
  attack();
endrule;

rule "idle"
  quiescent() & budget = 0
==>
begin
endrule;

-- properties

invariant "one owner per metadata line"
  forall m: Meta do
    !(cache_state[m] != C_ABSENT & evict_state[m] != E_NONE)
    & !(m = NODE & walk_state != B_NONE & (cache_state[m] != C_ABSENT | evict_state[m] != E_NONE))
  endforall;

invariant "one write in flight per data line"
  forall j: WriteIndex do
    !(wt[j].state = WT_WRITE & seq_state = SQ_WRITE & wt[j].line = line_at(seq_page, seq_slot))
    & forall k: WriteIndex do
        !(j != k & wt[j].state = WT_WRITE & wt[k].state = WT_WRITE & wt[j].line = wt[k].line)
      endforall
  endforall;

invariant "off-chip node matches the root"
  attacked | failed | node_on_chip() | !root_written | mem_node = root_node;

invariant "off-chip counter block matches its parent"
  attacked | failed | forall p: Page do block_matches_parent(p) endforall;

-- scenarios that must stay reachable

cover "held read discards a data read in flight"
  exists i: ReadIndex do rt[i].state = RT_RUN & rt[i].data = D_STALE endexists;

cover "sequencer rewrites a line"
  seq_state = SQ_WRITE;

-- With one page there are too few metadata lines to push the node out of the
-- cache, so these two are reached only in the two-page run.
cover "update walk fetches an off-chip parent"
  PAGE_COUNT = 1 | update_state = U_FETCH;

cover "update walk waits for a frozen parent"
  PAGE_COUNT = 1
  | (update_state = U_WAIT & (evict_state[NODE] = E_INFLIGHT | walk_state = B_INFLIGHT));

cover "update walk writes into a cached parent"
  update_state = U_TAG & update_place = P_CACHE;

cover "engine in fail state"
  failed;
