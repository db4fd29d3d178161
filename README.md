# Soltau-FEC

Soltau-FEC is a 5G NR channel-coding offload block in SystemVerilog. Software posts
64-byte descriptors on four rings. The block fetches them and their data over one
512-bit AXI4 master port, runs the job and writes the results and a completion record
back to memory. It runs on one clock, targeting 333 MHz on ASAP7.

Ring 0 decodes LDPC transport blocks through two 384-lane layered decoders with HARQ
combining, ring 1 encodes them, ring 2 decodes UCI polar codewords with an eight-path
list decoder and ring 3 encodes DCI and PBCH polar codewords.

```
            AXI4-Lite                                         AXI4 512-bit
                |                                                   |
           sfec_host -- ring 0 --> sfec_tbcrc (plan, deseg)     sfec_dma
            |  |  |                   |        ^              (all memory
            |  |  |                   v        |                traffic)
            |  |  |               sfec_ldrr    |
            |  |  |                   v        |
            |  |  |               sfec_harq    |
            |  |  |                   v        |
            |  |  |              sfec_ldctl -- sfec_ldcore x2
            |  |  +-- ring 1 --> sfec_tbcrc (encode side) --> sfec_ldenc
            |  +----- ring 2 --> sfec_pfront <--> sfec_pscl
            +-------- ring 3 --> sfec_penc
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
- HARQ combining at 6 bits per LLR, write-back of a TB-wide span, stored values read
  ahead from an early copy of each block command across jobs, batched write-back of
  multi-block jobs, a read-after-write interlock per process, and a poison table that
  changes in ring order and is trimmed by clean write-backs.
- Two layered normalized min-sum engines with three layers in flight, a hazard
  scoreboard, early termination on a zero syndrome with a passing CRC, lane
  packing of two or four blocks at small lifting sizes, and an output buffer in lane
  quarters, so that the blocks of a packed bank drain while the next is read out.
- Desegmentation with CB CRC, TB CRC by shift-combine over blocks that finish out of
  order, and in-order retire.
- LDPC encoding: TB CRC at 64 bits a cycle, segmentation with CB CRC24B and fillers,
  the dual-diagonal core and the extension rows one circulant a cycle for only the
  rows that E reaches, rate matching with limited Ncb and the bit interleaver for every
  Qm, written as one continuous bit stream.
- UCI polar decoding: segmentation, CRC6 and CRC11, mother-code size, pre-frozen and
  information sets, PC bits with the E > 195 + A exception, channel and sub-block
  deinterleaving with repetition, puncturing and shortening, and an SCL decoder with
  L = 8, 64 processing elements per path, lazy path copy through pointers, a
  pipelined 16-candidate sorter, rate-0 and rate-1 nodes, PC registers and CRC-aided
  path selection.
- DCI and PBCH polar encoding: CRC24C with the all-ones start and the RNTI mask, the
  CRC interleaver, the kernel up to N = 512 and rate matching with repetition up to
  E = 1,728. The PBCH payload interleaver stays in software.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | design, one folder per unit, with `.f` file lists (`rtl/sfec.f` for synthesis, `rtl/sfec_sim.f` adds the RAM macro models) |
| `dv/model/` | the C++ transaction-level reference model, callable from Python |
| `dv/tb/` | the top-level Verilator harness and its tests |
| `dv/unit/` | unit testbenches and self-checks |
| `dv/tests/` | the case generators (LDPC decode, encode, polar decode); `cases/` holds the test inputs written here |
| `dv/mutants/` | the planted-fault table and its scripts |
| `dv/formal/` | SymbiYosys jobs and their wrappers |
| `dv/coverage/` | coverage summary, exclusions and the test plan's cover points |
| `dv/gate/` | the gate-level targets on a synthesized netlist |
| `doc/` | interface and design specifications, design review |
| `include/sfec_regs.h` | register header for software |
| `syn/` | OpenROAD flow configuration, constraints, corner timing and the layout report for ASAP7 |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy, g++,
ccache and Python 3.11 with py3gpp 0.6.0 and NumPy. `.ci/run` installs the Python
packages and ccache and runs the test command:

```
make ci
```

It builds every simulation model once with line and branch coverage (`COVERAGE=1`)
and then runs under one test runner `make lint` (Verilator `-Wall` and slang on the
whole design), `make elab` (Yosys reads the design and checks for latches, loops and
undriven or multiply driven nets), the formal jobs, every unit and top-level test,
every planted fault, one target per fault, and last `make coverage-check`, which
merges the coverage of all tests. The runner starts one target per core that the
process may use, so `taskset` limits it, longest targets first, and prints each
target's wall and processor time. It ends with a line of passed and failed counts.
Tests and planted faults that fail today are listed with their reasons in
`dv/known_failures.txt`. Single tests run as `make test-<name>`, for example
`make test-top-dec-multi`; `make test` runs them all. `BUILD=<folder>` moves every
build out of `build/`.

`.ci/run` on a clean clone of this tree, under `taskset -c 0,1` with an empty home
folder, took 73 minutes 20 seconds, with 175 targets passed and none failed. The
targets took 122.9 processor-minutes after about 17 minutes of builds, while
layouts ran on the other cores of the 8-core machine for the whole run. This is over
the 60-minute limit and the 45 minutes aimed at (see Known issues). The requirements
aim at half an hour.

Other targets, run by hand:

| Target | What it runs |
| --- | --- |
| `make coverage`, `make formal` | every test with `COVERAGE=1` and then `make coverage-check`, or every formal job, as CI runs them |
| `make mutants`, `make mutants-<unit>`, `make mutant-<id>` | the planted faults with clean reference runs first |
| `make bler`, `make bler-precise`, `make bler-polar` | BLER curves on the model |
| `make synth`, `make pnr`, `make pnr-report` | synthesis, layout and the layout table |
| `make gate-test`, `make gate-reset` | the top-level test `gate` on a synthesized netlist, and reset from X in Icarus |
| `make gate-rtl` | the test `gate` on the RTL at the sizes of a netlist (`SFEC_LANES`, `SFEC_PSCL_LANES`, `SFEC_PSCL_LOG2N`) |

The design is described in `doc/design.rst`, its ports, registers and numeric rules
in `doc/interface.rst`, the verification in `doc/verification.rst` and the design
review in `doc/design_review.rst`.

## Measured results

Figures are from the runs named beside them on this repository. Targets are the
customer's. Engine busy counts the cycles in which an engine decodes or reads out a
block, without the cycles in which a decoded block waits for room in the output
buffer (interface specification, Global registers).

| Measure | Target | Measured | Run |
| --- | --- | --- | --- |
| Decoded throughput, 200 BG1 blocks, Z = 384, five rows, Qm = 4, 8 iterations, ET off, first transmissions with write-back, 200-cycle read latency | 4.0 Gb/s | 6.66 Gb/s at 333 MHz (200 blocks in 84,187 cycles) | `make test-top-throughput` |
| Engine busy in the same run | 85% each | 97.9% and 97.9% | `make test-top-throughput` |
| Engine cycles per block and per iteration in the same run | | 824 and 103 | `make test-top-throughput` |
| The same 200 blocks as RV2 retransmissions combining with stored RV0 values and writing back (Ncb limited to 9,600) | 4.0 Gb/s, 85% busy, applied as for first transmissions | 6.66 Gb/s, 97.9% and 97.9% | `make test-top-throughput-retx` |
| 200 single-block retransmissions at Z = 384 combining with write-back, each on its own process, same conditions | 4.0 Gb/s, 85% busy | 6.66 Gb/s (84,251 cycles), 97.8% and 97.8% | `make test-top-throughput-retx1` |
| 25 combine-only TBs of eight blocks at Z = 384, same conditions | 4.0 Gb/s, 85% busy | 6.66 Gb/s (84,199 cycles), 97.9% and 97.9% | `make test-top-throughput-combine` |
| 200 single-block retransmissions at Z = 96, packed four to a bank, same conditions | 85% busy | 95.2% and 95.0%, 5.63 Gb/s, 124 cycles a block | `make test-top-throughput-z96` |
| 200 single-block retransmissions at Z = 192, packed two to a bank, same conditions | 85% busy | 97.5% and 95.6%, 6.27 Gb/s, 223 cycles a block | `make test-top-throughput-z192` |
| The 200 blocks of `test-top-throughput` with random W and B backpressure and three 12,000-cycle W stalls: rise of the two busy counters in each stall against blocks seen at the ports times busy cycles per block | within the bound | 2,831, 3,344 and 2,798 against 8,240, 9,064 and 8,240 (4.80 Gb/s, 70.5% busy, targets not applied) | `make test-top-throughput-stall` |
| `HARQ_CTRL[0]` written before fetch, during decode and during write-back of combining and write-back jobs, B responses held | the interface specification's results | every job's status and data as specified | `make test-top-harq-clear-flight` |
| All 32 DMA read slots held at the top level | 32 | 32 (host 4, LLR 8, HARQ 13, encode 1, polar decode 6 bursts) | `make test-top-dr1-all-slots` |
| HARQ write-back decided in the cycle after an older overlapping entry is released, 40 offsets, job tags wrapping | no hang, model's results | passes (the design hung before the fix, design review H-4) | `make test-top-harq-tag-wrap` |
| HARQ sticky flag: retransmission on another process rung before the setting job completed, then after a `sync`, then after `HARQ_CTRL[0]` | either result, then HARQ_DEP, then combining | combined (checked against the model without the flag), HARQ_DEP, combined | `make test-top-harq-sticky-order` |
| HARQ unit, multi-block jobs at 200-cycle latencies | | 1,063 cycles a block for four 297-beat blocks, 371 for 113-beat blocks | `make test-harq` |
| Rate recovery, BG1 Z = 384, E = 9,600 | | 325 cycles per block | `make test-ldrr` |
| BLER 1e-2 gap of the bit-exact model to py3gpp's floating-point decoder, 8 iterations, BG1 R = 1/3, 1/2, 0.9 | 0.25 dB | −0.17, −0.07, +0.03 dB | `make bler` |
| The same for BG2 R = 1/3, 1/2 | 0.25 dB | −0.07, −0.01 dB | `make bler` |
| The same for BG2 R = 0.9, points next to 1e-2 good to ±0.02 dB (one standard deviation) | 0.25 dB | +0.247 ± 0.018 dB (model 5.544 ± 0.011 dB, py3gpp 5.297 ± 0.014 dB) | `make bler-precise` |
| SCL decoder, N = 1,024, L = 8, A = 300, E = 1,000, first input beat to last output beat | 4,096 cycles | 2,387 cycles | `make test-pscl` |
| SCL decoder built for layout (16 processing elements per path, N up to 256), N = 256, A = 40, E = 250 | | 788 cycles, 71 codewords bit-exact | `make test-pscl-reduced` |
| BLER 1e-2 gap of the bit-exact model to a floating-point SCL decoder with L = 8, UCI A = 12, 19, 300 (E = 64, 240, 1,000), 20,000 frames or 100 errors a point | 0.25 dB | +0.03, +0.01, +0.02 dB | `make bler-polar` |
| LDPC encode, BG1 Z = 384, rate near 1/3, doorbell to completion | | 1,222 cycles for one block, 627 per block in a four-block TB | `make test-top-enc-cycles` |
| The same at rate near 0.9 | | 618 cycles for one block, 292 per block in a four-block TB | `make test-top-enc-cycles` |
| Polar encode, DCI AL 1 and AL 16, doorbell to completion | | 93 and 96 cycles for one job, 72 and 73 per job back to back | `make test-top-enc-cycles` |
| Line coverage of the design over every unit and top-level test | 90% | 95.4% (2,958 of 3,100 points), lowest unit common 83.1% | `make coverage-check` in `make ci` |
| Branch coverage of the design over the same tests | 90% | 98.5% (2,102 of 2,134), lowest unit common 95.4% | `make coverage-check` in `make ci` |
| Cover points of the test plan reached | all | 33 of 33 | `make coverage-check` in `make ci` |
| Formal, host completion writes in ring order, once each, after OKAY, halt on a failed write, written within two ready cycles | proof | proved for traces of any length (k-induction) | `make formal-host_cpl` |
| Formal, descriptor fetch order and data | proof | bounded, 16 cycles from reset | `make formal-host_fetch` |
| Formal, DMA read data in request order per client, a ready client served within 5 cycles | proof | bounded, 14 cycles from reset | `make formal-dma_read` |
| Formal, `sfec_fifo`, `sfec_skid`, `sfec_ram_fifo` | proof | proved (PDR) | `make formal-fifo` |
| Formal, no HARQ read request over a write awaiting its response and no write over a read still returning, at the ports of `sfec_harq` with 2 tags, bases within 4 beats and 2 bursts per memory | proof | bounded, 12 cycles from reset | `make formal-harq` |
| Formal, planted fault M33 unobservable (the pack register's reset value is never read) | proof | proved (k-induction) | `make formal-m33` |

The LDPC BLER points of `make bler` use 1,400 frames per point on the py3gpp side,
good to about ±0.05 dB. `make bler-precise` reruns BG2 R = 0.9 until each point next to
1e-2 is good to ±0.02 dB, with py3gpp's decoder on the rows the code reaches (checked
against the full graph on 12 frames per curve). `make bler` and `make bler-polar` are
not part of CI.

Expected values come from these references, all at test time:

- py3gpp 0.6.0 for the constant tables, every CRC, LDPC segmentation, encoding and
  rate matching, polar encoding with the input interleaver, polar rate matching and
  recovery with repetition, and the LDPC floating-point decoder of the BLER curves.
- py3gpp has no DCI encoder, no mother-code-size rule, no pre-frozen set, no PC bits,
  no puncturing or shortening and no triangular channel interleaver. The generators
  build these steps from TS 38.212 on py3gpp's tables (`dv/tests/encode_image.py`,
  `dv/tests/polar_image.py`) and say so where they do.
- sionna-no-rt, the nearest served package with a 5G polar encoder and a
  floating-point SCL decoder, was not used, because it pulls several gigabytes of
  torch and CUDA packages. The floating-point SCL decoder of the UCI BLER comparison
  is our own NumPy code (`dv/unit/model/bler_polar.py`).
- Noise comes from NumPy with fixed seeds. Every other expected value comes from the
  C++ reference model in `dv/model`.

### Planted faults

The table `dv/mutants/mutants.tsv` holds one-line faults drawn with `shuf` over
the units, half in control logic. They are deliberate test bugs, applied one at a
time to a copy of the tree, never to the product. CI runs every row against the test
named in it, `make mutant-<id>` runs one and `make mutants` runs them all after clean
reference runs. In CI every model compiles through one compiler cache, and each copy
builds with CI's own variables, so it recompiles only the files its fault changes.
Outside CI, `make mutants-cache` fills the cache for the rows with a top-level test.
A row with an equivalence proof (basis `eqy` or `sby` in `dv/mutants/waivers.tsv`)
runs its proof instead of its test.

| Rows | Unit | Test | Result |
| --- | --- | --- | --- |
| M01 to M30 | common, host, dma, tbcrc, ldrr, ldctl, ldcore | each unit's own | 26 caught, M05 and M06 proved equivalent by eqy, M18 and M30 waived as equivalent with the reasons in `dv/mutants/waivers.tsv` |
| M31 to M34 | `sfec_harq` | `test-harq` | M31 and M34 caught, M32 proved equivalent by eqy, M33 proved unobservable by SymbiYosys (`make formal-m33`) |
| M35 to M42 | `sfec_ldenc`, encode side of `sfec_tbcrc` | M35 `test-top-enc-bounds`, M36 `test-top-enc-cpl-hold`, the others `test-top-enc-short` | M35 to M37 and M39 to M42 caught, M38 proved equivalent by eqy |
| M43 to M46 | `sfec_pfront` | `test-top-pdec-mix` | all four caught, M44 by an assertion of `sfec_pfront_chk` |
| M47 to M50 | `sfec_pscl` | `test-pscl` | all four caught |
| M51 to M54 | `sfec_penc` | `test-top-penc-mix` | all four caught |

The read-out change of `sfec_ldctl` rewrote the line of M23. Its row carries the same
operator on the rewritten line rather than a newly drawn one.

### Synthesis

Yosys and OpenROAD on ASAP7 at the slow corner, 3.0 ns clock, after synthesis and
before placement, so without wire parasitics and with an ideal clock. Each unit is
synthesized alone with its interface ports at the top.

| Unit | Cells | Area (um2) | Worst setup slack | Run |
| --- | --- | --- | --- | --- |
| `sfec_ldrr` | 110,502 | 29,098 | +814 ps | `make synth SFEC_TOP=sfec_ldrr` |
| `sfec_harq` | 104,499 | 35,685 | +931 ps | `make synth SFEC_TOP=sfec_harq` |
| `sfec_host` | 22,212 | 4,038 | +809 ps | `make synth SFEC_TOP=sfec_host` |
| `sfec_tbcrc` | 81,217 | 13,172 | +1,129 ps | `make synth SFEC_TOP=sfec_tbcrc` |
| encode side of `sfec_tbcrc` (`sfec_tbcrc_enc`) | 27,448 | 4,740 | +975 ps | `make synth SFEC_TOP=sfec_tbcrc_enc` |
| `sfec_dma` | 57,075 | 16,825 | +633 ps after sizing | `make synth SFEC_TOP=sfec_dma` |
| `sfec_ldctl`, 384 lanes | 190,449 | 25,345 | +802 ps | `make synth SFEC_TOP=sfec_ldctl` |
| `sfec_ldcore`, 384 lanes | 659,688 | 175,224 | +177.8 ps | `make synth SFEC_TOP=sfec_ldcore` |
| `sfec_ldenc` | 120,919 | 22,771 | +927 ps | `make synth SFEC_TOP=sfec_ldenc` |
| `sfec_pfront` | 133,247 | 28,122 | +1,297 ps | `make synth SFEC_TOP=sfec_pfront` |
| `sfec_penc` | 84,913 | 9,922 | +760 ps | `make synth SFEC_TOP=sfec_penc` |
| `sfec_ldcore`, 32 lanes | 46,521 | 13,807 | +217.5 ps | `make synth SFEC_TOP=sfec_ldcore SFEC_LANES=32` |
| `sfec_pscl`, before the read-address registers (see Known issues) | 643,908 | 85,243 | +474 ps | `make synth SFEC_TOP=sfec_pscl` |
| `sfec_pscl`, 16 processing elements per path, N up to 256 | 240,088 | 30,846 | +709 ps | `make synth SFEC_TOP=sfec_pscl SFEC_PSCL_LANES=16 SFEC_PSCL_LOG2N=8` |
| `sfec_top`, 384 lanes, an earlier tree (see Known issues) | 2,737,853 | 597,093 | +108.3 ps | `make synth` |
| `sfec_top`, 32 lanes and the reduced list decoder, for the gate-level runs (see Known issues) | 1,142,158 and 316 macros | 230,850 | not timed, the timing step was stopped for memory | `make synth SFEC_LANES=32 SFEC_PSCL_LANES=16 SFEC_PSCL_LOG2N=8` |

The engine's run took 43 minutes and 3.1 GB. The worst slack is taken after the
electrical repair of `syn/timing.tcl`. For `sfec_harq`, `sfec_ldctl` and `sfec_ldrr`
it is a path from or to a port, measured against the 0.9 ns port budget; their worst
paths between registers have +1,195, +1,275 and +1,617 ps. In `sfec_ldcore` the
worst path runs from an input port into a falling-edge register (the Q buffer read
address), so it has half a cycle less the port budget; inside the top it starts at a
register of `sfec_ldctl`. Paths from registers into the falling-edge registers of the
banks, the store and the Q buffer have at least +965 ps, and the paths out of them at
least +1,203 ps (+1,026 and +1,203 ps at 32 lanes). The output buffer of `sfec_ldctl`
is built from flops (eight arrays of 96 x 22), which adds about 100,000 cells and
11,000 um2 to the unit. The full-size `sfec_pscl` figures are from the RTL before every
path-memory group got its own read-address register. Before electrical repair that
run had −373 ps at the read address, which one gate drove to all 90 tiles. The
reduced `sfec_pscl` build has the registers and gives +709 ps both before and after
the repair, on an output port, and its worst path between registers has +906 ps.
That run took 1 hour 35 minutes on two shared cores with a peak of 1.3 GB. It is
from the RTL before the lanes of each path moved into `sfec_pscl_llr_path`, which
changed the hierarchy and no logic. The
`sfec_tbcrc_enc`, `sfec_ldrr`, `sfec_harq`, `sfec_host`, `sfec_dma`, `sfec_ldenc`
and `sfec_pfront` figures are from an earlier run on RTL that this release changed
only in bound checkers. `sfec_tbcrc` and `sfec_penc` were synthesized again on this
release and gave the same figures.

### Layout

`make pnr SFEC_TOP=<unit>` takes one unit through the stock OpenROAD flow from the
one `syn/config.mk` and `syn/constraint.sdc`, with separate minimum and maximum delays
on every port, and then times the routed design with extracted parasitics at the WC
and BC corners (`syn/corners.tcl`). `make pnr-report` prints the layout table from the
flow's reports and fails on a missing report, an unparsed line, a corner report older
than the routed design or a layout that is not clean. The flow repairs hold with 80 ps
of clock uncertainty at the macro clock pins and 50 ps elsewhere, and the corner check
uses 50 ps everywhere, because detailed routing took up to 20 ps of hold from the
register-file pins of `sfec_host` after the flow had repaired hold on global-route
parasitics. The repair also aims 5 ps over zero on every endpoint
(`HOLD_SLACK_MARGIN` in `syn/config.mk`), because detailed routing then took about
1 ps from four flop-to-flop paths of `sfec_host` that the repair had left at zero.
`SFEC_CORES` sets the flow's thread count. Detailed routing of `sfec_host` peaked at
9.7 GB with 4 threads, as with 8.

Detailed routing needs about 10 GB at 28,000 cells and about 18 GB at 60,000, so we
lay out pieces of about 40,000 cells after synthesis at most. A larger unit is laid
out at a reduced size where it has a size parameter, and otherwise in pieces that
together hold all of its logic. A piece is one of the unit's sub-modules synthesized
alone (`SFEC_TOP=<module>`, with `SFEC_PARAMETERS` where the unit sets parameters other
than the defaults), or the unit or a sub-module with some of its sub-modules left out
(`SFEC_CUT`, by module or by instance). `syn/roms.tcl` removes the left-out instances
after reading the design, and every pin of them except the clock and reset becomes a
port of the piece with the port budgets of the SDC. Paths that cross a cut are
therefore timed only in the synthesis of the whole unit. Where a unit has two
instances of one sub-module with the same parameters, one layout of it covers both.

The cell counts below are those of the sub-modules in the hierarchical report of the
32-lane top with the reduced list decoder (`make synth SFEC_LANES=32
SFEC_PSCL_LANES=16 SFEC_PSCL_LOG2N=8`), where every unit is at its layout size. The
remainder of a unit without its cut sub-modules is the unit's count less theirs.
Every layout is started as `make pnr` with the variables given.

| Unit | Pieces laid out | Cells after synthesis | Variables of `make pnr` |
| --- | --- | --- | --- |
| `sfec_host` | whole | 22,212 | `SFEC_TOP=sfec_host` |
| `sfec_tbcrc_enc` | whole | 27,448 | `SFEC_TOP=sfec_tbcrc_enc` |
| `sfec_dma` | read engine, write engine (the unit only maps the clients) | 39,736, 17,276 | `SFEC_TOP=sfec_dma_read`, `SFEC_TOP=sfec_dma_write` |
| `sfec_tbcrc` | TB table, and the unit without it (planner, emitter, desegmentation, combiner, write buffer) | 41,424, 40,542 | `SFEC_TOP=sfec_tbcrc_table`, `SFEC_TOP=sfec_tbcrc SFEC_CUT=sfec_tbcrc_table` |
| `sfec_ldrr` | transpose, store, align and read-out, and the unit without these four (fetch, set-up, walk, accumulation, queues, half control) | 24,405, 19,045, 14,916, 13,714, 38,140 | `SFEC_TOP=sfec_ldrr_transpose` and likewise, `SFEC_TOP=sfec_ldrr SFEC_CUT="sfec_ldrr_transpose sfec_ldrr_store sfec_ldrr_align sfec_ldrr_readout"` |
| `sfec_harq` | merge, track and writer, and the unit without these three (front, reader) | 33,279, 21,620, 21,285, 28,562 | `SFEC_TOP=sfec_harq_merge` and likewise, `SFEC_TOP=sfec_harq SFEC_CUT="sfec_harq_merge sfec_harq_track sfec_harq_writer"` |
| `sfec_ldctl` | one engine controller at 32 lanes, and the unit at 32 lanes without the two (dispatch) | 32,859 and 32,968 for the two engines, 3,719 | `SFEC_TOP=sfec_ldctl_engine SFEC_PARAMETERS="Lanes 32"`, `SFEC_TOP=sfec_ldctl SFEC_LANES=32 SFEC_CUT=sfec_ldctl_engine CORE_UTILIZATION=25` |
| `sfec_ldcore` | whole at 32 lanes, the smallest, because lanes come in groups of 32 | 46,359 | `SFEC_TOP=sfec_ldcore SFEC_LANES=32` |
| `sfec_ldenc` | `sfec_ldenc_code` without its shifter, the shifter (one bit wide), `sfec_ldenc_out`, `sfec_ldenc_load`, and the unit without the code, output and load (serializer, writer, bank RAMs and their control) | 33,276, 18,245, 20,355, 15,341, 32,441 | `SFEC_TOP=sfec_ldenc_code SFEC_CUT=sfec_ldcore_shifter`, `SFEC_TOP=sfec_ldcore_shifter SFEC_PARAMETERS="Width 1"`, `SFEC_TOP=sfec_ldenc_out` and likewise, `SFEC_TOP=sfec_ldenc SFEC_CUT="sfec_ldenc_code sfec_ldenc_out sfec_ldenc_load"` |
| `sfec_pfront` | `sfec_polar_build` (its defaults are this unit's sizes), `sfec_pfront_recover` without its column table, the column table, and the unit without the build and the recovery (fetch, output, queues, job control) | 43,638, 42,301, 20,664, 28,554 | `SFEC_TOP=sfec_polar_build`, `SFEC_TOP=sfec_pfront_recover SFEC_CUT=u_columns`, `SFEC_TOP=sfec_ram_1r1w SFEC_PARAMETERS="Width 15 Depth 256"`, `SFEC_TOP=sfec_pfront SFEC_CUT="sfec_polar_build sfec_pfront_recover"` |
| `sfec_pscl` | at 16 processing elements per path and N up to 256: the lanes of one path (`sfec_pscl_llr_path`, eight alike), `sfec_pscl_llr` without them (path memory, its registers, operation decode), `sfec_pscl_paths` without its sorter, the sorter, `sfec_pscl_beta`, `sfec_pscl_load`, `sfec_pscl_order`, and the unit without the last five (walk, result) | 11,187 (89,496 for the eight), 18,577 and 23 tiles, 36,683, 11,878, 36,171, 25,416, 13,575, 31,636 | `SFEC_TOP=sfec_pscl_llr_path SFEC_PARAMETERS="Lanes 16 MaxLog2N 8"`, `SFEC_TOP=sfec_pscl_llr SFEC_PARAMETERS="Lanes 16 MaxLog2N 8" SFEC_CUT=sfec_pscl_llr_path`, `SFEC_TOP=sfec_pscl_paths SFEC_PARAMETERS="Lanes 16 MaxLog2N 8" SFEC_CUT=sfec_pscl_sort`, `SFEC_TOP=sfec_pscl_sort`, `SFEC_TOP=sfec_pscl_beta SFEC_PARAMETERS="Lanes 16 MaxLog2N 8"` and likewise for `sfec_pscl_load`, `SFEC_TOP=sfec_pscl_order SFEC_PARAMETERS="Lanes 16"`, `SFEC_TOP=sfec_pscl SFEC_PSCL_LANES=16 SFEC_PSCL_LOG2N=8 SFEC_CUT="sfec_pscl_llr sfec_pscl_paths sfec_pscl_beta sfec_pscl_load sfec_pscl_order"` |
| `sfec_penc` | `sfec_polar_build` at this unit's sizes, `sfec_penc_code` without it, and the unit without `sfec_penc_code` (job control, result writer) | 40,896, 39,373, 4,430 | `SFEC_TOP=sfec_polar_build SFEC_PARAMETERS="MaxLog2N 9 Lanes 16"`, `SFEC_TOP=sfec_penc_code SFEC_CUT=sfec_polar_build`, `SFEC_TOP=sfec_penc SFEC_CUT=sfec_penc_code` |

Notes on the plan:

- Four pieces are 2% to 9% over 40,000 cells: the TB table, the two sizes of
  `sfec_polar_build` and `sfec_pfront_recover` without its table. Each is one module
  with nothing left to cut, so a smaller piece needs a change to the RTL. By the
  figures above their detailed routing will take about 14 GB. The rest of
  `sfec_tbcrc` is 1% over and can give its write buffer (14,289 cells) a piece of its
  own.
- `sfec_ldcore` at 32 lanes is 16% over. If it does not route, it can be cut into
  `sfec_ldcore_cnu` (15,385 cells) and the rest (30,974).
- `sfec_ldctl` at 32 lanes has about 69,550 cells, so its two engine controllers are
  laid out apart from the dispatch. The dispatch has 4,287 ports on 3,719 cells, more
  than the pin positions of the die that 40% utilization gives, so its layout sets the
  flow's `CORE_UTILIZATION` to 25.
- The `sfec_pscl` figures are from each piece's own `make synth` with the variables
  above, and the eight pieces together hold all of the reduced unit's logic. Most of
  the cells of `sfec_pscl_llr` without its lanes are buffers that copy the memory
  data and the flop stages to the ports of the eight cut instances. The rest of the
  unit with `sfec_pscl_order` left in has 43,770 cells, so the ordering is a piece of
  its own.

The table below gives the pieces of `sfec_pscl` synthesized alone at the slow corner,
as in the Synthesis section. A worst path that starts or ends at a port is measured
against the 0.9 ns port budget at that end. Inside the unit such a path runs between
registers of two pieces and is timed only in the synthesis of the whole unit.

| Piece | Cells | Area (um2) | Worst setup slack, mapped and after repair | Worst between registers |
| --- | --- | --- | --- | --- |
| `sfec_pscl_llr_path` | 11,187 | 1,302 | +825.1 ps, input port to the result register | +1,891.6 ps |
| `sfec_pscl_llr` without the lanes | 18,577 and 23 tiles | 3,718 | +886.9 ps, port to port | +2,615.0 ps |
| `sfec_pscl_paths` without the sorter | 36,683 | 3,917 | +412.0 ps, port to port (candidate metrics) | +2,153.8 ps |
| `sfec_pscl_sort` | 11,878 | 1,399 | +980.7 ps, register to output port | +1,934.5 ps |
| `sfec_pscl_beta` | 36,171 | 4,019 | +1,051.4 ps, input port to a register | +2,255.5 ps |
| `sfec_pscl_load` | 25,416 | 3,636 | +618.1 ps, port to port (node class) | +2,365.1 ps |
| `sfec_pscl_order` | 13,575 | 1,732 | +858.6 ps, between registers | +858.6 ps |
| `sfec_pscl` without the five | 31,636 | 3,825 | +253.9 ps, port to port (result bits) | +1,208.3 ps |

Electrical repair changed no piece's worst slack. Each run took up to five minutes of
Yosys with a peak of at most 330 MB.

Every other piece with parameters or a cut has been read and cut as above (the first
step of `make synth`, with the same variables). Apart from those of `sfec_pscl`, no
piece has been synthesized alone except as the first step of its layout. The sub-module
figures of `sfec_tbcrc` and `sfec_penc` agree within 5% with those of their own runs
(`make synth SFEC_TOP=sfec_tbcrc`, for example 40,872 cells for the TB table).

The layouts so far, from `make pnr-report` over their build folders:

| Unit | Cells after placement | Stage reached | WC setup / hold | BC setup / hold | Router DRC | Time, peak memory | Run |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `sfec_host`, whole | 30,568 and 9 macros, 4,678 um2 | every net routed, clean | +643.8 / +58.9 ps | +928.9 / +0.7 ps | 0 | 1 h 28 min, 9.7 GB | `make pnr SFEC_TOP=sfec_host` |
| `sfec_tbcrc_enc`, whole | 31,809 and 12 macros, 5,202 um2 | every net routed, clean | +519.0 / +56.2 ps | +995.2 / +3.5 ps | 0 | 1 h 40 min, 10.0 GB | `make pnr SFEC_TOP=sfec_tbcrc_enc` |
| `sfec_dma_write`, whole (write engine of `sfec_dma`) | 22,621, 2,593 um2 | every net routed, clean | +733.7 / +59.6 ps | +969.4 / +4.0 ps | 0 | 1 h 31 min, 7.0 GB | `make pnr SFEC_TOP=sfec_dma_write` |
| `sfec_penc` without `sfec_penc_code` (job control, result writer) | 5,568, 554 um2 | every net routed, clean | +998.8 / +59.3 ps | +1,078.8 / +3.9 ps | 0 | 29 min, 2.1 GB | `make pnr SFEC_TOP=sfec_penc SFEC_CUT=sfec_penc_code` |
| `sfec_ldctl` at 32 lanes without `sfec_ldctl_engine` (dispatch) | 5,950, 746 um2 | every net routed, clean | +627.2 / +61.7 ps | +911.6 / +4.8 ps | 0 | 44 min, 3.0 GB | `make pnr SFEC_TOP=sfec_ldctl SFEC_LANES=32 SFEC_CUT=sfec_ldctl_engine CORE_UTILIZATION=25` |
| `sfec_pscl_llr_path` at 16 lanes and N up to 256 (lanes of one path, eight alike) | 13,625, 1,470 um2 | every net routed, clean | +381.7 / +60.1 ps | +1,241.2 / +4.4 ps | 0 | 53 min, 4.9 GB | `make pnr SFEC_TOP=sfec_pscl_llr_path SFEC_PARAMETERS="Lanes 16 MaxLog2N 8"` |
| `sfec_dma_read`, whole (read engine of `sfec_dma`) | 48,169 and 32 macros after global placement | clock-tree synthesis, stopped by the hold repair | | | not routed | 25 min | `make pnr SFEC_TOP=sfec_dma_read` |
| `sfec_ldcore`, 32 lanes | 49,272 and 30 macros, 14,052 um2 | global routing, earlier tree | +497 / +0.21 ps | | not routed | | `make pnr SFEC_TOP=sfec_ldcore SFEC_LANES=32` |

The clean layouts ran from the RTL, `syn/config.mk` and `syn/constraint.sdc` of this
release, `sfec_host` and `sfec_tbcrc_enc` with `SFEC_CORES=4` on four cores of their
own, and the others with four or two threads beside a gate-level build and another
layout. The layout of `sfec_dma_read` stopped in clock-tree synthesis. After the
clock tree, 8,040 endpoints missed hold, with a worst of −184.2 ps, all at the
write-data pins of the 32 `fakeregfile_128x64` tiles of its read buffer, whose
write data fan out from one set of flops. The hold repair inserted 9,255 buffers and
then reached the flow's buffer limit with −24.0 ps left against the 80 ps macro
margin. The engine RAMs of `sfec_ldcore` avoid this by registering every RAM input
on the falling edge next to its tiles, with flops per group (Group RAMs in the design
notes). The read buffer needs the same before the second attempt.
The `sfec_ldcore` figures are the flow's own at global routing, over both corners
with the macro margin, from a run before the hold margin of every endpoint. `make pnr-report` over a build folder that also holds
units not yet laid out fails on their missing reports.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness found
by a test, a probe or by reading the design.

- The full-size `sfec_top` (384 lanes) was synthesized from an earlier tree, before
  the HARQ blocker mask, the planner's four-bit divisions, the polar build's search
  stage, the quartered output buffer of `sfec_ldctl` (about 100,000 cells more), the
  registered macro inputs of `sfec_ldcore` and the grouped path memory of
  `sfec_pscl`. `make synth` took 3 hours 16 minutes of Yosys with a peak of
  11.9 GB and about 20 minutes of timing. It meets 3.0 ns before placement with +108.3
  ps after electrical repair and no violating endpoint. The 14 endpoints under +335 ps
  are all in the lightest-row search of `sfec_polar_build` in `sfec_penc`, which the
  third change moved into its own stage (+760 ps in the unit's own run); the next are
  in `sfec_pscl`'s path ordering at +593 ps. Before the repair the worst slack is
  −219.5 ps, all of it at the read enables of the 90 path-memory tiles of `sfec_pscl`,
  driven by one gate.
- Two units pass layout sign-off whole, `sfec_host` and `sfec_tbcrc_enc`. Of the
  units laid out in pieces, four pieces are clean: the write engine of `sfec_dma`,
  the dispatch of `sfec_ldctl`, the job control of `sfec_penc` and the lanes of one
  path of `sfec_pscl`, which cover all eight. No unit laid out in pieces is complete.
  The first attempt at the read engine of `sfec_dma` stopped in clock-tree synthesis,
  because hold at the write-data pins of its read buffer could not be repaired
  (−184.2 ps before repair, −24.0 ps against the macro margin when the flow's buffer
  limit was reached). Its second attempt needs the buffer's inputs registered next
  to the tiles, as in `sfec_ldcore`, and any other unit whose RAM tiles take their
  write data from one set of flops may meet the same limit. `sfec_ldcore` at 32
  lanes reached global routing with setup and hold met and has not been
  detail-routed. The other pieces of `sfec_ldctl`, `sfec_penc` and `sfec_pscl`, and
  every piece of `sfec_tbcrc`, `sfec_ldrr`, `sfec_harq`, `sfec_ldenc` and
  `sfec_pfront`, have not been laid out. Four planned pieces are 2% to 9% over the
  40,000 cells that route here.
- The reduced configuration of `sfec_pscl` (16 processing elements per path, N up to
  256) still has about 240,000 cells, because the LLR memory, the partial sums and
  the path memory shrink little with the lane count, so it is split into eight
  layout pieces. The paths between them are timed only in the synthesis of the
  whole reduced unit, which has not been rerun since the lanes of each path moved
  into their own module. The smallest legal size (8 per path, N up to 128) has been
  neither tested nor synthesized. The reduced build decodes rate-1 nodes of one word only, so it is not
  bit-exact with the reference model on codes with a larger all-information node,
  and `test-pscl-reduced` leaves such codes out. It exists for layout only.
- Every path-memory group of `sfec_pscl` now takes its read address from its own
  register, but the full-size unit has not been synthesized since. A run of `make
  synth SFEC_TOP=sfec_pscl` had not finished technology mapping after 90 minutes on
  two shared cores, so the −373 ps at the tile address pins of the earlier run is not
  yet shown to be gone at full size.
- The gate-level runs use a reduced top (`Lanes` 32, `PsclLanes` 16, `PsclMaxLog2N` 8),
  synthesized by `make synth SFEC_LANES=32 SFEC_PSCL_LANES=16 SFEC_PSCL_LOG2N=8` to
  1,142,158 cells and 316 macros in 1 hour 51 minutes at a peak of 5.4 GB, from this
  release's RTL before the per-group read addresses of `sfec_pscl`. On that netlist
  `make gate-reset` passes (7 minutes 43 seconds, 11.8 GB in Icarus) and `make
  gate-test` passes (1,685 cycles, 1 hour 1 minute, 11.1 GB). The netlist has not been
  synthesized again since that change, and the full-size top has no gate-level run.
- A build with fewer lanes than the lifting size (the reduced top at Z above 32)
  takes the job without INVALID_PARAM and completes it with CRC_FAIL, where the
  model gives OK (`make gate-rtl` with BG2, TBS 504, Z = 72). The interface specification
  describes the 384-lane block, where every lifting size fits, and sets no rule for
  smaller builds, which exist for layout and gate-level runs only.
- The HARQ interlock proof (`make formal-harq`) is bounded at 12 cycles from reset,
  with 2 tags, bases within 4 beats and 2 bursts per memory, and non-reset registers
  starting at zero. It reaches one batch, read-ahead while a write is open, poisoning
  and tag reuse, but not a full poison table or a batch closed by its count or room.
  `sfec_harq_chk` checks the same properties in every test.
- The descriptor fetch and DMA read proofs are bounded at 16 and 14 cycles from reset
  and reach neither a ring's index wrap nor the reuse of a slot-order entry. PDR at
  reduced sizes ran 15 minutes on each without a result, and k-induction fails
  without strengthening invariants that tie the slot order to the wrapper's
  scoreboard.
- The M33 proof checks by machine that the pack register feeds only itself and the
  pack data and is cleared before any pack beat; that `sfec_harq` takes the pack data
  only with its valid is argued, not proved.
- The M44 fault (a stray write into the codeword banks after reset, overwritten before
  any read) is caught only by an assertion of `sfec_pfront_chk`, not at the ports.
- The line figure of `common` (83.1%) is low because the constant functions that
  choose a macro in `sfec_ram_1p` and `sfec_ram_1r1w` run only at elaboration; they are
  counted as missed, not excluded.
- The BG2 R = 0.9 gap of +0.247 ± 0.018 dB (`make bler-precise`) meets the 0.25 dB
  target on the point estimate, but 0.25 dB lies within one standard deviation.
- CI took 73 minutes 20 seconds on two cores (`.ci/run`, 122.9 processor-minutes of
  targets), over the 60-minute limit. The run before took 61 minutes 32 seconds and
  102.8 processor-minutes. Most targets took the same time in both (the median ratio
  is 1.02), and the latest cuts show in `make elab` (320 processor-seconds against
  387) and `test-top-throughput-z192` (55 against 107). The rise is in five planted
  faults: M35 (508 processor-seconds against 64), M36 (421 against 128), M47 (206
  against 74), M49 (140 against 64) and M50 (121 against 55). The lanes of each path
  of `sfec_pscl` moved into a module of their own in this release, which changes the
  top's generated C++ and may make these copies recompile more of it, but the cause
  has not been found. M16, M17 and M21 on unit testbenches also took 45 to 52
  seconds more each, which has not been examined. The cuts so far:
  - Temporaries are not localized in the CI build of the top, so a fault that
    changes the length of a split function no longer moves the temporaries kept in the
    model's class header and recompiles the whole top (M42 took 486 processor-seconds
    before, 67 now).
  - M38's equivalence proof goes straight to k-induction on its accumulator partition
    and groups the per-bit partitions (57 processor-seconds against 200).
  - `make elab` drops a second `proc` after read_slang and fails on any process left.
    It cuts buffers and multiplexers wider than 64 bits into slices before `check`
    (`dv/scripts/elab_split.v`), because `check` copies a cell's whole port for each
    bit-level edge, and the slices keep every bit's drivers, loads and edges. It took
    320 processor-seconds against 387.
  - The image generators and the engine's case generator keep py3gpp's lifted base
    graphs and parity inverses for the process, and the images are the same byte for
    byte. The 200-block retransmission image takes 7 processor-seconds instead of 33,
    and the engine's case files 14 instead of 33, which each planted fault on
    `test-ldcore` pays again.
  - A make run reads the makefiles in 0.5 processor-seconds instead of 1.6, and the
    top is built first.

  The largest shares left are the five planted faults above, `make elab`, the
  throughput runs (55 to 166 processor-seconds each), M48 (194, whose fault reorders
  two members of the list decoder model's class header, so its copy recompiles every
  file of that model) and the other planted faults on the top (about 60 to 70 each, of
  which about 40 are the copy's verilation).
- A combining job on another region, rung before a job that sets the HARQ sticky flag
  has completed, may combine or fail with HARQ_DEP (interface specification, HARQ).
- The ports do not say which job a HARQ read serves (one AXI ID, and the
  specification leaves the order across jobs free), so the harness counts HARQ reads
  per beat: once no ring 0 job is in flight, every beat must have been read exactly
  as often as its completed combining jobs need. A read by a HARQ_DEP job is always
  caught but named only where no other job in flight shares the beat, and it can be
  hidden where that job shares beats with a combining job that ends with AXI_ERROR.
- `make test-top-throughput-stall` bounds the rise of the busy counters in each write
  stall. That a counter which also counted the waits for output-buffer room would
  exceed the bound (about 24,000 against under 9,500) is argued in the verification
  notes and has not been shown by a run. `test-top-harq-clear-flight` allows 64
  cycles between a job's last HARQ write response and its poison decision, for which
  the interface specification gives no bound.
- At Z = 96 the four read-outs of a packed bank run one at a time through one CRC
  unit (about 116 cycles a group), and the 16-entry TB table of `sfec_tbcrc` was full
  in 44% of the cycles of `make test-top-throughput-z96`, so packed Z = 96 blocks
  reach 5.63 Gb/s against 6.66 Gb/s at Z = 384, with both engines 95% busy.
- A TB whose blocks do not fit one HARQ batch (more than nine blocks of 113 stored
  beats, or more than three at the largest stride of 297) turns from writes back to
  reads inside the TB, which costs the batch's write-back, a write response and a read
  latency (`make test-harq`: 1,063 cycles a block for four 297-beat blocks).
- Stored values are read ahead from the early block command, so a job that fails
  still reads the stored values of its blocks already decided.
- The planner's divisions take six cycles each (four quotient bits a cycle), which
  by count brings a single-block TB with limited buffer from about 122 to about 50
  cycles; its per-TB times have not been measured again.
- Rate recovery reads the LLRs block by block, so a beat shared by two blocks is
  fetched twice.
- The SCL decoder spends one set-up cycle before each f or g operation (about 390
  cycles of the 2,387 of the target codeword), sends one result beat every two
  cycles and decodes one codeword at a time; only the input buffer overlaps.
- The polar front end recovers one LLR a cycle, so with heavy repetition (E up to
  32,767) it, not the decoder, sets the rate. Segment 1 of a two-segment job is
  recovered only after segment 0 has been sent to the decoder, and the result write
  holds the decoder's output until its B responses return. Its 197-kbit LLR store is
  sized for the largest E.
- The polar encoder runs one job at a time.
- The LDPC encoder computes one circulant a cycle whatever Z is, so small-Z TBs at low
  rates are limited by parity (about 330 cycles for a single-block TB with A = 1,000,
  Z = 48, rate 1/3). Ring 1 uses a full second copy of the planner.
- The host delivers at most one descriptor every third cycle to each ring, because of
  the single output register behind its shared queue RAM.
- The Q buffer of `sfec_ldcore` has one register-file RAM per 32-lane group, which
  takes 60 `fakeregfile_64x64` tiles per engine at 384 lanes instead of 54.
- The UCI BLER figures cover PC bits only up to N = 256, where codes with PC bits
  exist. The design review's polar case (R2-1) is checked against the model, not
  against the floating-point decoder.
- py3gpp 0.6.0 has defects that the test generators work around and state where they
  do: `nrLDPCEncode` fails for BG2 with Z ≤ 64, `nrRateMatchLDPC` takes one layer and
  no limited Ncb, `nrRateRecoverLDPC` fails when E is a multiple of the buffer length,
  and `nrCRCEncode` is too slow for blocks over 20,000 bits (a table CRC checked
  against it on a prefix is used there).
