# Blida-MEE

Blida-MEE is an inline memory encryption and integrity engine for one 128-bit
AXI4 memory port. It sits between a system cache and an LPDDR5X memory
controller and protects a programmable DRAM region against a physical
attacker who reads, modifies, splices or replays memory. Each 64-byte line is
encrypted with AES-128 in counter mode under a split counter (a 48-bit major
per 4 KiB page, a 7-bit minor per line) and carries a 64-bit GMAC tag. The
design is hand-written SystemVerilog for one 360 MHz clock on ASAP7.

This is not yet release 1.0. Every feature of the specification is built
and the four throughput, latency and power targets are met, but the request
tracker misses setup by 33 ps in its layout, some stress runs of the
integrity tree leave requests waiting for tens of thousands of cycles, one
run finds the tree inconsistent after a reset under node writes, and some
proofs stop short of their aim. The known-issues list at the end gives
each miss with its figure.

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
  through claims. A zero entry stands for a block that was never written,
  so protection starts without an initialization sweep.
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
make pnr PNR_JOBS=4      # layout of every unit, outside CI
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
| sequential reads, share of the upstream peak, with the stream's MAC lines and counter blocks fetched as it runs | at least 80% | 82.6% | `make test` (`throughput_cold`) |
| enables outside control after 16 idle cycles | none | none of the 25 watched enables (the clock gates of the nine units outside control and every RAM enable), after protected traffic, after a re-encryption and in bypass | `make test` (`idle`) |
| AES stage-enable duty at 25% random load | at most 35% | 24.7% | `make test` (`aes_duty`) |
| 360 MHz at the ASAP7 slow corner | no negative slack | met by eleven of the twelve units laid out alone; the request tracker misses by 33 ps on its reset input (see Layout) | `make pnr` |

The cold stream reads 8,192 lines (512 KiB, four times what a cache full of
MAC lines covers) in address order with eight IDs. Before it starts, its
lines are written and then two other quarters of the region are written and
read, which pushes every counter block, MAC line and tree node of the stream
out of the cache. The test counts the downstream reads by kind and checks
that one MAC line per 8 lines and one counter block per page were fetched.

Reported figures without a target:

| Figure | Measured | Make target (test) |
| --- | --- | --- |
| sequential reads right after writing them (warm, metadata partly on chip) | 88.3% of the port | `make test` (`throughput`) |
| full-line writes in address order over 2 MiB, share of the upstream write peak | 30.3% | `make test` (`tree_write_stream`) |
| node writes per dirty counter block written back, same stream (D - 1 = 4) | 0.27 (96 node writes for 359 write-backs) | `make test` (`tree_write_stream`) |
| uniform random full-line reads and writes over a 64 MiB region | 3.6% of the port | `make test` (`random_region`) |
| added latency of reads that fetch metadata, mixed traffic | p50 6, p99 191 cycles (counter-hit reads of the same run: p99 7, see Known issues) | `make test` (`r12`) |

Synthesis at 2,780 ps with the ASAP7 RVT slow-corner libraries (worst setup
slack is the synthesis estimate, before placement):

| Build | Cells | Registers | Worst setup slack | Make target |
| --- | --- | --- | --- | --- |
| whole default build (16 KiB cache) | 332,231 | 57,633 | +37 ps | `make synth` |

Synthesis spends any spare time on area, so the slack it reports at the
stated clock is close to zero whatever the margin of the logic. The latest
path of the default build runs from the downstream R channel's ID to the
request tracker's clock-gate enable. Per unit in the default build (cells
and registers, from `make synth`):

| Unit | Cells | Registers | Macros |
| --- | --- | --- | --- |
| request tracker | 85,090 | 15,616 | 18 fakeregfile_64x64 |
| MAC engine | 66,275 | 8,395 | |
| metadata cache | 49,036 | 12,420 | 4 fakeram_256x128, 2 fakeregfile_64x64 |
| tree engine | 42,461 | 9,246 | 4 fakeregfile_64x64 |
| pad engine | 35,737 | 2,932 | |
| sequencer | 15,793 | 3,425 | |
| counter manager | 12,108 | 2,300 | |
| memory port | 10,335 | 2,227 | |
| control | 3,451 | 1,042 | |
| MAC and pad shares, reset synchronizer | 109 | 30 | |
| top level | 11,836 | 0 | |

The top level holds only wiring and a small glue unit (`bm_top_glue`: the
busy and idle inputs of control and the MAC read-beat select). The cells
that `make synth` lists under the top level are unit logic that synthesis
optimizes across module borders. Synthesized with the borders kept, the top
level held 15 cells, now in the glue unit, which is laid out with the others.
Two-port arrays are built from fakeregfile_64x64 only, because the
fakeregfile_128x64 macro's M4 power straps end so close to its pin edge that
the router could not reach 78 of its pins without spacing violations.

## Verification

Line and branch coverage of `rtl/` over the Verilator runs of `make test`
(every unit testbench and the top-level tests in
`dv/top/verilator_tests.txt`), from `make coverage`: 98.7% of lines (4,065
of 4,118) and 98.5% of branches (1,664 of 1,690) over 43 Verilator runs. The
files below 90% are `bm_trk_write_slot.sv` (88.2% of lines),
`bm_meta_cache.sv` and `bm_trk_intake.sv` (83.3% and 88.9% of branches).
The exclusions and their reasons are in `dv/coverage/exclusions.txt`, and
the cover points of the test plan are in `dv/coverage/` (62 of 62 hit).

`make formal` runs SymbiYosys on small builds (`formal/README.rst`): the
tracker intake's allocation and same-line dependencies (unbounded) and its
per-ID order (bounded at 14 cycles), the whole request tracker with 4 read
trackers, 2 write trackers in use and 2 IDs (response count, per-ID order
and same-line order, bounded at 10 cycles), the same checks on a build with
2 read trackers and sides that answer in the next cycle (bounded at 16
cycles, which reaches a write's counter increment), the response time of a
read and a pass-through write on that build (bounded at 21 cycles), the
metadata cache's miss registers (one fetch and one fill per miss, unbounded)
and, with the replay store behind them, one replay per merged request
(unbounded). Every property is also a concurrent assertion in a bound
checker that the simulator runs. The response time of a protected write is
checked only in simulation.

The mutant table (`dv/mutants/mutants.tsv`) holds 30 deliberate test bugs,
each applied to a copy of the RTL and run against its named test by
`make mutants`: 28 killed and 2 waived (M018 and M023, each with its
reason). `make formal` passes every task it runs (`formal/README.rst`).

`make model` (outside CI) passes: the request-side run in 28 s, the tree
run with two node levels and dirty nodes in 115 s and the pipeline model in
56 s, on a loaded machine, and `make model-counterexamples` passes: every
switch in its list, turned off, gives its counterexample.

## Layout

`make pnr` lays out each unit of the default build alone, from one flow
configuration (`syn/config.mk`) and one constraint file (`syn/bm.sdc`), on
ASAP7 at 2,780 ps with the slow (WC) and fast (BC) corners. Each unit is
synthesized flat, placed and routed by the stock OpenROAD flow, checked by
`syn/pnr_check.py` and compared with its RTL by the equivalence checker.
Port delays are given against a virtual clock with a source latency of
150 ps, which stands for the clock tree of the unit on the other side of the
port. The request tracker is laid out and proved at 8 read trackers, which
the requirements allow for a block past 40,000 cells, because the
equivalence checker gave no answer on the flat netlist of the 32-tracker
build. Every other unit is at its default size. The reset synchronizer is
covered only by synthesis and the gate-level run.

The table comes from `make pnr` with `PNR_JOBS=3`, run in four groups of
units as their code became final. Each unit's RTL is the final code.

| Unit | Cells | Area (um2) | Utilisation | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | Router DRC | Routed nets | Equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| control | 6,768 | 904 | 54.3% | +315 | +63 | +1,228 | +14 | 0 | 7,411 of 7,411 | proved |
| counter manager | 14,795 | 1,928 | 42.9% | +322 | +61 | +1,164 | +11 | 0 | 15,095 of 15,095 | proved |
| memory port | 11,778 | 1,605 | 44.2% | +699 | +55 | +1,051 | +11 | 0 | 12,877 of 12,877 | proved |
| sequencer | 21,566 | 2,967 | 43.3% | +407 | +58 | +1,186 | +9 | 0 | 22,291 of 22,291 | proved |
| pad share | 431 | 36 | 11.4% | +1,018 | +56 | +1,205 | +21 | 0 | 636 of 636 | proved |
| MAC share | 2,074 | 190 | 8.1% | +891 | +68 | +1,142 | +15 | 0 | 3,191 of 3,191 | proved |
| glue | 45 | 3 | 9.9% | +1,241 | +57 | +1,321 | +53 | 0 | 64 of 64 | proved |
| pad engine | 36,393 | 4,852 | 41.8% | +665 | +72 | +1,240 | +15 | 0 | 36,627 of 36,627 | proved |
| MAC engine | 71,682 | 9,808 | 43.3% | +636 | +50 | +1,317 | +34 | 0 | 72,359 of 72,359 | proved |
| metadata cache | 59,959 | 14,293 | 42.4% | +596 | +46 | +1,009 | +24 | 0 | 61,613 of 61,613 | proved |
| tree engine | 53,813 | 8,169 | 44.4% | +589 | +53 | +1,100 | +34 | 0 | 55,042 of 55,042 | proved |
| request tracker (8 read trackers) | 126,353 | 18,107 | 49.7% | -33 | +55 | +854 | +35 | 0 | 128,327 of 128,327 | proved |

Areas include the macros. The shares and the glue are pin-bound, so their
die is sized for the pins and their utilisation is low. The tracker's one
failing path is the recovery check of its reset input: `rst_ni` enters with
the generic port budget of a quarter of the period, and the router then
strings hold buffers on it for the fast corner.

`make gate` synthesizes the default build and runs the `smoke` test on the
netlist with the kit's cell models, from an unknown start. It passes if the
test passes and every output but the data and address buses is known from
the first clock after reset, whatever its valid says. It was run at the request tracker's final code, before the last changes to the tree engine, the cache and the memory port: the test passed on the netlist and every checked output was known on all 1,683 clocks after reset. It was not run again at the final code.

## Known issues

- Layout: the request tracker (laid out at 8 read trackers) misses setup at
  the slow corner by 33 ps on the recovery check of its reset input, after
  two attempts on the RTL (the earlier runs missed by 240 and 207 ps on the
  configuration path, which the RTL now holds in registers).
- Synthesis margin: every unit should keep 100 ps of margin at 2,780 ps.
  Because synthesis spends spare time on area, `make synth` shows near-zero
  slack on every unit by construction. The margin was checked by hand only,
  by synthesizing the tracker, the tree engine and the cache alone at
  2,680 ps (met by 56, 21 and 20 ps), which no make target runs.
- `r12` (mixed traffic with cold pages, seed 23) gives a counter-hit p99 of
  7 cycles against its limit of 6. It gave 6 with the first build of the
  write-back tree and 7 since update walks may push a dirty victim out for
  the nodes they rebuild. Counter-hit reads then wait on the R channel behind
  same-ID reads whose walks wait. The requirement's latency target itself is
  measured by `latency` and met.
- Tree stress runs: some runs with long-held node writes in a 4 KiB cache
  leave requests waiting more than 20,000 cycles, which the progress checker
  reports, while data, faults and tree consistency stay right. In
  `tree_wb_dirty_parent_in_evict` the eviction buffer fills with counter
  blocks under one off-chip level-2 node, the update walks' inserts are
  dropped for want of a free entry, and the walks then rebuild the shared
  path one at a time. The cause in `tree_walk_race` (which passed before
  the tree became write-back) is not found, nor in `tree_wb_fail_mid_update`
  (writes waiting after the fail state with node writes held). The runs are
  listed in `dv/known_failures.txt`.
- `tree_wb_reset_mid_update` at depth 8 (seed 140) finds 26 of 226 counter
  blocks and nodes inconsistent with their parents in the session after a
  reset under node writes. Whether the design or the check's bookkeeping
  across the reset is at fault is not known yet, so a data-integrity fault
  after such a reset is not ruled out.
- The cache offers one eviction entry at a time for an update walk, highest
  in the tree first, so an entry whose walk waits for an outstanding line
  delays the walks of other entries at its level and below until an
  eviction entry frees (review row M7). It costs time and cannot hang.
- Tree entries are 63-bit tags without a version. An attacker who records
  many versions of a node can replay one whose tag equals a later entry of
  its parent, with a chance of about q/2^63 per fetch for q recorded
  versions.
- The tree engine runs four walks at once, not one per miss register, and the
  16 engine read IDs cap it at 16 node reads in flight.
- Reads behind a pending write to their line wait for the write's downstream
  response. Forwarding from the write buffer, which the specification
  allows, is not built.
- Formal: no proof reaches a read that waits behind a same-line write and is
  then answered, which needs at least 41 cycles (the cover search stopped at
  40 after 20 minutes). Response time within a bound is proved for reads and
  pass-through writes only. The derived bounds of a full and a partial
  protected write (40 and 52 cycles) need 45 and 57 cycles of proof, which
  was not run to the end.
- Protocol model: the switches `INSERT_AFTER_B` and `HIGHEST_FIRST` give no
  counterexample at the sizes that finish within five minutes, and no run
  has a read or partial write meet an update walk through two node levels
  (`model/README.rst`).
- Mutants: M018's equivalence proof was made for a 4 KiB cache on an earlier
  version of the cache lookup and was not run again on the final code. The
  16 KiB proof does not finish in 30 minutes.
- Three tests written from protocol-model counterexamples
  (`tree_wb_model_claims`, `tree_wb_model_outstanding`,
  `tree_wb_model_reprobe`) do not yet bring about the sequence they aim at,
  and `tree_wb_reset_mid_update` does not reset under node writes in every
  round. They are listed in `dv/known_failures.txt` with their reasons.
- Coverage: `bm_trk_write_slot.sv`, the write tracker's state machine split
  out of `bm_trk_write.sv`, is at 88.2% of its lines, and the fail-state and
  held partial-write paths that its old file missed are still among them.
  The Verilator run of `tree_tamper` seed 44 stops on its known failure and
  gives no coverage data, so `make coverage` leaves it out by name and
  `tree_tamper` seed 61 runs in Verilator beside it.
