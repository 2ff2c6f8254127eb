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
        +---+----^-----+             | engine      |    +--+------^---+
            |    |                   +------^------+       |      |
        +---v----+--------------------------+--------------v------+--+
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
```

`make test` is the test command. It runs every unit testbench in the
simulator on fixed seeds and in Verilator, then the top-level tests of
`dv/top/tests.txt`, and ends with a line "N passed, M failed". CI runs
`.ci/run`, which installs the Debian packages it needs and then calls
`make lint test elab mutants`. The tools behind each step and their versions
are listed in [tools/README.rst](tools/README.rst).

## Measured results

## Known issues
