Blida-MEE microarchitecture
===========================

This note explains how Blida-MEE is built, for a colleague who will work on
the RTL. What is visible at the ports is defined in ``interface.rst``. Here we
describe the units, how a line moves through them, and why some of the less
obvious choices were made.

Overview
--------

::

              APB4      key port   fail_i        irq_o
                |          |          |            ^
            +---v----------v----------v------------+--+
            |                 bm_ctrl                  |  registers, keys, modes
            +---+--------------------------------------+
                | cfg, keys, accept, flush, faults
   AXI4   +-----v--------+   counters  +-------------+    +-------------+
   slave  |              |<----------->| bm_ctr_mgr  |<-->|             |
   ------>| bm_req_      |   pads      +-------------+    | bm_meta_    |
   128 b  | tracker      |<------------| bm_pad_     |    | cache       |
   <------| 32 R / 16 W  |             | engine      |    | 4-way       |
          |              |   tags      +-------------+    | 8 MSHRs     |
          |              |<----------->| bm_mac_     |<-->| evict buf   |
          +---+----^--^--+             | engine      |    +--+--^---^---+
              |    |  | page block     +--^-------^--+       |  |   |
              |    |  |  +--------------+-+-+     |     +----v--+---+--+
              |    |  +->| bm_reenc_seq    |      +-----| bm_tree_     |
              |    |     | 4 line slots    |            | engine, root |
              |    |     +--------^--------+            +------^-------+
          +---v----+--------------+--------------------------+-+-----+
          |                       bm_mem_port                          |
          +--------------------------------+-----------------------------+
                                           v  AXI4 master to memory

Every protected line of data has three pieces of metadata in DRAM: its
ciphertext tag in a MAC line (8 tags a line), its minor counter in its page's
counter block (64 minors and one major a block), and, above the counter
blocks, the integrity tree. The metadata cache keeps counter blocks and MAC
lines on chip, so that a read normally finds its counter and tag without a
memory access and the pad and the tag mask can be computed while the data
read is in flight.

The units talk through the types in ``bm_pkg``. A request is named by its
check slot (0 to 31 for read trackers, 32 to 47 for write trackers, 48 to 51
for the re-encryption sequencer). The slot travels with every counter lookup,
pad, mask, tag and downstream read, so responses can come back out of order
and still find their owner.

Request tracker
---------------

``bm_req_tracker`` is the upstream AXI slave. It is split into an intake, a
read side and a write side, with a thin wrapper that shares the counter
manager, the pad engine, the MAC engine, the metadata cache and the memory
port between the two sides and steers every response back by its check slot.

The intake (``bm_trk_intake``) registers its AR and AW ready, classifies each
request by its start address (protected, pass-through or refused by the
burst rule or the metadata area) and allocates a read or write tracker in the
handshake cycle. It also builds the request's dependency vector, one bit per
older tracker it must wait for. A read depends only on older pending writes
to its line, including an AW accepted in the same cycle, which is ordered
first. A write depends on older pending reads and writes to its line. A
dependency bit clears when the older tracker fires its event: a read's
release (data, counter and stored tag all in) or a write's done (its
downstream B, or an error that ends it without a downstream write). We
release a read only with its counter and stored tag, not at its data,
because a younger write must not change the counter or the MAC line while
the read still has to check under the old ones. The protocol model found
this case, and it is in the review table.

A protected read with no dependency is chosen in its handshake cycle and
loaded into the tracker's AR register, so it is offered to the memory port in
the next cycle, which shows it on the downstream port in that same cycle.
Its counter lookup, its pads (only for the beats it returns) and its tag mask
are requested while the data is in flight, and its stored tag
comes from its MAC line in the metadata cache. The ciphertext beats go into
the read buffer and straight into the MAC multiplier. When everything but the
data is in, the read is armed: in the cycle of its last downstream beat the
read and pad buffers are read speculatively, the tag result comes in the next
cycle, and the first plaintext beat is on ``s_axi`` R one cycle later. A read
whose counter is (0, 0) was never written and returns zeros without a check.
Pass-through reads stream straight to ``s_axi`` R. To keep them from ever
blocking the downstream R channel behind a protected read that waits for a
metadata fill, a pass-through read goes downstream only once every older read
with its ID has finished upstream.

Bursts on ``s_axi`` R are never interleaved, so an armed read can take its
early start only if the stream is free in the cycle of its last beat. A read
that became ready some other way, for example one whose counter arrived after
its data, gives way while an armed line is arriving and its burst would not end
before that line's last beat. Under load, though, armed lines can arrive with
only one free cycle between them, and no four-beat burst fits in that gap. A
waiting read therefore goes first once it has lost 64 free cycles, even though
the armed read whose last beat arrives meanwhile then loses its early start.
That read is displaced. It goes ahead of the other waiting reads, in the cycle
its tag result arrives if the stream is free then, or else at the next free
cycle, and it does not give way to arriving lines. Any read whose data is in
before its tag result may start in its result cycle in the same way, as long as
its burst fits before an arriving armed line. When the stream is so busy that
only overdue starts get in, they alternate between displaced reads and the
other waiting reads, so neither group can keep the other out.

The limit of 64 looks generous, but a counter hit has no cycle to spare, and
every overdue start turns one hit into a late read. We tried a limit of one
free cycle in the ``r12`` test on three seeds. It cut the 99th percentile of
the wait of ready reads from 88 to 128 cycles down to under 40, and the 99th
percentile of the reads with a metadata fetch by a quarter to a third, but the
99th percentile of the counter hits rose from 6 to 14 cycles (14 to 18 on one
seed).

A write collects its W beats and strobes in the write buffer. A full write
first reads its MAC line through the cache once its dependencies clear, and
increments its counter only after that read has answered, so an error on the
MAC-line fill ends the write with SLVERR while its counter is unchanged. A
partial write does the same read while its data arrives, or reads the stored
tag of its old line, which serves the same purpose. A partial write first
looks up the old counter, reads the old line into its own buffers (never
through a read tracker, so reads cannot starve it), checks it, decrypts only
the beats it keeps, merges, and then increments. The four new pads give the
ciphertext, which is hashed on the MAC engine's generation port. The new tag
is written into the MAC line in the cache, and only then do AW and W go
downstream. The MAC line can have left the cache since the write read it. The
tag write then fetches it again, and because the counter has already moved,
a failing fetch is tried once more and a second failure raises a type 4
fault, which takes the block into the fail state that answers the write. The upstream B carries the downstream response. The write takes
its increment as done only when the counter manager answers it, so a cache
error on the counter block ends the write with SLVERR before any pad is made
under the new counter.

A write whose increment answers overflow (minor at 127) asks the sequencer to
re-encrypt its page and waits. While a page is blocked, every tracker on it
that has not used the counter block is held: it sends no counter, tag, pad or
merge request. A held read that already had its data read in flight lets the
data arrive, drops it together with its counter, pads, mask and check, and
starts again from its data read once the page is released. A partial write
drops its merge and redoes it, because its old line must be checked and
decrypted under the new major. The tracker reports to the sequencer, from
registers, whether any user of the blocked page (a read holding its counter,
or a write whose increment has been sent and did not overflow) is still
running. Reads held on a blocked
page keep their trackers, so with 8 read trackers a burst of reads to that
page can stall reads to other pages until the release.

Every request that leaves the tracker downstream (AR, AW and W) comes from a
register, and so do the upstream B and R response fields. The tracker also
keeps its own copy of the configuration in ``bm_trk_cfg``: the protect bit,
the region base and mask, the metadata area bounds and the MAC-line base. The
copy reloads only in a cycle in which the configuration differs from it, which
control allows only in bypass mode, so while the block is protected it never
loads. We hold these values in the tracker because the unit is laid out on its
own, and a path from the control port through the request arbitration to the
AR address missed the clock by some 200 ps. With the copy, no path runs from
one port of the unit to another, and no false or multicycle path is needed on
the configuration. The fail bit is the exception. It must stop new work in its
first cycle, so it comes straight from control and only withholds valids.
The classification of new requests uses a copy one cycle late, so a request
accepted in the first fail cycle is answered like any other request in flight
at the fail. A data read or write counts as sent only once the memory port
shows it on ``m_axi``. At the fail, a protected read or write that still waits
in a pick register of the tracker or in the memory port is withdrawn and
answered without a memory access. Nothing is withdrawn in a cycle in which
its taker takes it, and a read or write already shown stays until its
handshake, as AXI requires. Pad and mask requests
that already wait in an output register when the fail state starts are
withdrawn a cycle later, because the pad and MAC engines take nothing more
until new keys are loaded, and a request left waiting would keep the unit's
clock running through the whole fail state. No tracker waits for a pad or a
mask in the fail state. The memory port passes the AR register to its outputs without a second register, so a data
read pays no cycle for it, and the 99th percentile of the counter-hit latency
in the ``latency`` test is 6 cycles. Old-line reads of partial writes wait in
an output register of their own, which is refilled only once it is empty, so
two of them leave at least two cycles apart. That register's ready follows the
read side's AR offer, and refilling it only when empty keeps the offer off the
write trackers' state registers.

The read data, pad and write buffers (with the old line, the old and new pads,
the ciphertext and the strobes) are wiped after each flush. Control sends a
one-cycle wipe request with the flush, and the tracker then writes zeros to
one row of every buffer a cycle, for as many cycles as the largest buffer has
rows (128 at 32 read trackers). No request is in flight then, so the sweep
meets no other write. The stored tags of new writes are not wiped, because
they hold neither data nor pads.

The tracker also tells control how many lines it decrypted in a cycle (0, 1 or
2). A read counts when its check matches and its data read had no error. A
partial write counts only when the increment after its merge is answered,
because a merge that a page block or an overflow drops is checked and decrypted
again, and the line must be counted once.

Responses with one ID leave in request order. The read side keeps, for each
read, the slot of the previous read with its ID and lets a read start its
burst only once that one has finished. The write side does the same for B.

Metadata cache
--------------

``bm_meta_cache`` holds counter blocks, MAC lines and tree nodes, 4-way,
with 64-byte lines stored as four 128-bit rows in one RAM per way. The tags
of a set sit in one row of a 1R1W RAM, and the valid, dirty, owner, class and
pseudo-LRU bits in flops. A request goes through a short client queue, an
arbitration stage and a decision stage that checks the tags, the eight miss
registers and the eight-entry eviction buffer and updates all of them in the
same cycle, so the next request always sees current tables. That choice
removes the pipeline hazards that the cycle model found in the plan's
three-stage lookup (two misses taking one way, a merge into a miss register
being freed, a take-back in the cycle of the write-back). A hit then reads
one row of one way, or reads and rewrites it for a masked write.

The cache is split into the following modules.

==================  =========================================================
Module              Contents
==================  =========================================================
``bm_meta_cache``   top, clock gate, fault register, wiring
``bm_meta_intake``  client queues, arbitration, decision stage register
``bm_meta_decide``  action of the decision stage, node insert, pins
``bm_meta_lookup``  tag RAM, per-set flags, victim choice, S2 and S3, data
                    RAMs, responses
``bm_meta_mshr``    miss registers, fills, verify requests
``bm_meta_evict``   eviction buffer, write-backs, take-backs, update requests
``bm_meta_replay``  requests waiting on a miss register
==================  =========================================================

A miss takes a miss register and a victim way at once. A dirty victim is
copied into the eviction buffer first, and a miss whose victim is dirty
waits for a free entry. Requests that hit a pending miss wait in a replay
store and are replayed in order after the fill. A lookup that finds its line
in the eviction buffer takes it back if its write has not been issued, and
otherwise waits for the write's B, so a refill never reads stale memory and
at most one write of a line is ever in flight.

A counter block never comes straight from memory. Its miss register asks the
tree engine for a verify walk instead of issuing a fill, and the engine sends
the verified block (or an error) back as four fill beats, in cycles that carry
no memory beat. Verify requests are taken round robin, because a miss register
that always lost to lower numbers waited for hundreds of thousands of cycles
under heavy writes. A request that the tree engine hands back because its walk
cannot start yet is left out of the round until the eviction entry of a tree
node frees or a walk releases its claims, so the other miss registers are
offered meanwhile. The tree engine names the oldest waiting request, and when
that is a miss register the cache offers it ahead of the round whenever it is
not handed back. The frees of counter-block and MAC-line entries are not
counted, because only a node can be outstanding on a walk's path, and counting
them let the data traffic retry blocked requests without end.

A dirty counter block or dirty tree node that is evicted waits in the eviction
buffer until the tree engine has run its update walk, and only then is it
written back. Among the entries waiting for their walks, the one highest in
the tree is offered first, and the oldest among those of one level (an age
matrix over the eight entries). A dirty node in the buffer therefore never
waits behind the walk of its own dirty child, which would wait for the node
(T2). An entry that the tree engine hands back, because its walk meets a claim
or an outstanding line, is left out of the offer until a node's entry frees
or a walk releases its claims, and the highest of the others is offered
instead. The entries that the tree engine names, which are the oldest waiting
request and the outstanding nodes on its path, go ahead of the others. Before this, one blocked entry held the offer while three walk slots
stood idle, and the siblings under other level-1 nodes waited for thousands of
cycles. T2 still holds, because a child whose parent waits in the buffer meets
it as an outstanding line and is handed back in turn. The tree engine may take
a new update walk while others are still running. The buffer streams the four
rows of the accepted line, and it makes no new offer until the last row has
gone, so the rows of two lines never mix. From the start of the walk until its
B the entry is locked, so a lookup that finds it waits for the B instead of
taking it back, and memory always receives the content that the tree now holds
for it. If the walk fails or is aborted, the entry is dropped without a
write-back. In the fail state no walk or write-back starts, and every entry
whose walk or write-back has not started is dropped. A write-back whose AW is
still waiting in the memory port when the fail state starts is withdrawn and
its entry dropped like the others. Its W beats cannot have left, because the
memory port takes W beats only in AW order.

The victim is chosen by the pseudo-LRU tree, except that a counter block is
passed over while its set holds a usable MAC line. Evicting a dirty counter
block costs an update walk and refetching it a verify walk, each several
memory round trips, while a MAC line costs one plain write and one fill. With
plain pseudo-LRU the sequential throughput test reached 43% of the port, and
with this rule it reaches 88.5%. Among MAC lines a clean one goes first.

Dirty lines are also kept where a clean one can go. In a set without a MAC
line, a dirty pseudo-LRU way is passed over for a spare way, which holds a
clean line, is usable and is not the most recently used way. The spare ways
are tried from the pseudo-LRU end: the pseudo-LRU way itself, its sibling in
the tree, then the other half's older way. A way becomes the most recently
used when a request hits it (node probes, pins and patches included), when a
miss or an insert takes it, and when a replay reads it. Installs and
prefetch hits leave the tree bits alone. A miss keeps its way owned until its
install and the last replay of its merged requests. When no eviction entry is
free and the choice so far is dirty, any clean line goes instead, the spare
ways first. This may take the most recently used way, even a node that a walk
has just inserted, but a miss that waits for an entry holds up every request
behind it in its client's queue, and limiting this step to spare ways lowered
the cold streams by about a point. Each dirty eviction holds an eviction
entry and one of the four walk slots for several hundred cycles, while a clean
line leaves at once. A stream that starts while the cache is full of other
pages' dirty lines would otherwise push those lines out one per fill, fill the
eviction buffer and wait for walk slots behind their update walks. Without
the rule the cold stream of ``throughput_cold`` reached 74.8% to 78.3% of the
port. With it the stream still misses 80% on some seeds, as the README's
known issues say.

The tag RAM is read when a client request loads the decision stage, because
the set of the next decision is known one cycle ahead. If the decision in
progress writes the tags of that same set in the load cycle, the written way
is forwarded over the RAM row. The tag write and the set compare of the load
cycle are registered separately and combined in the request's first cycle in
the stage, because a forward flag computed from the decision in the load
cycle was the latest path of the cache.

The tree engine's readies for the update offer and the verify offer arrive
late in the cycle, and the hold buffers at those inputs delay them further.
Every register that they reach (the eviction entries' states, the walk's
entry, row and flags, the miss registers' states and the verify round's
pointer) therefore gets its next value for a taken and for a refused offer
from early signals alone, and the ready only selects between the two in front
of the register. Both values are kept as nets, so that synthesis does not
merge the ready back into the logic before them. The verify round is written
out in the miss registers rather than taken from the shared round-robin
arbiter, which takes its advance as an input and so puts the ready in front of
the logic of its pointer.

In its layout at 2,777 ps (``make pnr-bm_meta_cache``) the cache has 66,209
cells and meets setup at the slow corner with 17 ps to spare, after the
flow's repair on extracted wires (it leaves routing 9.9 ps short), and the
tree engine (``make pnr-bm_tree_engine``) has 63,383 cells and 24 ps. The path
from the eviction buffer's offer to the launcher's take crosses the two
units, so ``make synth`` times it with the whole block: there the cache has
49,240 cells, the tree engine 46,898 (9,799 registers), and the block meets
2,777 ps with 50 ps to spare by the synthesis estimate.

Replays and installs do not read the tag RAM, because they act on the way
their miss register already holds. Beside each tag the
row holds the tree level of a node (4 bits), which the eviction of a dirty
node needs for its update request. The flush has to clear every line in one
cycle, so the valid bits stay in flops, and so do the small per-set arrays
next to them (at 64 KiB the largest is the class array with 2,048 bits). The
tag RAM is 8,192 bits at 16 KiB (two fakeregfile_64x64) and 30,720 bits at
64 KiB.

Tree nodes are cached write-back like the other metadata. The tree engine is
the cache's third client and uses operations of its own that never take a
miss register, never wait and always answer, with a miss flag when they had
no effect. A probe reads one row of a node if the node is on chip, and says
whether the line is outstanding in the eviction buffer. A pinning probe also
pins the way it hit for its walk slot, in one of four pin registers, and
records the node's level beside its tag. An insert writes a node one row per
request. A verify walk's insert takes a free way, or else a spare way as
above (clean, not pinned, not the most recently used), and is dropped
otherwise. An
update walk's insert takes the way that the victim choice of a miss would give
(a free way first, pinned ways never). For its lowest rebuilt node
(``wmask`` 2'b01), a dirty line in that way is moved into the eviction entry
that is held for the walk's slot. For its other rebuilt nodes (``wmask``
2'b10), a dirty line is moved only into a free entry, and with none the insert
is dropped without waiting. A moved line becomes outstanding, and a counter
block or node gets its update walk. The held entry is the walk's own. When the
walk reports its line done with rebuilt
nodes to insert (``tree_cache_update_hold_i``), the entry is kept at its
write's B instead of being freed, and ``cache_tree_held_o`` tells the slot.
The walk sends this insert only once its entry is held, so the insert never
waits in the decision stage or the tree port for an entry, and no other walk
can take the entry meanwhile. The held entry goes back to the pool when the
insert's first row has its way, when the slot releases (a walk that aborted
before the B also cancels the hold), and in the fail state. The insert's first
row stays in the decision stage until the victim's four rows have been copied
out, a few cycles, because the insert overwrites them. The way stays invalid
and reserved until the fourth row is in, so a probe never sees half a node. A patch rewrites one entry of a
pinned node, sets its dirty bit and releases the pin, and an unpin releases a
pin without a change. Only a patch makes a node dirty, and a patch needs a
pin, so every dirty node has its level. The victim choice of a miss passes
over pinned ways but a probe still hits them, and a miss whose set has every
usable way pinned waits in its queue until a pin is released. A flush clears
every pin.

The interface between the cache and the tree engine is as follows. The
package's ``meta_op_e`` has ``META_OP_PIN_PROBE`` (6) and ``META_OP_UNPIN``
(7) next to probe, insert and patch, and ``meta_rsp_t`` has an
``outstanding`` bit, set on the answer to every node operation while the line
sits in the eviction buffer (from entering it until its B or its drop),
whatever ``miss`` says. Every tree-client request carries its walk slot in
``tag[1:0]``, and the tree engine keeps the tags of its open requests unique
with ``tag[5:2]``. A pinning probe carries the node's level (1 to 7) in
``wdata[3:0]``. An insert writes whole rows, so its ``wmask`` tells the three
kinds apart: 2'b11 from a verify walk, 2'b01 for the lowest rebuilt node of an
update walk and 2'b10 for its other rebuilt nodes. A pinning probe that hits pins the way for that slot, and a
slot holds at most one pin. A patch writes the masked row of the slot's
pinned node through the pin's set and way, whatever line it names, sets the
dirty bit and releases the pin, and answers ``miss`` only if the slot held no
pin. An unpin releases the pin unchanged and answers without ``miss``.

The update request carries ``cache_tree_update_level_o`` (0 for a counter
block, 1 to 7 for a node) and ``cache_tree_update_entry_o`` (the eviction
entry) beside its line. It has no urgency flag any more, because the tree
engine gives update requests precedence whenever a slot is free. The offer may
change from one cycle to the next while it is not taken, because a higher
entry can arrive. The four rows of the accepted line follow on
``cache_tree_line_valid_o``. The tree engine returns the entry on
``tree_cache_update_entry_i`` with each ``tree_cache_update_done_i`` pulse,
with ``tree_cache_update_drop_i`` asserted beside it when the line is to be
dropped. ``cache_tree_evict_free_o`` pulses for one cycle, one cycle after the
eviction entry of a tree node frees, which tells walks waiting on an
outstanding line to probe again. ``cache_tree_verify_wait_o`` and
``cache_tree_update_wait_o`` show every miss register and eviction entry that
waits for its walk, with their lines and levels, and
``tree_cache_verify_prefer_valid_i`` (with ``tree_cache_verify_prefer_mshr_i``)
and ``tree_cache_update_prefer_i`` name the requests to offer first. The tree engine hands a blocked request back with a one-cycle
pulse on ``tree_cache_verify_pass_i`` (with the miss register on
``tree_cache_verify_pass_mshr_i``) or ``tree_cache_update_pass_i`` (with the
entry on ``tree_cache_update_pass_entry_i``), and pulses
``tree_cache_walk_release_i`` whenever a slot releases its claims or another
request becomes the oldest. Every request handed back is offered again after
either pulse. The outstanding bit
is taken when the probe is decided, a few cycles before its answer, so a walk
counts the pulses from the cycle its probe is accepted. Node writes of the
tree engine use downstream write indices 0 to 7 only. For the top-level
testbench, ``dv/top/bm_tb_meta_view.sv`` is bound into the cache as
``u_tb_meta_view`` with the functions ``get_line(line_addr, dirty, data)`` (1
when the line is valid and complete on chip) and ``in_evict(line_addr)``, and
``dv/top/bm_tb_tree_view.sv`` is bound into the tree engine as
``u_tb_tree_view`` with ``root_entry(k)``.

The counter manager prefetches ahead of sequential streams. A request whose
MAC line follows the previous request's is a stream step, and each step
prefetches the MAC line six ahead. The first stream step at line 16 or above
of a page prefetches the next page's counter block. Without this, every
eighth sequential read waited for a MAC-line fill and every page change for
a counter-block fill, and sequential reads reached only about 64% of the
port.

Pad engine
----------

``bm_pad_engine`` is a straight AES-128 pipeline: a seed stage that builds the
128-bit counter block and adds round key 0, then one stage per round. It
accepts one block a cycle and returns the pad eleven cycles later, in order,
together with the destination (slot, beat, old or new counter). Each stage
register loads only when the stage in front of it holds a valid block, so an
idle pipeline does not toggle. The round keys are expanded once at key load
by ``bm_aes_key_sched`` and held. The S-box is a tower-field circuit rather
than a table, which halves the engine's area for a modest loss of speed.

MAC engine
----------

``bm_mac_engine`` does all work under the MAC key. The data tag is GMAC over
the four ciphertext beats, so the hash is

``A1 H^5 + A2 H^4 + A3 H^3 + A4 H^2 + L H``

with ``L`` the GCM length block. We derive ``H`` and its powers and ``L H`` at
key load. Each beat is then multiplied by a fixed power as it arrives, and the
products are XORed into an accumulator, so a single two-stage multiplier
keeps up with one beat a cycle. The first stage registers the full product
straight from the downstream R data (a four-level Karatsuba multiplier), and
the second stage reduces it, adds it to the accumulator and compares.

Only 64 bits of the tag are kept, so a check slot holds 64 bits. The slot
XORs together the truncated hash, the truncated tag mask ``E(Kmac, J0)``, the
stored tag and the truncated ``L H`` in whatever order they arrive, and the
line matches when all four are in and the sum is zero. When the mask and the
stored tag are in before the last beat, the result is out in the cycle after
that beat. This is what lets the first plaintext beat leave two cycles after
the last ciphertext beat arrives.

The tag masks come from three round-iterative AES cores that share the
round keys, about one mask every 3.7 cycles. We kept the masks out of the pad
pipeline because a line needs four pads and one mask, and sharing the
pipeline would cap the engine at 80% of the port.

Write tags and node tags use the same multiplier. Read beats have priority,
and when generation beats wait the engine holds RREADY low for one cycle, at
most once in eight, to get a free multiplier cycle.

Three units need tags: the tracker (write tags), the tree engine (node tags)
and the sequencer (new data tags). ``bm_mac_share`` gives the generation port
to one of them for the four beats of a line and takes them in turn line by
line. The engine answers lines in the order it took them, so a six-entry
queue of source numbers is enough to send every tag back to its owner. Six is
the most lines the engine can hold at once. On the check side the tracker's
open and stored tag go first, because the tracker has no ready on them, and
mask requests alternate between the tracker and the sequencer.

Zeroization clears every register that holds key material or checked data:
the round keys, the hash powers and ``L H``, the AES pipeline stages of both
engines, the multiplier, the accumulators, the queued generation beats, the
mask cores and the 52 check slots. The check slots are cleared one cycle after
the zeroize pulse, from the already cleared ``L H``, which keeps the clear off
the slot data path. The tracker's read and pad buffers are RAMs and keep their
contents until they are overwritten.

Memory port
-----------

``bm_mem_port`` owns the downstream AXI master. Its AW and W outputs are
registers. The AR outputs come through one mux whose select is the port's own
AR register valid. While that register is empty, ``m_axi`` AR shows the
tracker's AR output register, so a tracker read reaches the memory in the
cycle after the upstream AR handshake and the tracker sees the memory's ready
directly. The port's AR register holds engine reads only. An engine read goes
straight in when the bus is free in the next cycle and no tracker read is
waiting, so a metadata fill leaves one cycle after the cache asks for it.
Otherwise it waits in a staging register and loads the AR register in the
cycle in which the next tracker read takes the bus, so the two alternate and
neither waits more than one read. An engine read is never loaded
while a tracker read is shown and not yet taken, which keeps ``m_axi`` AR
stable. Every ID, valid and last output comes from registers with a reset,
so it is known from the first clock after reset.

Upstream data traffic keeps its upstream ID downstream, so the memory keeps
same-ID order for us. A per-ID linked list (``bm_id_queue``, a head and tail
per ID and a next pointer per slot) tells which slot the next R burst or B of
an ID belongs to. Engine traffic carries its source and index in the ID
instead. W beats leave in downstream AW order, kept in a small FIFO of AW
owners.

Counter manager
---------------

``bm_ctr_mgr`` turns a lookup or increment of a line's counter into word reads
and writes of the page's counter block in the metadata cache. A lookup reads
word 0 (the major) and the minor's word, one read when the minor sits in
word 0. An increment also writes the word back with the minor plus one, and
answers overflow without a change when the minor is 127. Up to eight
requests are in flight at once, and the cache may answer their reads in any
order. A lookup is normally answered in the cycle after its last word
arrives. Its prefetching of sequential streams is described with the cache
above.

Increments to one counter block are serialized so that no update is lost and
no lookup sees a stale minor. A request waits until every older increment of
its block has handed its write to the cache, and only then issues its reads.
The cache keeps the order of one client's requests to a line, so those reads
see the new word. The increment itself is answered only once the cache has
answered its write. When the cache answers one of its reads or its write with
an error, the increment is answered with ``err`` and the tracker ends the
write with SLVERR, so a minor that never reached the cache is never used for
a pad.

A read whose counter block misses in the cache waits longer than one with a
counter hit, and part of that wait cannot be removed. The tag mask is
computed from the major and minor, so the MAC engine can only start it once
the counter is in, and the tag result follows about 15 cycles after the
counter answer. The lookup also reaches the cache two cycles after the
manager accepts it (the intake register, then the request register), because
the block address needs an add and the hazard check needs that address. For
example, when memory answers the data read after 80 cycles and the
counter-block fill after 140, the counter cannot come in less than 60 cycles
after the last data beat, and the first plaintext beat leaves about 20 cycles
after the counter. A lookup whose minor lies outside word 0 needs two cache
requests, and the cache shares its decision stage among its clients, so a
burst of such lookups queues in the intake for a few cycles.

Tree engine
-----------

``bm_tree_engine`` holds the root (8 entries of 64 bits in flops) and runs
the walks. It has four walk slots (``WALK_SLOTS``, one for every two miss
registers and one for each pin register of the cache), and each slot owns
eight node buffers, one per tree level, in a small RAM. The buffer number
(slot and level) is also the generation dest of the node, so tag responses
find their buffer without a table. Memory reads cannot use it as their index,
because the memory port gives the engine only 16 read IDs. Each node read
therefore borrows a free read ID until its last beat, and a 16-entry table
sends its beats to the right buffer. Node writes do the same with eight write
IDs, and a second table sends each B back to its buffer and so to its slot.

A verify walk reads the counter block and every ancestor below the lowest one
on chip, all at once. Each node is hashed on the MAC engine's generation port
(kind node, with its line address and level) as soon as its four beats are
in, and the entry that the node holds for the walk's child is picked out on
the way in. Once every tag is back, the walk checks from the top down, one
level a cycle: the highest node it read against the entry of the lowest
ancestor on chip (or the root), and each node below against the entry its
parent holds for it. A zero entry means the child was never written, so the
child and everything below it read as zero whatever memory holds. The counter
block is then sent to the miss register, as zeros if its entry was zero, and
the verified nodes with a nonzero entry are inserted. A mismatch answers every
request waiting on the fill with an error and reports fault type 5 with the
level and the node's address, and a read error does the same with type 3.

An update walk starts from a dirty counter block or dirty node that the
eviction buffer streams over. It hashes that line and puts the new entry into
its parent. If the parent is on chip, that is a single patch, and for a stream
of writes, whose level-1 node is normally on chip, a dirty counter block costs
one patch and no node read or write. Otherwise the walk reads and checks the
ancestors up to the lowest one on chip like a verify walk, rebuilds each with
the new entry of the level below, hashes it, writes it to memory from its own
buffer and finally patches the lowest ancestor on chip, or the root. A
rebuilt level only replaces one entry, so the buffer keeps the line as read
and the new entry beside it, and the line reader puts the entry in on the way
out. The patched node becomes dirty, so a later eviction of it starts a walk
from its own level. The walk tells the eviction buffer that its line may be
written back as soon as the patch is answered, and inserts its rebuilt nodes
only after their writes have their Bs. A rebuilt node inserted earlier could
be patched by another walk, evicted and written back while our own write of
it is still in flight, and the two writes could then reach memory in either
order. A mismatch or read error in an update walk is fault type 6 and a
failed node write type 4, both fatal, because the dirty line can then be
neither written nor dropped without reusing a seed. The nodes are written
from the walk's own buffers, so an update walk never needs an eviction entry
(R2).

For a stream of writes in address order only the first walk under a level-1
node rebuilds the path. Its rebuilt level-1 node is inserted, pushing a dirty
MAC line out into the walk's own entry if need be, and the next seven counter
blocks under it cost one patch each. The top-level test ``tree_write_stream``
(seed 121, full-line writes over 2 MiB, 16 KiB cache, ``s = 26``, five
levels, run with ``make test``) measures 95 node writes for 359
counter-block write-backs, 0.26 a block against the limit of ``D - 1 = 4``,
with W beats at 30.3% of the port's peak. While any rebuilt level could push a
victim into any free entry, and the lowest one was dropped when none was
free, it measured 96 node writes for 359 write-backs (0.27 a block). With the
upper levels kept to the clean-way rule it measured 136 for 357 (0.38 a
block). When every rebuilt node was dropped in a set full of dirty lines, the
same test counted 1,280 node writes for 320 write-backs, 4.00 a block.

Walks run side by side in all four slots, verify and update alike. The rules
that keep them apart are the following.

Claims
  A walk claims every node it will read or rebuild, that is every ancestor
  below its lowest ancestor on chip, all at once and only if none of them is
  claimed by another slot. A claim is held as the walk's path and a range of
  levels, and two claims collide when they share a level and the node of
  that level. A walk that cannot claim holds nothing and tries again after
  some slot has released its claims, so claims never wait on each other in a
  cycle. A walk keeps its claims until its inserts are answered and its node
  writes have their Bs.

Start
  One launcher (``bm_tree_launch``) starts the walks, one at a time, and
  takes verify and update requests in turn. It probes the path upward from
  the walk's parent for the first node on chip (or the root), and then claims
  the nodes below it together with a free slot. Once the claims are granted,
  it probes the same levels again and takes entries only from this second
  probe. If the lowest ancestor on chip is not the same, it releases the
  claims and starts over. Between the two probes another walk may have
  inserted or patched a node on the path, and a walk that mixed the two
  probes would check against an old entry (false tamper) or rebuild a node
  from zero over a newer one (T1). The request is accepted from the cache
  only when the second probe agrees, and the walk then begins in its slot
  with the entry of its ancestor on chip. A launch takes two cache round trips
  of up to seven pipelined probes each.

Pins
  The second probe of an update walk pins the way that holds its lowest
  ancestor on chip, until the patch of that ancestor is answered. No victim
  choice and no insert takes a pinned way. There is no fallback in which a
  patch that misses goes on upward, because the node's newest version could
  then exist twice (T3). A launch that fails after pinning unpins before it
  releases its claims.

Outstanding lines
  A counter block or node is outstanding from the moment it enters the
  eviction buffer until its write's B. A walk never reads or rebuilds an
  outstanding line. A walk whose first probe meets one takes no slot, claim or
  pin. Every attempt that fails (an outstanding line, a claim that collides,
  or a second probe that disagrees) hands the request back to the cache, which
  offers it again once a node's eviction entry frees, a slot releases its
  claims or another request becomes the oldest. The last matters when the
  oldest request starts or is taken back while the next one is in its own
  attempt without a pin: that attempt may fail with no walk running and no
  entry freeing, and nothing else would offer it again. Such an event that
  falls inside the attempt counts, so the request is then tried again at
  once. Among eviction entries waiting for their
  walks, the one highest in the tree starts first, so a dirty node in the
  buffer never waits for its own dirty child's walk (T2). A walk's own node
  writes are covered by its claims.

Age order
  The launcher keeps the waiting state of all 16 requesters (the eight miss
  registers, then the eight eviction entries) from the vectors the cache
  shows, and an age matrix over them, set when a request begins to wait. The
  oldest is registered and named to the cache, which offers it first. Once
  three walks of other requests have started while it is the oldest, the
  launcher takes no other request until it has started, except the eviction
  entries on its path. Those inherit its age, because the oldest may be
  waiting for one of their Bs (P1). The launcher rebuilds the oldest
  request's path in four pipelined cycles after the oldest changes (line
  select, page, one adder a level, then one compare an entry), so the age
  logic adds no path longer than a 34-bit add and compare. The oldest
  request's first pass probes one level at a time with pinning probes and
  pins the first ancestor it finds (P5). A verify walk keeps that pin until it
  ends and unpins it in its drain, like an update walk that ended without a
  patch. The first fail cycle clears every waiting state and the
  reservation, because the waiting vectors are masked by the abort.

Inserts
  A verify walk inserts the nodes it verified, and an update walk the nodes it
  rebuilt, clean. A verify walk's node takes only a free way or a spare way
  (see the metadata cache) and never pushes a dirty line out. An update
  walk's lowest rebuilt node may
  also push a dirty victim out, into the walk's own eviction entry once that
  entry's write has its B (P3, see the metadata cache), which keeps the
  level-1 node of a write stream on chip after the first walk under it. Its
  other rebuilt nodes push a victim only into a free entry and are dropped
  otherwise, so a walk never waits for an entry that another request holds.
  With the verify rule for those nodes, the upper levels of a deep tree fell
  out of the cache, every walk claimed the shared upper nodes, and
  ``tree_wb_insert_before_b`` (seed 128, ``s = 34``) left writes waiting
  over 20,000 cycles. Before
  inserts could push a victim, every walk of the stream found its set full of
  dirty MAC lines, dropped its level-1 node and rebuilt the whole path for the
  next counter block. Before the victim went into the walk's own entry, the
  insert was dropped whenever the buffer was full, which it is when eight
  dirty siblings wait under one off-chip node, and every sibling rebuilt the
  shared path. An update walk inserts only after its node writes have their
  Bs and its patch is answered. Inserted earlier, a rebuilt node could be
  patched, made dirty and written back by another walk while the first write
  is still in flight, with two writes of one line outstanding (W5). Both kinds
  of walk hold their claims until the inserts are answered, so nobody else can
  insert or rebuild the same node meanwhile.

  The victim's own update walk cannot deadlock against the walk that pushed
  it out. The insert waits, in its slot, only for the B of the walk's own
  write-back, which the eviction buffer issues as soon as the patch is
  answered and which waits for no walk (P2), and then for the copy of the
  victim's rows, which needs nothing but the cache's RAM port. The victim's
  walk may need claims that the inserting walk holds, and those are released
  as soon as the insert is answered. No insert is issued in the fail state.

Node writes
  Node writes take one of eight write IDs from a pool, and a routing table
  sends each B back to its slot. A walk ends only on its own Bs (T4). The pool
  also bounds the node writes that can still reach memory after the fail
  state begins.

Zeroization, or the fail state, aborts the running walks: they stop hashing,
wait for their reads and writes, answer their miss registers with errors,
release their claims and pins and report nothing. Update walks report their
lines as dropped. Requests that arrive while the abort lasts are started
without probes and answered the same way. Dirty nodes are then dropped with
the rest of the cache. The root is cleared by the flush at the end of a mode
change and by zeroization, so it is zero whenever protection starts.

The node requests of the launcher and the slots share the cache's tree port
with the inserts. The cache answers them in order, so a queue of owners sends
every answer to the launcher or to its slot. The cache also wants request
tags that are unique while open, so the tag carries a sequence number above
the slot, and the owner queue never holds more requests than the sequence
number can tell apart. The rows of an update walk's line arrive from the
eviction buffer at any time and share the node store's write port with
memory beats, which have priority. They wait in a four-row queue, and the
launcher accepts no update while the queue holds rows of the previous one.

The number of slots was measured with the top-level test ``random_region``
(seed 51, 4,000 full-line reads and writes at random over a 64 MiB region,
16 KiB cache, memory model with 110-cycle reads), once with the default four
slots and once with eight (and eight pin registers in the cache), and the
tree engine was synthesized alone with the synthesis script at the slow
corner for both. With update walks running alone the same test reached 1.5%
of the port. The eight-slot row was measured before update walks could push
a dirty victim out for their inserts, and the four-slot row after.

==========  ==================  ==================  =========  ============
Walk slots  ``random_region``   Tree engine cells   Registers  Setup slack
==========  ==================  ==================  =========  ============
4           3.6% (446,570 cyc)  44,484              9,246      0 ps
8           5.3% (302,921 cyc)  80,897              16,173     +2 ps
==========  ==================  ==================  =========  ============

Eight slots gave 47% more random throughput than the four-slot build of the
time (3.6%, 442,874 cycles) for 80% more cells, and the default stays at
four. In the four-slot run a verify walk held its slot for
195 cycles on average (280 at most), an update walk for 277 (464 at most),
and a launch took 33 cycles from its first probe to the start of the walk.
One update walk in five found its parent on chip and needed only the patch.
These walk figures come from a probe of the slot states that was bound into
the engine for that run and is not part of the testbench. The counter-hit
latency test ``r12`` (seed 23) measured a p99 of 6 cycles once verify walks
no longer waited for update walks, and 7 after the change to update-walk
inserts.

With the age order, the reservation of the oldest request and the held entry
for the victim, the same runs (``make test``) measure the following. The
reservation and the wait for the walk's own B cost ``random_region`` about 9%
of its throughput. In ``tree_walk_race`` (seed 49, 4 KiB cache) the longest
wait of a request for its walk was 3,459 cycles, with 25 walks and 76 launch
attempts ahead of it, well inside the specified bounds (767 and 38,048). The
cycle count comes from a probe bound in for that run only. The walk and
attempt counts are the ones that the progress checker
``bm_tree_progress_checker`` keeps and asserts in every top-level test.

=================================  ===================  ===================
Test                               Figure               Before the change
=================================  ===================  ===================
``random_region`` (seed 51)        3.3% (486,918 cyc)   3.6% (446,570 cyc)
``r12`` (seed 23), hit p99         7 cycles (limit 6)   7 cycles
``latency`` (seed 24), p99         6 cycles             7 cycles
``tree_write_stream`` (seed 121)   0.26 node writes a   0.27 node writes a
                                   block, W beats at    block, W beats at
                                   30.3% of the peak    30.3% of the peak
=================================  ===================  ===================

Re-encryption sequencer
-----------------------

A write whose minor is already 127 cannot increment it, so the tracker asks
``bm_reenc_seq`` to move the page to the next major. The sequencer takes one
page at a time. Once it accepts a request it blocks the page, and the tracker
holds every request to that page that has not yet used the counter block
(a read that has its counter, or a write that has incremented it). Held reads
drop what they have and start again after the release. The sequencer then
waits until the tracker reports that no user of the page is left, so that no
older request can still check or write under the old counter.

It reads the counter block through its own client port of the metadata
cache, keeps a copy, and works through the 64 lines with four line slots of
its own (check slots 48 to 51). A slot reads the line, the stored tag from the
MAC line and the old and new pads, and XORs ciphertext and both pads into one
512-bit buffer in whatever order they arrive, so the new ciphertext builds up
without the plaintext ever being formed. The old tag is checked in the MAC
engine like a read's, and only a line that passes gets a new tag (written into
the cached MAC line) and goes back to memory. A line that fails, or whose read
errs, is left as it is and a fault is reported, so its later reads fail their
check under the new counter. A line that was never written (major and minor
both zero) is not read at all and is written as encrypted zeros. After the
last B the new counter block (major + 1, all minors zero) is written word by
word and the page is released. A major that would wrap is reported as a fatal
fault before anything changes.

Because the four slots belong to the sequencer, a page full of held writes
can never starve it of trackers. It shares the pad engine (``bm_pad_share``,
one request a cycle in turn with the tracker), the MAC engine
(``bm_mac_share``) and the memory port. Its line reads come back on the
engine side of the memory port, and ``bm_top`` steers those beats into the
MAC engine's read-beat port under the sequencer's slot numbers. A page takes
about 1,800 cycles against a memory with 20 to 60 cycles of latency.

Control
-------

``bm_ctrl`` holds the APB registers and the mode. An enable is checked in two
cycles and refused with a reason if the configuration is bad. Otherwise new
requests are held off while the tracker drains, and the metadata addresses
(MAC base, counter base, tree level bases and depth) are built meanwhile with
one adder over eight cycles. Leaving protected mode also waits for the
engine's own traffic, then flushes the metadata state and zeroizes the keys
in one cycle. The mode machine then waits in a wipe state until the tracker
has wiped its buffers, and only then does the mode read bypass, STATUS.CHANGING
clear and bypass traffic get accepted again. The fail state takes the same
wipe state after its drain. STATUS.WIPING reads 1 in both wipe states.

Wrappers
--------

RAMs, clock gates and synchronizers are only used through ``bm_ram_1rw``,
``bm_ram_1r1w``, ``bm_clock_gate``, ``bm_sync`` and ``bm_reset_sync``. A RAM
wrapper keeps an array of up to 4,096 bits in flops and maps a larger one in
synthesis to ASAP7 fakeram (one port) or fakeregfile (one read, one write)
macros, choosing the tiling with the least area. Only the addressed bank is
enabled. The behavioural models of the macros in ``dv/macros`` are our own.

No register array over 4,096 bits is kept in flops in the default build. The
largest left in flops, counted in the synthesized netlist, are the eviction
buffer's line store (4,096 bits, a ``bm_ram_1r1w`` at the wrapper's limit),
the MAC check's per-slot hash sums (3,328), the cache's replay queue (2,832),
the read trackers' request table (2,464) and the tree engine's entry and tag
stores (2,048 and 2,016).
