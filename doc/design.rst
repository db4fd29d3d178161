Design specification
====================

Soltau-FEC takes the 5G NR channel-coding work of a distributed-unit SoC off its DSP
cluster. Software posts 64-byte descriptors on four rings. The block fetches them and
their data over one 512-bit AXI4 master port, runs the job, writes the results back
to memory and writes a 64-byte completion record for every descriptor. Everything
runs on one clock at 333 MHz on ASAP7, with one synchronous reset.

What is seen at the ports, and every numeric rule, is in the interface specification.
This document describes how the block is built.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Job
   * - ``sfec_host``
     - 1
     - AXI4-Lite registers, four descriptor rings with their completion rings,
       weighted round-robin fetch, in-order completion writer, level interrupts,
       performance counters
   * - ``sfec_dma``
     - 1
     - 512-bit AXI4 master, read engine with a shared slot buffer, write engine
       with a write tracker, routing per client
   * - ``sfec_tbcrc``
     - 1
     - transport-block planner, desegmentation with CB CRC, TB CRC by
       shift-combine, TB table with in-order retire
   * - ``sfec_ldrr``
     - 1
     - LDPC rate recovery for both engines, 32 LLRs a cycle
   * - ``sfec_harq``
     - 1
     - HARQ read, saturating combine, write-back, interlock and poisoning
   * - ``sfec_ldctl``
     - 1
     - base-graph and shift ROMs, dispatch of blocks to engines and banks, layer
       sequencing with a hazard scoreboard, early termination, hard-decision
       read-out
   * - ``sfec_ldcore``
     - 2
     - layered min-sum datapath with ping-pong LLR banks

Units are joined by SystemVerilog interfaces with modports (``rtl/intf``). The shared
package ``sfec_pkg`` holds the widths, the descriptor and completion structs, the
code-block command and the status codes. ``sfec_tables_pkg`` holds the constant
tables of TS 38.212 and is generated from py3gpp's data by ``rtl/pkg/gen_tables.py``.

Rings 1 to 3 have no pipeline in this build. Their descriptors go to
``sfec_ring_unsupported``, which completes each one in order with the UNSUPPORTED
status.

Data flow of a decode job
-------------------------

#. ``sfec_host`` fetches the descriptor and passes it to ``sfec_tbcrc``.
#. The planner in ``sfec_tbcrc`` checks the fields, allocates a TB-table entry (the
   job tag), and works out the segmentation, the rate-matching figures of every
   block, the HARQ span and the rows to decode. Its divisions go through one
   sequential divider, once per TB. It runs one TB ahead of rate recovery and
   sends one code-block command per block.
#. ``sfec_ldrr`` reads the TB's LLRs as one byte stream, clamps them to 6 bits,
   undoes the bit interleaver in groups of 32 symbols and adds each run of 32
   e-indices into a position-ordered accumulation buffer. The buffer is
   double-buffered, so one block accumulates while the previous one is read out in
   the engine's layout, one 32-lane group of one column a cycle.
#. ``sfec_harq`` reads the stored soft buffer of each block when combining, adds it
   to the new values, forwards the result to the engines and writes the new buffer
   back.
#. ``sfec_ldctl`` loads the block into a free bank of either engine and runs the
   layered decode on ``sfec_ldcore``. Every decode ends with a read-out of the
   systematic columns into the engine's output buffer.
#. ``sfec_tbcrc`` takes the hard decisions of both engines, checks the CB CRC, forms
   the block's share of the TB CRC and writes the payload bytes. A TB retires when
   all its blocks are out and all its writes are acknowledged, and its completion
   goes to ``sfec_host``, which writes it to the completion ring.

Ordering and flow control
-------------------------

- Each ring's pipeline completes its jobs in ring order. The two engines finish
  blocks out of order, so ``sfec_tbcrc`` combines partial TB CRCs and retires TBs
  in order from its table.
- Every handshake is valid and ready. A DMA read client requests a burst only when
  it has room for all of it downstream that does not wait on another client, and a
  write client requests a burst only when all its beats are buffered. With the slot
  floors and caps of the read engine, no client can take the slots another needs.
- A HARQ read of a job waits while a HARQ write of an earlier job, or of an earlier
  block of the same job, to an overlapping region awaits its B response.

Errors
------

An error response on any read or write of a job aborts it as a flush. The DMA still
accepts every beat and response of the job and hands them to the client marked as
errored. Clients use zeros for errored or skipped data, skip the job's remaining
reads and suppress its remaining writes, but every block command of the job passes
every stage. A bank shared by blocks of several jobs therefore always fills and
decodes, and the other jobs complete normally.

Reset
-----

``rst_n`` resets every control register. RAM contents are not relied on. While it is
low no port accepts or starts a transfer. Outstanding AXI transactions are abandoned,
so the memory system is reset with the block.

RAMs
----

RAMs sit behind two wrappers, ``sfec_ram_1p`` and ``sfec_ram_1r1w``. Arrays over
4,096 bits map to ASAP7 fakeram7 and fakeregfile macros, smaller ones to flops. The
macros' simulation models are in ``rtl/common`` and are left out of synthesis.

.. list-table::
   :header-rows: 1

   * - Memory
     - Organisation
     - Kind
   * - DMA read slots
     - 512 x 512
     - 1R1W
   * - rate-recovery accumulation
     - 2 halves x 25,344 x 6, banked for a 32-wide unaligned read-add-write a cycle
     - 1R1W
   * - LLR banks, per engine
     - 2 banks x 68 columns x 384 lanes x 8 bits, in 12 groups of 32 lanes
     - 1R1W
   * - Q buffer, per engine
     - 3 layers x 19 circulants x 384 x 8
     - 1R1W
   * - check-node store, per engine
     - 46 rows x 384 lanes x (two minima, index, signs)
     - one-port or 1R1W

The lane count is the parameter ``Lanes`` of ``sfec_top`` so that layout can run at a
reduced size. The shipped configuration is 384.
