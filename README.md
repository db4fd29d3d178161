# Soltau-FEC

Soltau-FEC is a 5G NR channel-coding offload block in SystemVerilog. Software posts
64-byte descriptors on four rings. The block fetches them and their data over one
512-bit AXI4 master port, runs the job and writes the results and a completion record
back to memory. It runs on one clock, targeting 333 MHz on ASAP7.

This build carries the LDPC decode path (ring 0) from descriptor to completion through
two 384-lane layered decoders. Rings 1 to 3 (LDPC encode, polar decode, polar encode)
have no pipeline yet: every descriptor posted on them completes, in order, with the
UNSUPPORTED status.

```
             AXI4-Lite                                   AXI4 512-bit
                 |                                             |
            sfec_host ---- ring 0 ----> sfec_tbcrc        sfec_dma
             |  rings 1-3                  |   ^           (all memory
             v                             v   |            traffic)
   sfec_ring_unsupported              sfec_ldrr |
                                           v   |
                                       sfec_harq|
                                           v   |
                                      sfec_ldctl -- sfec_ldcore x2
```

## Features

- AXI4-Lite registers, four descriptor rings with completion rings, weighted
  round-robin fetch, level interrupts and performance counters (`doc/interface.rst`).
- 512-bit AXI4 master with 32 read slots of 16 beats, per-client slot floors and caps,
  a separate write tracker, and error responses handled as a flush.
- Transport-block planner after TS 38.212 sections 5.2.2 and 5.4.2 (segmentation,
  lifting size, Ncb with limited-buffer rate matching, E, k0, HARQ span, rows).
- Rate recovery at 32 LLRs a cycle with folding of repetitions into an accumulation
  buffer sized by Ncb, so E is unbounded.
- HARQ combining at 6 bits per LLR, write-back of a TB-wide span, a read-after-write
  interlock per process and poisoning of regions whose write-back failed.
- Two layered normalized min-sum engines with three layers in flight, a hazard
  scoreboard, early termination on a zero syndrome with a passing CRC, and lane
  packing of two or four blocks at small lifting sizes.
- Desegmentation with CB CRC, TB CRC by shift-combine over blocks that finish out of
  order, and in-order retire.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | design, one folder per unit, with `.f` file lists (`rtl/sfec.f` for synthesis, `rtl/sfec_sim.f` adds the RAM macro models) |
| `dv/model/` | the C++ transaction-level reference model, callable from Python |
| `dv/tb/` | the top-level Verilator harness and its tests |
| `dv/unit/` | unit testbenches and self-checks |
| `dv/tests/` | the py3gpp case generator; `cases/` holds the test inputs written here |
| `dv/mutants/` | the planted-fault table and its scripts |
| `doc/` | interface and design specifications, design review |
| `include/sfec_regs.h` | register header for software |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, g++ and Python 3.11 with
py3gpp 0.6.0 and NumPy. `.ci/run` installs the Python packages and runs the test
command:

```
make ci
```

It builds the simulation models, then runs under one test runner `make lint`
(Verilator `-Wall` and slang on the whole design), `make elab` (Yosys reads the
design and checks for latches, loops and undriven or multiply driven nets), every
unit and top-level test, and each unit's share of the planted faults. It ends with a
line of passed and failed counts. Tests that fail today would be listed in
`dv/known_failures.txt`, which is empty. Single tests run as `make test-<name>`, for
example `make test-top-dec-multi`; `make test` runs them all. `make synth`
and `make bler` are not part of CI.

The design is described in `doc/design.rst`, its ports, registers and numeric rules
in `doc/interface.rst`, the verification in `doc/verification.rst` and the design
review in `doc/design_review.rst`.

## Measured results

Figures are from the runs named beside them on this repository. Targets are the
customer's.

| Measure | Target | Measured | Run |
| --- | --- | --- | --- |
| Decoded throughput, 200 BG1 blocks, Z = 384, five rows, Qm = 4, 8 iterations, ET off, first transmissions with write-back, 200-cycle read latency | 4.0 Gb/s | 6.66 Gb/s at 333 MHz (200 blocks in 84,275 cycles) | `make test-top-throughput` |
| Engine busy in the same run | 85% each | 97.8% and 97.8% | `make test-top-throughput` |
| Engine cycles per block and per iteration in the same run | | 824 and 103 | `make test-top-throughput` |
| Engine alone, same block | | 824 busy cycles, 97.8 per iteration | `make test-ldcore` |
| Rate recovery, BG1 Z = 384, E = 9,600 | | 325 cycles per block | `make test-ldrr` |
| BLER 1e-2 gap of the bit-exact model to py3gpp's floating-point decoder, 8 iterations, BG1 R = 1/3, 1/2, 0.9 | 0.25 dB | −0.17, −0.07, +0.03 dB | `make bler` |
| The same for BG2 R = 1/3, 1/2, 0.9 | 0.25 dB | −0.07, −0.01, +0.24 dB | `make bler` |
| SCL decoder, N = 1,024, L = 8, A = 300, E = 1,000 | 4,096 cycles | not built | |
| BLER gap for UCI with A = 12, 19, 300 | 0.25 dB | not built | |

The BLER points use 1,400 frames per point on the py3gpp side, good to about
±0.05 dB, so the BG2 R = 0.9 figure sits at the edge of the target. `make bler`
is not part of CI.

### Planted faults

The table `dv/mutants/mutants.tsv` holds 30 one-line faults drawn with `shuf` over
the units, 15 in control logic and 15 in data paths. They are deliberate test bugs,
applied one at a time to a copy of the tree, never to the product. Of the 30, 26
are caught by their unit's test, M05 and M06 are proved equivalent by eqy, and M18
and M30 are waived as equivalent with the reasons in `dv/mutants/waivers.tsv`.
`make mutants` runs them all and CI runs each unit's share.

### Synthesis

Yosys and OpenROAD on ASAP7 at the slow corner, 3.0 ns clock, after synthesis and
before placement, so without wire parasitics and with an ideal clock. Each unit is
synthesized alone with its interface ports at the top.

| Unit | Cells | Area (um2) | Worst setup slack | Run |
| --- | --- | --- | --- | --- |
| `sfec_ldrr` | 110,358 | 29,082 | +954 ps | `make synth SFEC_TOP=sfec_ldrr` |
| `sfec_host` | 83,410 | 11,526 | +818 ps | `make synth SFEC_TOP=sfec_host` |
| `sfec_tbcrc` | 80,570 | 13,092 | +1,129 ps | `make synth SFEC_TOP=sfec_tbcrc` |
| `sfec_dma` | 57,075 | 16,825 | +633 ps after sizing | `make synth SFEC_TOP=sfec_dma` |

`sfec_harq`, the engines and the full-size `sfec_top` have not been timed by a
`make synth` run yet.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness found
by a test, a probe or by reading the design.

- The LDPC encode path (encode side of `sfec_tbcrc`, `sfec_ldenc`) is not built.
  Ring 1 completes every descriptor with UNSUPPORTED, and no encoder output is
  compared with py3gpp yet.
- The polar decode path (`sfec_pfront`, `sfec_pscl`) is not built. Ring 2 completes
  with UNSUPPORTED, and the 4,096-cycle SCL target and the UCI BLER targets are not
  measured. The path-metric rule for it is already in the interface specification.
- The polar encoder (`sfec_penc`) is not built. Ring 3 completes with UNSUPPORTED.
- Coverage and formal targets are not in CI yet. They join once every unit runs at
  the top level.
- `make pnr` and the gate-level test from X have not been run. Timing figures are
  after synthesis and before placement, with no wire parasitics, and `sfec_harq`,
  the engines and the full-size top have not been timed.
- `sfec_harq` has no rows in the planted-fault table yet. Its rows join in a later
  draw, which only adds rows.
- HARQ combining costs about 670 cycles per block at 200-cycle latency, because a
  block's stored values are read only after the previous block's write-back is
  acknowledged. Retransmissions therefore decode more slowly than first
  transmissions. No target covers them.
- A combining block with more than 128 stored beats holds its write-back until its
  last read is issued, which costs up to about 250 more cycles when the W channel is
  slow.
- The planner needs about 72 cycles for a single-block TB without LBRM and about 200
  for a multi-block TB with LBRM, so a stream of tiny TBs is limited to one TB per
  72 cycles.
- Rate recovery reads the LLRs block by block, so a beat shared by two blocks is
  fetched twice.
- The DR-1 test runs with descriptor traffic only on rings 1 to 3, since their
  pipelines are not built.
- The engine busy counters include read-out cycles that wait for room in the output
  buffer.
- The BG2 R = 0.9 BLER gap (+0.24 dB) is within the 0.25 dB target by less than the
  ±0.05 dB uncertainty of the py3gpp points.
- py3gpp 0.6.0 has defects that the test generators work around and state where they
  do: `nrLDPCEncode` fails for BG2 with Z ≤ 64, `nrRateMatchLDPC` takes one layer and
  no limited Ncb, `nrRateRecoverLDPC` fails when E is a multiple of the buffer length,
  and `nrCRCEncode` is too slow for blocks over 20,000 bits (a table CRC checked
  against it on a prefix is used there).
