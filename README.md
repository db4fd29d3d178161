# Soltau-FEC

Soltau-FEC is a 5G NR channel-coding offload block in SystemVerilog. Software posts
64-byte descriptors on four rings. The block fetches them and their data over one
512-bit AXI4 master port, runs the job and writes the results and a completion record
back to memory. It runs on one clock, targeting 333 MHz on ASAP7. Release 1.0 is
commit e8472d6. This tree adds the write-path bypass of the LDPC engines, the first part
of the orthogonal row pairs of BG1 that release 1.1 is to bring, and a hold before a
packed group closes on an idle engine. It also offers the W beats of a write burst on the
memory port without waiting for their AW, as AXI allows, gates only the block's own
ports with the reset, times the reset in `make synth`, counts the ports' minimum
delays from the clock tree at each corner and registers the write data of the
encoder's codeword banks on the falling edge. `make pnr` lays out every layout piece.
The pairs themselves are not built yet.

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
  round-robin fetch, level interrupts and performance counters; a 512-bit AXI4 master
  with 32 read slots of 16 beats. An error response aborts the job.
- LDPC decode: TB planning after TS 38.212 with limited-buffer rate matching, rate
  recovery at 32 LLRs a cycle, HARQ combining at 6 bits per LLR with a
  read-after-write interlock, two layered min-sum engines with early termination,
  packing of small-Z blocks (a group that is not full closes on an idle engine after
  16 cycles without a new block) and a write-path bypass that lets a read follow the write
  decision of its column by one cycle, and TB CRC over blocks that finish out of order.
- LDPC encode: segmentation, extension rows only as far as E reaches, rate matching
  and the bit interleaver.
- UCI polar decode: segmentation, PC bits, puncturing, shortening and repetition,
  and an SCL decoder with L = 8, 64 processing elements per path and CRC-aided
  selection.
- DCI and PBCH polar encode with CRC24C and the RNTI mask, N up to 512, E up to
  1,728. The PBCH payload interleaver stays in software.

## Repository layout

`rtl/` the design, a folder per unit (`rtl/sfec.f` for synthesis, `rtl/sfec_sim.f`
adds the RAM models); `dv/model/` the C++ reference model; `dv/tb/` the top-level
harness and tests; `dv/unit/` unit testbenches; `dv/tests/` case generators;
`dv/mutants/`, `dv/formal/`, `dv/coverage/`, `dv/gate/` planted faults, proofs,
coverage and gate-level runs; `doc/` the interface specification, design notes,
verification notes and design review; `include/sfec_regs.h` the register header;
`syn/` the OpenROAD flow configuration, constraints and scripts.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy, g++,
ccache and Python 3.11 with py3gpp 0.6.0 and NumPy. `.ci/run` installs the Python
packages and ccache and runs `make ci`: every simulation model built once with
coverage, lint, elaboration, the formal jobs, every test and every planted fault, and
the coverage merge. Failing tests would be listed in `dv/known_failures.txt` (empty).
`make test-<name>` runs one test. Run by hand: `make coverage`, `formal`, `mutants`,
`bler`, `bler-precise`, `bler-polar`, `synth`, `pnr`, `pnr-<piece>`, `layout`,
`pnr-report`, `gate-test`, `gate-reset` and `gate-rtl`.

## Measured results

The targets are the specification's, listed with their conditions in the design notes
(Targets). Engine busy leaves out the cycles in which a decoded block waits for room
in the output buffer (interface specification, Global registers). Figures that no
target names are in the design notes (Measured results).

| Measure | Target | Measured | Run |
| --- | --- | --- | --- |
| Decoded throughput, 200 BG1 blocks in the target's conditions | 4.0 Gb/s | 7.55 Gb/s (74,297 cycles) | `make test-top-throughput` |
| Engine busy in that run | 85% each | 97.6% and 97.6% | `make test-top-throughput` |
| The same blocks as RV2 retransmissions, Ncb 9,600 | 85% | 7.55 Gb/s (74,322 cycles), 97.5% and 97.5% | `make test-top-throughput-retx` |
| 200 one-block retransmissions, Z = 384 | 85% | 7.55 Gb/s (74,319 cycles), 97.6% and 97.6% | `make test-top-throughput-retx1` |
| 25 combine-only TBs of eight blocks, Z = 384 | 85% | 7.55 Gb/s (74,328 cycles), 97.5% and 97.5% | `make test-top-throughput-combine` |
| 200 one-block retransmissions, Z = 96, RV2, G = Ncb = 25Z, four to a bank | 85%, and 5.64 Gb/s (release 1.0) | 92.9% and 92.9%, 6.39 Gb/s, 109 cycles a block, 4.00 blocks a group | `make test-top-throughput-z96` |
| The same at Z = 192, two to a bank | 85% | 95.9% and 95.9%, 7.11 Gb/s, 197 cycles a block, 2.00 blocks a group | `make test-top-throughput-z192` |
| Busy counter rise in three 12,000-cycle W stalls | blocks inside times cycles a block | 2,105, 2,721 and 2,534 against 7,250, 7,975 and 7,250 (5.20 Gb/s, 67.2% busy, targets not applied) | `make test-top-throughput-stall` |
| LDPC BLER 1e-2 gap to py3gpp, 8 iterations, BG1 R = 1/3, 1/2, 0.9 and BG2 R = 1/3, 1/2, 1,400 frames a point | 0.25 dB | −0.17, −0.07, +0.03 and −0.07, −0.01 dB (about ±0.05 dB) | `make bler` |
| The same, BG2 R = 0.9 | 0.25 dB | +0.247 ± 0.018 dB (model 5.544 ± 0.011, py3gpp 5.297 ± 0.014 dB), model of commit b013034 | `make bler-precise` |
| UCI BLER 1e-2 gap to the project's floating-point SCL decoder in NumPy (py3gpp has no list decoder), L = 8, A = 12, 19, 300, 20,000 frames or 100 errors a point | 0.25 dB | +0.03, +0.01 and +0.02 dB | `make bler-polar` |
| SCL decoder, N = 1,024, A = 300, E = 1,000 | 4,096 cycles | 2,387 cycles | `make test-pscl` |

## Sign-off

Release 1.0 is commit e8472d6, whose `rtl/` had not changed since commit 152924d. Every
release 1.0 run was taken on that `rtl/`, except two layout pieces that predate changes
leaving their logic unchanged (design notes, Layouts). This tree changes `rtl/` in
`sfec_ldctl` and `sfec_ldcore` (the write bypass and the dispatch's hold), in the write
engine of `sfec_dma` (the W stream), by the reset gating in every unit but
`sfec_ldrr`, `sfec_ldcore` and `sfec_pscl`, and last in the codeword banks of
`sfec_ldenc`, which take their write data on the falling edge. The rows and pieces
marked "this tree" were run on it, and the others are release 1.0's. For the units
that this tree leaves alone they still hold. The full-size synthesis and the
gate-level runs predate the last change and were not run again.

A layout is clean with every net routed, no router DRC violation and no negative setup
or hold slack at the WC and BC corners. Every layout runs from the one `syn/config.mk`
and `syn/constraint.sdc`, the large units in pieces and `sfec_ldcore`, `sfec_ldctl` and
`sfec_pscl` at reduced sizes (design notes, Layout pieces). `make pnr` lays out all 39
pieces one after another, each with the settings that `syn/pieces.mk` gives it, and
fails unless every one is clean. `make pnr-<piece>` lays out one piece, named after its
build folder. `make pnr` has not been run whole. Each piece below was laid out on its
own with the variables and settings that `syn/pieces.mk` gives it, except where Known
issues says otherwise. Release 1.0's layouts ran under the earlier port minimum delays
of that file (500 ps at inputs and 20 ps at outputs, from the clock port). The pieces
marked "this tree" ran under the present ones, which count from the clock's arrival at
the unit's flops (design notes, Synthesis and timing), with the hold repair's buffer
limit raised and, in the later layouts, the repair aiming 10 to 20 ps over zero rather
than 5 (design notes, Flow settings, Layout status). `sfec_polar_build` at the sizes of
`sfec_penc` has no layout under the present port budgets.

| Check | Requirement | Result | Run |
| --- | --- | --- | --- |
| Synthesis of `sfec_top`, 384 lanes, slow corner, before placement, the reset timed, this tree before the encoder's falling-edge bank data | 3.0 ns | met, +76.3 ps (`rst_n` into a falling-edge read enable of the DMA read buffer), +488.5 ps without `rst_n`, 2,926,258 cells, 1,059 macros. Before the port-only reset gating: missed, −337.6 ps on 1,182 endpoints from `rst_n`. Release 1.0 (commit 8abe525, `rst_n` a false path): met, +445.8 ps | `make synth` |
| Synthesis of the reduced top, the reset timed, this tree | 3.0 ns | met, +76.3 ps, +488.5 ps without `rst_n`, 1,181,904 cells, 318 macros | `make synth SFEC_LANES=32 SFEC_PSCL_LANES=16 SFEC_PSCL_LOG2N=8` |
| Synthesis of `sfec_ldctl`, 384 lanes, with the dispatch's hold and the reset timed, this tree | 3.0 ns | met, +780.7 ps, 192,213 cells | `make synth SFEC_TOP=sfec_ldctl` |
| Synthesis of `sfec_ldcore`, 384 lanes, with the write bypass, `rst_n` a false path | 3.0 ns | met, +226.2 ps | `make synth SFEC_TOP=sfec_ldcore` |
| Synthesis of `sfec_dma_write` with W ahead of AW and the reset timed, this tree | 3.0 ns | met, +682.0 ps, 17,330 cells | `make synth SFEC_TOP=sfec_dma_write` |
| Synthesis of the other units that this tree changes, the reset timed, this tree | 3.0 ns | met, least +68.4 ps (`sfec_dma_read`, `rst_n` into a falling-edge read enable) | `make synth SFEC_TOP=<unit>`, design notes (Unit synthesis) |
| Layout of `sfec_host`, whole | clean | clean on release 1.0, least setup slack +643.8 ps, least hold slack +0.7 ps; this tree: clean, +558.6 ps and +4.3 ps | `make pnr`, design notes (Layouts, Layout status) |
| Layout of `sfec_tbcrc_enc`, whole | clean | clean on release 1.0, least setup slack +519.0 ps, least hold slack +3.5 ps; this tree: clean, +614.5 ps and +0.5 ps | `make pnr`, design notes (Layouts, Layout status) |
| Layout of `sfec_dma`, 2 pieces | clean | clean before the W stream that may lead AW, least setup slack +262 ps, least hold slack +4 ps; this tree: both clean, `sfec_dma_write` +720 ps and +3 ps, `sfec_dma_read` +270.0 ps and +4.7 ps at its second attempt (the first missed BC hold by 3.8 ps) | `make pnr`, design notes (Layouts, Layout status) |
| Layout of `sfec_tbcrc`, 2 pieces | clean | clean, least setup slack +518 ps, least hold slack +1 ps; this tree: both clean, `sfec_tbcrc_table` +394.6 ps and +6.1 ps, the rest +549.7 ps and +2.1 ps | `make pnr`, design notes (Layouts, Layout status) |
| Layout of `sfec_ldrr`, 5 pieces | clean | clean, least setup slack +96 ps, least hold slack +4 ps; this tree: all five clean, `sfec_ldrr_transpose` +1,356 ps and +3 ps, `sfec_ldrr_store` +132.2 ps and +3.2 ps, `sfec_ldrr_align` +809.6 ps and +3.5 ps, `sfec_ldrr_readout` +878 ps and +0.0 ps, the rest +574.1 ps and +11.5 ps | `make pnr`, design notes (Layouts, Layout status) |
| Layout of `sfec_harq`, 5 pieces, the writer's beat buffer at one eighth of its width | clean | clean, least setup slack +48 ps, least hold slack +2 ps; this tree: `sfec_harq_merge` not clean, +103.1 ps setup, BC hold −0.5 ps, `sfec_harq_track` clean, +1,291.9 ps and +3.7 ps, the writer without its buffer clean, +788 ps and +3 ps, the beat buffer clean, +471 ps and +2 ps, the rest clean at its third attempt, +322.3 ps and +10.2 ps | `make pnr`, design notes (Layouts, Layout status) |
| Layout of `sfec_ldctl`, 2 pieces at 32 lanes | clean | clean on release 1.0, least setup slack +627.2 ps, least hold slack +2 ps; this tree: both clean, `sfec_ldctl_engine` +852.9 ps and +4.8 ps, the dispatch +638.3 ps and +2.4 ps | `make pnr`, design notes (Layouts, Layout status) |
| Layout of `sfec_ldcore`, whole at 32 lanes | clean | clean on release 1.0, least setup slack +456 ps, least hold slack +1 ps; this tree: clean, +432.1 ps and +2.5 ps | `make pnr`, design notes (Layouts, Layout status) |
| Layout of `sfec_ldenc`, 5 pieces | clean | clean, least setup slack +339 ps, least hold slack +2 ps; this tree: `sfec_ldenc_code` without its shifter clean, +612.1 ps and +7.5 ps, `sfec_ldcore_shifter` clean, +1,294.4 ps and +5.8 ps, `sfec_ldenc_out` clean, +715.2 ps and +6.3 ps, `sfec_ldenc_load` clean, +753.3 ps and +6.7 ps, the rest with the banks' falling-edge write data clean, +394.2 ps and +0.4 ps | `make pnr`, design notes (Layouts, Layout status) |
| Layout of `sfec_pfront`, 4 pieces | clean | clean, least setup slack +292 ps, least hold slack +0.3 ps; this tree: all four clean, `sfec_polar_build` +1,011.8 ps and +7.1 ps, `sfec_pfront_recover` without its column table +167.3 ps and +7.9 ps, the column table (`sfec_ram_1r1w`, 15 bits by 256) +1,003.3 ps and +7.6 ps, the rest without the build and the recovery +414.6 ps and +2.2 ps | `make pnr`, design notes (Layouts, Layout status) |
| Layout of `sfec_pscl`, 8 pieces at 16 lanes and N up to 256, `sfec_pscl_llr` at 8 lanes | clean | clean, least setup slack +15 ps, least hold slack +3 ps; this tree: `sfec_pscl_sort` clean, +452 ps and +4 ps, `sfec_pscl_order` clean, +439 ps and +3 ps, `sfec_pscl_llr_path` clean, +306 ps and +4 ps, `sfec_pscl_load` clean, +244.3 ps and +0.8 ps, `sfec_pscl_beta` clean, +728.8 ps and +8.3 ps, `sfec_pscl_paths` without its sorter clean, +109.8 ps and +6.8 ps, `sfec_pscl_llr` at 8 lanes clean, +89.0 ps and +8.0 ps, the rest clean, +55.9 ps and +1.9 ps | `make pnr`, design notes (Layouts, Layout status) |
| Layout of `sfec_penc`, 3 pieces | clean | clean, least setup slack +143 ps, least hold slack +3 ps; this tree: the rest without `sfec_penc_code` clean, +934 ps and +4 ps, `sfec_penc_code` without `sfec_polar_build` clean, +141.6 ps and +0.8 ps | `make pnr`, design notes (Layouts, Layout status) |
| Gate-level test on the reduced top's netlist, this tree before the encoder's falling-edge bank data | test `gate` passes | passed, 7 jobs in 2,191 cycles as on the RTL | `make gate-test` |
| Gate-level reset from X on that netlist | every control output known | all known, ID read after 86 cycles | `make gate-reset` |
| Line and branch coverage, cover points, this tree | 90% each, all | 95.5% of lines (3,022 of 3,164) and 98.6% of branches (2,137 of 2,168), lowest unit `common`, 84.0% and 95.8%; all 41 cover points of the plan | `make coverage-check` in `make ci` |
| Planted faults M01 to M65 (M55, M56 placed by hand), this tree | caught or equivalent, two waived at most | all caught but M05, M06, M32, M38 (equivalent by eqy), M33, M57, M62 (unobservable by SymbiYosys), M18, M30 (waived) | `make mutant-<id>` in `make ci` |
| Proofs of host completions, FIFOs, M33, M57, M62, this tree | proof | proved for traces of any length | `make formal-host_cpl`, `formal-fifo`, `formal-m33`, `formal-m57`, `formal-m62` |
| Proofs of fetch, DMA read order, HARQ interlock, this tree | proof | bounded, 16, 14 and 12 cycles from reset | `make formal-host_fetch`, `formal-dma_read`, `formal-harq` |
| CI on a clean clone, two cores, this tree | half an hour (aim), 60 minutes at most | missed: 1 h 18 min 48 s, 198 of 198 targets passed, 133.5 processor-minutes in the targets, commit bd2950f (whose `rtl/` and `dv/` are this tree's), `taskset -c 0,1` on an 8-core machine, 1-minute load average 1.73 at the start, as a layout ended its last two minutes; commit b9a5156 before the encoder's bank change: 38 min 59 s at 65.2 processor-minutes; release 1.0: 41 min 4 s, 182 of 182 | `.ci/run` under `taskset -c 0,1` |

## Known issues

- The orthogonal row pairs of BG1, the rest of release 1.1, are not built, so rows 20 to 45 still issue one circulant a cycle (design review, Review of the orthogonal row pairs).
- Under the present port minimum delays 37 of the 39 layout pieces are clean on this tree, so `make pnr` fails. `sfec_harq_merge` misses BC hold by 0.5 ps at its first attempt, and its second, with the repair aiming 15 ps over zero as `syn/pieces.mk` now gives, was not run. `sfec_polar_build` at the sizes of `sfec_penc` has only release 1.0's layout under the earlier port budgets, as it needs the machine alone and its time ran out (Sign-off, design notes, Layout status).
- A piece's inputs are taken to change at the clock's arrival with no clock-to-output time, so the hold repair buffers every short input path and feedthrough of a piece (2,198 hold buffers in the 8,762 cells of the HARQ writer without its buffer), which a layout of the whole block would not need, and tiles whose clock pins the tree reaches about 200 ps after the register that the minimum refers to need hundreds of ps of it on their inputs (design notes, Flow settings, Layout status).
- A write client must give a beat it is asked for within three cycles (`a_w_data_ready` in `sfec_dma_chk`), a bound read from the clients' logic, not proved (design notes, sfec_dma).
- `sfec_pscl_llr` is laid out whole at 8 processing elements per path only, as at 16 its 22,837 ports without the lanes need a die that did not route in 21.7 GB (design notes, Layout pieces).
- The full-size top has no gate-level run, as its netlist needs about 32 GB in Icarus (verification notes, Gate-level tests).
- The worst path of both tops runs from `rst_n` into a falling-edge read enable of the DMA read buffer, with +76.3 ps against a reset input delay of 1,200 ps, and without the reset the buffer's half-cycle read address path has +488.5 ps (design notes, Top-level synthesis).
- Paths between the layout pieces of a unit, and the HARQ beat buffer's fanout to its 16 groups, are timed only in the unit's synthesis (design notes, Layout pieces).
- The LDPC encoder's codeword banks register only their write data on the falling edge, as their enable would keep only +207.5 ps of a half cycle, so the enables and columns of the banks still need hold buffers against the tiles' later clock (design notes, RAMs).
- The full-size `make synth` and the gate-level runs on the reduced top were not run again after the codeword banks took their write data on the falling edge, for lack of machine time beside the layouts. `make synth SFEC_TOP=sfec_ldenc` and the reduced top's synthesis were, with unchanged worst paths (design notes, Top-level synthesis).
- `make pnr` has not been run whole, as its 39 layouts take about 34 hours on this machine. Its pieces ran on their own with fewer threads than its default of `nproc`, and the layouts that predate the clock pin's keep-out placed that pin with the others (design notes, Flow settings, Layout status).
- The fetch, DMA read and HARQ interlock proofs are bounded, as longer runs gave no result in time (verification notes, Formal proofs).
- `make formal-harq` reads a plain stand-in for the grouped HARQ beat buffers, as no property reads their data (verification notes, Formal proofs).
- M33's proof leaves one step argued, and M44 is caught only by an assertion, as it does not show at the ports (verification notes, Planted-fault results).
- CI took 1 h 18 min 48 s on two cores on this tree, over the 60 minutes that a landing may take and the half-hour aim. Its targets took 133.5 processor-minutes against 65.2 at commit b9a5156 (38 min 59 s), and targets that this tree's changes do not touch, such as `formal-dma_read` (523 s against 340), were as much slower, so the cause is not established (verification notes, Running the tests).
- The BG2 R = 0.9 gap meets 0.25 dB on the point estimate only, as the target lies within one standard deviation (verification notes, Reference model).
- A ring whose `DESC_PROD` or `CPL_CONS` moves backwards every second cycle waits until those writes stop (interface specification, Arbitration).
- A combining job on another region, rung before the job setting the HARQ sticky flag completes, may combine or fail (verification notes, Top-level harness).
- A poison decision up to 2 cycles past the bound goes unseen in `test-top-harq-clear-flight` (verification notes, What is not verified).
- A read by a HARQ_DEP job is named only where no other job in flight shares the beat, as all share one AXI ID (verification notes, Top-level harness).
- The test `gate` misses some wrong build sizes and cannot run with N up to 128, because of its job sizes (verification notes, Gate-level tests).
- A TB of more than nine 113-beat blocks, or three of 297, pays a HARQ write-back turn inside the TB (design notes, Batches).
- A failing job still reads the stored HARQ values of its blocks already decided, which were read ahead (design notes, Batches).
- The planner's time per TB is counted, not measured, at about 50 cycles for one block (design notes, sfec_tbcrc).
- Rate recovery reads LLRs block by block, so a beat shared by two blocks is read twice (design notes, sfec_ldrr).
- A ring gets at most one descriptor every third cycle, as the host's queue RAM refills its output register in two (design notes, sfec_host).
- The Q buffer of `sfec_ldcore` takes 60 tiles per engine instead of 54, one RAM per 32-lane group (design notes, sfec_ldcore).
- The list decoder and polar encoder take one codeword at a time, the decoder with a set-up cycle per f or g (design notes, Polar list decoder, Polar encoder).
- The polar front end recovers one LLR a cycle and holds one codeword, which sets its rate (design notes, Polar front end).
- The LDPC encoder computes one circulant a cycle whatever Z is, so small-Z TBs at low rates are parity-bound (design notes, Cycles).
- Ring 1 has a second copy of the planner, which reads its descriptors as decode descriptors (design notes, Encode side of the TB unit).
- PC bits enter the UCI BLER figures only up to N = 256, as no code with PC bits is longer (verification notes, What is not verified).
- The design review's polar case R2-1 is checked against the model only, in `test-pscl` (verification notes, What is not verified).
- The test generators work around four defects of py3gpp 0.6.0 (verification notes, Reference implementations).
