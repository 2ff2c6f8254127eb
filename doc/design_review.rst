Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only
the requirements and the plan and worked concrete cases through it. A second
review of the plan followed, and the protocol models in ``model/`` then
checked the ordering and replay rules at small sizes. Each row below is a
case that broke the plan, with its severity, the fix that went into the
specification, and the test or run that covers it. A test named here is a
top-level test in ``dv/top/tests.txt`` unless it says otherwise. Where the
part of the design that a fix needs is not built yet, the row says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A dirty tree node and its dirty child are both evicted. The node's
       update walk writes it back, then the child's walk changes the node's
       entry after its write has left, so memory ends up with a parent that
       does not match the child.
     - high
     - A node whose write-back has been issued is frozen. A walk that needs
       it waits for its B and then fetches it as an off-chip node.
     - protocol model (rule 17); cannot arise as built, because nodes on
       chip are never dirty and an update walk writes its whole path before
       another walk starts (see the review of tree-node caching); ``tree_r1``
   * - R2
     - Eight dirty counter blocks fill the eviction buffer, and the oldest
       update walk needs an eviction entry to write its parent back. Nothing
       frees, and every write hangs.
     - high
     - Update walks write ancestors from their own walk buffers, which are
       searched like the eviction buffer and released at their B.
     - protocol model; ``tree_r2``
   * - R3
     - Sixteen writes to a page whose minors are all 127 take every write
       tracker, and the sequencer has none left for its rewrites.
     - high
     - The sequencer has four line slots of its own.
     - ``reenc_sixteen_writes``; sequencer unit testbench
   * - R4
     - With 8 read trackers, a partial write waits for a read tracker for
       its merge while eight reads of the same line hold them all and wait
       for the write.
     - high
     - A partial write reads the old line into its own write tracker.
     - ``r4``
   * - R5
     - A dirty MAC line is evicted, refilled from its eviction entry, dirtied
       and evicted again before the first write-back's B. The two writes can
       land in either order.
     - medium
     - A line has at most one eviction entry. A lookup takes back an entry
       whose write is not issued and waits for an entry in flight.
     - ``r5``, ``meta_evict``; cache unit testbench
   * - R6
     - Read R0 and write W0 wait on line 0 of a page when W1 overflows on
       line 1. The sequencer waits for W0, which is held by the page block.
     - high
     - The sequencer waits only for requests that have used the counter
       block, and holds all others, older ones included.
     - protocol model (rules 5 to 8); ``reenc_older_pending``,
       ``reenc_second_overflow``
   * - R7
     - An update walk finds its parent tampered with FAIL_ON_TAMPER clear.
       Dropping the dirty line reuses a seed, and keeping it deadlocks.
     - high
     - A mismatch or read error in an update walk always enters the fail
       state.
     - ``tree_r7``
   * - R8
     - Leaving protected mode while a dirty MAC line's write-back is in
       flight lets it overtake a later bypass write to the same address.
     - medium
     - Leaving protected mode waits for every engine-issued transaction,
       then invalidates all metadata state and zeroizes the keys.
     - ``r8``; control unit testbench
   * - R9
     - With one walk at a time, random traffic over a 64 MiB region reaches
       only 3.6% of the port.
     - high
     - Verify walks run concurrently, one per counter-block miss. The bound
       from the 8 MSHRs is reported, not targeted.
     - ``random_region`` (reported, 1.7% of the
       port with four walk slots); tree engine unit testbench (four walks
       at once)
   * - R10
     - With unique downstream IDs, memory returns two reads of one upstream
       ID out of order, and about 3% of reads exceed 6 cycles.
     - high
     - Data traffic carries the upstream ID downstream and is routed back
       through per-ID queues.
     - ``r10``, ``latency``; memory-port unit testbench
   * - R11
     - A one-beat read computed four pads, so pad stages ran at 40% duty.
     - medium
     - Pads only for the beats returned and the old beats a merge keeps.
     - ``r11``
   * - R12
     - A read whose counter block is cached but whose MAC line misses cannot
       meet 6 cycles.
     - medium
     - A counter hit means counter block and MAC line both resident, and the
       latency test keeps its footprint in the cache.
     - ``r12``, ``latency``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A read of a page that is blocked for re-encryption has its data read
       in flight. After the release it checks old ciphertext against the new
       counter and tag, and reports a false tamper.
     - high
     - A held read drops what it has, discards data still in flight and
       reads the line again after the release.
     - protocol model (rule 6); ``reenc_held_read_reissue``
   * - 2
     - A younger write to a line starts at the older read's downstream R,
       while the read still waits for its MAC line. The write stores its new
       tag first and the read reports a false tamper.
     - high
     - A younger write waits until the older read has its data, counter and
       stored tag.
     - protocol model (rule 1); ``raw_release_after_tag``,
       ``raw_counter_after_release``
   * - 3
     - A tampered line is re-encrypted during a page's re-encryption and so
       gets a valid new tag.
     - high
     - A line that fails its check keeps its old ciphertext and tag, the
       fault is recorded and the page is released.
     - protocol model (rule 10); ``reenc_tampered_line``; sequencer unit
       testbench
   * - 4
     - The same keys are loaded again after a zeroization, and every seed is
       reused because the root restarts at zero.
     - high
     - Every key load must supply a key pair never used before. This is a
       rule of the key port that the block cannot check.
     - specification only
   * - 5
     - An update walk fetches a parent while a MAC-line miss evicts the
       first cached ancestor it found, so the new entry is lost.
     - high
     - The first cached ancestor is pinned from the probe until its entry is
       updated, and the walk's eviction entry cannot be taken back.
     - protocol model (rules 15, 16); the entry lock is built and covered by
       ``tree_r2`` and ``tree_walk_race``; nothing is pinned as built,
       because the walk writes every ancestor to memory and a dropped copy
       loses nothing
   * - 6
     - The engine alone is reset while the memory controller holds half a
       write burst and an R burst, which then land on new transactions.
     - medium
     - ``rst_ni`` may be asserted in mid-traffic only with the resets of the
       upstream master and the memory controller's port, and otherwise only
       once both ports are idle.
     - specification; ``reset_traffic``

Protocol model
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - A partial write to a line at minor 127 has read the counter for its
       merge when its own increment overflows. The sequencer waits for it as
       a request that used the counter, and it waits for the sequencer.
     - high
     - A partial write that has only read the counter is not committed. When
       its page is blocked it drops its merge and redoes it after the
       release.
     - protocol model (rule 7); ``reenc_partial_overflow``,
       ``reenc_partial_merge_held``
   * - M2
     - The sequencer's own fill of the counter block fails its verification,
       and the page stays blocked forever.
     - high
     - The fault is recorded, the re-encryption is abandoned and the page is
       released. The held requests get SLVERR from their own lookups.
     - protocol model (rule 11); ``reenc_counter_block_tampered``
   * - M3
     - In the plan's three-stage cache lookup, a miss in stage 2 writes a
       way while a second lookup reads the old tags, and both misses take the
       same way.
     - high
     - The decision stage checks tags, miss registers and the eviction
       buffer and updates them in the same cycle, so every lookup sees
       current tables.
     - pipeline model (rule 20); ``meta_back_to_back_miss``; cache unit
       testbench
   * - M4
     - A lookup merges into a miss register in the cycle the fill frees it,
       and the request is never replayed.
     - high
     - As for M3, and a filled line cannot be victimized until its merged
       requests have replayed.
     - pipeline model (rules 21, 23); ``meta_merge_during_fill``
   * - M5
     - An eviction entry is taken back in the cycle its write-back is
       issued, which leaves two writes of the line possible.
     - high
     - The line in the decision stage is never picked for write-back in
       that cycle, and a take-back checks that the entry is unissued.
     - pipeline model (rule 22); ``r5``; cache unit testbench
   * - M6
     - A dirty counter block's update walk probes its level-1 node on chip.
       Before its second probe a lookup evicts that node dirty, so the walk
       meets an outstanding line and waits for an eviction entry to free. If
       the waiting entry holds up the start of every update walk, the node's
       own walk never starts and the buffer hangs, even though the node is
       higher in the tree, because the node entered the buffer after the
       child's walk had started.
     - high
     - An entry that waits for an outstanding line holds up only entries at
       its level and below, so the highest waiting entry always starts
       first.
     - protocol model (``HIGHEST_FIRST``)
   * - M7
     - With M6's fix, an entry waiting at a high level for an outstanding
       line still holds up the walks of unrelated entries at its level and
       below, and the highest-first order holds up lower entries behind an
       entry that cannot start.
     - medium
     - In the model, a walk that waits for an outstanding line holds up no
       other walk, and the highest-first order skips entries that wait. The
       tree run then passes without ``HIGHEST_FIRST`` as well. The RTL keeps
       M6's rule: the cache offers one waiting entry at a time, highest
       first, so a waiting entry delays others at its level and below until
       an eviction entry frees. That costs time but cannot hang, because a
       line that an entry waits for is its ancestor and is offered first.
       Listed as a known issue.
     - protocol model (tree run), ``tree_wb_dirty_parent_in_evict``

Review of the tree engine and re-encryption as built
----------------------------------------------------

The tree engine, the sequencer and the engine shares changed the plan (tree
nodes are not cached, walks always reach the root, two walk slots (now four), a victim
rule that spares counter blocks), so they were reviewed again from the
requirements and the documents alone.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - The counter block is evicted during a re-encryption, and the final
       write of the new block misses and its verify walk fails. Releasing
       the page with the old block in memory lets the next overflow rewrite
       a line under the same (major, minor) again.
     - high
     - A failed write of the new counter block enters the fail state (fault
       type 4).
     - not tested yet
   * - T2
     - A write's increment is in the counter manager, not yet answered, when
       the page is blocked. If it does not count as a use, the sequencer
       copies a block with the new minor and the line fails its check.
     - high
     - A write counts as a user from the cycle it sends its increment,
       unless the answer is overflow.
     - tracker checker (busy covers every user); ``reenc_older_pending``,
       ``reenc_random``
   * - T3
     - The fail state arrives while a line of the sequencer waits for its
       new pads, which would then come from zeroed round keys and expose the
       plaintext.
     - high
     - Zeroization clears every sequencer slot, so no pad, tag or line write
       is made afterwards. A line write whose AW was already accepted
       finishes with data made before the zeroization. The MAC share clears
       its source queue whenever the engine has no key.
     - sequencer unit testbench (zeroize in a W burst, reset mid-page);
       ``reenc_reset``, ``reenc_major_wrap``, ``fail_during_reenc``
   * - T4
     - A lookup waits for the B of a locked eviction entry whose update walk
       then fails, and the entry is dropped without a write.
     - medium
     - No fix needed. A lookup that meets a locked entry does not wait for
       its B but sleeps until any entry frees, and a dropped entry frees, so
       the lookup is decided again as a miss.
     - ``tree_r7``
   * - T5
     - Uniform random traffic misses nearly every counter block. With walks
       of ``D`` reads, two walk slots and update walks that run alone, reads
       top out near 5.5% and writes near 1% of the port.
     - medium
     - Partly. The engine has four walk slots, and verify walks end at the
       lowest node on chip. Update walks still run alone and write their
       whole path (row N4), so ``random_region`` reaches 1.5% of the port.
     - ``random_region`` (reported); known issue
   * - T6
     - Sequential reads over fresh pages also read ``D - 1`` nodes per
       page, so the ceiling falls to 83% at depth 5 and 80% at depth 8.
     - medium
     - Partly. Verify walks now stop at the lowest node on chip, so a
       stream reads one level-1 node for every eight pages once the levels
       above are cached. The ``throughput`` test runs at depth 5 only.
     - known issue
   * - T7
     - The specification said that held requests get SLVERR from a failed
       counter-block fetch of the sequencer, and elsewhere that a later
       lookup starts a new fetch.
     - low
     - The specification now gives the general rule in both places.
     - ``reenc_counter_block_tampered``
   * - T8
     - Walk reads share the downstream AR register with data reads, so a
       stalled node read can delay a counter-hit read by a cycle.
     - low
     - Not fixed. The target is measured with counter hits only.
     - ``latency``
   * - T9
     - Reads held on a blocked page keep their trackers at every tracker
       count, not only with 8 trackers.
     - low
     - The specification states the limit for every count.
     - specification

Review of tree-node caching
---------------------------

Tree nodes are kept in the metadata cache as clean lines, and every update
walk writes its whole path to memory (write-through), where the plan kept
dirty nodes on chip (write-back) with pinned and frozen nodes. A reviewer
who had only the requirements, the plan and the changed specification worked
cases through the change. With no dirty node on chip, memory always holds
the newest version of every node once an update walk has finished, so no pin
and no freeze are needed, and a node copy that the cache drops between a
walk's read and its patch loses nothing.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - An update walk has written its last node and has its B, but its patch
       of an on-chip ancestor still waits on the cache request port. A verify
       walk starts, probes that ancestor first and checks a node that memory
       already holds in its new version against the old entry, a false
       tamper. A slot reused while answers to its previous walk are still
       coming would also take them as its own.
     - medium
     - A walk ends, and its slot is free, only when every node write has its
       B and every cache request it sent has its answer. The tree engine's
       checker asserts that no walk starts while answers are owed.
     - ``tree_write_through``, tree engine testbench
   * - N2
     - An insert took only the way that the replacement rule picks. Under
       write traffic that way usually holds a dirty MAC line, so verified
       nodes were dropped although the set had a clean way.
     - low
     - Changed with the spare-way rule. A verify walk's insert takes a free
       way, or else a way with a clean line that is not pinned, not held for
       a fill and not the set's most recently used way, and is dropped
       otherwise. It never pushes a dirty line out. An update walk's insert
       takes the way that a miss would get. Under this rule ``r12`` keeps as
       many counter hits as before and makes slightly fewer memory writes
       (V1), so the loss of hot counter blocks that an earlier wider rule
       showed does not recur. Rule 5 of the specification states the verify
       rule.
     - ``tree_cached_walk``, ``meta_back_to_back_miss``, the cache
       testbench's insert groups (V5)
   * - N3
     - The specification said that a changed memory copy of an on-chip node
       is found once the node has left the cache. An update walk through the
       node overwrites the change first, and an update walk that reads it
       reports type 6 and fails, not type 5.
     - low
     - The specification gives both outcomes.
     - ``tree_cached_tamper``
   * - N4
     - Write-through writes ``D - 1`` nodes for every dirty counter block
       that leaves the cache, where write-back writes none while the parent
       stays on chip, and an update walk still takes about 250 to 330
       cycles with every ancestor on chip.
     - low
     - Accepted. The targets are measured on footprints whose counter blocks
       stay in the cache, and uniform random writes over a large region
       remain bounded by update walks, as listed in the README.
     - ``random_region`` (reported)
   * - N5
     - Node entries are 63-bit tags of content, address and level with no
       version. An attacker who records many versions of a node can replay
       one whose tag equals a later entry of its parent, with a chance of
       about q/2^63 per fetch for q recorded versions. Write-through
       publishes a new version of every ancestor at every update walk, so q
       grows faster than under write-back.
     - medium
     - Not fixed. It is a property of the plan's tag format, and a version
       counter in the node tag would change the memory format. Listed as a
       known issue.
     - known issue

Review of write-back tree nodes and walks side by side
------------------------------------------------------

Tree nodes are now write-back in the metadata cache, update walks stop at the
lowest ancestor on chip, and verify and update walks share the four walk
slots, kept apart by claims, pins and the rule for outstanding lines. The
change was reviewed from the requirements, the plan and the changed sections
of the specification and the microarchitecture only, without the RTL, the
tests or the models. We worked cases by hand in cycle order (probes, claims,
writes, inserts, patches and Bs) and recomputed the budgets for node writes,
pins per set, eviction-buffer occupancy and the fail-state write limit.
Nothing was simulated. W1 to W4 come from a first pass over the change, and
their fixes are already in the text. W5 to W8 are open.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - Sibling counter blocks Ca and Cb leave together in a fresh region.
       Both walks probe, find the root entry zero and claim the same nodes.
       The second waits for the claims, then rebuilds the path from zero
       with only Cb's entry and patches the root over the first. Page a
       reads as zeros and its next write reuses a seed. Outside a fresh
       region the second walk reports a false tamper.
     - high
     - A walk probes, claims, then probes the same levels again and takes
       entries only from the second probe. If the lowest ancestor on chip
       has changed, it releases its claims and starts over. A node claimed
       by one walk is inserted by no other.
     - ``tree_wb_siblings_fresh``
   * - W2
     - Dirty node P1 waits in the eviction buffer while the walk of its
       dirty child claims nodes above it. If an unissued entry counts as
       outstanding and the child keeps its claims while it waits, P1's walk
       waits on those claims and the buffer fills and hangs. If it does not
       count, the child rebuilds the old P1 from memory and an update is
       lost.
     - high
     - A line is outstanding from entering the eviction buffer until its B.
       A walk that meets one takes no slot, claim or pin and waits outside
       the slots. The waiting entry highest in the tree starts first.
     - ``tree_wb_dirty_parent_in_evict``
   * - W3
     - Walk Ua copies dirty P1, walk Uc patches P1, P1 is evicted and its
       walk patches P2. Ua's patch then misses P1, goes on upward, rebuilds
       P1 from its stale copy and patches P2 again. Two versions of P1
       exist and one update is lost.
     - high
     - The second probe of an update walk pins the way of its lowest
       ancestor on chip until the patch is answered. No victim choice and
       no insert takes a pinned way, and a patch never goes on upward.
     - ``tree_wb_no_fallback``, ``tree_wb_model_pin``
   * - W4
     - Two update walks write level-1 nodes at once with the level as write
       index. Both carry one ID, a B is credited to the wrong walk, its
       claims drop early and a verify walk reads the old node (false
       tamper). Four walks can also exceed the write IDs and the fail-state
       write limit.
     - medium
     - Node writes take one of eight write IDs from a pool with a routing
       table, a walk ends only on its own Bs, and the pool bounds the node
       writes that reach memory after the fail state begins.
     - ``tree_wb_write_ids``
   * - W5
     - Update walk A for Ca (P1 up to P4 off chip, root entry zero) rebuilds
       P1 to P4, issues their writes and inserts P1 clean before P1's B,
       which the text allows. Walk C for a sibling counter block starts in
       that window, finds P1 on chip, pins and patches it. P1 is then
       evicted dirty, its walk patches P2 (also inserted by A) and P1's
       write-back leaves while A's write of P1 is still in flight. Two
       writes of P1 with different IDs are outstanding, and if A's older
       copy lands last, the next walk through P1 reports a false tamper
       (type 6 enters the fail state). The same sequence on P4, with A's
       root patch arriving after P4's own walk has patched the root, leaves
       the root holding A's entry. If A's copy of P4 also lands last, the
       tree is consistent but P4 holds a zero entry for C's subtree, so C's
       page reads as never written and its next write reuses minor 1.
     - high
     - An update walk inserts a rebuilt node only once that node's write
       has its B and the walk's patch has been answered, just before it
       releases its claims. The specification states the same condition
       for keeping rebuilt nodes.
     - ``tree_wb_insert_before_b``; tree engine checker (no insert of a
       rebuilt node while its write or the walk's patch is owed)
   * - W6
     - Ca leaves and its walk patches level-1 node P1 on chip, which becomes
       dirty. P2 still holds the entry of P1's memory copy, as write-back
       intends, and is patched only when P1 leaves. At this quiet moment
       (no walk, no metadata write) the stated invariant says that P1's
       newest version, its copy on chip, matches P2's entry, and the
       definition of a dirty node says that P2 holds the entry of the newer
       version. Both are false, so a model or scoreboard built on them
       flags correct behaviour.
     - medium
     - The definition of a dirty node says that its parent's entry still
       belongs to the memory copy until the node leaves the cache. The
       invariant is stated for every written line with no copy on chip (in
       the cache or the eviction buffer), whose memory copy matches the
       entry that the newest version of its parent holds for it.
     - protocol model (invariant checked at every quiet state)
   * - W7
     - A verify walk inserts P1 clean. The memory model replays an older
       version of P1. Later P1 is the clean victim of a miss and is
       dropped, and the next fill of a counter block under P1 reads the old
       copy, which does not match P2's entry, so fault type 5 is reported.
       The specification says that a replayed old version of a node whose
       newer copy is clean on chip is never reported.
     - medium
     - A replay under a dirty copy, on chip or in the eviction buffer, that
       lands before the write-back is overwritten and never reported. A
       replay under a clean copy is reported by the first walk that reads
       the node after the copy is dropped, unless a write-back of the node
       overwrites it first.
     - ``tree_wb_replay_written_node``, ``tree_wb_replay_dirty_on_chip``
   * - W8
     - Memory holds AWREADY low and an eviction write-back waits in the
       memory port when the fail state begins. The specification says it
       still goes out and counts eight eviction-buffer entries in the limit
       of 16 engine writes after the first fail cycle. The microarchitecture
       withdraws it and drops its entry. A test written from the
       specification expects a write that the design never makes, and the
       limit is derived from a rule the design does not follow.
     - medium
     - One rule in both documents. We keep the withdrawal (the entry is
       dropped anyway, and its W beats cannot have left) and restate the
       limit from it, counting every engine source that can still start a
       write after the first fail cycle.
     - ``tree_wb_fail_mid_update``

Resets and the fail state with node writes held
-----------------------------------------------

The failing runs of ``tree_wb_reset_mid_update`` and
``tree_wb_fail_mid_update`` were traced from the memory model's traffic and
the consistency check's bookkeeping, without the RTL, to decide whether the
design or the testbench was at fault.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - The reset run, seed 140 (16 GiB region), resets twice with node writes outstanding
       and ends in a third session, whose consistency check finds 26 of 226
       counter blocks and nodes wrong. Every line it prints is a dirty
       counter block of the last session. Its level-7 ancestor is dirty on
       chip with a zero entry for the level-6 node, so levels 6 to 1 read as
       never written, but their memory copies were last written in cycles
       179,848 to 252,268, in the session that the reset at cycle 279,624 cut
       off. The check took those copies as the newest parents and compared
       them with tags under the new MAC key. The run recorded no fault and
       no error response.
     - none in the design
     - The check reads a counter block or node under a zero entry as all
       zero, all the way up the path, and compares a clean copy on chip
       under a zero entry with zeros. The same run then finds 0 of 226
       wrong and ignores 18 copies from the earlier session. The
       specification now says what a session after a reset with writes in
       flight can find in memory and why a zero root with a new key pair
       makes it safe.
     - ``tree_wb_reset_mid_update``, which needs copies from before the
       reset in memory and checks that none is taken (seed 139 finds 31
       and 36 in its two rounds, seed 140 finds 1 and 8)
   * - S2
     - The reset run, seed 139 (64 MiB, 4 KiB cache), waits for four
       tree-engine writes at once, but its traffic drained after 7,063
       cycles with none outstanding, so the reset came with no node write
       in flight and the run did not test what it claimed.
     - low
     - The writes of every node on the families' paths are held 1,500
       cycles, and dirty counter blocks are pushed out until two node
       writes of any engine source are outstanding. The memory model counts
       at the reset itself the node writes it cuts off, and lets each
       cut-off write land whole, in part or not at all. Every round needs at
       least one, and seed 139 now cuts off 6 in each round.
     - ``tree_wb_reset_mid_update``
   * - S3
     - The fail-state run, seed 135, holds level-1 node writes 6,000
       cycles and every engine write 300 more. Upstream writes waited over 20,000 cycles for their B
       from cycle 71,624 to 89,945, all before the first fail cycle at
       103,135, while node writes were held. The walk bounds of the
       specification allow far longer waits under those holds, so the fixed
       limit of 20,000 cycles was wrong for this test. The drain, the write
       limit, the responses and the region SLVERR after the fail passed.
     - low
     - The limit follows from the walk bounds and the test's holds (11.7
       million cycles at depth 5), and the longest response in seed 135 is
       38,226 cycles. The specification now bounds the answer to a write in
       flight at the fail, and the test checks it. In seeds 135 and 136 the
       16 writes in flight got their B at most 107 and 19 cycles after the
       first fail cycle, the slowest of them after its own downstream
       write.
     - ``tree_wb_fail_mid_update``

Review of the progress rules for tree walks
-------------------------------------------

Before the age order was built, the rules were reviewed with P1 to P5 below.
Once the specification's "Progress of walks" was written, a second reviewer
who had only the requirements, the plan and the changed tree section worked
P1 to P5 through it again, together with three requests under one off-chip
node while a fourth walk holds their ancestor, a full eviction buffer of
siblings, and the fail state and a reset with node writes held. Q1 to Q9 are
that reviewer's findings. The reviewer recomputed the bounds and found them
consistent with their premises, and Q4 and Q2 showed two premises that did
not hold.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - Dirty counter block c is the oldest waiting request, and its dirty
       parent N1 is then evicted and is outstanding on c's path. N1's update
       walk is newer and needs claims or the last slot that the reservation
       keeps for c, so c waits for N1's B, N1 for its walk and the walk for
       c. A verify miss whose ancestor is evicted while it waits hangs the
       same way.
     - high
     - An update request for a node on the oldest request's path inherits
       its age (rule 2): the reservation does not hold it back and the
       cache offers it first.
     - ``tree_progress_oldest_update`` (seed 155 and the verify variant
       ``tree_progress_oldest_verify`` are listed: the stimulus does not
       make the request the oldest), ``tree_age_inherit``, the tree progress
       checker
   * - P2
     - An update walk's insert waits for its own line's eviction entry, but
       that line's write-back is queued behind an older entry whose walk
       needs the claims the inserting walk holds.
     - high
     - An entry whose write is allowed never waits behind one that waits
       for its walk, an engine AW leaves only with its W beats ready, and
       the insert waits in the tree engine, not in the cache's decision
       stage or tree port (rule 6).
     - ``tree_progress_insert_wait``, ``tree_wb_insert_before_b``
   * - P3
     - Eight dirty siblings under off-chip N1 with N2 off chip too. The
       first walk's N1 insert takes the walk's own entry, and its N2 insert
       needs a second entry that never frees while the walk holds the claims
       the siblings need.
     - high
     - The lowest rebuilt node pushes its dirty victim only into the walk's
       own entry, held for it after that line's B. Upper rebuilt nodes push
       a victim only into an entry that is free at that moment and are
       dropped otherwise, so no insert waits for an entry another request
       holds (rule 5). The reviewed rule kept them to clean ways, which let
       the upper levels of a deep tree fall out of the cache and made every
       walk claim the shared upper nodes.
     - ``tree_progress_siblings`` (0.5 node reads and writes a block at
       depth 5, 0.875 at depth 8), ``tree_wb_dirty_parent_in_evict``,
       ``tree_write_stream``
   * - P4
     - fail_i rises while an insert waits for its line's B and that write is
       withdrawn or its entry dropped, so the walk, the abort and the
       upstream writes never end.
     - high
     - The fail state clears every waiting state, age and reservation in
       its first cycle, a drop or withdrawal ends an insert waiting on the
       entry, and no insert is issued in the fail state (rule 7).
     - ``tree_progress_fail_insert``, ``tree_wb_fail_mid_update``
   * - P5
     - In a 4 KiB cache a miss that is not a walk evicts the oldest verify
       request's clean ancestor between its two probes, again and again.
     - medium
     - The oldest request's first probe pins the ancestor it finds (rule 3),
       and the checker counts launch attempts as well as walks.
     - ``tree_progress_pin``, the tree progress checker
   * - Q1
     - Pins do not nest: a failed attempt of the oldest request releases its
       first-probe pin on node N2 while an update walk still relies on its
       own pin of N2, N2 is dropped and the walk's patch misses.
     - high
     - none needed as built: every pin is a register of its own holder (a
       walk slot), and a release clears only that register. The pin checker
       asserts that a pinned node answers every probe until its holder
       releases it.
     - ``tree_wb_model_reprobe``, ``tree_wb_model_pin`` (tree pin checker)
   * - Q2
     - The oldest request O is an update request and a lookup takes its
       line back from the eviction buffer. The next request X becomes O
       while its own attempt runs without a pin, its second probe disagrees
       and it is handed back. With no walk running and no node entry
       freeing, no retry event comes and X's read is never answered.
     - high
     - A take-back is a withdrawal, and another request becoming O is a
       retry event (rule 4), counted in the attempt bound.
     - the tree progress checker in every top-level test; no test brings
       the sequence about
   * - Q3
     - A reset of the block alone while memory holds its writes: a stale B
       is taken for a new write with the same ID, and old writes land in the
       new session.
     - high
     - The block may be reset in traffic only together with both AXI
       neighbours, and the specification now says what writes cut off by
       the reset may leave in memory and why the new session, with a zero
       root and a key pair never used before, takes none of it (S1).
     - ``tree_wb_reset_mid_update``
   * - Q4
     - Inheriting O's age with a tie-break by requester lets an heir become
       O and restart the reservation's allowance, so more than
       ``WALK_SLOTS - 1`` younger walks start ahead of a request and the
       walk bound does not hold.
     - medium
     - An heir keeps its own place in the age order and never becomes O by
       inheriting, and the allowance does not restart for it (rule 2). The
       RTL already kept its age.
     - the tree progress checker
   * - Q5
     - The fail state drops an entry whose AW has left, so its remaining W
       beats never come and every later pass-through write waits behind it.
     - medium
     - Only a write whose AW has not left is withdrawn. One whose AW has
       left sends its beats and ends at its B (rule 7 and the fail state).
     - ``tree_wb_fail_mid_update``, ``fail_withdraws_writebacks``
   * - Q6
     - The verify-walk and update-walk paragraphs gave insert rules of
       their own that contradicted rule 5.
     - medium
     - The insert rules are stated once, in rule 5, and the paragraphs
       refer to it.
     - specification only
   * - Q7
     - An insert finds every way of its set held for fills whose walks wait
       for the inserting walk. If it waited for a way, nothing would move.
     - medium
     - A way held for a fill or pinned is never taken, and an insert that
       finds no way it may take is dropped at once (rule 5).
     - ``tree_progress_siblings``, ``tree_wb_dirty_parent_in_evict``
   * - Q8
     - The per-block node traffic of eight dirty siblings assumed the
       level-1 node stays on chip, but a later patch can make it dirty and
       an eviction then sends the path through memory again.
     - low
     - The specification states when the figure holds and what happens
       otherwise.
     - ``tree_progress_siblings``
   * - Q9
     - Requests handed back by the reservation wait for the next release
       after O starts, with slots standing idle.
     - low
     - O starting is a retry event (Q2).
     - ``random_region`` figure

Review of the fail-time and write-path rules
--------------------------------------------

Four rules changed together: a write reads its MAC line before it
increments its counter and retries its tag write once, a request counts as
sent once it is offered on ``m_axi`` and everything not sent is withdrawn at
the fail, STATUS.IDLE counts responses waiting for their ready and the wipe,
and a verify walk's node insert could take any of three clean ways. A reviewer
who had only the requirements and the documents worked cases through them.
F1, F3, F4 and F6 changed the specification, F4 after a reading of the
tracker's read path. F5 does not hold, because the sequencer sends one line
write at a time and its next AW follows the last W beat of the one before.
F2 keeps its rule as it is. F7 kept the old insert rule, which the
spare-way rule has since replaced (N2).

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A read waits behind a full write whose MAC-line fill fails. The write
       gets SLVERR with its counter unchanged and the read then reads
       memory, while the ordering rules said a read behind a pending write
       returns that write's data.
     - medium
     - A read behind a write that ends with an error before its downstream
       write returns the older contents, and a read is served from a write's
       buffer only once the write's increment has been answered.
     - ``mac_fill_error``, the scoreboard's version rules
   * - F2
     - A write's second MAC-line error raises its type 3 fault before the
       type 4 fault, so the record holds the type 3 fault of the MAC line and
       the type 4 fault only sets LOST.
     - low
     - None. The specification states the order. The fail state and LOST
       show that the fatal fault was raised.
     - ``tag_refill``
   * - F3
     - A write accepted just before the fail sends its W beats 200 cycles
       later. Its B cannot come before its last W beat, which the B bound of
       the fail state left out.
     - medium
     - The bound also counts from the transfer of the last W beat.
     - specification only
   * - F4
     - A read that passed its check before the fail but waits behind an
       older read with the same ID is neither clearly "queued for the R
       channel" nor clearly not, so its answer in the fail state is open.
     - low
     - The Errors section now states the rule at the ports: a read keeps
       its response if its first beat is offered by the cycle after the
       first fail cycle, gets SLVERR after three later beats ahead of it,
       and may get either in between unless RREADY was high around the
       fail. A read behind an older same-ID read that is still sending
       therefore gets SLVERR.
     - ``fail_r_window``
   * - F5
     - Four re-encryption slots could each have a line write with transfers
       after the first fail cycle, beyond the limit of 17 engine writes.
     - low
     - None. The sequencer has one write in progress at a time.
     - ``fail_reenc_aw``, ``fail_during_reenc``
   * - F6
     - A fail during the wipe of a leave of protected mode starts a second
       wipe after the first, so WIPING stays set past 200 cycles from the
       last response.
     - low
     - The bound also counts from the end of a wipe already running.
     - none yet
   * - F7
     - Review row N2 said an insert takes only the pseudo-LRU way, and
       ``r12`` was not measured again under the wider insert rule.
     - low
     - The wider rule was first taken back, because two tree tests lost the
       sequences they build. It has since returned as the spare-way rule,
       which also spares the set's most recently used way, and N2 and rule 5
       now describe it. ``r12`` was measured on seven seeds under both rules
       (V1). ``tree_wb_model_outstanding`` builds its sequence in 4 of 4
       rounds on seed 145 and in 2 of 3 on seed 146, where round 0 now finds
       P off chip (3 of 3 before), and ``tree_progress_oldest_update`` passes
       on seeds 153 to 156 with its blocker walks held as before.
     - ``tree_wb_model_outstanding``, ``tree_progress_oldest_update``, ``r12``

Review of the spare-way replacement rule
----------------------------------------

The victim of a miss is now a free way, else a clean MAC line, else a dirty
MAC line, else a spare way (a usable way with a clean line that is not the
set's most recently used way), else the pseudo-LRU way. When that choice is
dirty and no eviction entry is free, any usable clean line goes instead. A
verify walk's insert takes a free way or a spare way and is dropped
otherwise, and an update walk's insert takes what a miss would get. A
reviewer who had only the requirements, the microarchitecture and the
specification worked cases through the change, without the RTL or the
testbench. We ran the listed tests and more seeds of ``r12`` with and
without the change, and the cold streams with it.

No rule of the specification needs a dirty line to leave the cache. Write
order, the walk and attempt bounds, the fail state, leaving protected mode
and reset all hold with dirty lines that stay, because the block never has
to write them back. A set whose usable ways all hold dirty lines, or that
has no usable way because its ways are pinned, held for fills or reserved,
behaves as before. A dirty victim still needs a free entry, a miss with no
usable way waits until one is released, and an insert that finds no way it
may take is dropped. The held entry of an update walk does not count as
free, so the last step sends the walk's lowest insert to a clean line where
there is one, and the held entry goes back to the pool at that insert's
first row as before. V1 to V6 are what we could show.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - ``r12`` (16 KiB cache, 64 MiB region) is listed on seed 23 alone,
       where the counter-hit p99 is 6 cycles with the spare-way rule and 7
       without it. On seeds 25 to 30 the spare-way rule gives 44, 48, 9, 7,
       18 and 12 cycles, and the rule before it 7, 7, 307, 26, 28 and 7. The
       figure depends on the seed far more than on the rule, and the limit
       of 6 is missed on most seeds with either rule. The hits themselves do
       not change (871 to 887 of 1,000 reads, against 870 to 891), and the
       spare-way rule makes about 20 fewer memory writes a run (of about
       2,250).
     - medium
     - Not caused by this change. ``r12`` now runs on seeds 23 and 25 to
       30, and the seeds that miss 6 cycles are listed as known failures
       with their figures.
     - ``r12`` seeds 23 and 25 to 30
   * - V2
     - A dirty line that is never touched again stays as long as its set has
       a spare way. Take a set without MAC lines holding dirty counter
       blocks D1 and D2 and clean ones A and B, with eviction entries free,
       and reads cycling over A, B and a third block X of the same set. X
       misses while B is the most recently used way, so A goes. A then takes
       B's way, B takes X's, and every read from then on misses, each with a
       verify walk. Plain pseudo-LRU writes one of the dirty lines back once
       and then hits on every read. In ``tree_wb_model_outstanding`` (seed
       145, 4 KiB cache) 26 to 36 of the 55 to 57 lines on chip are dirty at
       the end of a round, against 12 to 22 before.
     - medium
     - Not changed. The proposal (keep a dirty line for a spare way only
       while fewer than K of the eight eviction entries are free, from a
       registered flag) was built and measured for K from 2 to 8, on the
       build that took only spare ways at the last step (V3's proposal). It
       fixes this case, but every K lowered ``throughput_cold_pages`` from
       80.0% to between 78.7% and 79.0% on average and lost 1 to 3 points on some
       seeds of ``throughput_cold``, because the stream's first fills then
       push dirty lines out until the buffer is short. The case is listed in
       the README's known issues.
     - none (no test builds the cycling set)
   * - V3
     - The last step falls back to the lowest-index clean line even when it
       is the most recently used way, and an update walk's inserts go
       through it. Take P3's case at ``s = 26`` with a 16 KiB cache and the
       set taken from the low bits of the line address. The dirty counter
       blocks of pages 0 to 7 fill the eviction buffer under off-chip
       level-1 node 0. Level-1 node 0 and level-2 node 0 map to one set
       (level 1 has 2,048 nodes, a multiple of the 64 sets), whose four ways
       hold dirty lines. The first walk inserts the level-1 node and moves a
       dirty line into its held entry, so no entry is free. If its level-2
       insert comes next, that choice is dirty, and the last step gives it
       the only clean line, the level-1 node just inserted. The next sibling
       then reads and rebuilds the level-1 node again. Before the change the
       level-2 insert could only push out the dirty pseudo-LRU way and was
       dropped. A miss into that set while the buffer is full takes the
       level-1 node in the same way, where before it waited for an entry.
     - low
     - Not changed. Limiting the last step to spare ways was built and
       measured: ``throughput_cold`` fell from 79.7% to 78.6% on average over
       its eight seeds and ``throughput_cold_pages`` from 80.6% to 80.0% over
       its four, because the miss then waits for an entry at the head of its
       client's queue and holds up every request behind it. The rebuilt
       node costs one more walk when its sibling comes, which is cheaper.
     - cache testbench, "victim choice with the eviction buffer full"
   * - V4
     - The microarchitecture gives two verify-insert rules. The metadata
       cache section lets the insert take a spare way, and the tree engine's
       Inserts paragraph still allows only a free way or a clean pseudo-LRU
       way. In a set whose pseudo-LRU way is dirty and whose sibling way is
       clean and not the most recently used, the first inserts the node and
       the second drops it. The cache section lists the spare ways from the
       pseudo-LRU way's sibling, which leaves open whether a clean
       pseudo-LRU way is one. Its sentence on keeping a stricter rule for
       verify walks, because letting them evict pushed hot counter blocks
       out, gives N2's old reason against the rule that is now in place.
     - low
     - Fixed. The Inserts paragraph refers to the cache section, the spare
       ways are listed from the pseudo-LRU way itself, and the sentence on
       the stricter rule is gone.
     - documents only
   * - V5
     - The unit testbenches push dirty lines out with read traffic, which
       now leaves them on chip. The cache testbench fails five groups on
       each of its seeds 1 to 3 (a dirty node written back after its walk,
       an outstanding node, update walks highest first, an update insert
       moving a dirty victim out, stimulus coverage), and "memory consistent
       after drain" as well on seed 3. The tree engine testbench
       fails 25 of its 34 groups on each seed, with lookups answered without
       the error they expect and dirty lines left after its drain. Both
       passed on every seed before the change, so the rows that cite them
       (R5, R9, M3, M5, N1 and N2) lose that cover.
     - high
     - Fixed. The cache testbench pushes dirty lines out with four misses
       in flight to one set, and its model predicts every victim under the
       new rule. The tree engine testbench sweeps a set with eight fresh
       blocks at once under slow fills, and checks that such a sweep fills
       more than half of the eviction buffer. Both pass on every seed.
     - cache and tree engine testbenches, seeds 1 to 3
   * - V6
     - The microarchitecture says that without the rule the cold stream of
       ``throughput_cold`` stayed below 80% of the port, which reads as if
       it now reaches 80%. With the rule ``throughput_cold`` gives 81.4,
       79.5, 79.6, 79.1, 79.2, 80.0, 78.6 and just under 80.0% on seeds 101
       to 108 (74.8 to 78.3% before), so six seeds still miss, and
       ``throughput_cold_pages`` gives 80.4, 81.0, 79.8 and 81.1% on seeds
       111 to 114 (76.1 to 78.8% before). The README and the known-failures
       list still describe the rule as tried and not kept, with the figures
       from before it, and the known failure of ``r12`` names a p99 of 7
       cycles that seed 23 no longer gives.
     - low
     - Fixed in the documents. The microarchitecture no longer says the
       rule reaches 80%, and the README, its known issues and the
       known-failures list give the figures of the rule as built.
     - ``throughput_cold`` seeds 101 to 108, ``throughput_cold_pages``
       seeds 111 to 114
