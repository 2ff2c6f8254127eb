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
                | cfg, keys, accept, flush
   AXI4   +-----v--------+   counters  +-------------+    +-------------+
   slave  |              |<----------->| bm_ctr_mgr  |<-->|             |
   ------>| bm_req_      |   pads      +-------------+    | bm_meta_    |
   128 b  | tracker      |<------------| bm_pad_     |    | cache       |
   <------| 32 R / 16 W  |             | engine      |    | 4-way       |
          |              |   tags      +-------------+    | 8 MSHRs     |
          |              |<----------->| bm_mac_     |<-->| evict buf   |
          +---+----^-----+             | engine      |    +--+------^---+
              |    |                   +------^------+       |      |
          +---v----+--------------------------+--------------v------+--+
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

A protected read with no dependency goes downstream in the cycle after its
handshake. Its counter lookup, its pads (only for the beats it returns) and
its tag mask are requested while the data is in flight, and its stored tag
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

A write collects its W beats and strobes in the write buffer. A full write
increments its counter once its dependencies clear. A partial write first
looks up the old counter, reads the old line into its own buffers (never
through a read tracker, so reads cannot starve it), checks it, decrypts only
the beats it keeps, merges, and then increments. The four new pads give the
ciphertext, which is hashed on the MAC engine's generation port. The new tag
is written into the MAC line in the cache, and only then do AW and W go
downstream. The upstream B carries the downstream response. A minor at 127
answers SLVERR and changes nothing, because page re-encryption is not built
yet.

Responses with one ID leave in request order. The read side keeps, for each
read, the slot of the previous read with its ID and lets a read start its
burst only once that one has finished. The write side does the same for B.

Metadata cache
--------------

``bm_meta_cache`` holds counter blocks and MAC lines, 4-way, with 64-byte
lines stored as four 128-bit rows in one RAM per way. Tags, valid and dirty
bits sit in flops. A request goes through a short client queue, an
arbitration stage and a decision stage that checks the tags, the eight miss
registers and the eight-entry eviction buffer and updates all of them in the
same cycle, so the next request always sees current tables. That choice
removes the pipeline hazards that the cycle model found in the plan's
three-stage lookup (two misses taking one way, a merge into a miss register
being freed, a take-back in the cycle of the write-back). A hit then reads
one row of one way, or reads and rewrites it for a masked write.

A miss takes a miss register and a victim way at once. A dirty victim is
copied into the eviction buffer first, and a miss whose victim is dirty
waits for a free entry. Requests that hit a pending miss wait in a replay
store and are replayed in order after the fill. A lookup that finds its line
in the eviction buffer takes it back if its write has not been issued, and
otherwise waits for the write's B, so a refill never reads stale memory and
at most one write of a line is ever in flight.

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

Memory port
-----------

``bm_mem_port`` owns the downstream AXI master. Its AR, AW and W outputs are
registers. A tracker read goes straight into the AR register in the cycle
after the upstream AR handshake, ahead of engine reads, which wait in a
staging register and get a turn after at most three tracker reads in a row.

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
answers overflow without a change when the minor is 127. Several lookups are
in flight at once. Increments to one counter block are serialized so that no
update is lost and no lookup sees a stale minor. Its prefetching of sequential streams is described with the cache above.

Control
-------

``bm_ctrl`` holds the APB registers and the mode. An enable is checked in two
cycles and refused with a reason if the configuration is bad. Otherwise new
requests are held off while the tracker drains, and the metadata addresses
(MAC base, counter base, tree level bases and depth) are built meanwhile with
one adder over eight cycles. Leaving protected mode also waits for the
engine's own traffic, then flushes the metadata state and zeroizes the keys
in one cycle before bypass traffic is accepted again.

Wrappers
--------

RAMs, clock gates and synchronizers are only used through ``bm_ram_1rw``,
``bm_ram_1r1w``, ``bm_clock_gate``, ``bm_sync`` and ``bm_reset_sync``. A RAM
wrapper keeps an array of up to 4,096 bits in flops and maps a larger one in
synthesis to ASAP7 fakeram (one port) or fakeregfile (one read, one write)
macros, choosing the tiling with the least area. Only the addressed bank is
enabled. The behavioural models of the macros in ``dv/macros`` are our own.
