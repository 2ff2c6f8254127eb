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
update is lost and no lookup sees a stale minor. A lookup in the last quarter
of a page prefetches the next page's counter block, which hides the counter
miss at a page change for a sequential stream.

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
