Blida-MEE interface specification
=================================

Blida-MEE sits between a system cache and an LPDDR5X memory controller on one
128-bit AXI4 port. It encrypts and authenticates every 64-byte line of one
programmable DRAM region, the protected region. A line is encrypted with
AES-128 in counter mode under a split counter, a 48-bit major counter per
4 KiB page and a 7-bit minor counter per line. Each line carries a 64-bit
GMAC tag over its ciphertext. The counters are protected by an 8-ary
integrity tree whose root never leaves the chip. Everything outside the
region, and everything while protection is off, passes through unchanged.

This document says what is seen at the ports and registers. It is the
reference for the testbench and for the reference model. Where the RTL and
this document disagree, this document decides which one is fixed.

The scheme follows *Lightweight secure memory: security enhancement of
RISC-V embedded microprocessors* (Computer Engineering and Science, 2021,
sections 3 and 3.2 to 3.3) for the pad computed from key, address and
counter while the access is in flight and for the counter cache. Key
zeroization, the byte counters read low word first and the locked fault
record follow the NXP LS1046A security engine documents (*NXP LS1046A SEC
performance counters and fault registers*, section 3, and the security
engine overview).

Clock and reset
---------------

There is one clock, ``clk_i``, shared by both AXI ports, the APB port and the
key port. The default build runs at 360 MHz. There is one reset domain.

``rst_ni`` is asserted asynchronously and released synchronously inside the
block. A reset returns every control register to its reset value, clears the
keys, the round keys, the hash powers, the root, the metadata cache and all
request state, and puts the block in bypass mode. Nothing written to the
protected region before the reset can be read back afterwards, because the
root and the keys are gone.

While ``rst_ni`` is low, and in the first cycle after it rises, no port
accepts a transfer. Every READY output, ``pready_o`` and ``key_ack_o`` are
low, and every VALID output is low. Every other output except the data and
address buses (IDs, response codes, last flags, ``prdata_o``, ``pslverr_o``,
``irq_o``) is known from the first clock edge after ``rst_ni`` falls, whether
its VALID is asserted or not. Data and address buses are known while their
VALID is asserted. From the second cycle after release every port works
normally. An APB access set up before the second cycle after release is
answered as if set up in that cycle, with PREADY in the fourth cycle after
release.

The block forgets every transaction it had on its ports. The neighbours must
therefore be reset with it. ``rst_ni`` may be asserted while transfers are
in progress only together with the reset of the upstream master and the
reset of the memory controller's AXI port. Otherwise it may be asserted only
once both AXI ports have no transaction outstanding. The testbench follows
the first rule for every reset it applies in mid-traffic.

A reset in mid-traffic can cut off downstream writes after their AW or some
of their W beats have been transferred. These include the write-backs of
counter blocks, MAC lines and tree nodes, the node writes of update walks and
protected data writes. The memory controller, reset with the block, may drop
such a write, complete it, or write only the beats it had received, and it
must have done so before it accepts its first transaction after the reset.
The next protected session can therefore find, at any line of the region or
the metadata area, the contents from before a cut-off write, the contents of
that write, or a mix of the two by beats. None of these is a fault, and none
of them is ever used.

This is safe because the new session starts with every root entry zero and a
key pair never used before (see Keys). Under a zero entry a counter block or
node reads as never written, and so does everything below it. The block
therefore reads a counter block or node from memory only after it has
written the line in this session and put the line's entry into the parent,
and it checks the line against that entry. The entry is made under the new
MAC key, which no line written before the reset matches. A data line is
read, and its tag compared, only under a counter that this session wrote, and
the data is encrypted and tagged under the new keys. So nothing written
before the reset is decrypted or accepted, however the cut-off writes landed,
and every line written in the new session reads back as written. As an
example, take a level-1 node whose write is cut off and lands whole. The new
session finds the node's old version in memory, but the node's parent entry is
zero until a walk of the new session rebuilds the node and writes it again.

A cut-off write that landed after the new session had written the same line
would overwrite it, and the first walk or tag check that read the line would
report a fault. That is why the controller must finish or drop its writes
before it accepts new ones.

Ports
-----

Upstream AXI4 slave (``s_axi``), from the system cache:

=====================  =====  ======  ==================================
Signal                 Dir    Width   Notes
=====================  =====  ======  ==================================
s_axi_awvalid_i        in     1
s_axi_awready_o        out    1       registered
s_axi_awid_i           in     6
s_axi_awaddr_i         in     40
s_axi_awlen_i          in     8
s_axi_awsize_i         in     3
s_axi_awburst_i        in     2
s_axi_awlock_i         in     1       forwarded on pass-through only
s_axi_awcache_i        in     4       forwarded on pass-through only
s_axi_awprot_i         in     3       forwarded on pass-through only
s_axi_awqos_i          in     4       forwarded on pass-through only
s_axi_wvalid_i         in     1
s_axi_wready_o         out    1       registered
s_axi_wdata_i          in     128
s_axi_wstrb_i          in     16
s_axi_wlast_i          in     1
s_axi_bvalid_o         out    1
s_axi_bready_i         in     1
s_axi_bid_o            out    6
s_axi_bresp_o          out    2
s_axi_arvalid_i        in     1
s_axi_arready_o        out    1       registered
s_axi_arid_i           in     6
s_axi_araddr_i         in     40
s_axi_arlen_i          in     8
s_axi_arsize_i         in     3
s_axi_arburst_i        in     2
s_axi_arlock_i         in     1       forwarded on pass-through only
s_axi_arcache_i        in     4       forwarded on pass-through only
s_axi_arprot_i         in     3       forwarded on pass-through only
s_axi_arqos_i          in     4       forwarded on pass-through only
s_axi_rvalid_o         out    1
s_axi_rready_i         in     1
s_axi_rid_o            out    6
s_axi_rdata_o          out    128
s_axi_rresp_o          out    2
s_axi_rlast_o          out    1
=====================  =====  ======  ==================================

Downstream AXI4 master (``m_axi``), to the memory controller. It has the same
signals with the ``m_axi_`` prefix, the directions reversed and 8-bit IDs
(``m_axi_awid_o``, ``m_axi_bid_i``, ``m_axi_arid_o``, ``m_axi_rid_i``). Its
AW and W outputs are registered. Its AR outputs are driven from registers
through one two-input multiplexer whose select is a register, so no
combinational path reaches them from an input port.

APB4 register port:

===========  =====  =====  ==========================================
Signal       Dir    Width  Notes
===========  =====  =====  ==========================================
psel_i       in     1
penable_i    in     1
pwrite_i     in     1
paddr_i      in     12     byte address of a 32-bit register
pwdata_i     in     32
pstrb_i      in     4
pprot_i      in     3      ignored
prdata_o     out    32
pready_o     out    1      registered, every access takes one wait state
pslverr_o    out    1
===========  =====  =====  ==========================================

Key port, security monitor and interrupt:

===========  =====  =====  ==========================================
Signal       Dir    Width  Notes
===========  =====  =====  ==========================================
key_valid_i  in     1      held with both keys until key_ack_o
key_enc_i    in     128    encryption key, bits 127:120 are key byte 0
key_mac_i    in     128    MAC key, bits 127:120 are key byte 0
key_ack_o    out    1      one-cycle pulse that completes a load
fail_i       in     1      level, asynchronous, synchronized inside
irq_o        out    1      level, registered
===========  =====  =====  ==========================================

The build parameters are ``META_CACHE_KB`` (metadata cache size, 4 to 64,
default 16) and ``NUM_READ_TRACKERS`` (8 to 32, default 32). They change
capacity and performance, never behaviour at the ports.

Address decode
--------------

The region has a base ``B`` and a size ``S = 2^s`` with ``s`` from 26
(64 MiB) to 34 (16 GiB). ``B`` is aligned to ``S``. The metadata area starts
at ``META_BASE``, which is 4 KiB aligned. Its size ``M`` is the sum of the
MAC lines, the counter blocks and the tree levels given below, a little
under ``S / 7``, and it must not overlap the region or run past the top of
the 40-bit address space. An upstream access is classified by its
start address:

===========================  =================  ==========================
Address                      Protected mode     Bypass mode, fail state
===========================  =================  ==========================
inside the region            protected access   pass-through (bypass),
                                                SLVERR (fail state)
inside the metadata area     SLVERR, no memory  pass-through
                             access
elsewhere                    pass-through       pass-through
===========================  =================  ==========================

In the fail state the region is the one that REGION_BASE and REGION_SIZE
hold, also when the fail state was entered from bypass mode.

Because AXI bursts do not cross a 4 KiB boundary, and the region and the
metadata area are 4 KiB aligned, a burst lies wholly in one class.

A pass-through access goes downstream unchanged except for its ID, and its
response comes back unchanged. Any burst that AXI allows is passed through.

Burst rule for protected accesses
---------------------------------

A protected access is served when every byte that the burst addresses lies in
one 64-byte line. This covers INCR bursts of any size up to 16 bytes whose
bytes stay in the line, narrow ones included, WRAP bursts whose wrap boundary
(``(len + 1) * 2^size``) is at most 64 bytes, and FIXED bursts of one beat.

Every other protected access is answered with SLVERR and causes no memory
access. Examples are a FIXED burst of more than one beat, an INCR burst that
leaves its line, a WRAP burst of 128 bytes and an access with ``size`` above 4.
A refused read returns ``len + 1`` beats of zero data with SLVERR. A refused
write accepts all of its W beats and then returns one SLVERR response.

``AxLOCK`` is ignored for protected accesses, so an exclusive access to the
region is answered OKAY, which tells the master that the exclusive access
failed. ``AxCACHE``, ``AxPROT`` and ``AxQOS`` of protected accesses are not
forwarded.

A write is full when its strobes cover all 64 bytes of the line. Every other
protected write is partial. A partial write is merged into the line's old
plaintext, which the block reads, checks and decrypts first.

Memory formats
--------------

All byte strings below are in AXI byte-lane order. Byte ``k`` of a beat is
``DATA[8k+7:8k]``, and beat 0 of a line holds bytes 0 to 15 of the line. A
word of a metadata line is one beat read as a little-endian 128-bit number,
so bits 7:0 of word 0 are byte 0 of the line. The line address ``L`` is
address bits 39:6 (34 bits). AES and GCM are used as in FIPS-197 and NIST
SP 800-38D, with blocks written as byte strings.

Keys
  ``Kenc`` is ``key_enc_i`` and ``Kmac`` is ``key_mac_i``, each read as a
  16-byte string whose byte 0 is bits 127:120.

Pad seed
  For block ``b`` (0 to 3) of line ``L`` under counter (``major``, ``minor``),
  ``S_b = {L[33:0], major[47:0], minor[6:0], b[1:0], 37'b0}``, a 128-bit
  value whose bits 127:120 are byte 0 of the AES input.

Pad and ciphertext
  ``P_b = AES-128(Kenc, S_b)``. Ciphertext byte ``k`` of beat ``b`` is
  plaintext byte ``k`` XOR byte ``k`` of ``P_b``.

Data tag
  The first 8 bytes of the AES-GCM tag under ``Kmac`` with the 96-bit IV
  ``{L[33:0], major[47:0], minor[6:0], 7'b0}`` (bits 95:88 being IV byte 0),
  no plaintext, and the 64 ciphertext bytes of the line as additional
  authenticated data.

Node tag
  For a metadata line at line address ``N`` on tree level ``v`` (0 for a
  counter block, 1 to 7 for a tree node), let ``G`` be GHASH under
  ``H = AES-128(Kmac, 0)`` of the 64 bytes of the line followed by the GCM
  length block for 512 bits of additional data and no text. The node tag is
  the first 8 bytes of ``AES-128(Kmac, G XOR {N[33:0], v[3:0], 90'b0})``.

Tree entry
  A 64-bit little-endian word, the node tag with bit 63 (bit 7 of tag byte 7)
  set to 1. An all-zero entry means that the child has never been written.

Counter block
  64 bytes per page. Word 0 holds the major in bits 47:0 and minors 0 to 10
  in bits 124:48, minor ``j`` at bit ``48 + 7j``. Word 1 holds minors 11 to
  28, word 2 minors 29 to 46 and word 3 minors 47 to 63, minor ``j`` at bit
  ``7(j - first)`` of its word. Unused bits are zero. Line ``j`` of a page is
  address bits 11:6.

MAC line
  64 bytes holding the data tags of 8 consecutive lines. The tag of line
  ``L`` is at bytes ``8j`` to ``8j + 7`` with ``j = L[2:0]``.

Tree node
  64 bytes holding 8 tree entries. The entry of child ``k`` is at bytes
  ``8k`` to ``8k + 7``.

As an example, take ``L = 0x0_0400_0001``, major 0 and minor 1. Block 2 has
the seed ``{34'h0_0400_0001, 48'h0, 7'h01, 2'h2, 37'h0}``. The line's minor is
minor 1 of its page's counter block, at bits 61:55 of word 0, and its tag is
at bytes 8 to 15 of its MAC line.

Metadata address map
--------------------

Let ``o`` be the byte offset of an address in the region (address minus
``B``) and ``p = o >> 12`` its page. All addresses below are byte addresses.

================================  =============================================
Item                              Address
================================  =============================================
MAC line of offset ``o``          ``META_BASE + (o >> 9) * 64``, tag slot
                                  ``(o >> 6) & 7``
counter block of page ``p``       ``META_BASE + S/8 + p * 64``
first node of tree level ``k``    ``T_k = META_BASE + S/8 + S/64 + sum of the
                                  sizes of levels 1 to k-1``
node ``n`` of level ``k``         ``T_k + n * 64``
================================  =============================================

Level ``k`` (1 to ``D - 1``) holds ``S >> (12 + 3k)`` nodes of 64 bytes. Node
``n`` of level ``k`` is the parent of nodes ``8n`` to ``8n + 7`` of level
``k - 1``, level 0 being the counter blocks. The parent entry of node ``n``
is entry ``n & 7`` of node ``n >> 3``. The tree depth is
``D = ceil((s - 12) / 3)``. Level ``D`` is a single node, the root, which is
held in registers and never written to memory.

===  =====  =========  ================================  ============
s    S      D          nodes on levels 1 .. D-1          root entries
===  =====  =========  ================================  ============
26   64M    5          2048, 256, 32, 4                  4
27   128M   5          4096, 512, 64, 8                  8
28   256M   6          8192, 1024, 128, 16, 2            2
29   512M   6          16384, 2048, 256, 32, 4           4
30   1G     6          32768, 4096, 512, 64, 8           8
31   2G     7          65536, 8192, 1024, 128, 16, 2     2
32   4G     7          ... , 4                           4
33   8G     7          ... , 8                           8
34   16G    8          ... , 2                           2
===  =====  =========  ================================  ============

So ``M = S/8 + S/64 + (sum of the level sizes)``. For ``s = 26`` that is
9,586,944 bytes. ``M`` is below ``S * 37 / 256`` for every size, so software
that reserves ``S * 37 / 256`` bytes is always safe.

Unwritten lines and zero entries
--------------------------------

Protection starts from an empty region with no initialization sweep:

* A counter block or tree node whose parent entry is zero has never been
  written. It reads as all zero, whatever memory holds at its address. The
  block may or may not read that address.
* A line whose major and minor are both zero has never been written. A read
  of it returns zero data with OKAY. A partial write merges into zeros.
* A write always increments the minor before using it, so the first write of
  a line uses minor 1.
* Every root entry is zero when protection is enabled.

Tree nodes on chip
------------------

The metadata cache keeps tree nodes beside counter blocks and MAC lines, and
the tree is write-back like the rest of the metadata. A node on chip has been
verified or built by the block, so it is trusted, and its memory copy is not
read while it stays. A node on chip can be dirty, which means that it is newer
than its memory copy. Its parent keeps the entry of the memory copy until the
node leaves the cache, when its update walk puts the new entry into the parent
and the node is written back. The root counts as on chip and is never written
to memory.

The newest version of a node is its copy on chip if there is one, and
otherwise its memory copy. The tree keeps one invariant, from which everything
below follows. Whenever no walk is running, the eviction buffer is empty and
no metadata write is outstanding, the memory copy of every counter block and
node that has ever been written matches the entry that the newest version of
its parent holds for it (the root for the top level), and a clean copy on
chip equals its memory copy.

Verify walk
  A counter-block fill reads the counter block and the ancestors below the
  lowest ancestor on chip, and checks each of them against its parent's
  entry, the lowest ancestor on chip giving the first trusted entry. Nodes
  whose parent entry is zero are not read (see above). A node that the walk
  read and verified may be kept on chip, clean, by the insert rule of verify
  walks (rule 5 under Progress of walks). A dirty line is never evicted for
  it. So in a session whose cache has room, a second counter block under the
  same level-1 node reads only the counter block.

Update walk
  A dirty counter block or a dirty node that leaves the cache has its new
  tag written into its parent. If the parent is on chip, the entry is patched
  there and the parent becomes dirty, so no node is read or written. For a
  stream of writes the level-1 node is normally on chip, and a dirty counter
  block then costs one patch and no node write. Otherwise the walk reads and
  checks the ancestors up to the lowest one on chip, as a verify walk does,
  rebuilds each of them with the new entry of the level below, writes them
  to memory and patches the new entry of the highest of them into the lowest
  ancestor on chip, which becomes dirty, or into the root. The line that left
  the cache is written back after its walk. Rebuilt nodes are kept on chip,
  clean, once their writes have their responses and the patch is done, by
  the insert rules of update walks (rule 5 under Progress of walks). So in a
  stream of writes the level-1 node stays on chip after the first walk under
  it, and later counter blocks under it cost one patch each.

A tree node is read by at most one walk at a time, and never while a write of
that node is outstanding, so a walk always reads the newest version. Tampering
with the memory copy of a node is reported by the first walk that reads that
copy, a verify walk with fault type 5 and an update walk with fault type 6 and
the fail state. A memory copy is not read while the node has a copy on chip.
A replayed old version of a node whose newer copy is dirty, on chip or in the
eviction buffer, is overwritten by that copy's write-back and never used, if
the replay lands before the write-back. A replay under a clean copy on chip
is reported by the first walk that reads the node after the copy has been
dropped, unless a write-back overwrites it first. Tampering with a node that
no walk reads again is not reported.

Dropping a clean node is never visible in data or responses. It only changes
which node reads reach the downstream port. Dirty nodes that the cache drops
without a write-back (zeroization, the fail state, leaving protected mode)
follow the rule of dirty counter blocks, because the keys and the root that
they belong to are gone with them.

Progress of walks
~~~~~~~~~~~~~~~~~

The tree engine runs at most ``WALK_SLOTS`` walks at once (4 in every build).
A walk is requested either by a miss register of the metadata cache, which
needs a verify walk for a counter-block fill, or by an eviction entry, which
holds a dirty counter block or node that needs its update walk. Every build
has 8 miss registers and 8 eviction entries, so there are ``N = 16``
requesters. Before a walk starts it needs a free slot, and it must claim every
node that it will read or rebuild, which no other walk may hold. A line is
outstanding from the cycle it enters the eviction buffer until its write's B
(or its drop), and no walk starts while a line on its path is outstanding. A
request that cannot start waits outside the slots. The rules below keep that
wait finite whatever the traffic, and the bounds after them give its length.

The rules and the progress checker use these terms.

Waiting request
  A request waits from the first cycle in which the cache shows it to the tree
  engine as waiting for a walk (a miss register that has asked for a verify
  walk, or an eviction entry whose update walk has not started) until the
  cycle in which its walk starts. A request that the cache withdraws (a
  lookup that takes a dirty counter block back from the eviction buffer, the
  fail state, leaving protected mode) stops waiting in that cycle, and a
  later request of the same requester begins a new wait.

Age
  Waiting requests are ordered by the cycle in which they began to wait.
  Requests that began in the same cycle are ordered by requester, miss
  registers 0 to 7 first and then eviction entries 0 to 7. The oldest waiting
  request is called O below.

Launch attempt
  The tree engine takes one request at a time, probes its path for the lowest
  ancestor on chip, claims the nodes below that ancestor together with a free
  slot, and probes the path again. Each take is one launch attempt. It ends
  either with the walk starting in its slot or with the request handed back
  to the cache. Requests that are taken while the fail state aborts the walks
  are started without probes and are not launch attempts.

Walk started
  The cycle in which the tree engine accepts a request into a slot. For the
  bounds, a request's own start is not counted among the walks started while
  it waits.

The engine follows these rules.

#. Reservation. While O waits, the walk of any other request starts only if
   that request inherits O's age (rule 2), or if fewer than
   ``WALK_SLOTS - 1`` walks of requests that neither are O nor inherit its age
   have started since O became the oldest. After that, no such walk starts
   until O has started. The cache offers O whenever O is not handed back. We
   allow ``WALK_SLOTS - 1`` walks ahead so that the other slots keep working
   while O is being probed, which makes the reservation free in ordinary
   traffic. Once the allowance is used up, the running walks can only end,
   and each of them releases the slot and claims that O may need.

#. Inheritance. An update request whose line is an ancestor of O's line (a
   node on O's path) inherits O's age: rule 1 does not hold it back, and the
   cache offers it ahead of every other request. It keeps its own place in
   the age order, so it never becomes O by inheriting, and O's allowance of
   rule 1 does not start again for it. Without this rule, O waits for an
   outstanding ancestor's B, that B waits for the ancestor's update walk, and
   the walk waits for O. The rule holds up the tree, so the ancestor's own
   outstanding ancestors start as well.

#. Pin of the oldest. The first probe of O's launch attempt pins the lowest
   ancestor on chip that it finds, for verify and update walks alike. An
   update walk keeps the pin until its patch is answered, a verify walk
   until it ends, and an attempt that fails releases it before the request is
   handed back. No victim choice or insert takes a pinned way, so a miss that
   is not a walk cannot evict that ancestor between O's two probes. Other
   requests pin only at their second probe, and only for update walks.

#. Retry. A request that is handed back is offered again after the next
   retry event, which is a walk releasing its slot and claims, the eviction
   entry of a tree node being freed, or another request becoming O (because O
   started or was withdrawn). An event that falls inside the
   request's own launch attempt counts, so the request is then offered again
   at once. A second probe that disagrees with the first also hands the
   request back.

#. One dirty victim per update walk. A verify walk inserts a node only into a
   free way, or else into a way that holds a clean line, is not pinned and is
   not the set's most recently used one, and otherwise drops it. An
   update walk from level ``b`` inserts its rebuilt node of level ``b + 1``
   even if the way it takes holds a dirty line. The insert then waits in the
   tree engine until the write of the walk's own line has its B, and the
   dirty victim moves into that line's eviction entry. The walk's other
   inserts may push a dirty victim out only into an eviction entry that is
   free at that moment, and are dropped otherwise. So an insert never waits
   for an entry that another request holds, and the only entry a walk waits
   for is its own. A way is never taken while it is pinned or held for a
   miss register's fill, and an insert never waits for a way: one that finds
   no way it may take is dropped at once.

#. Write order. An eviction entry whose write is allowed (its walk has had
   its patch answered, or it holds a MAC line) never waits behind an entry
   still waiting for its walk, and an engine AW leaves only with its four W
   beats ready. The B that a waiting insert needs therefore depends on no
   other walk. The insert waits in the tree engine, not in the cache's
   decision stage or the cache's in-order tree port, so no other node
   operation queues behind it.

#. Fail state. In the first fail cycle every waiting state, age and
   reservation is cleared. Dropping an eviction entry, or withdrawing its
   write-back before its AW has left, ends an insert that waits on that
   entry, and the walk ends without it. A write whose AW has left sends its W
   beats and ends at its B, in the fail state too. No insert is issued once
   the fail state has begun.

Bounds
^^^^^^

Let ``S = WALK_SLOTS``, ``N = 16`` the requesters, ``E = 8`` the eviction
entries, ``D`` the tree depth and

::

   I = (D - 1) * (D + 2S - 2)

``I`` bounds the inherited walks while one request is the oldest. Each of them
is the update walk of one dirty version of an ancestor of O. A dirty version
either exists when O becomes the oldest (at most ``D - 1``) or is made by a
patch of a walk that was running then (at most ``S``) or started under the
allowance (at most ``S - 1``), and each such version leads to at most
``D - 1`` inherited walks, one per level above it, because an inherited walk
patches only a higher ancestor.

While request R waits, O is R itself or one of at most ``N - 1`` requests
that were older than R when it began, and each of them starts at most
``S - 1`` allowed and ``I`` inherited walks ahead of R, plus its own. The
walks started while R waits are therefore at most

::

   W = N * (S + I) - 1

A launch attempt that does not start a walk hands its request back, and a
request is taken again only after a retry event. The retry events while R
waits are at most ``S + W`` walk releases, ``E + W`` freed node entries and
``W + N`` changes of O (each one O starting, or one of the requests older
than R being withdrawn). Each event offers at most ``N`` requests again. The
launch attempts made while R waits, R's own included, are therefore at most

::

   A = (W + 1) + N * (3W + S + E + N + 1)

The size of the metadata cache does not enter, so the 4 KiB build has the
same bounds as the default build.

=====  =====  =====  =======  ==================================
``D``  ``I``  ``W``  ``A``    Region size
=====  =====  =====  =======  ==================================
5      44     767    38,048   64 MiB to 128 MiB
6      60     1,023  50,592   256 MiB to 1 GiB
7      78     1,311  64,704   2 GiB to 8 GiB
8      98     1,631  80,384   16 GiB
=====  =====  =====  =======  ==================================

A walk in its slot does a bounded amount of work. For a walk whose line is at
level ``b`` (0 for a counter block) and whose lowest ancestor on chip is at
level ``a`` (``D`` for the root), let ``n = a - b - 1`` be the nodes between
them, at most ``D - 1 - b``.

=================  ============  ===========  ===================  ==========================
Walk               Memory reads  Hashes       Memory writes        Node operations in the cache
=================  ============  ===========  ===================  ==========================
Verify             ``n + 1``     ``n + 1``    none                 up to ``n`` inserts, one unpin
Update             ``n``         ``2n + 1``   ``n`` node writes    one patch (none at the root),
                                              and the line's own   up to ``n`` inserts
                                              write-back
Verify, at most    ``D``         ``D``        none                 ``D - 1`` inserts, one unpin
Update, at most    ``D - 1``     ``2D - 1``   ``D - 1`` node       one patch, ``D - 1`` inserts
                                              writes and the
                                              write-back
=================  ============  ===========  ===================  ==========================

A walk issues its reads together, hashes each node once its four beats are
in, and issues each node write once that node is rebuilt, so its memory time
is at most one read round trip, one node-write round trip and, when its
lowest insert pushes out a dirty victim, the round trip of its own line's
write-back. An insert is four row writes. A testbench turns these counts into
cycles with its memory model's latency and the holds it applies.

Dirty counter blocks under one node. When the eight counter blocks under one
level-1 node that is off chip leave the cache dirty, the first update walk
reads and rewrites every node from level 1 up to the lowest ancestor on chip,
at most ``D - 1`` reads and ``D - 1`` writes, and inserts the level-1 node
(rule 5). The other seven walks wait for its claims, find the level-1 node on
chip and cost one patch each with no node read or write. The eight blocks
then cost at most ``(D - 1) / 8`` node reads and as many node writes each,
0.5 at ``D = 5`` and 0.875 at ``D = 8``. This holds while the level-1 node
stays on chip between the walks. It can leave early if its insert finds no way
it may take (rule 5), if it is evicted clean before the next walk probes it,
or if a later walk's patch makes it dirty and it is then evicted, in which
case its own update walk and the walks after it read and write the path again.

Modes
-----

========== ======================================= ===============================================
Mode       Entered by                              Behaviour
========== ======================================= ===============================================
Bypass     reset, or CTRL.BYPASS written to 1      every access is passed through; keys are zero
                                                   until loaded
Protected  CTRL.BYPASS written to 0 with a valid   region accesses are encrypted and authenticated;
           configuration and fresh keys            the region reads as zero at first
Fail       ``fail_i``, a fatal event, or a tamper  keys, round keys, hash powers and the root are
           event with CTRL.FAIL_ON_TAMPER set      zeroized; the cache is invalidated without
                                                   write-back; region accesses get SLVERR with zero
                                                   data; pass-through continues; only reset leaves
========== ======================================= ===============================================

Entering protected mode. Software writes CTRL.BYPASS to 0. The block checks
the configuration: ``s`` from 26 to 34, ``B`` aligned to ``S``, ``META_BASE``
4 KiB aligned, the metadata area not overlapping the region, and keys loaded
and derived (STATUS.KEYS_READY set) since the last zeroization. If a check
fails, the enable is refused. EVENTS.REFUSED and the matching REFUSE_REASON
bits are set, CTRL.BYPASS reads 1 again and nothing else changes. Otherwise
STATUS.CHANGING is set, no new AR or AW is accepted, and once every accepted
request has its response (a request has its response once its last R beat or
its B has been transferred) the derived addresses are computed, the root is
cleared, the mode becomes protected, STATUS.CHANGING clears, EVENTS.MODE_DONE
is set and requests are accepted again.

Leaving protected mode. Software writes CTRL.BYPASS to 1. No new AR or AW is
accepted until every accepted request has its response and every downstream
transaction the block issued itself has its response. The metadata cache, the
eviction buffer, the miss registers and the walk state are then invalidated
without write-back, the keys and everything derived from them are zeroized
(STATUS.KEYS_READY clears), and bypass traffic is accepted again. While this
drain lasts, STATUS.CHANGING reads 1 and STATUS.MODE still reads protected.
STATUS.MODE reads bypass, STATUS.CHANGING clears and EVENTS.MODE_DONE is set
together when the flush is done. Dirty metadata is dropped on purpose,
because the next protected session starts from an empty region under new
keys anyway.

Wiping. Whenever the keys are zeroized (leaving protected mode, and the fail
state), the request tracker's buffers, which hold plaintext, ciphertext and
pads, are overwritten with zeros once the requests in flight have their
responses. The stored tags of writes hold neither and are not wiped.
STATUS.WIPING reads 1 while the wipe runs (under 200 cycles from the latest of
the last upstream response, the last response to the block's own downstream
transactions and the end of a wipe that was already running), and STATUS.CHANGING does not clear before it has
finished. A reset does not wipe the buffers, and nothing in them can be read
through a port.

Fail state. If ``fail_i`` is first sampled high at the clock edge that ends
cycle ``t``, cycle ``t + 3`` is the first fail cycle. Every fault of type 4,
6 or 7, as well as a tamper fault (type 1 or 5, and type 2 from page
re-encryption) while CTRL.FAIL_ON_TAMPER is set, enters the fail state at
once. STATUS.MODE reads 2 from the first fail cycle, EVENTS.FAIL is set and
the keys are zeroized in that cycle. An AR or AW whose handshake completes in
the first fail cycle is classified in the mode before the fail and answered
like a request that was in flight at the fail. A mode change in progress ends
without MODE_DONE or REFUSED. No new AR or AW is accepted (and
STATUS.CHANGING reads 1) until the requests in flight have their responses
and the metadata state is invalidated, then traffic is accepted again, with
region accesses answered SLVERR. No write-back starts in the fail state. An
eviction write-back whose AW is still waiting in the memory port when the
fail state begins is withdrawn. A write whose AW has been sent downstream
completes, and so may a node write of an update walk that was already waiting
in the memory port, or a line write of page re-encryption that the memory
port took in or before the first fail cycle, which can be offered on
``m_axi`` in the cycle after it. At most 17 engine writes (eight eviction-buffer
entries, eight node writes of update walks and one line write of page
re-encryption) therefore have an AW or W transfer on
the downstream port after the first fail cycle, and none once STATUS.CHANGING
has cleared. From the first fail cycle no request in flight waits for a walk,
a metadata fetch, a counter increment or an engine write. A downstream read
or write counts as sent once its AR or AW is offered on ``m_axi``, because
AXI keeps an offered address until its handshake. A request whose own
downstream read or write is offered in or before the first fail cycle is
answered once that transaction has its response. From the next cycle on, no
AR or AW of a region request that was in flight at the fail is newly
offered, and every such request is answered without a memory access.
Pass-through requests go downstream as usual. So a write in flight gets its B at most 64 cycles after the latest of the first
fail cycle, the transfer of its last W beat, the response to its own
downstream read or write, and the B of the write before it with the same ID, counting only cycles in which BREADY is high. In the
fail state writes to CTRL and to the configuration registers answer PSLVERR,
EVENTS and IRQ_ENABLE stay writable, and key offers are never acknowledged.
If ``fail_i`` is still high after a reset, the fail state is entered again.

Keys. A load is offered by raising ``key_valid_i`` with both keys, which must
stay stable until ``key_ack_o``. A load is acknowledged only in bypass mode.
It replaces any keys loaded before. STATUS.KEYS_READY is set once both
engines have derived their round keys and hash powers, and EVENTS.KEY_LOADED
is set with it. A new load clears KEYS_READY at its acknowledge, and it is
set again once the new pair is derived. A key pair serves one protected
session only.

The key manager must supply, at every load including the first after reset,
an encryption key and a MAC key that have never been used before. The block
cannot check this. Because the root restarts at zero, a key pair used in two
sessions would give the same (key, address, major, minor) seed twice and
would let old ciphertext and tags pass their check.

A mode change waits for the drains above. An AR or AW whose handshake
completes up to two cycles after the cycle in which the CTRL write completes
(PREADY high) may still be accepted, and is served in the old mode. No later
AR or AW is accepted until the change completes. While STATUS.CHANGING is set,
a write to CTRL answers PSLVERR. Configuration registers can be written only
in bypass mode with no change running. CTRL.BYPASS reads 0 from the write
that starts an enable until the enable is refused or protection is left
again. A key offered while the block is protected is held by the key
manager and acknowledged once the block is back in bypass mode.

Registers
---------

All registers are 32 bits wide. Every access takes one wait state, and PRDATA
and PSLVERR are valid with PREADY. A write changes the register at the end of
the first access cycle, so the new value is in place in the cycle in which
PREADY is high. PSTRB applies byte by byte to writable registers. An access
to an unmapped offset or to an address with bits 1:0 not zero, a write to a
read-only register and a write to a configuration register outside bypass
mode answer PSLVERR and change nothing.

======  ==============  =====================  =================================================
Offset  Name            Access                 Fields
======  ==============  =====================  =================================================
0x000   ID              RO                     0x424D0100
0x004   CTRL            RW                     bit 0 BYPASS (reset 1), bit 1 FAIL_ON_TAMPER
                                               (reset 0)
0x008   STATUS          RO                     bits 1:0 MODE (0 bypass, 1 protected, 2 fail),
                                               bit 2 KEYS_READY, bit 3 CHANGING, bit 4 IDLE,
                                               bit 5 WIPING
0x00C   EVENTS          W1C                    bit 0 REFUSED, bit 1 FAULT, bit 2 FAIL,
                                               bit 3 MODE_DONE, bit 4 KEY_LOADED
0x010   IRQ_ENABLE      RW                     same bits as EVENTS (reset 0)
0x014   REFUSE_REASON   RO                     bit 0 size out of range, bit 1 region base
                                               misaligned, bit 2 metadata base misaligned or
                                               overlapping, bit 3 keys not ready
0x020   REGION_BASE_LO  RW in bypass           address bits 31:0 (reset 0)
0x024   REGION_BASE_HI  RW in bypass           bits 7:0 are address bits 39:32 (reset 0)
0x028   REGION_SIZE     RW in bypass           bits 5:0 are ``s`` (reset 26)
0x030   META_BASE_LO    RW in bypass           address bits 31:0 (reset 0)
0x034   META_BASE_HI    RW in bypass           bits 7:0 are address bits 39:32 (reset 0)
0x040   FAULT_ADDR_LO   RO                     fault address bits 31:0
0x044   FAULT_ADDR_HI   RO                     bits 7:0 are fault address bits 39:32
0x048   FAULT_INFO      RO                     bit 0 VALID, bits 4:1 TYPE, bit 5 WRITE,
                                               bits 11:6 ID, bits 15:12 LEVEL, bit 16 LOST
0x050   DECRYPTED_LO    RO                     decrypted-byte counter bits 31:0
0x054   DECRYPTED_HI    RO                     decrypted-byte counter bits 47:32
0x058   VALIDATED_LO    RO                     validated-byte counter bits 31:0
0x05C   VALIDATED_HI    RO                     validated-byte counter bits 47:32
======  ==============  =====================  =================================================

REFUSE_REASON is updated at every enable attempt. ``irq_o`` is the OR of
``EVENTS & IRQ_ENABLE``.

The fault record (FAULT_ADDR_LO, FAULT_ADDR_HI, FAULT_INFO) captures the
first fault and then stays locked. Later faults only set LOST. Once software
has read all three registers, in any order, while VALID is set, the record is
released. VALID and LOST clear, the other fields keep their values, and the
next fault is captured. A fault in the same cycle as the releasing read is
captured. When several faults arrive in one cycle, the one from the lowest
source (tracker, metadata cache, tree engine, sequencer, then ``fail_i``) is
captured and LOST is set. EVENTS.FAULT is set for every fault, captured or
lost. A ``fail_i`` fault has type 9 and zero address, ID and level. Type 8 is
reserved. The fault types are 1 data tag
mismatch, 2 downstream error on a data access, 3 downstream error on a
metadata read, 4 metadata lost (a downstream error on a metadata write-back, or a second
error on the MAC-line fill of a write whose counter has moved), 5 tree node
mismatch in a verify walk, 6 mismatch or read error in an update walk, 7 major
counter wrap, 9 ``fail_i``. LEVEL is the tree level of a tree fault and zero
otherwise. ID and WRITE belong to the upstream request, where there is one.
A fault raised for one data line (a tag mismatch, a data error, an error
on the line's MAC line during re-encryption, or the second MAC-line error of
a write) carries that line's address.
Other metadata and tree faults carry the address of the metadata line that
failed (the node that did not match its parent's entry, or the line whose read
or write erred), and a major wrap carries the page's address.

The byte counters are 48 bits wide. Reading the low word captures the high
word, and the high word register returns the captured value, so software
reads the low word first. DECRYPTED adds 64 for every line that was read from
memory, passed its tag check and was decrypted for an upstream read or a
partial-write merge. VALIDATED adds 64 for every data line whose tag was
compared, whether or not it matched, including the comparisons of page
re-encryption. A line never written (major and minor zero) is neither
decrypted nor compared (its data read may still be issued), so it adds to
neither counter. A data read that memory answers with an error is compared
but not decrypted, so it adds to VALIDATED only. Both count only in protected
mode outside the fail state, clear at reset and wrap at 2^48. Their six low
bits always read 0. Reading the high word without a low read returns the last
captured value.

STATUS.IDLE is set after 16 consecutive cycles in which no request is
outstanding and no unit outside control has a register or RAM enable active,
except that the first of them may hold a single-cycle flag load that follows
a unit's last counted activity (a unit's fault record, the tracker's
page-busy flag, the MAC share's unlock, the sequencer's flag for the end of
reset, a read's tag that reaches the MAC engine in the cycle after a fail
frees the read's tracker). Two tracker enables do not count in any of the 16
cycles: the load of its AR and AW ready flags in the cycle after control
opens or closes the upstream port (out of reset, and when STATUS.CHANGING
rises or falls), and its clock while an AR, AW or W beat waits on the
upstream port to be taken.
``irq_o`` follows EVENTS and IRQ_ENABLE one cycle later.

Ordering
--------

Requests meet on the same line, the same page, the same metadata line and
the same AXI ID. The outcome in each case is given below. Where nothing is
said, the order is free.

Same line, protected
  Requests to one line start in the order in which they were accepted. When
  an AR and an AW complete their handshakes in the same cycle, the write is
  ordered first.

  A read behind a pending write to its line returns the plaintext of that
  write (merged with the older contents for a partial write). The block may
  serve it from the write's buffer once the write holds its complete merged
  line, or let it wait for the write's downstream response and then read
  memory. The two differ only in timing. If the write's downstream response
  is an error, the read returns either the write's data or an error. If the
  write ends with an error before its downstream write (a failed MAC-line or
  counter-block fetch, or a failed merge), the read returns the line's older
  contents, so a read is served from a write's buffer only once that write's
  increment has been answered without error.

  A write behind a pending read or write to its line waits until the older
  request has its downstream response, and, for an older read, until that
  read also has its counter and its stored tag. The younger write does not
  touch the counter before that, so an older read always checks and decrypts
  with the counter and tag its data was written under.

  Reads to one line with no write between them proceed together.

Same page under re-encryption
  When a write finds its line's minor at 127, the page is blocked. Every
  request to the page that has not yet read or incremented the page's counter
  block is held, older ones included, and its downstream data read too. A
  held read whose data read had already been issued discards that data and
  reads the line again after the page is released. A write that overflows on
  a page that is already waiting joins the held requests. The block waits for
  the requests that had already read or incremented the counter block to
  complete, under the same rule as a younger write above (downstream response,
  counter and stored tag). It then re-encrypts every line of the page under
  (major + 1, minor 0), writes the new counter block into the metadata cache
  and releases the page. The block reaches memory later, when the cache
  evicts it, like any dirty counter block.
  Held requests then read the counter again, so the overflowing write uses
  minor 1. A line that fails its tag check or gets a read error during
  re-encryption is left unchanged in memory, ciphertext and tag, and the fault
  is recorded. Later reads of that line fail their check under the new
  counter and get SLVERR. One page is re-encrypted at a time, and a write that
  overflows on another page while one is being re-encrypted is held until the
  block is free. Held requests keep their trackers, so while a page is
  blocked, enough reads or writes to it can fill every tracker of their kind
  and stall requests to other pages until the release.

  A request counts as having used the counter block once a read has obtained
  its counter or a write has sent its increment, answered or not, unless the
  increment answers overflow. A partial write that has only
  read the old counter for its merge has not, so when its page is blocked it
  drops its merge and redoes it after the release, under the new major. If
  the counter block itself fails its verification when the re-encryption
  fetches it, the fault is recorded, the re-encryption is abandoned and the
  page is released. The held requests then look the counter up again, which
  starts a new fetch, as for any failed fetch (see Errors). If the new counter
  block cannot be written at the end (a metadata write answers an error), the
  block enters the fail state with fault type 4, because lines already
  rewritten under the new major must never be rewritten under it again.

Same metadata line
  A metadata line is written back only if it was changed since it was
  filled. At most one downstream write to a metadata line is outstanding. A
  read of a metadata line whose write is in flight, a fill or a walk's node
  read, is issued only after that write's response, so a read never gets
  stale memory. A tree node is read or rebuilt by one walk at a time.

Same AXI ID
  Read responses with one ID leave in request order, and so do write
  responses with one ID. Responses with different IDs leave in any order.
  Read bursts are never interleaved on ``s_axi``. Pass-through and protected
  requests with one ID keep this order between them.

Different lines, different pages
  The order is free.

Every accepted request gets exactly one response: ``len + 1`` beats ending
with RLAST for a read, one B for a write.

Downstream traffic
------------------

The block may read metadata that no request has asked for yet. It prefetches
MAC lines and the next page's counter block ahead of a sequential stream, and
may read a few of them past the end of the stream. It never writes a
metadata line that has not changed.

The memory controller must keep the AXI ordering rules for one ID and must
not interleave read data of different IDs (read interleaving depth one).

Downstream IDs are assigned as follows.

=======================  =============================  =======================
Traffic                  Downstream ID                  Form
=======================  =============================  =======================
upstream data and        ``{2'b00, upstream ID}``       protected: one whole
pass-through                                            line, INCR, len 3,
                                                        size 4, all strobes
metadata cache fills     ``{1'b1, 3'd0, miss index}``   whole line
and write-backs          ``{1'b1, 3'd0, entry index}``
tree engine              ``{1'b1, 3'd1, index}``        whole line
re-encryption            ``{1'b1, 3'd2, index}``        whole line
=======================  =============================  =======================

Engine IDs are unique while outstanding. Protected data accesses and engine
traffic carry AxLOCK 0, AxCACHE 0b0010 (normal, non-bufferable, so the
write response comes from the memory), AxPROT 0b000 and AxQOS 0. W beats
follow the downstream AW order. RREADY is high whenever a read is outstanding, except for single
cycles in which the MAC engine takes the multiplier for write or tree
hashing (at most one cycle in eight), and except that the beats of a
pass-through read follow the upstream RREADY. BREADY is high whenever a write
is outstanding.

Errors
------

====================================================  ====================================================
Case                                                  Response
====================================================  ====================================================
burst outside the burst rule                          SLVERR, no memory access
upstream access to the metadata area while protected  SLVERR, no memory access
downstream error on a data read or write              the same response code upstream, fault recorded
data tag mismatch                                     SLVERR with zero data, fault recorded, fail state if
                                                      FAIL_ON_TAMPER is set
tree node mismatch in a verify walk                   SLVERR for every request waiting on the walk, fault
                                                      recorded with the level, fail state if
                                                      FAIL_ON_TAMPER is set
mismatch or downstream read error in an update walk   fault recorded, fail state
downstream error on a metadata read                   SLVERR for the waiting requests, fault recorded
downstream error on a metadata or tree write-back     fault recorded, fail state
tag mismatch or read error during re-encryption       the line is left unchanged, fault recorded, fail
                                                      state if FAIL_ON_TAMPER is set
major counter would wrap                              fail state
``fail_i`` asserted                                   fail state
APB access to an unmapped or locked register          PSLVERR, no effect
====================================================  ====================================================

An error on a read returns SLVERR (or the downstream code) on every beat with
zero data. A partial write whose old line fails its check, or whose read of
the old line gets any error response, gets SLVERR and changes nothing. The
downstream code is passed upstream only for the request's own data read or
data write.

A failed metadata fetch or verify walk answers only the requests that were
already waiting on that fetch when it failed. The line is not kept as failed,
so a request that looks it up later, for example a write queued behind an
increment to the same counter block, starts a new fetch and gets whatever
that fetch gives. In both cases no counter is incremented for a request that
gets SLVERR.

A protected write reads its MAC line through the metadata cache before it
increments its counter, so an error on that fill answers the write with
SLVERR and leaves the counter unchanged. If the MAC line has left the cache
by the time the new tag is written, it is fetched again. An error on that
fetch is retried once. A second error records its type 3 fault like any
failed fetch, then a fault of type 4 with the write's line address, ID and
WRITE set, and enters the fail state, because the counter has moved and the
line's old contents can no longer be checked. The type 4 fault is captured
only if the record is free by then, and otherwise sets LOST.

After a protected write whose downstream write response is an error, a read
of that line returns either that write's data or an error, until the line is
written again with a full write.

In the fail state every request in flight gets exactly one response, once
its downstream transactions have completed, and every beat of a read carries
the same response. A protected read in flight keeps its own response (its
data with OKAY when its check passes) if its first R beat is offered by the
cycle after the first fail cycle. It gets SLVERR with zero data if three or
more R beats are transferred from the first fail cycle on before its first
beat is offered. A read between the two gets SLVERR if RREADY was high in the
cycle before the first fail cycle and in the first fail cycle, and either
response otherwise, because the answer is fixed where its burst enters the
R pipeline. Every other protected access in flight gets SLVERR (with zero
data for a read), except a write whose B is offered by the cycle after the
first fail cycle, which keeps its response. A pass-through access in flight
gets the memory's response, also a region access accepted in bypass mode
before a fail. Every later region access gets SLVERR with zero data without a
memory access.

Performance
-----------

The figures below are targets of the default build, measured against a
memory model with a 110-cycle average read latency.

A counter hit is a read whose counter block and MAC line are both in the
metadata cache when the read is accepted. Its added latency is the time from
the upstream AR handshake to the upstream RLAST, minus the time from the
first cycle in which the downstream AR is offered to the downstream RLAST.
At the 99th percentile over 10,000 random reads it is at most 6 cycles.

Sequential reads reach at least 80% of the upstream port's peak of one beat
per cycle. The figure is taken on full-line reads in address order over at
least 8,192 lines, several IDs in flight, starting with none of the stream's
counter blocks, MAC lines or tree nodes on chip. The stream then fetches one
MAC line per 8 lines and one counter block per page as it runs, so the
downstream port carries ``1 + 1/8 + 1/64`` line reads for each line returned,
which sets a ceiling near 87.7%. The share is the stream's data beats over
the cycles from its first AR handshake to its last RLAST.

After 16 idle cycles no register outside the control unit is enabled, and at
25% random load the AES stage enables are active at most 35% of cycles. The
random load is full-line reads and writes in equal mix at random addresses,
offered at 25% of the upstream peak over a footprint whose metadata the
default cache holds.
