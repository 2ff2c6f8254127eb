-- Blida-MEE ordering, replay and ownership protocol at message level

const
  READ_TRACKERS: 2;
  WRITE_TRACKERS: 2;
  ID_COUNT: 1;
  LINE_COUNT: 3;
  PAGE_COUNT: 2;
  LEVEL1_COUNT: 1;
  SLOT_COUNT: 2;
  MINOR_MAX: 1;
  MAJOR_MAX: 1;
  CACHE_WAYS: 2;
  MSHR_COUNT: 2;
  EVICT_ENTRIES: 2;
  WALK_SLOTS: 2;
  REQUEST_BUDGET: 2;
  ATTACK_BUDGET: 1;
  TREE_LEVELS: 2;

  -- With one tree level the level-2 node stays on chip in place of the
  -- root and takes no way. The tree run drops reads and partial writes, and
  -- its attacker only puts back old nodes.
  READS: true;
  PARTIAL_WRITES: true;
  ATTACK_LINES: true;

  -- Each of these rules closes a hazard that the model found. Setting one
  -- false brings its counterexample back.
  HOLD_ISSUED_READS: true;
  RELEASE_ON_CHECK_INPUTS: true;
  SKIP_FAILED_LINES: true;
  REDO_HELD_MERGE: true;
  LOCK_WALKED_ENTRY: true;
  CLAIM_PATH: true;
  PROBE_AFTER_CLAIM: true;
  PIN_PATCHED_NODE: true;
  WAIT_OUTSTANDING: true;
  HIGHEST_FIRST: true;
  INSERT_AFTER_B: true;
  UNIQUE_WRITE_IDS: true;

  -- The age rule: requests that wait for a walk keep their age order, and
  -- while the oldest waits at most WALK_SLOTS - 1 other walks start ahead of
  -- it, apart from the update walks of its ancestors (INHERIT_AGE). Its
  -- first probe pins the lowest ancestor on chip.
  AGE_ORDER: true;
  INHERIT_AGE: true;

  -- An update walk's write-back leaves once its patch and node writes are
  -- answered, and the insert of its lowest rebuilt node may then push a
  -- dirty victim into the walk's own eviction entry after that write's B.
  DIRTY_VICTIM: true;

  META_COUNT: 2 * PAGE_COUNT + LEVEL1_COUNT + 1;
  NODE1_BASE: 2 * PAGE_COUNT;
  NODE2: 2 * PAGE_COUNT + LEVEL1_COUNT;
  ROOT_LEVEL: 3;
  AGE_MAX: META_COUNT;
  BLOCK_CODES: (MAJOR_MAX + 1) * (MINOR_MAX + 1) * (MINOR_MAX + 1);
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
  Level1: 0..LEVEL1_COUNT - 1;
  Slot: 0..SLOT_COUNT - 1;
  Meta: 0..META_COUNT - 1;
  Client: 0..CLIENT_COUNT - 1;
  Source: 0..SOURCE_COUNT - 1;
  SourceCount: 0..SOURCE_COUNT;
  WriteCount: 0..WRITE_TRACKERS;
  WalkSlot: 0..WALK_SLOTS - 1;
  WalkCount: 0..WALK_SLOTS;
  Level: 0..ROOT_LEVEL;
  Age: 0..AGE_MAX;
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

  -- A tree entry is compared as the content of the child it covers. An
  -- entry for a counter block is 0 if unwritten, else 1 + the counter's
  -- code, which keeps the generated checker small. A level-1 node has an
  -- entry for every page, and those of pages under another level-1 node
  -- stay 0.
  Entry: 0..BLOCK_CODES;

  Node1: array [Page] of Entry;

  Entry1: record
    written: boolean;
    node: Node1;
  end;

  Node2: array [Level1] of Entry1;

  Entry2: record
    written: boolean;
    node: Node2;
  end;

  MacLine: array [Slot] of Cipher;

  DataState: enum {D_NONE, D_ISSUED, D_STALE, D_GOT};
  ClientState: enum {N_IDLE, N_WANT, N_WAIT, N_REPLAY, N_HELD, N_DONE, N_ERROR};
  CacheState: enum {C_ABSENT, C_FILLING, C_CLEAN, C_DIRTY};
  EvictState: enum {E_NONE, E_QUEUED, E_LOCKED, E_INFLIGHT};
  VerifyState: enum {V_IDLE, V_START, V_WAIT, V_WALK};
  WalkKind: enum {K_VERIFY, K_UPDATE};
  WalkState: enum {W_IDLE, W_PROBED, W_CLAIMED, W_READ, W_UPDATE, W_INSERT, W_ABORT};
  SavedNode: enum {S_NONE, S_LEVEL1, S_LEVEL2};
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

  -- A walk names its path by its target (the counter block it fetches or
  -- the evicted line it updates) and top, the level of its lowest ancestor
  -- on chip. It reads and rebuilds the nodes strictly between the two.
  Walk: record
    state: WalkState;
    kind: WalkKind;
    target: Meta;
    top: Level;
    entry0: Entry;
    entry1: Entry1;
    entry2: Entry2;
    read0: boolean;
    read1: boolean;
    read2: boolean;
    block: Counter;
    node1: Node1;
    node2: Node2;
    write1: boolean;
    write2: boolean;
    patch: boolean;
    pin: boolean;
    insert1: boolean;
    insert2: boolean;
    keep_entry: boolean;
  end;

  NodeWrite1: record
    walk: WalkSlot;
    index: Level1;
    node: Node1;
  end;

  NodeWrite2: record
    walk: WalkSlot;
    node: Node2;
  end;

  -- node writes in AW order; with one ID per level only the oldest can
  -- complete
  WriteList1: record
    count: WalkCount;
    entry: array [WalkSlot] of NodeWrite1;
  end;

  WriteList2: record
    count: WalkCount;
    entry: array [WalkSlot] of NodeWrite2;
  end;

var
  -- memory and attacker
  mem_data: array [Line] of Cipher;
  mem_mac: array [Page] of MacLine;
  mem_block: array [Page] of Counter;
  mem_node1: array [Level1] of Node1;
  mem_node2: Node2;
  attacks: 0..ATTACK_BUDGET;
  attacked: boolean;
  saved: SavedNode;
  saved_index: Level1;
  saved_node1: Node1;
  saved_node2: Node2;

  -- upstream
  budget: 0..REQUEST_BUDGET;
  rt: array [ReadIndex] of ReadTracker;
  wt: array [WriteIndex] of WriteTracker;
  read_queue: array [Id] of Queue;
  write_queue: array [Id] of WriteQueue;
  client: array [Client] of ClientState;

  -- metadata cache and eviction buffer
  cache_state: array [Meta] of CacheState;
  cache_block: array [Page] of Counter;
  cache_mac: array [Page] of MacLine;
  cache_node1: array [Level1] of Node1;
  cache_node2: Node2;
  evict_state: array [Meta] of EvictState;
  evict_block: array [Page] of Counter;
  evict_mac: array [Page] of MacLine;
  evict_node1: array [Level1] of Node1;
  evict_node2: Node2;
  evict_wait: array [Meta] of boolean;

  -- tree engine
  root: Entry2;
  verify_state: array [Page] of VerifyState;
  walk: array [WalkSlot] of Walk;
  claim1: array [Level1] of boolean;
  claim1_walk: array [Level1] of WalkSlot;
  claim2: boolean;
  claim2_walk: WalkSlot;
  node_writes1: WriteList1;
  node_writes2: WriteList2;
  write_owner1: WalkSlot;
  write_owner2: WalkSlot;

  -- place in age order of each request that waits for its walk, 1 for the
  -- oldest and 0 for none
  age: array [Meta] of Age;
  allowance: WalkCount;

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
  ghost_block: array [Page] of Counter;
  ghost_node1: array [Level1] of Node1;
  ghost_node2: Node2;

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

function node1_of(p: Page): Level1;
begin
  return p * LEVEL1_COUNT / PAGE_COUNT;
end;

function node1_meta(n: Level1): Meta;
begin
  return NODE1_BASE + n;
end;

function tree_line(m: Meta): boolean;
begin
  return m < PAGE_COUNT | m >= NODE1_BASE;
end;

function level_of(m: Meta): Level;
begin
  if m < NODE1_BASE then
    return 0;
  elsif m < NODE2 then
    return 1;
  else
    return 2;
  endif;
end;

-- level-1 node on the path of a counter block or level-1 node
function path_node1(m: Meta): Level1;
begin
  if m < PAGE_COUNT then
    return node1_of(m);
  elsif m < NODE2 then
    return m - NODE1_BASE;
  else
    return 0;
  endif;
end;

function path_meta(m: Meta; l: Level): Meta;
begin
  if l = 1 then
    return node1_meta(path_node1(m));
  else
    return NODE2;
  endif;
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

function node2_fixed(m: Meta): boolean;
begin
  return TREE_LEVELS = 1 & m = NODE2;
end;

function present(m: Meta): boolean;
begin
  return cache_state[m] = C_CLEAN | cache_state[m] = C_DIRTY;
end;

function ways_used(): 0..META_COUNT;
var n: 0..META_COUNT;
begin
  n := 0;
  for m: Meta do
    if cache_state[m] != C_ABSENT & !node2_fixed(m) then n := n + 1; endif;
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

-- An update walk keeps its own entry after the write's B for its victim.
function evicts_used(): 0..META_COUNT + WALK_SLOTS;
var n: 0..META_COUNT + WALK_SLOTS;
begin
  n := 0;
  for m: Meta do
    if evict_state[m] != E_NONE then n := n + 1; endif;
  endfor;
  for w: WalkSlot do
    if walk[w].state = W_INSERT then
      if walk[w].keep_entry then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function pinned(m: Meta): boolean;
begin
  if m < PAGE_COUNT then
    return (seq_state = SQ_LINE | seq_state = SQ_READ | seq_state = SQ_TAG | seq_state = SQ_WRITE)
           & seq_page = m;
  elsif m >= NODE1_BASE then
    return exists w: WalkSlot do
             walk[w].state != W_IDLE & walk[w].pin
             & path_meta(walk[w].target, walk[w].top) = m
           endexists;
  else
    return false;
  endif;
end;

function replaying(m: Meta): boolean;
begin
  return exists c: Client do client[c] = N_REPLAY & client_meta(c) = m endexists;
end;

-- tree contents

procedure zero_block(var b: Counter);
begin
  b.major := 0;
  for s: Slot do b.minor[s] := 0; endfor;
end;

procedure zero_node1(var n: Node1);
begin
  for p: Page do n[p] := 0; endfor;
end;

function entry_of(b: Counter): Entry;
var code: 0..BLOCK_CODES;
begin
  code := b.major;
  for s: Slot do code := code * (MINOR_MAX + 1) + b.minor[s]; endfor;
  return code + 1;
end;

procedure zero_node2(var n: Node2);
begin
  for k: Level1 do
    n[k].written := false;
    zero_node1(n[k].node);
  endfor;
end;

function block_is_zero(b: Counter): boolean;
begin
  return b.major = 0 & forall s: Slot do b.minor[s] = 0 endforall;
end;

function node1_is_zero(n: Node1): boolean;
begin
  return forall p: Page do n[p] = 0 endforall;
end;

function node2_is_zero(n: Node2): boolean;
begin
  return forall k: Level1 do !n[k].written & node1_is_zero(n[k].node) endforall;
end;

function newest_node1(n: Level1): Node1;
begin
  if present(node1_meta(n)) then
    return cache_node1[n];
  else
    return mem_node1[n];
  endif;
end;

function newest_node2(): Node2;
begin
  if present(NODE2) then
    return cache_node2;
  else
    return mem_node2;
  endif;
end;

-- No walk, no eviction entry and no metadata write: the invariant of the
-- tree must hold.
function tree_quiet(): boolean;
begin
  return (forall w: WalkSlot do walk[w].state = W_IDLE endforall)
         & (forall m: Meta do evict_state[m] = E_NONE endforall)
         & node_writes1.count = 0 & node_writes2.count = 0;
end;

function tree_consistent(): boolean;
var n1: Node1; n2: Node2;
begin
  n2 := newest_node2();
  for p: Page do
    n1 := newest_node1(node1_of(p));
    if cache_state[p] = C_CLEAN & cache_block[p] != mem_block[p] then
      return false;
    endif;
    if !present(p) then
      if n1[p] != 0 then
        if entry_of(mem_block[p]) != n1[p] then return false; endif;
      elsif !block_is_zero(mem_block[p]) then
        return false;
      endif;
    endif;
  endfor;
  for k: Level1 do
    if cache_state[node1_meta(k)] = C_CLEAN & cache_node1[k] != mem_node1[k] then
      return false;
    endif;
    if !present(node1_meta(k)) then
      if n2[k].written then
        if mem_node1[k] != n2[k].node then return false; endif;
      elsif !node1_is_zero(mem_node1[k]) then
        return false;
      endif;
    endif;
  endfor;
  if cache_state[NODE2] = C_CLEAN & cache_node2 != mem_node2 then
    return false;
  endif;
  if !present(NODE2) then
    if root.written then
      if mem_node2 != root.node then return false; endif;
    elsif !node2_is_zero(mem_node2) then
      return false;
    endif;
  endif;
  return true;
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

-- age order

function age_count(): Age;
var n: Age;
begin
  n := 0;
  for m: Meta do
    if age[m] != 0 then n := n + 1; endif;
  endfor;
  return n;
end;

procedure age_join(m: Meta);
begin
  if AGE_ORDER & age[m] = 0 then
    age[m] := age_count() + 1;
  endif;
end;

procedure age_leave(m: Meta);
var place: Age;
begin
  place := age[m];
  if place != 0 then
    age[m] := 0;
    for n: Meta do
      if age[n] > place then age[n] := age[n] - 1; endif;
    endfor;
    if place = 1 then allowance := 0; endif;
  endif;
end;

function oldest_waiting(): boolean;
begin
  return exists n: Meta do age[n] = 1 endexists;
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
  wake(p, N_REPLAY);
end;

procedure fill_error(p: Page);
begin
  cache_state[p] := C_ABSENT;
  undefine cache_block[p];
  verify_state[p] := V_IDLE;
  wake(p, N_ERROR);
end;

-- Walks that met an outstanding line wait for any eviction entry to free.
procedure evict_freed();
begin
  for m: Meta do evict_wait[m] := false; endfor;
  for p: Page do
    if verify_state[p] = V_WAIT then verify_state[p] := V_START; endif;
  endfor;
end;

procedure evict(v: Meta);
begin
  if cache_state[v] = C_DIRTY then
    evict_state[v] := E_QUEUED;
    if tree_line(v) then age_join(v); endif;
    if v < PAGE_COUNT then
      evict_block[v] := cache_block[v];
    elsif v < NODE1_BASE then
      evict_mac[v - PAGE_COUNT] := cache_mac[v - PAGE_COUNT];
    elsif v < NODE2 then
      evict_node1[v - NODE1_BASE] := cache_node1[v - NODE1_BASE];
    else
      evict_node2 := cache_node2;
    endif;
  endif;
  cache_state[v] := C_ABSENT;
  if v < PAGE_COUNT then
    undefine cache_block[v];
  elsif v < NODE1_BASE then
    undefine cache_mac[v - PAGE_COUNT];
  elsif v < NODE2 then
    undefine cache_node1[v - NODE1_BASE];
  else
    undefine cache_node2;
  endif;
end;

-- only counter blocks and MAC lines are looked up, so only they come back
procedure take_back(m: Meta);
begin
  cache_state[m] := C_DIRTY;
  if m < PAGE_COUNT then
    cache_block[m] := evict_block[m];
    undefine evict_block[m];
  else
    cache_mac[m - PAGE_COUNT] := evict_mac[m - PAGE_COUNT];
    undefine evict_mac[m - PAGE_COUNT];
  endif;
  evict_state[m] := E_NONE;
  age_leave(m);
  evict_freed();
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
    ghost_block[p] := cache_block[p];
    release_page();
  endif;
end;

-- walk slots

procedure release_claims(w: WalkSlot);
begin
  for k: Level1 do
    if claim1[k] & claim1_walk[k] = w then
      claim1[k] := false;
      undefine claim1_walk[k];
    endif;
  endfor;
  if claim2 & claim2_walk = w then
    claim2 := false;
    undefine claim2_walk;
  endif;
end;

procedure free_walk(w: WalkSlot);
begin
  release_claims(w);
  undefine walk[w];
  walk[w].state := W_IDLE;
end;

-- Nodes strictly between the target and the lowest ancestor on chip.
function on_path(w: WalkSlot; l: Level): boolean;
begin
  return level_of(walk[w].target) < l & l < walk[w].top;
end;

function claimable(w: WalkSlot): boolean;
var k: Level1;
begin
  if !CLAIM_PATH then
    return true;
  endif;
  k := path_node1(walk[w].target);
  if on_path(w, 1) & claim1[k] & claim1_walk[k] != w then
    return false;
  endif;
  if on_path(w, 2) & claim2 & claim2_walk != w then
    return false;
  endif;
  return true;
end;

procedure take_claims(w: WalkSlot);
var k: Level1;
begin
  if CLAIM_PATH then
    k := path_node1(walk[w].target);
    if on_path(w, 1) then
      claim1[k] := true;
      claim1_walk[k] := w;
    endif;
    if on_path(w, 2) then
      claim2 := true;
      claim2_walk := w;
    endif;
  endif;
end;

-- Probe upward from the target's parent. Returns the level of the lowest
-- ancestor on chip, or 0 when the path meets an outstanding line.
function probe(t: Meta): Level;
var l: Level;
begin
  l := level_of(t) + 1;
  while l < ROOT_LEVEL do
    if present(path_meta(t, l)) then
      return l;
    endif;
    if WAIT_OUTSTANDING & evict_state[path_meta(t, l)] != E_NONE then
      return 0;
    endif;
    l := l + 1;
  endwhile;
  return ROOT_LEVEL;
end;

-- entry that the lowest ancestor on chip holds for the path below it
procedure take_entry(w: WalkSlot);
var t: Meta; k: Level1;
begin
  t := walk[w].target;
  k := path_node1(t);
  undefine walk[w].entry0;
  undefine walk[w].entry1;
  undefine walk[w].entry2;
  if walk[w].top = 1 then
    walk[w].entry0 := cache_node1[k][t];
  elsif walk[w].top = 2 then
    walk[w].entry1 := cache_node2[k];
  else
    walk[w].entry2 := root;
  endif;
end;

function writes_owed(w: WalkSlot): boolean;
begin
  return walk[w].write1 | walk[w].write2;
end;

-- fail state

procedure enter_fail();
begin
  failed := true;
  for m: Meta do
    if (cache_state[m] != C_FILLING | m < PAGE_COUNT) & !node2_fixed(m) then
      cache_state[m] := C_ABSENT;
    endif;
    if evict_state[m] = E_QUEUED | evict_state[m] = E_LOCKED then
      evict_state[m] := E_NONE;
      if m < PAGE_COUNT then
        undefine evict_block[m];
      elsif m < NODE1_BASE then
        undefine evict_mac[m - PAGE_COUNT];
      elsif m < NODE2 then
        undefine evict_node1[m - NODE1_BASE];
      else
        undefine evict_node2;
      endif;
    endif;
  endfor;
  undefine cache_block;
  undefine cache_mac;
  undefine cache_node1;
  if TREE_LEVELS = 2 then undefine cache_node2; endif;
  for m: Meta do
    evict_wait[m] := false;
    age[m] := 0;
  endfor;
  allowance := 0;
  for p: Page do verify_state[p] := V_IDLE; endfor;

  -- Running walks stop and wait only for their own reads and writes.
  for w: WalkSlot do
    if walk[w].state != W_IDLE then
      release_claims(w);
      if walk[w].read0 | walk[w].read1 | walk[w].read2 | writes_owed(w) then
        walk[w].state := W_ABORT;
        walk[w].pin := false;
        walk[w].patch := false;
        walk[w].insert1 := false;
        walk[w].insert2 := false;
        undefine walk[w].target;
        undefine walk[w].top;
        undefine walk[w].kind;
        undefine walk[w].entry0;
        undefine walk[w].entry1;
        undefine walk[w].entry2;
        undefine walk[w].block;
        undefine walk[w].node1;
        undefine walk[w].node2;
      else
        free_walk(w);
      endif;
    endif;
  endfor;

  if seq_state != SQ_IDLE & seq_data != D_ISSUED & seq_state != SQ_WRITE then
    release_page();
  endif;
  for c: Client do client[c] := N_IDLE; endfor;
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
        ghost_block[p] := cache_block[p];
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
      age_join(m);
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
  if !present(v) | pinned(v) | replaying(v) | node2_fixed(v) then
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
         & seq_state = SQ_IDLE & (forall m: Meta do !evict_wait[m] endforall)
         & (forall w: WalkSlot do walk[w].state = W_IDLE endforall)
         & node_writes1.count = 0 & node_writes2.count = 0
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
  endfor;
  for k: Level1 do zero_node1(mem_node1[k]); endfor;
  zero_node2(mem_node2);

  -- Line 1 starts at its last minor, so its next write overflows.
  mem_data[1].minor := MINOR_MAX;
  mem_mac[0][1] := mem_data[1];
  used[1][0][MINOR_MAX] := true;
  mem_block[0].minor[1] := MINOR_MAX;
  mem_node1[0][0] := entry_of(mem_block[0]);
  mem_node2[0].written := true;
  mem_node2[0].node := mem_node1[0];
  root.written := true;
  root.node := mem_node2;
  ghost_block := mem_block;
  ghost_node1 := mem_node1;
  ghost_node2 := mem_node2;
  saved := S_NONE;
  undefine saved_index;
  undefine saved_node1;
  undefine saved_node2;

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
  undefine cache_node1;
  undefine cache_node2;
  if TREE_LEVELS = 1 then
    cache_state[NODE2] := C_DIRTY;
    cache_node2 := mem_node2;
  endif;
  undefine evict_block;
  undefine evict_mac;
  undefine evict_node1;
  undefine evict_node2;
  for m: Meta do
    evict_wait[m] := false;
    age[m] := 0;
  endfor;
  allowance := 0;
  undefine walk;
  for w: WalkSlot do walk[w].state := W_IDLE; endfor;
  undefine claim1_walk;
  for k: Level1 do claim1[k] := false; endfor;
  claim2 := false;
  undefine claim2_walk;
  undefine node_writes1;
  undefine node_writes2;
  node_writes1.count := 0;
  node_writes2.count := 0;
  undefine write_owner1;
  undefine write_owner2;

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
    READS & budget > 0 & exists i: ReadIndex do rt[i].state = RT_FREE endexists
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
    (PARTIAL_WRITES | !partial) & budget > 0 & exists j: WriteIndex do wt[j].state = WT_FREE endexists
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

-- eviction buffer

ruleset p: Page do
  rule "MAC write-back"
    evict_state[mac_of(p)] = E_QUEUED & !failed
  ==>
  begin
    evict_state[mac_of(p)] := E_INFLIGHT;
  endrule;
endruleset;

-- walk start

function free_slot(): boolean;
begin
  return exists w: WalkSlot do walk[w].state = W_IDLE endexists;
end;

-- An update walk whose write-back has left is done with its line.
function walking(t: Meta): boolean;
begin
  return exists w: WalkSlot do
           walk[w].state != W_IDLE & walk[w].state != W_ABORT
           & !(DIRTY_VICTIM & walk[w].state = W_INSERT)
           & walk[w].kind = K_UPDATE & walk[w].target = t
         endexists;
end;

function waiting_for_walk(m: Meta): boolean;
begin
  return tree_line(m) & evict_state[m] = E_QUEUED & !walking(m);
end;

-- An entry that met an outstanding line waits outside the slots until an
-- eviction entry frees, and holds up no other walk meanwhile. Holding other
-- starts behind it hangs, because the line it met may wait for a walk too.
function higher_waiting(t: Meta): boolean;
begin
  return exists m: Meta do
           waiting_for_walk(m) & !evict_wait[m] & level_of(m) > level_of(t)
         endexists;
end;

-- an eviction entry of an ancestor of the oldest waiting request
function inherits(t: Meta): boolean;
begin
  return INHERIT_AGE & evict_state[t] != E_NONE
         & exists o: Meta do
             age[o] = 1 & level_of(o) < level_of(t) & path_meta(o, level_of(t)) = t
           endexists;
end;

function may_start(t: Meta): boolean;
begin
  return !AGE_ORDER | !oldest_waiting() | age[t] = 1 | inherits(t)
         | allowance < WALK_SLOTS - 1;
end;

procedure open_walk(kind: WalkKind; t: Meta; top: Level);
var w: WalkSlot;
begin
  if AGE_ORDER & oldest_waiting() & age[t] != 1 & !inherits(t) then
    allowance := allowance + 1;
  endif;
  w := 0;
  while walk[w].state != W_IDLE do w := w + 1; endwhile;
  walk[w].state := W_PROBED;
  walk[w].kind := kind;
  walk[w].target := t;
  walk[w].top := top;
  take_entry(w);
  walk[w].read0 := false;
  walk[w].read1 := false;
  walk[w].read2 := false;
  walk[w].write1 := false;
  walk[w].write2 := false;
  walk[w].patch := false;
  walk[w].insert1 := false;
  walk[w].insert2 := false;
  walk[w].keep_entry := false;

  -- The oldest request pins its lowest ancestor on chip from its first probe,
  -- so a lookup miss can't evict it between the probes and send the walk
  -- round again. A verify walk keeps the pin to its end, an update walk to
  -- its patch.
  walk[w].pin := AGE_ORDER & age[t] = 1 & top < ROOT_LEVEL & present(path_meta(t, top));
end;

-- A walk that meets an outstanding line, or whose lowest ancestor on chip
-- changed before its claims, gives everything back and starts over.
procedure restart_walk(w: WalkSlot; outstanding: boolean);
var t: Meta;
begin
  t := walk[w].target;
  if walk[w].kind = K_VERIFY then
    if outstanding then
      verify_state[t] := V_WAIT;
    else
      verify_state[t] := V_START;
    endif;
  else
    evict_state[t] := E_QUEUED;
    evict_wait[t] := outstanding;
  endif;
  free_walk(w);
end;

procedure start_reads(w: WalkSlot);
begin
  if PIN_PATCHED_NODE & walk[w].kind = K_UPDATE & walk[w].top < ROOT_LEVEL & !walk[w].pin then
    walk[w].pin := present(path_meta(walk[w].target, walk[w].top));
  endif;
  age_leave(walk[w].target);
  walk[w].read0 := walk[w].kind = K_VERIFY;
  walk[w].read1 := on_path(w, 1);
  walk[w].read2 := on_path(w, 2);
  walk[w].state := W_READ;
end;

ruleset p: Page do
  rule "verify walk probe"
    verify_state[p] = V_START & !failed & free_slot() & may_start(p)
  ==>
  var top: Level;
  begin
    top := probe(p);
    if top = 0 then
      verify_state[p] := V_WAIT;
    else
      open_walk(K_VERIFY, p, top);
      verify_state[p] := V_WALK;
    endif;
  endrule;
endruleset;

ruleset t: Meta do
  rule "update walk probe"
    waiting_for_walk(t) & !evict_wait[t] & !failed & free_slot() & may_start(t)
    & !(HIGHEST_FIRST & higher_waiting(t) & !(AGE_ORDER & (age[t] = 1 | inherits(t))))
  ==>
  var top: Level;
  begin
    top := probe(t);
    if top = 0 then
      evict_wait[t] := true;
    else
      open_walk(K_UPDATE, t, top);
      if LOCK_WALKED_ENTRY then
        evict_state[t] := E_LOCKED;
      endif;
    endif;
  endrule;
endruleset;

ruleset w: WalkSlot do
  rule "walk claim"
    walk[w].state = W_PROBED & claimable(w)
  ==>
  begin
    take_claims(w);
    if PROBE_AFTER_CLAIM then
      walk[w].state := W_CLAIMED;
    else
      start_reads(w);
    endif;
  endrule;

  rule "walk probe again"
    walk[w].state = W_CLAIMED
  ==>
  var top: Level;
  begin
    top := probe(walk[w].target);
    if top != walk[w].top then
      restart_walk(w, top = 0);
    else
      take_entry(w);
      start_reads(w);
    endif;
  endrule;
endruleset;

-- check and rebuild

procedure stale_check1(k: Level1; n: Node1);
begin
  if n != ghost_node1[k] then
    error "stale level-1 node trusted";
  endif;
end;

procedure stale_check2(n: Node2);
begin
  if n != ghost_node2 then
    error "stale level-2 node trusted";
  endif;
end;

procedure update_progress(w: WalkSlot);
begin
  if walk[w].state = W_UPDATE & !walk[w].patch & !writes_owed(w) then
    walk[w].state := W_INSERT;
    if DIRTY_VICTIM & walk[w].kind = K_UPDATE then
      evict_state[walk[w].target] := E_INFLIGHT;
    endif;
  endif;
end;

function evict_held(t: Meta): boolean;
begin
  if LOCK_WALKED_ENTRY then
    return evict_state[t] = E_LOCKED;
  else
    return evict_state[t] = E_QUEUED;
  endif;
end;

procedure rebuild(w: WalkSlot);
var t: Meta; k: Level1; e0: Entry; e1: Entry1; e2: Entry2;
begin
  t := walk[w].target;
  k := path_node1(t);
  if !evict_held(t) then
    error "walked entry left the eviction buffer";
  endif;

  if t < PAGE_COUNT then
    e0 := entry_of(evict_block[t]);
  endif;
  if on_path(w, 1) then
    walk[w].node1[t] := e0;
    ghost_node1[k] := walk[w].node1;
    node_writes1.entry[node_writes1.count].walk := w;
    node_writes1.entry[node_writes1.count].index := k;
    node_writes1.entry[node_writes1.count].node := walk[w].node1;
    node_writes1.count := node_writes1.count + 1;
    walk[w].write1 := true;
    if !UNIQUE_WRITE_IDS then write_owner1 := w; endif;
    e1.written := true;
    e1.node := walk[w].node1;
  elsif level_of(t) = 1 then
    e1.written := true;
    e1.node := evict_node1[k];
  endif;
  if on_path(w, 2) then
    walk[w].node2[k] := e1;
    ghost_node2 := walk[w].node2;
    node_writes2.entry[node_writes2.count].walk := w;
    node_writes2.entry[node_writes2.count].node := walk[w].node2;
    node_writes2.count := node_writes2.count + 1;
    walk[w].write2 := true;
    if !UNIQUE_WRITE_IDS then write_owner2 := w; endif;
    e2.written := true;
    e2.node := walk[w].node2;
  elsif level_of(t) = 2 then
    e2.written := true;
    e2.node := evict_node2;
  endif;

  undefine walk[w].entry0;
  undefine walk[w].entry1;
  undefine walk[w].entry2;
  if walk[w].top = 1 then
    walk[w].entry0 := e0;
  elsif walk[w].top = 2 then
    walk[w].entry1 := e1;
  else
    walk[w].entry2 := e2;
  endif;
  walk[w].patch := true;
  walk[w].insert1 := on_path(w, 1);
  walk[w].insert2 := on_path(w, 2);
  walk[w].state := W_UPDATE;
end;

ruleset w: WalkSlot do
  rule "walk check"
    walk[w].state = W_READ & !walk[w].read0 & !walk[w].read1 & !walk[w].read2 & !failed
  ==>
  var t: Meta; k: Level1; ok: boolean; e0: Entry; e1: Entry1; n1: Node1; n2: Node2; b: Counter;
  begin
    t := walk[w].target;
    k := path_node1(t);
    ok := true;

    -- top down, a zero entry reads as zero whatever memory holds
    if on_path(w, 2) then
      if walk[w].entry2.written then
        ok := walk[w].node2 = walk[w].entry2.node;
        n2 := walk[w].node2;
      else
        zero_node2(n2);
      endif;
      if ok then
        stale_check2(n2);
        walk[w].node2 := n2;
        if t < PAGE_COUNT then e1 := n2[k]; endif;
      endif;
    elsif walk[w].top = 2 then
      e1 := walk[w].entry1;
    endif;

    if ok & on_path(w, 1) then
      if e1.written then
        ok := walk[w].node1 = e1.node;
        n1 := walk[w].node1;
      else
        zero_node1(n1);
      endif;
      if ok then
        stale_check1(k, n1);
        walk[w].node1 := n1;
        e0 := n1[t];
      endif;
    elsif walk[w].top = 1 then
      e0 := walk[w].entry0;
    endif;

    if ok & walk[w].kind = K_VERIFY then
      if e0 != 0 then
        ok := entry_of(walk[w].block) = e0;
        b := walk[w].block;
      else
        zero_block(b);
      endif;
      if ok & b != ghost_block[t] then
        error "stale counter block trusted";
      endif;
    endif;

    if !ok then
      report_tamper();
      if walk[w].kind = K_VERIFY then
        fill_error(t);
        free_walk(w);
      else
        -- the dirty line can be neither written nor dropped, so fail whatever FAIL_ON_TAMPER says
        free_walk(w);
        enter_fail();
      endif;
    elsif walk[w].kind = K_VERIFY then
      fill_block(t, b);
      undefine walk[w].block;
      undefine walk[w].entry0;
      undefine walk[w].entry1;
      undefine walk[w].entry2;
      walk[w].insert1 := on_path(w, 1);
      walk[w].insert2 := on_path(w, 2);
      walk[w].state := W_INSERT;
    else
      rebuild(w);
    endif;
  endrule;

  rule "walk patch"
    walk[w].state = W_UPDATE & walk[w].patch & !failed
  ==>
  var t: Meta; k: Level1; m: Meta;
  begin
    t := walk[w].target;
    k := path_node1(t);
    if walk[w].top = ROOT_LEVEL then
      root := walk[w].entry2;
    else
      m := path_meta(t, walk[w].top);
      if !present(m) then
        error "patch of an ancestor that has left the cache";
      endif;
      if walk[w].top = 1 then
        cache_node1[k][t] := walk[w].entry0;
        ghost_node1[k] := cache_node1[k];
      else
        cache_node2[k] := walk[w].entry1;
        ghost_node2 := cache_node2;
      endif;
      cache_state[m] := C_DIRTY;
    endif;
    walk[w].patch := false;
    walk[w].pin := false;
    undefine walk[w].entry0;
    undefine walk[w].entry1;
    undefine walk[w].entry2;
    update_progress(w);
  endrule;
endruleset;

-- inserts

-- the insert of an update walk's lowest rebuilt node, which may take a
-- dirty way
function lowest_insert(w: WalkSlot): boolean;
begin
  return DIRTY_VICTIM & walk[w].state = W_INSERT & walk[w].kind = K_UPDATE
         & ((level_of(walk[w].target) = 0 & walk[w].insert1)
            | (level_of(walk[w].target) = 1 & !walk[w].insert1 & walk[w].insert2));
end;

function insert_ready(w: WalkSlot): boolean;
begin
  return (walk[w].state = W_INSERT | (!INSERT_AFTER_B & walk[w].state = W_UPDATE))
         & (walk[w].insert1 | walk[w].insert2) & !failed;
end;

procedure insert(w: WalkSlot);
var m: Meta; k: Level1;
begin
  k := path_node1(walk[w].target);
  if walk[w].insert1 then
    m := node1_meta(k);
  else
    m := NODE2;
  endif;
  if cache_state[m] != C_ABSENT | evict_state[m] != E_NONE then
    error "tree node inserted beside another copy";
  endif;
  cache_state[m] := C_CLEAN;
  if walk[w].insert1 then
    cache_node1[k] := walk[w].node1;
    walk[w].insert1 := false;
  else
    cache_node2 := walk[w].node2;
    walk[w].insert2 := false;
  endif;
end;

procedure skip_insert(w: WalkSlot);
begin
  if walk[w].insert1 then
    walk[w].insert1 := false;
  else
    walk[w].insert2 := false;
  endif;
end;

ruleset w: WalkSlot do
  rule "walk insert"
    insert_ready(w) & ways_used() < CACHE_WAYS
  ==>
  begin
    insert(w);
  endrule;

  -- The lowest insert of an update walk waits for a dirty way rather than
  -- being dropped, unless every way is pinned.
  rule "walk insert dropped"
    insert_ready(w) & ways_used() = CACHE_WAYS
    & !(lowest_insert(w)
        & exists v: Meta do cache_state[v] = C_DIRTY & !pinned(v) & !node2_fixed(v) endexists)
  ==>
  begin
    skip_insert(w);
  endrule;

  ruleset v: Meta do
    rule "walk insert over a dirty way"
      insert_ready(w) & lowest_insert(w) & walk[w].keep_entry & ways_used() = CACHE_WAYS
      & cache_state[v] = C_DIRTY & !pinned(v) & !replaying(v) & !node2_fixed(v)
    ==>
    begin
      walk[w].keep_entry := false;
      evict(v);
      insert(w);
    endrule;
  endruleset;

  ruleset v: Meta do
    rule "walk insert over a clean way"
      insert_ready(w) & ways_used() = CACHE_WAYS
      & cache_state[v] = C_CLEAN & !pinned(v) & !replaying(v)
    ==>
    begin
      evict(v);
      insert(w);
    endrule;
  endruleset;

  rule "walk end"
    walk[w].state = W_INSERT & !walk[w].insert1 & !walk[w].insert2
  ==>
  var t: Meta;
  begin
    t := walk[w].target;
    if walk[w].kind = K_UPDATE & !DIRTY_VICTIM then
      if !evict_held(t) then
        error "walked entry left the eviction buffer";
      endif;
      evict_state[t] := E_INFLIGHT;
    endif;
    if walk[w].kind = K_UPDATE & walk[w].keep_entry then
      free_walk(w);
      evict_freed();
    else
      free_walk(w);
    endif;
  endrule;

  rule "walk abort end"
    walk[w].state = W_ABORT & !walk[w].read0 & !walk[w].read1 & !walk[w].read2
    & !writes_owed(w)
  ==>
  begin
    free_walk(w);
  endrule;
endruleset;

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

endruleset;

-- tree reads and writes

ruleset w: WalkSlot do
  rule "memory walk block read"
    walk[w].state != W_IDLE & walk[w].read0
  ==>
  begin
    walk[w].read0 := false;
    if walk[w].state = W_READ then
      walk[w].block := mem_block[walk[w].target];
    endif;
  endrule;

  rule "memory walk level-1 read"
    walk[w].state != W_IDLE & walk[w].read1
  ==>
  begin
    walk[w].read1 := false;
    if walk[w].state = W_READ then
      walk[w].node1 := mem_node1[path_node1(walk[w].target)];
    endif;
  endrule;

  rule "memory walk level-2 read"
    walk[w].state != W_IDLE & walk[w].read2
  ==>
  begin
    walk[w].read2 := false;
    if walk[w].state = W_READ then
      walk[w].node2 := mem_node2;
    endif;
  endrule;
endruleset;

-- The attacker may keep the version that a node write overwrites.
procedure keep_node1(k: Level1);
begin
  saved := S_LEVEL1;
  saved_index := k;
  saved_node1 := mem_node1[k];
end;

procedure keep_node2();
begin
  saved := S_LEVEL2;
  saved_node2 := mem_node2;
end;

function may_keep(keep: boolean): boolean;
begin
  return !keep | (attacks > 0 & saved = S_NONE);
end;

-- With one write ID per level the B goes to the walk that the routing
-- table names for that ID, which is the last one that wrote with it.
ruleset q: WalkSlot; keep: boolean do
  rule "memory node write level 1"
    q < node_writes1.count & (UNIQUE_WRITE_IDS | q = 0) & may_keep(keep)
  ==>
  var e: NodeWrite1; owner: WalkSlot;
  begin
    e := node_writes1.entry[q];
    if keep then keep_node1(e.index); endif;
    mem_node1[e.index] := e.node;
    for r: WalkSlot do
      if r >= q & r + 1 < node_writes1.count then
        node_writes1.entry[r] := node_writes1.entry[r + 1];
      endif;
    endfor;
    node_writes1.count := node_writes1.count - 1;
    undefine node_writes1.entry[node_writes1.count];
    if UNIQUE_WRITE_IDS then
      owner := e.walk;
    else
      owner := write_owner1;
    endif;
    if walk[owner].state = W_IDLE then
      error "node write response for an idle walk";
    endif;
    if !walk[owner].write1 then
      error "node write response for a walk that has no write out";
    endif;
    walk[owner].write1 := false;
    update_progress(owner);
  endrule;

  rule "memory node write level 2"
    q < node_writes2.count & (UNIQUE_WRITE_IDS | q = 0) & may_keep(keep)
  ==>
  var e: NodeWrite2; owner: WalkSlot;
  begin
    e := node_writes2.entry[q];
    if keep then keep_node2(); endif;
    mem_node2 := e.node;
    for r: WalkSlot do
      if r >= q & r + 1 < node_writes2.count then
        node_writes2.entry[r] := node_writes2.entry[r + 1];
      endif;
    endfor;
    node_writes2.count := node_writes2.count - 1;
    undefine node_writes2.entry[node_writes2.count];
    if UNIQUE_WRITE_IDS then
      owner := e.walk;
    else
      owner := write_owner2;
    endif;
    if walk[owner].state = W_IDLE then
      error "node write response for an idle walk";
    endif;
    if !walk[owner].write2 then
      error "node write response for a walk that has no write out";
    endif;
    walk[owner].write2 := false;
    update_progress(owner);
  endrule;
endruleset;

ruleset m: Meta; keep: boolean do
  rule "memory eviction write"
    evict_state[m] = E_INFLIGHT & (!keep | (m >= NODE1_BASE & may_keep(keep)))
  ==>
  begin
    if m < PAGE_COUNT then
      mem_block[m] := evict_block[m];
      undefine evict_block[m];
    elsif m < NODE1_BASE then
      mem_mac[m - PAGE_COUNT] := evict_mac[m - PAGE_COUNT];
      undefine evict_mac[m - PAGE_COUNT];
    elsif m < NODE2 then
      if keep then keep_node1(m - NODE1_BASE); endif;
      mem_node1[m - NODE1_BASE] := evict_node1[m - NODE1_BASE];
      undefine evict_node1[m - NODE1_BASE];
    else
      if keep then keep_node2(); endif;
      mem_node2 := evict_node2;
      undefine evict_node2;
    endif;
    evict_state[m] := E_NONE;
    if exists w: WalkSlot do
         lowest_insert(w) & !walk[w].keep_entry & walk[w].target = m
       endexists then
      for w: WalkSlot do
        if lowest_insert(w) & !walk[w].keep_entry then
          if walk[w].target = m then walk[w].keep_entry := true; endif;
        endif;
      endfor;
    else
      evict_freed();
    endif;
  endrule;
endruleset;

-- attacker: one bit flip, a counter block rolled back to its reset
-- contents, or an old version of a node put back

procedure attack();
begin
  attacks := attacks - 1;
  attacked := true;
end;

ruleset l: Line do
  rule "flip data"
    ATTACK_LINES & attacks > 0
  ==>
  begin
    mem_data[l].corrupt := true;
    attack();
  endrule;
endruleset;

ruleset p: Page do
  rule "replay counter block"
    ATTACK_LINES & attacks > 0 & !block_is_zero(mem_block[p])
  ==>
  begin
    zero_block(mem_block[p]);
    attack();
  endrule;
endruleset;

rule "replay node"
  attacks > 0
  & ((saved = S_LEVEL1 & mem_node1[saved_index] != saved_node1)
     | (saved = S_LEVEL2 & mem_node2 != saved_node2))
==>
begin
  if saved = S_LEVEL1 then
    mem_node1[saved_index] := saved_node1;
  else
    mem_node2 := saved_node2;
  endif;
  saved := S_NONE;
  undefine saved_index;
  undefine saved_node1;
  undefine saved_node2;
  attack();
endrule;

rule "idle"
  quiescent() & budget = 0
==>
begin
endrule;

-- properties

function node_writes_of1(k: Level1): 0..WALK_SLOTS + 1;
var n: 0..WALK_SLOTS + 1;
begin
  n := 0;
  for q: WalkSlot do
    if q < node_writes1.count then
      if node_writes1.entry[q].index = k then n := n + 1; endif;
    endif;
  endfor;
  if evict_state[node1_meta(k)] = E_INFLIGHT then n := n + 1; endif;
  return n;
end;

function node_writes_of2(): 0..WALK_SLOTS + 1;
var n: 0..WALK_SLOTS + 1;
begin
  n := node_writes2.count;
  if evict_state[NODE2] = E_INFLIGHT then n := n + 1; endif;
  return n;
end;

invariant "one owner per metadata line"
  forall m: Meta do
    !(cache_state[m] != C_ABSENT & evict_state[m] != E_NONE)
  endforall;

invariant "one write in flight per metadata line"
  (forall k: Level1 do node_writes_of1(k) <= 1 endforall) & node_writes_of2() <= 1;

invariant "one write in flight per data line"
  forall j: WriteIndex do
    !(wt[j].state = WT_WRITE & seq_state = SQ_WRITE & wt[j].line = line_at(seq_page, seq_slot))
    & forall k: WriteIndex do
        !(j != k & wt[j].state = WT_WRITE & wt[k].state = WT_WRITE & wt[j].line = wt[k].line)
      endforall
  endforall;

invariant "tree consistent when quiet"
  attacked | failed | !tree_quiet() | tree_consistent();

-- A request has started once its walk has its claims and has probed again.
function unstarted(m: Meta): boolean;
begin
  if m < PAGE_COUNT & (verify_state[m] = V_START | verify_state[m] = V_WAIT) then
    return true;
  endif;
  return waiting_for_walk(m)
         | exists w: WalkSlot do
             (walk[w].state = W_PROBED | walk[w].state = W_CLAIMED) & walk[w].target = m
           endexists;
end;

invariant "age kept by every waiting request"
  !AGE_ORDER | forall m: Meta do (age[m] != 0) = (tree_line(m) & unstarted(m)) endforall;

ruleset m: Meta do
  liveness "every waiting request starts its walk"
    !unstarted(m);

  liveness "every dirty line leaves the eviction buffer"
    evict_state[m] = E_NONE;
endruleset;

-- scenarios that must stay reachable

cover "held read discards a data read in flight"
  !READS | exists i: ReadIndex do rt[i].state = RT_RUN & rt[i].data = D_STALE endexists;

cover "sequencer rewrites a line"
  seq_state = SQ_WRITE;

-- With one page no lookup evicts the dirty counter block, so no update walk
-- of it starts.
cover "update walk reads an off-chip parent"
  PAGE_COUNT = 1 | exists w: WalkSlot do walk[w].state = W_READ & walk[w].kind = K_UPDATE & walk[w].read1 endexists;

cover "update walk patches a node on chip"
  exists w: WalkSlot do
    walk[w].state = W_UPDATE & walk[w].patch & walk[w].top < ROOT_LEVEL
  endexists;

cover "dirty node leaves through the eviction buffer"
  exists m: Meta do m >= NODE1_BASE & evict_state[m] != E_NONE endexists;

cover "two walks at once"
  forall w: WalkSlot do walk[w].state != W_IDLE endforall;

cover "walk waits for an outstanding line"
  (exists m: Meta do evict_wait[m] endexists) | exists p: Page do verify_state[p] = V_WAIT endexists;

cover "walk starts over after its claims"
  exists w: WalkSlot do walk[w].state = W_CLAIMED endexists;

cover "update walk keeps its entry for a dirty victim"
  !DIRTY_VICTIM | PAGE_COUNT = 1
  | exists w: WalkSlot do walk[w].state = W_INSERT & walk[w].keep_entry endexists;

cover "engine in fail state"
  failed;
