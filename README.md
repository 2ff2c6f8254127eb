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
make synth               # synthesis of the default build
make formal              # tracker intake proofs (SymbiYosys), outside CI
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
| sequential reads, share of the upstream peak | at least 80% | 85.8% | `make test` (`throughput`) |
| enables outside control after 16 idle cycles | none | none of the 20 watched enables (the clock gates of the tracker, counter manager, pad engine, MAC engine, cache and memory port, and every RAM enable) | `make test` (`idle`) |
| AES stage-enable duty at 25% random load | at most 35% | 24.7% | `make test` (`aes_duty`) |
| 360 MHz at the ASAP7 slow corner | no negative slack | synthesis estimate only, see below | `make synth` |

Synthesis at 2,780 ps with the ASAP7 RVT slow-corner libraries:

| Build | Cells | Worst setup slack (synthesis estimate) | Make target |
| --- | --- | --- | --- |
| whole default build | 273,717, of which 49,688 registers | +105 ps | `make synth` |
| pad engine alone | 34,351 | +42 ps | `make synth-units` |
| MAC engine alone | 78,960 | +20 ps | `make synth-units` |

The default build uses 4 fakeram_256x128 macros (cache data, one per way),
4 fakeregfile_128x64 (read data and pad buffers) and 10 fakeregfile_64x64
(write-side buffers). Placement and routing (`make pnr`), equivalence of the
routed netlist and the gate-level run have not been done yet, so the clock
target is not yet signed off.

The protocol models pass (`make model`, about five minutes, outside CI), and
the tracker intake's ordering proofs pass (`make formal`, about two minutes:
an unbounded proof of allocation and same-line dependencies, and a bounded
proof of per-ID order at depth 14).

## Known issues

- The integrity tree engine and the page re-encryption sequencer are not
  built yet. Counter blocks are therefore filled from memory without
  verification, so a replay of a whole line together with its tag and its
  counter block is not detected, and a write that finds its minor at 127 is
  answered SLVERR and changes nothing.
- Without the tree's zero-entry rule, a second protected session reads the
  counter blocks the first session left in memory and gets SLVERR where the
  specification gives zeros (test `new_session`, listed in
  `dv/known_failures.txt`).
- A read with resident metadata that follows a same-ID read which missed its
  metadata must wait for it, so in mixed traffic with 10% metadata misses the
  added latency reaches 14 cycles at the 99th percentile against the target
  of 6 (test `r12`, listed in `dv/known_failures.txt`). The target itself is
  met where every read has a counter hit (`latency`).
- Reads behind a pending write to their line wait for the write's downstream
  response. Forwarding from the write buffer, which the specification
  allows, is not built.
- If the metadata cache answers a counter increment's own word write with an
  error, the counter manager has already reported the increment as done. No
  test reaches this case yet.
- Line and branch coverage, the layout, equivalence checking and the
  gate-level run are not set up yet. Uniform random traffic over a whole
  64 MiB region (bounded by the 8 miss registers) is not measured yet.
- 28 of the 30 mutants are drawn. The shares of the tree engine and the
  sequencer follow with those units. Three rows are waived as equivalent,
  each with its reason in `dv/mutants/mutants.tsv`, one more than the two
  that are allowed. The third (M018) still needs an equivalence proof.
