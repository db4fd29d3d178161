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
  round-robin fetch, level interrupts and performance counters.
- 512-bit AXI4 master with 32 read slots of 16 beats and a separate write tracker.
  An error response aborts the job.
- LDPC decode: TB planning after TS 38.212 with limited-buffer rate matching, rate
  recovery at 32 LLRs a cycle for any E, HARQ combining at 6 bits per LLR with a
  read-after-write interlock, two layered min-sum engines with a hazard scoreboard,
  early termination and packing of two or four blocks at small Z, and TB CRC by
  shift-combine over blocks that finish out of order.
- LDPC encode: segmentation, the extension rows only as far as E reaches, rate
  matching and the bit interleaver.
- UCI polar decode: segmentation, PC bits, puncturing, shortening and repetition, and
  an SCL decoder with L = 8, 64 processing elements per path, lazy path copy, rate-0
  and rate-1 nodes and CRC-aided selection.
- DCI and PBCH polar encode with CRC24C and the RNTI mask, N up to 512 and E up to
  1,728. The PBCH payload interleaver stays in software.

## Repository layout

| Folder | Contents |
| --- | --- |
| `rtl/` | design, one folder per unit, with `.f` file lists (`rtl/sfec.f` for synthesis, `rtl/sfec_sim.f` adds the RAM macro models) |
| `dv/model/` | the C++ transaction-level reference model, callable from Python |
| `dv/tb/` | the top-level Verilator harness and its tests |
| `dv/unit/` | unit testbenches and self-checks |
| `dv/tests/` | the case generators, and in `cases/` the test inputs written here |
| `dv/mutants/` | the planted-fault table and its scripts |
| `dv/formal/` | SymbiYosys jobs and their wrappers |
| `dv/coverage/` | coverage summary, exclusions and the test plan's cover points |
| `dv/gate/` | the gate-level targets |
| `doc/` | the interface specification (ports, registers, numeric rules), design notes, verification notes and design review |
| `include/sfec_regs.h` | register header for software |
| `syn/` | OpenROAD flow configuration, constraints, corner timing and the layout report |

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy, g++,
ccache and Python 3.11 with py3gpp 0.6.0 and NumPy. `.ci/run` installs the Python
packages and ccache and runs the test command:

```
make ci
```

It builds every simulation model once with coverage, then runs lint (Verilator
`-Wall` and slang), the Yosys elaboration check, the formal jobs, every test and every
planted fault under one runner, one target per core, and merges the coverage last. A
test that fails today is listed with its reason in `dv/known_failures.txt`, now empty.

A single test runs as `make test-<name>` (for example `make test-top-dec-multi`), and
`make test` runs them all. `BUILD=<folder>` moves every build out of `build/`. Other
targets, run by hand:

| Target | What it runs |
| --- | --- |
| `make coverage`, `make formal` | every test with coverage and then `make coverage-check`, or every formal job |
| `make mutants`, `make mutants-<unit>`, `make mutant-<id>` | the planted faults, with clean reference runs first |
| `make bler`, `make bler-precise`, `make bler-polar` | BLER curves on the model |
| `make synth`, `make pnr`, `make pnr-report` | synthesis, layout and the layout table |
| `make gate-test`, `make gate-reset` | the top-level test `gate` on a synthesized netlist, and reset from X in Icarus |
| `make gate-rtl` | the test `gate` on the RTL at the sizes of a netlist (`SFEC_LANES`, `SFEC_PSCL_LANES`, `SFEC_PSCL_LOG2N`) |

## Measured results

Targets are those of the design specification (Targets). Engine busy counts the cycles
in which an engine decodes or reads out a block, without the cycles in which a decoded
block waits for room in the output buffer (interface specification, Global registers).

| Measure | Target | Measured | Run |
| --- | --- | --- | --- |
| Decoded throughput, 200 BG1 blocks, Z = 384, five rows, Qm = 4, 8 iterations, ET off, first transmissions with write-back, 200-cycle read latency | 4.0 Gb/s | 6.66 Gb/s at 333 MHz (200 blocks in 84,187 cycles) | `make test-top-throughput` |
| Engine busy in the same run | 85% each | 97.9% and 97.9% | `make test-top-throughput` |
| Engine cycles per block and per iteration in the same run | | 824 and 103 | `make test-top-throughput` |
| The same blocks as RV2 retransmissions combining with stored RV0 values and writing back (Ncb limited to 9,600) | 4.0 Gb/s, 85% busy | 6.66 Gb/s, 97.9% and 97.9% | `make test-top-throughput-retx` |
| 200 single-block retransmissions at Z = 384, each on its own process | 4.0 Gb/s, 85% busy | 6.66 Gb/s (84,251 cycles), 97.8% and 97.8% | `make test-top-throughput-retx1` |
| 25 combine-only TBs of eight blocks at Z = 384 | 4.0 Gb/s, 85% busy | 6.66 Gb/s (84,199 cycles), 97.9% and 97.9% | `make test-top-throughput-combine` |
| 200 single-block retransmissions at Z = 96, packed four to a bank | 85% busy | 95.2% and 95.0%, 5.63 Gb/s, 124 cycles a block | `make test-top-throughput-z96` |
| 200 single-block retransmissions at Z = 192, packed two to a bank | 85% busy | 97.5% and 95.6%, 6.27 Gb/s, 223 cycles a block | `make test-top-throughput-z192` |
| Rise of the busy counters in each of three 12,000-cycle W stalls of that run, with random W and B backpressure, against blocks seen times busy cycles a block | within the bound | 2,831, 3,344 and 2,798 against 8,240, 9,064 and 8,240 (4.80 Gb/s, 70.5% busy, targets not applied) | `make test-top-throughput-stall` |
| DMA read slots held at the top level | 32 | 32 (host 4, LLR 8, HARQ 13, encode 1, polar decode 6 bursts) | `make test-top-dr1-all-slots` |
| HARQ unit, multi-block jobs at 200-cycle latencies | | 1,063 cycles a block for four 297-beat blocks, 371 for 113-beat blocks | `make test-harq` |
| Rate recovery, BG1 Z = 384, E = 9,600 | | 325 cycles per block | `make test-ldrr` |
| BLER 1e-2 gap of the bit-exact model to py3gpp's floating-point decoder, 8 iterations, BG1 R = 1/3, 1/2, 0.9 and BG2 R = 1/3, 1/2 (1,400 frames a point, about ±0.05 dB) | 0.25 dB | −0.17, −0.07, +0.03 dB and −0.07, −0.01 dB | `make bler` |
| The same for BG2 R = 0.9, points next to 1e-2 good to ±0.02 dB (one standard deviation) | 0.25 dB | +0.247 ± 0.018 dB (model 5.544 ± 0.011 dB, py3gpp 5.297 ± 0.014 dB) | `make bler-precise` |
| SCL decoder, N = 1,024, L = 8, A = 300, E = 1,000, first input beat to last output beat | 4,096 cycles | 2,387 cycles | `make test-pscl` |
| SCL decoder built for layout (16 processing elements per path, N up to 256), 85 codewords bit-exact with the model at the same sizes, N = 256, A = 40, E = 250 | | 788 cycles | `make test-pscl-reduced` |
| SCL decoder at its smallest legal size (8 processing elements per path, N up to 128), 73 codewords bit-exact with the model at the same sizes | | passes, largest codes 520 and 621 cycles | `make test-pscl-smallest` |
| BLER 1e-2 gap of the bit-exact model to a floating-point SCL decoder with L = 8, UCI A = 12, 19, 300 (E = 64, 240, 1,000), 20,000 frames or 100 errors a point | 0.25 dB | +0.03, +0.01, +0.02 dB | `make bler-polar` |
| LDPC encode, BG1 Z = 384, rate near 1/3 and near 0.9, doorbell to completion | | 1,222 and 618 cycles for one block, 627 and 292 per block in a four-block TB | `make test-top-enc-cycles` |
| Polar encode, DCI AL 1 and AL 16, doorbell to completion | | 93 and 96 cycles for one job, 72 and 73 per job back to back | `make test-top-enc-cycles` |
| Line coverage of the design over every test | 90% | 95.5% (2,989 of 3,131 points), lowest unit common 83.7% | `make coverage-check` in `make ci` |
| Branch coverage over the same tests | 90% | 98.5% (2,116 of 2,148), lowest unit common 95.1% | `make coverage-check` in `make ci` |
| Cover points of the test plan reached | all | 33 of 33 | `make coverage-check` in `make ci` |
| Planted faults, M01 to M56 (M55 and M56 placed by hand, on the busy counters and the fetch's round robin) | caught, or proved equivalent, at most two waived | every row caught except M05, M06, M32 and M38 (proved equivalent by eqy), M33 (proved unobservable) and M18 and M30 (waived) | `make mutant-<id>` in `make ci` |
| Formal, host completion writes, FIFOs, planted fault M33 | proof | proved for traces of any length | `make formal-host_cpl`, `formal-fifo`, `formal-m33` |
| Formal, descriptor fetch, DMA read order and progress, HARQ interlock | proof | bounded, 16, 14 and 12 cycles from reset, through a ring's wrap (fetch, one two-entry ring, 20 cycles), for fetch progress (three rings, 26 cycles) and the reuse of a slot-order entry (DMA read at two slots) | `make formal-host_fetch`, `formal-dma_read`, `formal-harq` |
| Synthesis of every unit alone at the slow corner before placement | 3.0 ns | met, lowest slack +177.8 ps (`sfec_ldcore`, 384 lanes), `sfec_pscl` +468.4 ps with 652,893 cells | `make synth SFEC_TOP=<unit>` |
| Synthesis of `sfec_top`, 384 lanes, the same corner, before the last host fetch changes | 3.0 ns | met, +473.2 ps on the mapped netlist and after electrical repair, 2,875,535 cells and 1,057 macros, 3 h 15 min of Yosys at 11.8 GB and 32 min of timing at 13.1 GB | `make synth` |
| Synthesis of the reduced top of the gate-level runs (32 lanes, 16 processing elements per path, N up to 256), the same corner, before the same changes | 3.0 ns | met, +473.2 ps, 1,167,141 cells | `make synth SFEC_LANES=32 SFEC_PSCL_LANES=16 SFEC_PSCL_LOG2N=8` |
| Layout of whole units, `sfec_host` and `sfec_tbcrc_enc` | every net routed, no router DRC, no negative slack at WC and BC | both clean | `make pnr SFEC_TOP=<unit>` |
| Layout at reduced size, `sfec_ldcore` at 32 lanes | the same | clean, 51,608 cells and 30 macros, +456 / +53 ps at WC and +501 / +1 ps at BC (setup / hold), 1 h 12 min, 19.6 GB | `make pnr SFEC_TOP=sfec_ldcore SFEC_LANES=32` |
| Layout in pieces, every other unit (`sfec_ldctl` at 32 lanes, `sfec_pscl` at 16 processing elements per path and N up to 256) | the same for every piece | `sfec_dma` complete (read and write engines clean, the read engine with +262 ps at WC after 21.7 GB of detailed routing) and `sfec_ldctl` complete (dispatch and engine controller clean). Also clean are the TB table of `sfec_tbcrc` (41,326 cells, 13.5 GB), the interlock tracker of `sfec_harq`, four of five pieces of `sfec_ldrr` (transpose, accumulation store with 17.4 GB, align, read-out), the load, the shifter and the output of `sfec_ldenc` (the output with its pins two tracks apart), `sfec_polar_build`, the recovery without its column table and the column table of `sfec_pfront` (43,297 and 50,577 cells, 16.5 and 14.9 GB), the job control of `sfec_penc`, and five pieces of `sfec_pscl` (the lanes of one path, the sorter, the load, the ordering, and the rest at `CORE_UTILIZATION=20`, +15 ps at WC). The others are listed under known issues | `make pnr` with the variables of the design notes |
| Test `gate` on the RTL at 32 lanes, 16 processing elements per path and N up to 256, with a Z = 72 decode and an N = 512 polar decode that such a build rejects | model's results | 7 jobs pass in 2,190 cycles | `make test-top-reduced` in `make ci` |
| Gate-level, reduced top before the last host fetch changes (32 lanes, 16 processing elements per path, N up to 256), the seven-job case | test `gate` passes, every control output known from X | passes (7 jobs in 2,190 cycles, as on the RTL), passes (ID read back after 86 cycles) | `make gate-test`, `make gate-reset` with the sizes of the synthesis |
| CI time on a clean clone, two cores (`taskset -c 0,1`), empty home folder, nothing else running on the 8-core machine | half an hour (aim) | 34 min 21 s, 180 of 180 targets passed, 55.2 processor-minutes in the targets, load average 0.01 at the start | `.ci/run` |

Every layout runs from the one `syn/config.mk` and `syn/constraint.sdc`. The
synthesis and layout figures are detailed in the design notes (Synthesis and layout
results), and the gate-level runs, planted faults and proofs in the verification
notes. `make bler` and `make bler-polar` run outside CI.

## Known issues

- `make pnr` is not passed. Besides the whole units, `sfec_ldcore` at 32 lanes,
  `sfec_dma` and `sfec_ldctl` are complete. Pieces without a clean layout: the rest of
  `sfec_tbcrc` and of `sfec_pfront` (first layouts stopped in clock-tree synthesis,
  second ones stopped for memory), the rest of `sfec_harq` and of `sfec_ldenc` (first
  layouts stopped in global routing), `sfec_harq_merge` and `sfec_harq_writer`
  (stopped for time), `sfec_ldenc_code` without its shifter (stopped for memory), and,
  not yet run, the rest of `sfec_ldrr`, `sfec_pscl_llr` without its lanes,
  `sfec_pscl_paths` without its sorter, `sfec_pscl_beta`, `sfec_polar_build` at the
  sizes of `sfec_penc` and `sfec_penc_code` without it. No piece has had two failed
  layouts. Pieces of 50,000 cells or more, and the accumulation store, need 17 to 22
  GB in detailed routing and run alone.
- The half-cycle read address path of the grouped DMA read buffer has +114.6 ps before
  placement (`make synth SFEC_TOP=sfec_dma_read`), the least of any unit, and +262 ps
  at WC after layout. It is also the worst path of the full-size top, with +473.2 ps
  before placement.
- The HARQ beat buffers are built of the same groups and have not been laid out.
  `make formal-harq` reads a plain
  stand-in for the grouped RAM. A run on the real RAMs with both clock edges proved the
  same in three times the processor time, because no property reads the beat data.
- The paths between the eight layout pieces of the reduced `sfec_pscl` are timed only in
  the synthesis of the whole reduced unit (+672.2 ps, `make synth SFEC_TOP=sfec_pscl
  SFEC_PSCL_LANES=16 SFEC_PSCL_LOG2N=8`), not after layout.
- The full-size top has no gate-level run, because its netlist would need about 32 GB
  in Icarus. The gate-level runs read the reduced top.
- The synthesis of both tops and the gate-level runs predate the last two changes to the
  host's fetch (the capped turn wait and the limit writes of the register block) and
  the RAM groups of the TB CRC payload store and the polar LLR store. The affected
  units have been synthesized again: `sfec_host` +822.6 ps, `sfec_tbcrc` +953.5 ps,
  `sfec_pfront` +268.6 ps (the new half cycle from the LLR read response to the
  store's enable).
- The first layouts of the rest of `sfec_tbcrc` and of the rest of `sfec_pfront`
  stopped in clock-tree synthesis, the hold repair at the flow's buffer limit with
  −16.1 and −156.0 ps left at the write-data pins of their stores. Both stores are now
  in RAM groups, and the second layouts repaired hold to +5.0 ps but were stopped for
  memory in detailed routing, so neither unit is complete.
- The first layouts of the rest of `sfec_harq` and of the rest of `sfec_ldenc` stopped
  in global routing with 7,766 and 129 overflowed edges, after hold repair to +5.0 ps.
  Their second layouts, with more room, have not been run.
- The codeword banks of the LDPC encoder are plain fakeram7 RAMs, because in groups
  their enable kept only +207.5 ps of its half cycle before placement. In the first
  layout of the rest of `sfec_ldenc` the hold repair cleared the macro pins (worst
  −158.6 ps before repair, at the linear buffer's tiles).
- A ring whose `DESC_PROD` or `CPL_CONS` software moves backwards every second cycle
  is not fetched until those writes stop (interface specification, Arbitration). The
  other rings go on.
- The gate case fails a harness given the wrong Z limit or list-decoder size only for
  some wrong sizes (not for 64 lanes or 8 lanes per path on the 32, 16 and 256 build),
  and it cannot run on a build with N up to 128, because its polar decodes have N of
  256 and 512.
- The fetch, DMA read and HARQ interlock proofs are bounded, because longer or unbounded
  runs gave no result in time. They miss the wrap of the 16-bit ring indices, a full
  poison table and a batch closed by count or room, because those sizes are package
  constants. They reach the wrap of a ring's slots only on one ring of two entries, and
  the reuse of a slot-order entry only at two slots, each once near the end of the
  bound. The fetch job's progress bound is checked for 26 cycles with three rings, which
  does not reach the bound of two other rings of weight 3, nor most weights of four
  rings. The bound checkers check the same properties in simulation.
- That `sfec_harq` takes the pack data only with its valid is argued, not proved, in
  the M33 proof. M44 does not show at the ports and is caught by an assertion only.
- CI takes 34 min 21 s on two cores, 4 min 21 s over the half hour aimed at. Besides
  the shared builds, the largest targets are `make formal-dma_read` (291
  processor-seconds), `make elab` (130) and `make formal-host_fetch` (110).
- The BG2 R = 0.9 gap meets the 0.25 dB target on the point estimate only, because the
  target lies within one standard deviation.
- A combining job on another region, rung before a job that sets the HARQ sticky flag
  completes, may combine or fail with HARQ_DEP, as the specification allows.
- The specification lets a HARQ_CTRL[0] clear take effect in any cycle from the
  acceptance of its write to its response, 2 cycles later in this design, so a poison
  decision up to 2 cycles later than the specification's bound goes unseen in
  `test-top-harq-clear-flight` (shown by cutting the harness's bound).
- A read by a HARQ_DEP job is caught by a per-beat count but named only where no other
  job in flight shares the beat, because one AXI ID serves every job's HARQ reads.
- Packed Z = 96 blocks reach 5.63 Gb/s, because a bank's four read-outs share one CRC
  unit (about 116 cycles a group) and the TB table was full in 44% of the cycles.
- A TB of more than nine blocks of 113 stored beats, or three of 297, turns from HARQ
  writes to reads inside the TB and pays a write-back, a write response and a read latency.
- A failing job still reads the stored HARQ values of its blocks already decided,
  because they are read ahead from the early block command.
- The planner's per-TB time is counted, not measured (about 50 cycles for a
  single-block TB with limited buffer, six cycles for each division).
- Rate recovery reads LLRs block by block, so a beat shared by two blocks is read twice.
- The SCL decoder spends a set-up cycle before each f or g operation (about 390 of the
  2,387 cycles), sends a result beat every two cycles and takes one codeword at a time.
- The polar front end recovers one LLR a cycle, so it sets the rate at heavy repetition
  (E up to 32,767), and its 197-kbit LLR store is sized for the largest E. Segment 1
  waits for segment 0 to be sent, and the result write holds the decoder's output
  until its B responses return.
- The polar encoder runs one job at a time.
- The LDPC encoder computes one circulant a cycle whatever Z is, so small-Z TBs at low
  rates are parity-bound (about 330 cycles at A = 1,000, Z = 48, rate 1/3). Ring 1 has
  a full second copy of the planner.
- The host delivers at most one descriptor every third cycle to each ring, because of
  the single output register behind its shared queue RAM.
- The Q buffer of `sfec_ldcore` has one register file per 32-lane group, 60 tiles per
  engine instead of 54.
- PC bits enter the UCI BLER figures only up to N = 256, where such codes exist. The
  design review's polar case R2-1 is checked against the model only.
- The test generators work around defects of py3gpp 0.6.0 (verification notes,
  Reference implementations).
