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
unit and top-level test, and each planted fault of the units whose tests pass, one
target per fault. The runner starts one target per core that the process may use, so
`taskset` limits it, and it prints each target's wall and processor time. It ends with
a line of passed and failed counts. Tests that fail today are listed with their
reasons in `dv/known_failures.txt`. Single tests run as `make test-<name>`, for
example `make test-top-dec-multi`; `make test` runs them all. `BUILD=<folder>` moves
every build out of `build/`.

These targets run outside CI:

| Target | What it runs |
| --- | --- |
| `make formal` | SymbiYosys proofs of the FIFOs and of the DMA read ordering, and Verilator runs of the same properties as concurrent assertions |
| `make coverage` | every unit and top-level test again with line and branch coverage, and the test plan's cover points |
| `make mutants`, `make mutants-<unit>` | the planted faults with clean reference runs first |
| `make bler`, `make synth`, `make pnr` | BLER curves, synthesis and layout |

CI time was measured with `.ci/run` on a copy of the tree under `taskset -c` to two
cores, with an empty home folder, on a shared 8-core machine that other jobs kept at
a load average of 25 to 57, so the wall times are upper bounds. On the tree before
the LDPC encode and polar pipelines the run took 67 minutes and failed (four targets
ran past the runner's limit) before the changes listed in `doc/verification.rst`
(Running the tests, Planted faults), and 94 minutes with all 84 targets passing after
them, about 34 minutes on an idle two-core machine by processor time. The last
`.ci/run` before landing, with every pipeline and its tests, ran on all 8 cores of the
loaded machine in about 32 minutes for everything but two planted faults that have
since left CI. Its targets used about 87 processor-minutes. With the list-decoder
planted faults and the shared builds we estimate about an hour on an idle two-core
machine. The two-core time of this tree was not measured.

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
| Decoded throughput, the same 200 blocks as RV2 retransmissions combining with stored RV0 values and writing back (Ncb limited to 9,600, so RV2 stays within the five rows) | 4.0 Gb/s, applied as for first transmissions | 6.64 Gb/s at 333 MHz (200 blocks in 84,522 cycles) | `make test-top-throughput-retx` |
| Engine busy in the same run | 85% each | 97.5% and 97.5% | `make test-top-throughput-retx` |
| Engine alone, same block | | 824 busy cycles, 97.8 per iteration | `make test-ldcore` |
| Rate recovery, BG1 Z = 384, E = 9,600 | | 325 cycles per block | `make test-ldrr` |
| BLER 1e-2 gap of the bit-exact model to py3gpp's floating-point decoder, 8 iterations, BG1 R = 1/3, 1/2, 0.9 | 0.25 dB | −0.17, −0.07, +0.03 dB | `make bler` |
| The same for BG2 R = 1/3, 1/2, 0.9 | 0.25 dB | −0.07, −0.01, +0.24 dB | `make bler` |
| Line and branch coverage, unit and top-level tests, on the tree before the LDPC encode and polar pipelines | 90% | 96.2% (1,863 of 1,936 points), lowest unit `sfec_ldcore` 88.4% | `make coverage` |
| Cover points of the test plan reached | all | 7 of 9 | `make coverage` |
| SCL decoder, N = 1,024, L = 8, A = 300, E = 1,000, first input beat to last output beat | 4,096 cycles | 2,387 cycles | `make test-pscl` |
| BLER 1e-2 gap of the bit-exact model to a floating-point SCL decoder with L = 8, UCI A = 12, 19, 300 (E = 64, 240, 1,000) | 0.25 dB | +0.02, +0.02, +0.01 dB | `make bler-polar BLER_ARGS=--quick` |
| LDPC encode, BG1 Z = 384, rate near 1/3, doorbell to completion | | 1,222 cycles for one block, 627 per block in a four-block TB | `make test-top-enc-cycles` |
| The same at rate near 0.9 | | 618 cycles for one block, 292 per block in a four-block TB | `make test-top-enc-cycles` |
| Polar encode, DCI AL 1 and AL 16, doorbell to completion | | 93 and 96 cycles for one job, 72 and 73 per job back to back | `make test-top-enc-cycles` |

The LDPC BLER points use 1,400 frames per point on the py3gpp side, good to about
±0.05 dB, so the BG2 R = 0.9 figure sits at the edge of the target. The UCI points
stop at 3,000 frames or 50 errors (`--quick`); the longer run of `make bler` was not
finished. `make bler` and `make bler-polar` are not part of CI.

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
time to a copy of the tree, never to the product. `make mutants` runs them all,
`make mutant-<id>` runs one, and CI runs the rows of the units in `MUTANT_UNITS`.

| Rows | Unit | Test | Result |
| --- | --- | --- | --- |
| M01 to M30 | common, host, dma, tbcrc, ldrr, ldctl, ldcore | each unit's own | 26 caught, M05 and M06 proved equivalent by eqy, M18 and M30 waived as equivalent with the reasons in `dv/mutants/waivers.tsv` |
| M31 to M34 | `sfec_harq` | `test-harq` | M31 and M34 caught, M32 and M33 survive (known issues) |
| M35 to M38 | `sfec_ldenc` | `test-top-enc-mix` | all four survive, run outside CI (known issue) |
| M39 to M42 | encode side of `sfec_tbcrc` | `test-top-enc-mix` | M40 caught, M42 survives (known issue), M39 and M41 ran past 11 minutes without a verdict, run outside CI |
| M43 to M46, M51 to M54 | `sfec_pfront`, `sfec_penc` | the mix test of their ring | not run |
| M47 to M50 | `sfec_pscl` | `test-pscl` | all four caught |

CI runs the rows of common, host, dma, tbcrc, ldrr, ldctl, ldcore and pscl whose
test is a unit test. Rows whose test is a top-level test need a full-top build each
and run only under `make mutants`. The HARQ rows stay out of CI while two of them
survive.

### Synthesis

Yosys and OpenROAD on ASAP7 at the slow corner, 3.0 ns clock, after synthesis and
before placement, so without wire parasitics and with an ideal clock. Each unit is
synthesized alone with its interface ports at the top.

| Unit | Cells | Area (um2) | Worst setup slack | Run |
| --- | --- | --- | --- | --- |
| `sfec_ldrr` | 110,358 | 29,082 | +954 ps | `make synth SFEC_TOP=sfec_ldrr` |
| `sfec_harq` | 88,652 | 31,803 | +931 ps | `make synth SFEC_TOP=sfec_harq` |
| `sfec_host` | 22,212 | 4,038 | +809 ps | `make synth SFEC_TOP=sfec_host` |
| `sfec_tbcrc` | 80,570 | 13,092 | +1,129 ps | `make synth SFEC_TOP=sfec_tbcrc` |
| `sfec_dma` | 57,075 | 16,825 | +633 ps after sizing | `make synth SFEC_TOP=sfec_dma` |
| `sfec_ldctl`, 384 lanes | 92,456 | 14,485 | +802 ps | `make synth SFEC_TOP=sfec_ldctl` |
| `sfec_ldcore`, 384 lanes | 624,683 | 164,081 | +358 ps | `make synth SFEC_TOP=sfec_ldcore` |
| `sfec_pscl` | 634,321 | 84,056 | +512 ps | `make synth SFEC_TOP=sfec_pscl` |

The engine is the largest unit. Its run took about an hour and 3.1 GB on a shared,
loaded machine. The `sfec_pscl` figure is from its RTL before three small control
fixes made after the run. `sfec_pfront`, `sfec_penc`, `sfec_ldenc`, the encode side of
`sfec_tbcrc` and the full-size `sfec_top` have not been through `make synth`.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness found
by a test, a probe or by reading the design.

- Every unit now runs at the top level, but `make formal` and `make coverage` are not
  in CI yet. `make formal` took about 7 minutes on two loaded cores (about 5
  processor-minutes). `make coverage` rebuilds every model and reruns every test,
  which about doubles the test part of CI. Coverage has not been measured on the tree
  with the LDPC encode and polar pipelines, and the `sfec_pscl` testbench does not
  write coverage data yet.
- The DMA read-ordering proof is bounded at 12 cycles from reset, enough for each
  client to receive two bursts. The host's completion order and exactly-once rule
  and the HARQ interlock have no formal proof and are checked in simulation only.
- `make coverage` fails: two cover points of the test plan are never reached at the
  top level, a full completion window (`c_cpl_window_full`) and all 32 DMA read slots
  held (`c_dma_slots_exhausted`). The line and branch figure (96.2%) was measured on
  the tree before the LDPC encode, polar decode and polar encode pipelines.
- CI is above the requirements' aims (ten minutes for lint, test and elab, half an
  hour with coverage, formal and planted faults) at an estimated hour on two cores,
  mainly because of the planted faults, each a model build, and the elaboration.
- `make pnr SFEC_TOP=sfec_ldcore SFEC_LANES=32` stops in clock-tree synthesis, after
  three attempts. The first stopped on hold at the input ports (−461 ps), which the
  input minimum delay of 500 ps in `syn/constraint.sdc` now covers, because the
  driving flops sit on the same clock tree. The second and third (the latter with
  `CTS_BUF_DISTANCE = 40`) stopped on hold at the write-data pins of the check-node
  store macros, whose clock arrives late over long wires: 2,002 endpoints, worst
  −220 ps, and hold repair reaches the flow's buffer limit after 9,410 buffers. Setup
  was met after placement (+1,141 ps). No block has been routed, and the gate-level
  test from X has not been run. Timing figures are after synthesis and before
  placement, with no wire parasitics.
- The full-size `sfec_top` has not been synthesized, nor a reduced size of it. The
  engine alone took about an hour, and the top holds two engines and `sfec_pscl`
  (634,321 cells), which we estimate at about 1.7 million cells and two to three
  hours, longer than this session had. `sfec_pfront`, `sfec_penc`, `sfec_ldenc` and
  the encode side of `sfec_tbcrc` have not been synthesized. Their likely long paths
  are the one-cycle 512-bit rotations in `sfec_penc` and the `sfec_pfront` payload
  packer, and the 448- and 512-bit variable shifts and the output packer of
  `sfec_ldenc`.
- `sfec_pscl` is 634,321 cells, far past the 40,000 cells at which a block is laid out
  at reduced size, and no reduced configuration of it exists yet. Its path memory
  uses 90 fakeregfile_32x46 tiles at half depth.
- Before placement, a flop that drives every check-node store tile of a 384-lane
  engine (204 tiles) has a 3.6 ns slew, because the repair before placement does not
  buffer it. Placement has to. The write enable of that store sets the engine's worst
  path (+358 ps) through this slew.
- Planted faults M32 and M33 in `sfec_harq` survive `test-harq` and have neither a
  test nor a proof, and both argued waivers are used. M32 changes a batch-full
  comparison that only a block write-back of 512 beats or more reaches, while the
  largest is 297 beats. M33 changes the reset value of the merge's pack register,
  which the first beat of every block clears.
- Planted fault M42 (encode side of `sfec_tbcrc`) survives `test-top-enc-mix`, which
  encodes only multi-block TBs while the fault changes the byte count of a one-block
  TB. M39 and M41 ran for more than 11 minutes without a verdict under load. Planted
  faults M35 to M38 in `sfec_ldenc` all survive `test-top-enc-mix`, in a run of
  `make mutant-<id>` outside CI, so the encode tests do not yet catch faults in the
  encoder's control of block ends, write responses, serializer walk and column
  count. They have neither a new test nor a proof, and they are not in CI. The rows of
  `sfec_pfront` and `sfec_penc` (M43 to M46, M51 to M54) have not been run and are not
  in CI either, because each needs a full-top build.
- A TB whose blocks do not fit one HARQ batch (more than nine blocks of 113 stored
  beats, or more than three at the largest stride of 297) turns from writes back to
  reads inside the TB. The turn costs the batch's write-back, a write response and a
  read latency. `make test-harq` measures 1,148 cycles a block for four 297-beat
  blocks at 200-cycle latencies, where one batch would take about 870.
- The stored values of the blocks of a batch are read ahead, so a job that fails
  during a batch still reads the stored values of that batch's remaining blocks.
- The planner needs about 72 cycles for a single-block TB without LBRM and about 200
  for a multi-block TB with LBRM, so a stream of tiny TBs is limited to one TB per
  72 cycles.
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
- Jobs that combine without writing back are not read ahead, so each of their blocks
  still pays a read latency.
- The HARQ read-ahead and batching changed the HARQ unit after the design review and
  have not had a review of their own.
- The UCI BLER figures are from the short run (3,000 frames or 50 errors a point).
  Codes with PC bits exist only up to N = 256, so PC bits are tested there only. No
  stimulus holds a surviving path metric at 1,023 after a subtraction, so that
  saturation is not exercised. The design review's polar case (R2-1) is checked
  against the model, not against the floating-point decoder.
- The pipelined reduction of a shift modulo Z is written twice, in `sfec_ldctl_gen`
  and `sfec_ldenc_code`, and the DMA-client assertions of the new checkers repeat
  those of `sfec_tbcrc_chk`. They should become one shared function and one checker.
- The engine busy counters include read-out cycles that wait for room in the output
  buffer.
- The BG2 R = 0.9 BLER gap (+0.24 dB) is within the 0.25 dB target by less than the
  ±0.05 dB uncertainty of the py3gpp points.
- py3gpp 0.6.0 has defects that the test generators work around and state where they
  do: `nrLDPCEncode` fails for BG2 with Z ≤ 64, `nrRateMatchLDPC` takes one layer and
  no limited Ncb, `nrRateRecoverLDPC` fails when E is a multiple of the buffer length,
  and `nrCRCEncode` is too slow for blocks over 20,000 bits (a table CRC checked
  against it on a prefix is used there).
