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

It runs `make lint` (Verilator `-Wall` and slang on the whole design), `make elab`
(Yosys reads the design and checks for latches, loops and undriven or multiply driven
nets) and `make test` (unit and top-level tests, ending with a line of passed and
failed counts). Single tests run as `make test-<name>`, for example `make
test-top-dec-multi`. `make synth` runs the OpenROAD flow's synthesis for ASAP7 and is
not part of CI.

## Measured results

Figures are from the runs named beside them on this repository. Targets are the
customer's.

| Measure | Target | Measured | Run |
| --- | --- | --- | --- |
| Decoded throughput, 200 BG1 blocks, Z = 384, five rows, Qm = 4, 8 iterations, ET off, first transmissions with write-back, 200-cycle read latency | 4.0 Gb/s | 6.29 Gb/s at 333 MHz (200 blocks in 89,180 cycles) | `make test-top-throughput` |
| Engine busy in the same run | 85% each | 97.9% and 97.9% | `make test-top-throughput` |
| Engine cycles per block and per iteration in the same run | | 873 and 109 | `make test-top-throughput` |
| Engine alone, same block | | 824 busy cycles, 97.8 per iteration | `make test-ldcore` |
| Rate recovery, BG1 Z = 384, E = 9,600 | | 325 cycles per block | `make test-ldrr` |
| BLER 1e-2 gap of the bit-exact model to py3gpp's floating-point decoder, 8 iterations, BG1 R = 1/3, 1/2, 0.9 | 0.25 dB | −0.17, −0.07, +0.03 dB | `make bler` |
| The same for BG2 R = 1/3, 1/2, 0.9 | 0.25 dB | −0.07, −0.01, +0.24 dB | `make bler` |
| SCL decoder, N = 1,024, L = 8, A = 300, E = 1,000 | 4,096 cycles | not built | |
| BLER gap for UCI with A = 12, 19, 300 | 0.25 dB | not built | |

The BLER points use 1,400 frames per point on the py3gpp side, good to about
±0.05 dB, so the BG2 R = 0.9 figure sits at the edge of the target. `make bler`
is not part of CI.
