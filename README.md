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
  scoreboard, early termination on a zero syndrome with a passing CRC, and lane
  packing of two or four blocks at small lifting sizes.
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
folder, took 75 minutes 53 seconds, with 169 targets passed, none failed and one known
failure; the targets took 133 processor-minutes after an 8-minute build of every
model. This is over the 60-minute limit (see Known issues). Other jobs shared the
8-core machine during the run: the full-size synthesis on one core with 11 GB, and
until its 27th minute a layout, whose memory pushed the page cache out until the
kernel killed it. The requirements aim at half an hour.

Other targets, run by hand:

| Target | What it runs |
| --- | --- |
| `make coverage`, `make formal` | every test with `COVERAGE=1` and then `make coverage-check`, or every formal job, as CI runs them |
| `make mutants`, `make mutants-<unit>`, `make mutant-<id>` | the planted faults with clean reference runs first |
| `make bler`, `make bler-precise`, `make bler-polar` | BLER curves on the model |
| `make synth`, `make pnr`, `make pnr-report` | synthesis, layout and the layout table |
| `make gate-test`, `make gate-reset` | the top-level test `gate` on a synthesized netlist, and reset from X in Icarus |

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
| Decoded throughput, 200 BG1 blocks, Z = 384, five rows, Qm = 4, 8 iterations, ET off, first transmissions with write-back, 200-cycle read latency | 4.0 Gb/s | 6.66 Gb/s at 333 MHz (200 blocks in 84,266 cycles) | `make test-top-throughput` |
| Engine busy in the same run | 85% each | 97.8% and 97.8% | `make test-top-throughput` |
| Engine cycles per block and per iteration in the same run | | 824 and 103 | `make test-top-throughput` |
| The same 200 blocks as RV2 retransmissions combining with stored RV0 values and writing back (Ncb limited to 9,600) | 4.0 Gb/s, 85% busy, applied as for first transmissions | 6.65 Gb/s, 97.7% and 97.7% | `make test-top-throughput-retx` |
| 200 single-block retransmissions at Z = 384 combining with write-back, each on its own process, same conditions | 4.0 Gb/s, 85% busy | 6.66 Gb/s (84,293 cycles), 97.8% and 97.8% | `make test-top-throughput-retx1` |
| 25 combine-only TBs of eight blocks at Z = 384, same conditions | 4.0 Gb/s, 85% busy | 6.65 Gb/s (84,343 cycles), 97.7% and 97.7% | `make test-top-throughput-combine` |
| 200 single-block retransmissions at Z = 96, packed four to a bank, same conditions | 85% busy | 95.2% and 95.0%, 5.63 Gb/s, 124 cycles a block | `make test-top-throughput-z96` |
| 200 single-block retransmissions at Z = 192, packed two to a bank, same conditions | 85% busy | 97.5% and 95.6%, 6.27 Gb/s, 223 cycles a block | `make test-top-throughput-z192` |
| All 32 DMA read slots held at the top level | 32 | 32 (host 4, LLR 8, HARQ 13, encode 1, polar decode 6 bursts) | `make test-top-dr1-all-slots` |
| HARQ write-back decided in the cycle after an older overlapping entry is released, 40 offsets, job tags wrapping | no hang, model's results | passes (the design hung before the fix, design review H-4) | `make test-top-harq-tag-wrap` |
| HARQ sticky flag: retransmission on another process rung before the setting job completed, then after a `sync`, then after `HARQ_CTRL[0]` | either result, then HARQ_DEP, then combining | combined (checked against the model without the flag), HARQ_DEP, combined | `make test-top-harq-sticky-order` |
| HARQ unit, multi-block jobs at 200-cycle latencies | | 1,062 cycles a block for four 297-beat blocks, 371 for 113-beat blocks | `make test-harq` |
| Rate recovery, BG1 Z = 384, E = 9,600 | | 325 cycles per block | `make test-ldrr` |
| BLER 1e-2 gap of the bit-exact model to py3gpp's floating-point decoder, 8 iterations, BG1 R = 1/3, 1/2, 0.9 | 0.25 dB | −0.17, −0.07, +0.03 dB | `make bler` |
| The same for BG2 R = 1/3, 1/2 | 0.25 dB | −0.07, −0.01 dB | `make bler` |
| The same for BG2 R = 0.9, points next to 1e-2 good to ±0.02 dB (one standard deviation) | 0.25 dB | +0.247 ± 0.018 dB (model 5.544 ± 0.011 dB, py3gpp 5.297 ± 0.014 dB) | `make bler-precise` |
| SCL decoder, N = 1,024, L = 8, A = 300, E = 1,000, first input beat to last output beat | 4,096 cycles | 2,387 cycles | `make test-pscl` |
| BLER 1e-2 gap of the bit-exact model to a floating-point SCL decoder with L = 8, UCI A = 12, 19, 300 (E = 64, 240, 1,000), 20,000 frames or 100 errors a point | 0.25 dB | +0.03, +0.01, +0.02 dB | `make bler-polar` |
| LDPC encode, BG1 Z = 384, rate near 1/3, doorbell to completion | | 1,222 cycles for one block, 627 per block in a four-block TB | `make test-top-enc-cycles` |
| The same at rate near 0.9 | | 618 cycles for one block, 292 per block in a four-block TB | `make test-top-enc-cycles` |
| Polar encode, DCI AL 1 and AL 16, doorbell to completion | | 93 and 96 cycles for one job, 72 and 73 per job back to back | `make test-top-enc-cycles` |
| Line coverage of the design over every unit and top-level test | 90% | 95.6% (2,918 of 3,053 points), lowest unit common 83.1% | `make coverage-check` in `make ci` |
| Branch coverage of the design over the same tests | 90% | 98.4% (2,085 of 2,118), lowest unit common 95.4% | `make coverage-check` in `make ci` |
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
| M35 to M42 | `sfec_ldenc`, encode side of `sfec_tbcrc` | `test-top-enc-bounds`, M36 `test-top-enc-cpl-hold` | M35 to M37 and M39 to M42 caught, M38 proved equivalent by eqy |
| M43 to M46 | `sfec_pfront` | `test-top-pdec-mix` | all four caught, M44 by an assertion of `sfec_pfront_chk` |
| M47 to M50 | `sfec_pscl` | `test-pscl` | all four caught |
| M51 to M54 | `sfec_penc` | `test-top-penc-mix` | all four caught |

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
| `sfec_ldctl`, 384 lanes | 191,232 | 25,374 | +802 ps | `make synth SFEC_TOP=sfec_ldctl` |
| `sfec_ldcore`, 384 lanes | 638,140 | 167,644 | +856 ps | `make synth SFEC_TOP=sfec_ldcore` |
| `sfec_ldenc` | 120,919 | 22,771 | +927 ps | `make synth SFEC_TOP=sfec_ldenc` |
| `sfec_pfront` | 133,247 | 28,122 | +1,297 ps | `make synth SFEC_TOP=sfec_pfront` |
| `sfec_penc` | 84,913 | 9,922 | +760 ps | `make synth SFEC_TOP=sfec_penc` |
| `sfec_pscl` | 634,321 | 84,056 | +512 ps | `make synth SFEC_TOP=sfec_pscl` |
| `sfec_top`, 384 lanes, this tree before the last three RTL changes (see Known issues) | 2,737,853 | 597,093 | +108.3 ps | `make synth` |

The engine's run took 33 minutes and 3.1 GB. The worst slack is taken after the
electrical repair of `syn/timing.tcl`. For `sfec_harq`, `sfec_ldctl` and `sfec_ldrr`
it is a path from or to a port, measured against the 0.9 ns port budget; their worst
paths between registers have +1,195, +1,887 and +1,617 ps. In `sfec_ldcore` the paths
into the falling-edge registers of the store and the Q buffer have at least +1,020 ps
of their half cycle and the paths out of them at least +856 ps, which is the unit's
worst. The `sfec_pscl` figure is from its RTL before three small list-decoder fixes
(see Known issues), the others from this tree.

### Layout

`make pnr SFEC_TOP=<unit>` takes one unit through the stock OpenROAD flow from the
one `syn/config.mk` and `syn/constraint.sdc`, with separate minimum and maximum delays
on every port, and then times the routed design with extracted parasitics at the WC
and BC corners (`syn/corners.tcl`). Units under 40,000 cells after synthesis are laid
out whole (`sfec_host`, `sfec_tbcrc_enc`), `sfec_ldcore` and `sfec_ldctl` at a reduced
lane count (`SFEC_LANES`), and the others need reduced configurations. `make
pnr-report` prints the layout table from the flow's reports and fails on a missing
report, an unparsed line, a corner report older than the routed design or a layout
that is not clean. Hold at the macro clock pins is checked with 80 ps of clock
uncertainty, 50 ps elsewhere, because detailed routing took up to 20 ps of hold from
the register-file pins of `sfec_host` after the flow had repaired hold on global-route
parasitics. `SFEC_CORES` sets the flow's thread count; fewer threads cut the memory of
detailed routing. No layout on the present constraints has reached the end, so
`make pnr-report` prints no table yet (see Known issues).

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness found
by a test, a probe or by reading the design.

- The full-size `sfec_top` (384 lanes) was synthesized from this tree before three RTL
  changes (the HARQ blocker mask, the planner's four-bit divisions and the polar
  build's search stage). `make synth` took 3 hours 16 minutes of Yosys with a peak of
  11.9 GB and about 20 minutes of timing. It meets 3.0 ns before placement with +108.3
  ps after electrical repair and no violating endpoint. The 14 endpoints under +335 ps
  are all in the lightest-row search of `sfec_polar_build` in `sfec_penc`, which the
  third change moved into its own stage (+760 ps in the unit's own run); the next are
  in `sfec_pscl`'s path ordering at +593 ps. Before the repair the worst slack is
  −219.5 ps, all of it at the read enables of the 90 path-memory tiles of `sfec_pscl`,
  driven by one gate.
- No block has been laid out to the end on the present constraints.
  `make pnr SFEC_TOP=sfec_host` (whole, 28,190 cells with 9 macros, 4,498 um2 after
  placement) routed every net with no DRC violation before the macro hold margin
  above, with setup +657 and +929 ps and hold +49.9 and −19.9 ps (TNS −157.5 ps) at
  WC and BC from `syn/corners.tcl`. With the margin, hold is met through global
  routing (restarted from clock-tree synthesis on the placed design, not from
  synthesis), but detailed routing, which needs about 9.5 GB, was stopped or killed
  for memory three times beside the full-size synthesis.
- `make pnr SFEC_TOP=sfec_ldcore SFEC_LANES=32` (46,007 cells, 30 macros) stops in
  clock-tree synthesis after two attempts. The check-node store and the Q buffer now
  meet hold, but the LLR bank write-data pins miss it by up to 228 ps at 807 endpoints:
  the macro clock arrives about 176 ps after the driving flops. Hold repair fixes them
  with 4,497 buffers, but 13 cannot be placed beside the bank macros, and grouping the
  macro clock sinks left two clock buffers unplaced.
- `make pnr SFEC_TOP=sfec_tbcrc_enc` (whole, 27,448 cells) reached global routing with
  setup +811 ps and hold +0.26 ps and has not been detail-routed. `sfec_dma`,
  `sfec_tbcrc`, `sfec_ldrr`, `sfec_harq`, `sfec_ldctl`, `sfec_ldenc`, `sfec_pfront`
  and `sfec_penc` have not been laid out, and `sfec_pscl` has no reduced configuration
  for layout, because its sizes are package constants used in types across eleven
  files.
- The LLR bank write inputs of `sfec_ldcore` are not registered on the falling edge
  beside the macros as the check-node store's and the Q buffer's are, and they fail
  hold in the 32-lane layout (see the layout item).
- The `sfec_pscl` synthesis figure is from its RTL before three small list-decoder
  fixes. A rerun on this tree was stopped after 20 minutes in ABC on the LLR memory
  block, for lack of time beside the full-size synthesis.
- `make gate-test` and `make gate-reset` have not run on an `sfec_top` netlist. The
  reset check from X passed on the netlist of `sfec_host`. Measured there, a Verilator
  build gives 1.2 kB of C++ per cell and Icarus needs 11 kB of memory per cell, so the
  full top needs about 2 GB of C++ and about 19 GB for Icarus. `test-top-gate` runs
  the same test on the RTL in CI.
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
  counted as missed, not excluded. The tests listed as known failures write no
  coverage data.
- The BG2 R = 0.9 gap of +0.247 ± 0.018 dB (`make bler-precise`) meets the 0.25 dB
  target on the point estimate, but 0.25 dB lies within one standard deviation.
- CI took 75 minutes 53 seconds on two cores of a loaded machine, over the 60-minute
  limit and far from the half hour the requirements aim at. The largest shares were
  the first top-level planted fault (M35, 25 processor-minutes, because its copy
  rebuilt the whole top instead of taking it from the shared compiler cache; the
  cause is not found), `make elab` (9 processor-minutes and 14 minutes of wall time
  under memory pressure), the HARQ unit testbench (8.5 processor-minutes) and the 20
  top-level planted faults (68 processor-minutes in all). The run has not been
  repeated on an idle machine.
- A combining job on another region, rung before a job that sets the HARQ sticky flag
  has completed, may combine or fail with HARQ_DEP (interface specification, HARQ).
  The harness's check that a HARQ_DEP job read no HARQ data credits each read burst
  to every combining job whose region holds it, so it is exact only while no other
  job reads an overlapping region at that time.
- The harness bounds engine busy only by the cycles from the first LLR read to the
  last payload write of the timed jobs. The throughput runs never stall writes, so
  they do not tell the busy definition from the older one that counted output
  waits. `HARQ_CTRL[0]` is tested only with no jobs in flight.
- A TB whose blocks do not fit one HARQ batch (more than nine blocks of 113 stored
  beats, or more than three at the largest stride of 297) turns from writes back to
  reads inside the TB, which costs the batch's write-back, a write response and a read
  latency (`make test-harq`: 1,062 cycles a block for four 297-beat blocks).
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
- The DMA-client rules are still written out in `sfec_host_chk`, `sfec_harq_chk` and
  `sfec_ldrr_chk` instead of the shared client checkers.
- The Q buffer of `sfec_ldcore` has one falling-edge write-enable flop and one set of
  address flops for all 54 of its tiles (969 ps slew before placement at 384 lanes),
  unlike the check-node store's flops per 32-lane group.
- The UCI BLER figures cover PC bits only up to N = 256, where codes with PC bits
  exist. The design review's polar case (R2-1) is checked against the model, not
  against the floating-point decoder.
- py3gpp 0.6.0 has defects that the test generators work around and state where they
  do: `nrLDPCEncode` fails for BG2 with Z ≤ 64, `nrRateMatchLDPC` takes one layer and
  no limited Ncb, `nrRateRecoverLDPC` fails when E is a multiple of the buffer length,
  and `nrCRCEncode` is too slow for blocks over 20,000 bits (a table CRC checked
  against it on a prefix is used there).
