# Blida-MEE

Blida-MEE is an inline memory encryption and integrity engine for one 128-bit
AXI4 memory port. It sits between a system cache and an LPDDR5X memory
controller and protects a programmable DRAM region against a physical
attacker who reads, modifies, splices or replays memory. Each 64-byte line is
encrypted with AES-128 in counter mode under a split counter (a 48-bit major
per 4 KiB page, a 7-bit minor per line) and carries a 64-bit GMAC tag. The
design is hand-written SystemVerilog for one 360 MHz clock on ASAP7.

This is not yet release 1.0. Every feature of the specification is built, and
the latency, idle and AES-duty targets are met. Sequential reads reach the 80%
target when they start from a cache full of other pages' clean metadata, but
from one full of other pages' dirty metadata only on five of twelve seeds.
Under port budgets that add up across every unit border, all twelve units meet
2,777 ps (360 MHz) at both corners in their layouts. The whole-tracker
ordering proof is bounded, not unbounded. The known-issues list at the end
gives each miss with its figure.

```
            APB4      key port   fail_i        irq_o
              |          |          |            ^
          +---v----------v----------v------------+--+
          |                 bm_ctrl                  |
          +---+--------------------------------------+
              |
 AXI4   +-----v--------+             +-------------+    +-------------+
 slave  |              |<----------->| bm_ctr_mgr  |<-->|             |
 ------>| bm_req_      |             +-------------+    | bm_meta_    |
 128 b  | tracker      |<------------| bm_pad_     |    | cache       |
 <------| 32 R / 16 W  |             | engine      |    |             |
        |              |<----------->+-------------+    |             |
        |              |             | bm_mac_     |<-->|             |
        +---+----^--^--+             | engine      |    +--+---^--^---+
            |    |  |                +--^------^---+       |   |  |
            |    |  |  +----------------+-+    |      +----v---+--+--+
            |    |  +->| bm_reenc_seq     |    +------| bm_tree_     |
            |    |     +--------^---------+           | engine, root |
            |    |              |                     +------^-------+
        +---v----+--------------+----------------------------+----+
        |                       bm_mem_port                          |
        +--------------------------------+-----------------------------+
                                         v  AXI4 master to memory
```

## Features

- AXI4 slave upstream (128-bit data, 40-bit address, 6-bit ID) and AXI4
  master downstream (8-bit ID), APB4 registers, a key port with valid/ack,
  a fail input and one interrupt.
- 32 read and 16 write trackers, same-line ordering, AXI ID ordering, partial
  writes merged in the write tracker's own buffers.
- Pipelined AES-128 pad engine, one block a cycle, pads only for the beats a
  read returns.
- MAC engine with a two-stage GF(2^128) multiplier fed straight from the
  downstream read data, so the tag compare finishes one cycle after the last
  beat, and three iterative AES cores for the tag masks.
- Metadata cache for counter blocks, MAC lines and tree nodes (4 to 64 KiB,
  4-way, 8 miss registers, 8-line eviction buffer), write-back for all
  three, with its data and tags in SRAM macros.
- Integrity tree over the counter blocks, 8-ary, 5 to 8 levels for regions of
  64 MiB to 16 GiB, with the root on chip. Nodes on chip are trusted and may
  be dirty. A counter-block fill reads only the levels below the lowest node
  on chip, and a dirty counter block or node that leaves the cache updates
  its ancestors only up to the lowest one on chip, which it patches. Four
  walks, verify and update alike, run side by side and exclude each other
  through claims. Requests that wait for a walk are kept in age order, and
  the oldest one holds a reservation, so every wait is bounded by the
  specification's walk and attempt counts whatever the traffic. A zero entry
  stands for a block that was never written, so protection starts without an
  initialization sweep.
- Page re-encryption on minor overflow, in the background with four line
  slots of its own, holding only the requests to that page.
- Bypass, protected and fail modes, key zeroization with a wipe of the
  request buffers, a locked fault record and 48-bit decrypted-byte and
  validated-byte counters. The register header is `include/bm_regs.h`.
- A clock gate per unit outside control.

The specification is [doc/interface.rst](doc/interface.rst). The
microarchitecture is explained in [doc/architecture.rst](doc/architecture.rst)
and the review findings are in [doc/design_review.rst](doc/design_review.rst).

## Using it

```
make lint test elab coverage formal mutants   # what CI runs
make model               # protocol models (rumur), outside CI
make synth-units         # synthesis of the pad and MAC engines
make synth               # synthesis of the default build, per-unit table
make synth META_CACHE_KB=64   # the same with the largest metadata cache
make pnr PNR_JOBS=4      # layout of every unit, outside CI (make pnr-<unit> for one)
make gate                # synthesized default build in the simulator, outside CI
make mutant-proof ID=M018 PARAMS=CACHE_KB=4   # equivalence proof of one mutant row, outside CI
```

`make test` is the test command. It runs every unit testbench in the
simulator on fixed seeds and in Verilator, then the top-level tests of
`dv/top/tests.txt` in the simulator and those of `dv/top/verilator_tests.txt`
in Verilator, in parallel, and ends with a line "N passed, M failed". Runs
listed in `dv/known_failures.txt` are reported as known and do not fail it.
Every Verilator run writes coverage data, which `make coverage` merges and
checks. CI runs `.ci/run`, which installs the Debian packages it needs and
then calls the make line above. The tools behind each step and their
versions are listed in [tools/README.rst](tools/README.rst).

## Measured results

Figures of the default build (16 KiB metadata cache, 32 read trackers),
measured against the testbench's memory model, whose read latency is uniform
from 80 to 140 cycles (110 on average).

| Target | Required | Measured | Make target (test) |
| --- | --- | --- | --- |
| added read latency with a counter hit, p99 over 10,000 random reads | at most 6 cycles | 6 cycles | `make test` (`latency`) |
| sequential reads, share of the upstream peak from the first AR to the last RLAST, with the stream's MAC lines and counter blocks fetched as it runs | at least 80% | 82.3% from a cache full of other pages' clean metadata (three seeds); 78.6% to 81.4% from one full of other pages' dirty metadata (eight seeds, two at 80% or more) and 79.8% to 81.1% in the customer's case of the same start (four seeds, three at 80% or more), missed | `make test` (`throughput_cold_spread`, `throughput_cold`, `throughput_cold_pages`) |
| enables outside control after 16 idle cycles | none | none of the 25 watched enables (the clock gates of the nine units outside control and every RAM enable), after protected traffic, after a re-encryption and in bypass | `make test` (`idle`) |
| AES stage-enable duty at 25% random load | at most 35% | 24.7% | `make test` (`aes_duty`) |
| 360 MHz at the ASAP7 slow corner | no negative slack | met at 2,777 ps by all twelve units laid out alone, at the slow and the fast corner, setup and hold (see Layout) | `make pnr` |

The cold stream reads 8,192 lines (512 KiB, four times what a cache full of
MAC lines covers) in address order with eight IDs, and the memory returns
ready reads of different IDs in any order. Before it starts, its lines are
written and then pushed out of the cache by other traffic. In
`throughput_cold_spread` that traffic writes two other quarters of the
region and reads one of them, which leaves the cache full of clean metadata.
In `throughput_cold` it is 768 reads and writes to 384 other pages, which
leave 150 to 170 of the 256 ways dirty. The cache keeps a dirty line where a
clean one can go, so the stream pushes out only the dirty lines of sets in
which it finds no clean line, and their update walks compete with it.
`throughput_cold_pages` is the same start over pages 2,048 to 2,175 of a
region at 0x4000_0000, with the memory answering writes in 20 to 60 cycles
during the stream. The tests count the downstream reads by kind and check
that one MAC line per 8 lines and one counter block per page were fetched.

Reported figures without a target:

| Figure | Measured | Make target (test) |
| --- | --- | --- |
| sequential reads right after writing them (warm, metadata partly on chip) | 90.0% of the port | `make test` (`throughput`) |
| full-line writes in address order over 2 MiB, share of the upstream write peak | 28.0% | `make test` (`tree_write_stream`) |
| node writes per dirty counter block written back, same stream (D - 1 = 4) | 0.31 (110 node writes for 354 write-backs) | `make test` (`tree_write_stream`) |
| uniform random full-line reads and writes over a 64 MiB region | 3.3% of the port | `make test` (`random_region`) |
| node reads and node writes per block when eight dirty counter blocks under one off-chip level-1 node leave the cache | 0.5 each at depth 5, 0.875 each at depth 8 | `make test` (`tree_progress_siblings`) |
| added latency of reads that fetch metadata, mixed traffic | p50 6, p99 172 cycles on seed 23 (counter-hit reads of the same run: p99 6, and 7 to 48 on seeds 25 to 30, see Known issues) | `make test` (`r12`) |

Synthesis at 2,777 ps with the ASAP7 RVT slow-corner libraries (worst setup
slack is the synthesis estimate, before placement):

| Build | Cells | Registers | Worst setup slack | Make target |
| --- | --- | --- | --- | --- |
| whole default build (16 KiB cache) | 335,872 | 58,308 | +50 ps | `make synth` |

Synthesis spends spare time on area, so the slack it reports at the stated
clock says little about the margin of the logic, and the layout at the clock
is the sign-off. The latest path of the default build runs from the downstream
RID input into the MAC engine's multiplier. Per unit in the default build
(cells and registers, from `make synth`):

| Unit | Cells | Registers | Macros |
| --- | --- | --- | --- |
| request tracker | 86,252 | 15,702 | 18 fakeregfile_64x64 |
| MAC engine | 65,346 | 8,395 | |
| tree engine | 46,898 | 9,799 | 4 fakeregfile_64x64 |
| metadata cache | 49,240 | 12,452 | 4 fakeram_256x128, 2 fakeregfile_64x64 |
| pad engine | 35,458 | 2,932 | |
| sequencer | 15,796 | 3,425 | |
| counter manager | 11,957 | 2,300 | |
| memory port | 10,385 | 2,227 | |
| control | 3,497 | 1,046 | |
| MAC and pad shares, glue | 109 | 30 | |
| top level | 10,934 | 0 | |

The top level holds only wiring and a small glue unit (`bm_top_glue`: the
reset synchronizer, the busy and idle inputs of control and the MAC
read-beat select). The cells that `make synth` lists under the top level are
unit logic that synthesis optimizes across module borders. Two-port arrays
are built from fakeregfile_64x64 only, because the fakeregfile_128x64
macro's M4 power straps end so close to its pin edge that the router could
not reach 78 of its pins without spacing violations.

## Verification

Line and branch coverage of `rtl/` over the Verilator runs of `make test`
(every unit testbench and the top-level tests in
`dv/top/verilator_tests.txt`, the latter from random register and RAM
contents), from `make coverage`: 99.4% of lines (4,270 of 4,295) and 98.8%
of branches (1,753 of 1,774) over 62 Verilator runs. The files below 90% are
`bm_meta_cache.sv` and `bm_trk_intake.sv` (83.3% and 88.9% of branches).
The exclusions and their reasons are in `dv/coverage/exclusions.txt`, and
the cover points of the test plan are in `dv/coverage/` (62 of 62 hit). Of
the checkers' cover properties, 124 of 130 instances are hit (see Known
issues for the others).

`make formal` runs SymbiYosys on small builds (`formal/README.rst`): the
tracker intake's allocation and same-line dependencies (unbounded) and its
per-ID order (bounded at 14 cycles), the whole request tracker with 4 read
trackers, 2 write trackers in use and 2 IDs (response count, per-ID order
and same-line order, bounded at 10 cycles), the same checks on a build with
2 read trackers and sides that answer in the next cycle (bounded at 16
cycles), the response time of a read and a pass-through write on that build
(bounded at 21 cycles), a cover trace on that build in which a read waits
behind a write to its line and is answered (step 47), the metadata cache's
miss registers (one fetch and one fill per miss, unbounded) and, with the
replay store behind them, one replay per merged request (unbounded). Every
property is also a concurrent assertion in a bound checker that the
simulator runs. The response time of a protected write is checked only in
simulation. `make formal` passes every task it runs, in 7 minutes with two
tasks at a time on a loaded machine.

The tree engine carries a progress checker in every top-level test. For
each waiting walk request it counts the walks started and the launch
attempts made after the request began to wait, and fires past the bounds of
the specification.

The mutant table (`dv/mutants/mutants.tsv`) holds 30 deliberate test bugs,
each applied to a copy of the RTL and run against its named test by
`make mutants`: 28 killed and 2 waived (M018 and M023, each with its
reason). `make mutant-proof ID=M018 PARAMS=CACHE_KB=4` proves M018
equivalent on the final cache code.

`make model` (outside CI) passes: the request run in 40 s, the tree run in
128 s, the replay run in 70 s, the age run in 9 s and the pipeline model in
66 s, each on two threads on a shared machine. Every run also checks that
each waiting walk request can still start and each eviction entry can still
leave. `make model-counterexamples` passes: every switch in its list, turned
off, gives its counterexample, and without age inheritance the liveness
property finds the hang.

## Layout

`make pnr` lays out each unit of the default build alone, from one flow
configuration (`syn/config.mk`) and one constraint file (`syn/bm.sdc`), on
ASAP7 at 2,777 ps (360 MHz rounded down) with the slow (WC) and fast (BC)
corners. Each unit is synthesized flat, placed and routed by the stock
OpenROAD flow, checked by `syn/pnr_check.py` and compared with its RTL by the
equivalence checker.

`syn/pnr_corners.tcl` adds its figures to the flow's final report, and
`syn/pnr_check.py` fails a unit on any line of it that is missing or that it
cannot read. Besides negative slack, unrouted nets, router DRC violations and
the slew and load violations of the final report, it fails a unit where

- a clock is not at 2,777 ps, or `clk_i` is ideal or comes from another pin,
- a port lacks a minimum or a maximum delay, an endpoint or a register clock
  is untimed, or the logic holds a combinational loop,
- no setup or hold path runs through the reset port (`rst_ni`, or `rst_no` in
  the glue), which the constraints time only on a placed design,
- the standard cells of a corner are timed at more than one operating point,
  or WC is not at a lower voltage than BC.

The macros have a single Liberty view, which both corners read. `make pnr` also
fails unless the units it laid out are exactly those that `rtl/bm_top.sv`
instantiates.

The port budgets of two neighbouring units add up. Every net between two
units has a handoff time in `syn/bm.sdc`, counted from the clock edge at the
units' `clk_i` pins. The driving unit must present the data by that time and
the receiving unit may take it 150 ps later, which covers the wire between
them. For a handoff time T the driver gets an output delay of 2,777 - T and
the receiver an input delay of T + 150, so the two sides of every border add
up to the period plus the wire. A unit that passes a net straight through
sits between the handoff times of its input and output nets. Each layout
times its ports from its own propagated clock tree, so the insertion delays
in the table are already in the slacks. For hold, every output must hold
until 80 ps after the edge and every input may assume it does. The block's
own inputs are taken at 600 ps and its outputs are due at the default of
1,450 ps. Every unit's `rst_ni` comes from the output register of the reset
synchronizer in the glue, which must present it by 600 ps, and the units may
assume it at 850 ps, with 250 ps for a route across the die. Most nets take
the default handoff time of 1,450 ps. The others were set from the logic
depth on both sides of each border and along chains of units that pass a
signal straight through, and those of the walk offers between the metadata
cache and the tree engine from the slacks of both units' layouts.
`syn/budget_check.py`, which `make pnr-<unit>` runs
first, fails where the two ends of a net carry different times. The wire
allowances and the arrival of the clock at the same time at every unit's
`clk_i` are assumptions, because the top level is never laid out.

The request tracker is laid out and proved at 8 read trackers, which the
requirements allow for a block past 40,000 cells, because the equivalence
checker gave no answer on the flat netlist of the 32-tracker build. Every
other unit is at its default size. The layouts of the request tracker, the
tree engine and the metadata cache hold the skew of their clock tree to 60 ps
(see `tools/README.rst`). Without that bound the tree builder placed their
registers up to 150 ps later than a balanced tree, and every input then
carried that much more hold padding.

After detailed routing the flow repairs timing once more on extracted wires,
aiming at 15 ps of setup slack and 20 ps of hold slack (`syn/config.mk`), and
checks the repaired routes for design rules again. The repairs before it work
on estimated wires, which read the metadata cache's late-input paths up to
35 ps better than the extraction: the cache passed them and still missed
setup by 17 ps, so `make pnr` failed. The two tree-engine readies that the
cache takes late (the update and the verify offer's) now select the next
state last in front of each register they reach (see
`doc/architecture.rst`). At the final code the cache left routing 9.9 ps
short and the repair brought it to +17 ps. The repair rounds of the MAC
share gained too little and were undone, so it stays at +9 ps, under the
15 ps aim but positive; every other unit left routing at or above its
figure below, and the repair changed nothing there.

The rows come from one plain `make synth` and `make pnr` (one unit at a time,
2 threads) on a clean checkout of the final code.

| Unit | Cells | Area (um2) | Utilisation | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | WC tree (ps) | BC tree (ps) | Router DRC | Routed nets | Equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| control | 5,647 | 807 | 48.3% | +195 | +27 | +386 | +29 | 72 to 93 | 45 to 59 | 0 | 6,285 of 6,285 | proved |
| counter manager | 15,222 | 1,959 | 43.7% | +57 | +43 | +267 | +38 | 159 to 179 | 86 to 97 | 0 | 15,527 of 15,527 | proved |
| memory port | 12,818 | 1,695 | 46.6% | +62 | +33 | +181 | +32 | 155 to 175 | 84 to 96 | 0 | 13,915 of 13,915 | proved |
| sequencer | 30,446 | 3,667 | 53.3% | +137 | +45 | +368 | +36 | 174 to 196 | 94 to 109 | 0 | 31,170 of 31,170 | proved |
| pad share | 429 | 36 | 11.3% | +38 | +76 | +97 | +37 | 0 | 0 | 0 | 634 of 634 | proved |
| MAC share | 2,353 | 213 | 8.8% | +9 | +55 | +57 | +29 | 63 to 73 | 33 to 39 | 0 | 3,470 of 3,470 | proved |
| glue | 63 | 5 | 9.4% | +31 | +56 | +93 | +21 | 17 to 20 | 9 to 10 | 0 | 84 of 84 | proved |
| pad engine | 37,206 | 4,919 | 42.3% | +335 | +71 | +423 | +33 | 190 to 213 | 104 to 118 | 0 | 37,439 of 37,439 | proved |
| MAC engine | 75,377 | 10,293 | 44.0% | +87 | +50 | +421 | +25 | 230 to 264 | 122 to 151 | 0 | 76,054 of 76,054 | proved |
| metadata cache | 66,209 | 14,998 | 44.1% | +17 | +67 | +118 | +34 | 252 to 285 | 140 to 162 | 0 | 67,882 of 67,882 | proved |
| tree engine | 63,383 | 9,273 | 46.4% | +24 | +61 | +176 | +32 | 226 to 280 | 129 to 160 | 0 | 65,377 of 65,377 | proved |
| request tracker (8 read trackers) | 118,436 | 17,538 | 47.0% | +61 | +61 | +186 | +21 | 283 to 332 | 159 to 191 | 0 | 120,430 of 120,430 | proved |

Areas include the macros. The shares and the glue are pin-bound, so their
die is sized for the pins and their utilisation is low. The pad share holds a
single register and has no clock tree.

`make gate` synthesizes the default build and runs the `smoke` test on the
netlist with the kit's cell models, from an unknown start. It passes if the
test passes, every output but the address and data buses (write strobes
included) is known on every clock after reset whatever its valid says, and
those buses are known while their valid is asserted. At the final code the
test passed on the netlist and every checked output was known on all 1,744
clocks after reset.

## Known issues

- Every unit input may change 80 ps after the clock edge (the hold handoff),
  while the units' clock trees are 17 to 332 ps deep at the slow corner, so
  the hold repair pads nearly every input of the deep units (about 20,000
  hold buffers in the request tracker). A hold handoff that counted the
  driving unit's own shortest clock tree would remove most of them, but it
  changes every unit's budget and was not tried. The repair also pads some
  paths twice: in the metadata cache one client payload bit carried 14 hold
  buffers (430 ps) where about 250 ps meets hold, and kept 267 ps of hold
  slack. On the late inputs this padding costs setup time.
- The metadata cache meets setup only through the timing repair after
  detailed routing: at the final code it leaves routing 9.9 ps short at WC
  and ends at +17 ps. The late-select of the tree engine's readies keeps its
  selecting nets with keep attributes, without which synthesis merged the
  readies back into the state logic.
- The sequential-read target is missed on most seeds from a cache full of
  other pages' dirty metadata: `throughput_cold` reaches 78.6% to 81.4% on
  its eight seeds (101 to 108: 81.4, 79.5, 79.6, 79.1, 79.2, 80.0, 78.6,
  79.97) and `throughput_cold_pages` 79.8% to 81.1% on its four (111 to 114:
  80.4, 81.0, 79.8, 81.1), against 80%. The cache now keeps dirty lines
  where a clean line other than the set's most recently used one can go,
  prefers a clean MAC line, and takes any clean line when no eviction entry
  is free, which raised these from 74.8% to 78.8%. The rest of the loss lies
  in the stream's first 5,000 or so cycles. Its first pass puts a MAC line
  into each of the 64 sets, and most sets hold only other pages' dirty
  counter blocks and nodes, so about 50 dirty counter blocks and 10 dirty
  MAC lines leave. Their update walks keep the four walk slots busy, each
  for about 330 cycles, the eviction buffer stays full, and a MAC-line miss
  with no free entry waits at the head of its client's queue and holds up
  the MAC lookups behind it. After that the stream runs at about 83%, where
  the 32 read trackers, each held for about 154 cycles, set the limit. Tried
  and dropped, each moving single seeds by 1 to 3 points either way without
  raising the average: three of the four walk slots for update walks (it
  also hung `tree_progress_oldest_verify`), a threshold of free eviction
  entries for keeping dirty lines, evicting dirty nodes first, keeping
  rebuilt nodes out of the LRU order, leaving the last free entry to demand
  misses, and taking only spare ways when no entry is free. Evicting dirty
  counter blocks before dirty nodes raised three seeds by 0.5 to 1.6 points,
  but it kept the stream's own nodes on chip through the test's preparation,
  so the start was not cold and those figures do not count. Letting a miss
  take its miss register before an entry is free, and copying its victim out
  later, would remove the queue stall but needs the victim's line, class and
  level kept per miss register, and was not built.
- A dirty line that is never used again stays in its set as long as the set
  has a spare way. Reads that cycle over three clean counter blocks of one
  set without a MAC line, beside two such dirty lines, then miss on every
  read, each with a verify walk, where plain pseudo-LRU would write one dirty
  line back once. No test builds this case (review row V2).
- No test checks the loads that STATUS.IDLE does not count (specification,
  Registers) cycle by cycle. The top-level tests read IDLE only after idle
  spells, through a leave of protected mode and with a B held (`idle`,
  `idle_wipe`, `idle_b_held`).
- For a fail from `fail_i` the scoreboard holds reads and writes in flight
  to the specification's rule, writes by the first offer of their B. For a
  fail raised inside the block (a tag mismatch or a fatal fault) it takes
  the first fail cycle from the interrupt, two cycles late, so reads first
  offered in those cycles may get either response, and a protected write in
  flight may get SLVERR whenever its B is offered, but must get it only when
  answered more than two cycles after the interrupt. Most fail tests allow
  SLVERR on every region request, and reads in flight still take that
  allowance, so only `fail_r_window` checks reads that must keep OKAY. Only
  `fail_b_window` reaches writes that keep their B, each offered before the
  first fail cycle and held there by BREADY low. The block never first
  offers a B in the first fail cycle or the one after it in any run, so that
  part of the write rule is never exercised. With RREADY high the block
  never first offers a read two cycles after the first fail cycle, so no run
  tells that cycle apart from the one before.
- `fail_walk_wait` brings a walk request waiting through a quiet fail drain
  about on one round in 32 (seed 304 of its three seeds), and `random_hot`,
  written for the same case without a fail, never reached it.
- The sequences of review rows P5 and Q2 (an oldest request whose ancestor is
  dropped between its probes, and an oldest request taken back
  mid-attempt) are reached by no test and are guarded only by the tree
  progress checker.
- The walk and attempt bounds of the specification (767 walks and 38,048
  launch attempts at depth 5, 1,631 and 80,384 at depth 8) are far above
  what the runs show, and they count walks, not cycles. The tests turn them
  into response limits with a time per walk and per attempt of their own,
  which gives one to ten million cycles, longer than the runs. A hang is
  caught by the drain limit of 100,000 cycles and by the tree progress
  checker, which counts walks and attempts directly, not by those limits.
- `tree_walk_race` (seed 49, 4 KiB cache, engine reads 150 cycles slow)
  passes under its derived limit, but reads wait more than 20,000 cycles for
  their data although every walk request starts within 3,459 cycles, 25
  walks and 76 attempts. The wait lies outside the tree engine's walk wait
  and its cause is not found.
- `r12` (mixed traffic with cold pages) gives a counter-hit p99 of 6 cycles
  on seed 23 but 44, 48, 9, 7, 18 and 12 on seeds 25 to 30, against its
  limit of 6 (the rule before the spare ways gave 7, 7, 7, 307, 26, 28 and 7
  on seeds 23 and 25 to 30). The p99 of about 880 counter hits is decided by
  a few long waits. In seed 23's trace they were counter-hit reads held on
  the R channel behind same-ID reads whose walks waited, and the other seeds
  were not traced. The requirement's latency target itself is measured by
  `latency` and met.
- `tree_wb_model_reprobe` reaches its sequence in its listed 4 KiB runs but
  not in a Verilator run of seed 149 at 16 KiB, which is not in the list.
- Formal: PDR did not decide the whole-tracker ordering and response-count
  checks on the small build within 30 minutes (frame 7), and their bounded
  run reached 41 cycles without a counterexample, against an aim of 48. The
  read behind a same-line write is shown answered by a cover trace (step 47),
  not by an unbounded proof. Response time within a bound is proved for
  reads and pass-through writes only; the bounds of protected writes (40 and
  52 cycles) need 45 and 57 cycles of proof, which was not run to the end.
- Protocol model: the age order itself gives no counterexample when switched
  off, because a bounded model cannot starve a request; the liveness
  property finds the hang only without age inheritance. Dirty victims of
  update walks are checked at one tree level only, and `INSERT_AFTER_B` and
  `HIGHEST_FIRST` give no counterexample at the sizes that finish within
  five minutes (`model/README.rst`).
- Coverage: two checker cover points are hit by no top-level run, and
  `c_queue_full` of the MAC share by no run at all. The MAC share's
  `c_tag_collision` needs the tracker's and the sequencer's tags in the same
  cycle, and they arrived 1 to 5 cycles apart in every run watched. Its
  `c_queue_full` needs six queued lines, and at most four were seen. The
  tree engine's `c_node_room_full` needs 16 open node requests. It is hit in
  the tree engine's testbench with the real cache, but at the top level the
  cache stopped taking requests at two to five. These figures come from a
  monitor outside the project, on `tree_depth`, `random_region`,
  `tree_write_stream` and the cover tests, so they cannot be repeated from
  it, and no one has shown the covers unreachable from the RTL. The memory
  port's two fail covers (`c_fail_drops_read`, `c_fail_refuses_aw`) are hit
  at the top level but not in its own testbench.
- The scoreboard's counter-block check expects a page's new major as soon as
  the page's re-encryption starts, while the specification lets a dirty
  counter block of that page reach memory with its old values during the
  re-encryption. `share_contention` cleans the blocks first, so such a
  write-back is checked by no test.
- The wire allowances of the port budgets (150 ps between units, 250 ps for
  the reset) and the arrival of the clock at every unit's `clk_i` at one time
  are not measured, because the top level is never laid out.
- Tree entries are 63-bit tags without a version. An attacker who records
  many versions of a node can replay one whose tag equals a later entry of
  its parent, with a chance of about q/2^63 per fetch for q recorded
  versions.
- The tree engine runs four walks at once, not one per miss register, and the
  16 engine read IDs cap it at 16 node reads in flight.
- Reads behind a pending write to their line wait for the write's downstream
  response. Forwarding from the write buffer, which the specification
  allows, is not built.
