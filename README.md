# Blida-MEE

Blida-MEE is an inline memory encryption and integrity engine for one 128-bit
AXI4 memory port. It sits between a system cache and an LPDDR5X memory
controller and protects a programmable DRAM region against a physical
attacker who reads, modifies, splices or replays memory. Each 64-byte line is
encrypted with AES-128 in counter mode under a split counter (a 48-bit major
per 4 KiB page, a 7-bit minor per line) and carries a 64-bit GMAC tag. The
design is hand-written SystemVerilog for one 360 MHz clock on ASAP7.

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
- Write-back metadata cache for counter blocks and MAC lines (4 to 64 KiB,
  4-way, 8 miss registers, 8-line eviction buffer).
- Integrity tree over the counter blocks, 8-ary, 5 to 8 levels for regions of
  64 MiB to 16 GiB, with the root on chip. Every counter block entering the
  cache is verified by a walk to the root (four walks at once), every dirty
  counter block leaving it updates the path first, and a zero entry stands
  for a block that was never written, so protection starts without an
  initialization sweep.
- Page re-encryption on minor overflow, in the background with four line
  slots of its own, holding only the requests to that page.
- Bypass, protected and fail modes, key zeroization, a locked fault record and
  48-bit decrypted-byte and validated-byte counters. The register header is
  `include/bm_regs.h`.
- A clock gate per unit outside control.

The specification is [doc/interface.rst](doc/interface.rst). The
microarchitecture is explained in [doc/architecture.rst](doc/architecture.rst)
and the review findings are in [doc/design_review.rst](doc/design_review.rst).

## Using it

```
make lint test elab      # what CI runs, with make mutants
make model               # protocol models (rumur), outside CI
make synth-units         # synthesis of the pad and MAC engines
make synth               # synthesis of the default build, per-unit table
make synth META_CACHE_KB=64   # the same with the largest metadata cache
make formal              # tracker intake proofs (SymbiYosys), outside CI
make mutant-proof ID=M010     # equivalence proof of one mutant row, outside CI
```

`make test` is the test command. It runs every unit testbench in the
simulator on fixed seeds and in Verilator, then the top-level tests of
`dv/top/tests.txt` in the simulator and those of `dv/top/verilator_tests.txt`
in Verilator, in parallel, and ends with a line "N passed, M failed". Runs
listed in `dv/known_failures.txt` are reported as known and do not fail it. CI runs
`.ci/run`, which installs the Debian packages it needs and then calls
`make lint test elab mutants`. The tools behind each step and their versions
are listed in [tools/README.rst](tools/README.rst).

## Measured results

Figures of the default build (16 KiB metadata cache, 32 read trackers),
measured against the testbench's memory model, whose read latency is uniform
from 80 to 140 cycles (110 on average).

| Target | Required | Measured | Make target (test) |
| --- | --- | --- | --- |
| added read latency with a counter hit, p99 over 10,000 random reads | at most 6 cycles | 6 cycles | `make test` (`latency`) |
| sequential reads, share of the upstream peak | at least 80% | 89.4% | `make test` (`throughput`) |
| enables outside control after 16 idle cycles | none | none of the 24 watched enables (the clock gates of the nine units outside control and every RAM enable), after protected traffic, after a re-encryption and in bypass | `make test` (`idle`) |
| AES stage-enable duty at 25% random load | at most 35% | 24.7% | `make test` (`aes_duty`) |
| 360 MHz at the ASAP7 slow corner | no negative slack | synthesis estimate only, see below | `make synth` |

Reported figures without a target:

| Figure | Measured | Make target (test) |
| --- | --- | --- |
| uniform random full-line reads and writes over a 64 MiB region | 1.7% of the port | `make test` (`random_region`) |
| added latency of reads that fetch metadata, mixed traffic | p50 6, p99 235 cycles | `make test` (`r12`) |

Synthesis at 2,780 ps with the ASAP7 RVT slow-corner libraries (worst setup
slack is the synthesis estimate, before placement):

| Build | Cells | Registers | Worst setup slack | Make target |
| --- | --- | --- | --- | --- |
| whole default build (16 KiB cache) | 337,432 | 61,589 | +59 ps | `make synth` |
| whole build with a 64 KiB cache | 425,964 | 85,474 | +7 ps | `make synth META_CACHE_KB=64` |
| pad engine alone | 35,180 | | +304 ps | `make synth-units` |
| MAC engine alone | 62,956 | | +26 ps | `make synth-units` |

At 64 KiB the cache grows to 160,101 cells and 42,647 registers, and the
latest path runs from the cache's decision-stage request register to a walk
slot's page register in the tree engine, with 7 ps to spare. Per unit in the
default build (cells and registers, from `make synth`):

| Unit | Cells | Registers | Macros |
| --- | --- | --- | --- |
| request tracker | 75,352 | 15,347 | 4 fakeregfile_128x64, 10 fakeregfile_64x64 |
| metadata cache | 70,665 | 18,762 | 4 fakeram_256x128 |
| MAC engine | 65,522 | 8,395 | |
| pad engine | 35,811 | 2,932 | |
| tree engine | 29,055 | 7,089 | 2 fakeregfile_128x64 |
| sequencer | 15,792 | 3,425 | |
| memory port | 12,621 | 2,267 | |
| counter manager | 12,055 | 2,300 | |
| control | 3,518 | 1,042 | |
| MAC and pad shares, reset synchronizer | 104 | 30 | |
| top-level glue | 16,937 | 0 | |

Placement and routing (`make pnr`), equivalence of the routed netlist and the
gate-level run have not been done yet, so the clock target is not yet signed
off.

The protocol models pass (`make model`, about five minutes, outside CI), and
the tracker intake's ordering proofs pass (`make formal`, about two minutes:
an unbounded proof of allocation and same-line dependencies, and a bounded
proof of per-ID order at depth 14).

## Known issues

- Tree nodes are not kept in the metadata cache. Every verify walk reads all
  levels up to the root and every update walk rewrites the whole path, so the
  plan's probe for the first cached ancestor, the insertion of verified nodes
  and the pin and freeze rules that go with them are not built. As a result,
  uniform random traffic over a 64 MiB region reaches 1.7% of the port
  (`random_region`, reported), reads that fetch metadata add 235 cycles at
  the 99th percentile in `r12` (reported), and sequential reads over fresh
  pages at depth 8 have a ceiling near 80% (the `throughput` test runs at
  depth 5).
- The tree engine runs four walks at once, not one per miss register, and the
  16 engine read IDs cap it at 16 node reads in flight.
- The metadata cache's tag table (7,680 bits) is kept in flops, above the
  4,096 bits that the RAM wrappers keep in flops. It can move to a 1R1W RAM.
- Reads behind a pending write to their line wait for the write's downstream
  response. Forwarding from the write buffer, which the specification
  allows, is not built.
- The tracker's read and pad buffers are RAMs and keep their pads after a
  zeroization until they are overwritten.
- The r12 traffic meets the 6-cycle p99 with its listed seed (23). With seed
  123 the same traffic gives 14 cycles, because armed reads and reads that
  waited for their metadata compete for the upstream R channel.
- Not tested at the top level: a fail-state entry during a re-encryption, a
  failed write of the sequencer's new counter block (fatal by design), and a
  metadata write-back withdrawn at the fail state (`tree_tamper_fail` has no
  write-back in flight at that moment). The top-level scoreboard checks
  VALIDATED in the re-encryption tests but does not model DECRYPTED.
- Mutants: 30 rows, M010 proved equivalent (`make mutant-proof ID=M010`),
  M018 proved only for a 4 KiB cache (the 16 KiB proof does not finish in 30
  minutes) and M023 without a proof. Both are waived with their reasons in
  `dv/mutants/mutants.tsv`, the two that are allowed.
- Line and branch coverage, the layout (`make pnr`), equivalence checking of
  netlists and the gate-level run are not set up yet.
