Design specification
====================

Soltau-FEC takes the 5G NR channel-coding work of a distributed-unit SoC off its DSP
cluster. Software posts 64-byte descriptors on four rings. The block fetches them and
their data over one 512-bit AXI4 master port, runs the job, writes the results back
to memory and writes a 64-byte completion record for every descriptor. Everything
runs on one clock at 333 MHz on ASAP7, with one synchronous reset.

What is seen at the ports, and every numeric rule, is in the interface specification.
This document describes how the block is built, unit by unit.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``sfec_host``
     - AXI4-Lite registers, descriptor fetch with weighted round-robin, completion
       writer, interrupts, performance counters
   * - ``sfec_dma``
     - 512-bit AXI4 master, read engine with a shared slot buffer, write engine with
       a write tracker
   * - ``sfec_tbcrc``
     - transport-block planner, TB table, desegmentation, TB CRC by shift-combine
   * - ``sfec_ldrr``
     - LDPC rate recovery for both engines, 32 LLRs a cycle
   * - ``sfec_harq``
     - HARQ read, saturating combine, write-back, interlock and poison table
   * - ``sfec_ldctl``
     - dispatch of blocks to banks, lane packing, layer schedule with a hazard
       scoreboard, early termination, hard-decision read-out
   * - ``sfec_ldcore``
     - layered min-sum datapath with ping-pong LLR banks, two instances

Units are joined by SystemVerilog interfaces with modports (``rtl/intf``, and
``sfec_eng_if`` in ``rtl/ldctl``). The package ``sfec_pkg`` holds the widths, the
descriptor and completion structs, the code-block command ``cb_cmd_t`` and the status
codes. ``sfec_tables_pkg`` holds the constant tables of TS 38.212 (lifting sizes and
sets, RV start points, the sparse base graphs with the shifts of all eight sets, and
the polar tables). It is generated from py3gpp's data by ``rtl/pkg/gen_tables.py``.

Rings 1 to 3 have no pipeline in this build. ``sfec_ring_unsupported`` completes
their descriptors in order with the UNSUPPORTED status, and the encode and polar DMA
clients are tied idle.

Flow of a decode job
--------------------

#. ``sfec_host`` fetches the descriptor and passes it to ``sfec_tbcrc``.
#. The planner checks the fields, allocates a TB-table entry (the job tag), works out
   the segmentation and rate-matching figures and sends one ``cb_cmd_t`` per block.
#. ``sfec_ldrr`` reads the block's LLRs, undoes the bit interleaver, folds
   repetitions into a position-ordered buffer and reads it out in engine layout.
#. ``sfec_harq`` adds the stored soft values, forwards the block and writes the new
   soft buffer back.
#. ``sfec_ldctl`` loads the block into a free bank and runs the layered decode on its
   ``sfec_ldcore``. Every decode ends with a read-out of the systematic columns.
#. ``sfec_tbcrc`` checks the CB CRC, forms the block's share of the TB CRC and writes
   the payload. A TB retires in ring order once all its blocks are out and all its
   writes are acknowledged, and ``sfec_host`` writes its completion record.

Every handshake is valid and ready. A DMA read client asks for a burst only with room
downstream for all of it, and a write client only with all its beats buffered. Abort
is a flush. Errored or skipped data become zeros, every block command of a failed job
passes every stage and the job's remaining writes are dropped, so a bank shared with
other jobs always fills and decodes.

``rst_n`` resets every control register. RAM contents are never relied on, so the
RAMs have no reset. The readies of the register port and the valids and readies of
the memory port are gated with ``rst_n``, which keeps them low in the first reset
cycle as well.

sfec_host
---------

The unit has three parts: ``sfec_host_regs``, ``sfec_host_fetch`` and
``sfec_host_cpl``.

- Register port. AW, W and AR are each captured in a one-entry register, and a write
  is performed once both its address and data are held and the response register is
  free. A read and a write can be in flight together. The register map and the
  outcomes of requests that meet on a ring are in the interface specification,
  section Registers.
- Fetch limits. Each ring's burst limit is computed in two register stages from the
  posted descriptors, the completion-slot rule, the distance to the ring end, the
  free credits of its descriptor queue and the 4 KB page. After a ring issues a
  burst or its registers are written, the ring waits two cycles for its limit to be
  current again, and its turn waits with it rather than passing on.
- Arbitration. A weighted round-robin turn lasts until the ring has fetched its
  weight in descriptors or is no longer ready. One request register faces the DMA.
- Return path. A 16-entry FIFO records the ring of every burst, so returning beats
  are steered in request order. Each ring has an 8-entry flop queue holding words 0
  to 11 and a fetch-error flag, and a burst is issued only against free credits of
  that queue, so the host never stalls the R channel.
- Completion writer. Rings with a record waiting are served round-robin, one record
  at a time, as a one-beat write. The tag carries the ring and the low four index
  bits. Each ring keeps an acknowledge bitmap over a window of 16 records, and
  ``CPL_PROD`` steps over consecutive acknowledged records. A failed B response sets
  the error bit and halts the ring. A halted ring's records are accepted and dropped.

sfec_dma
--------

Read engine (``sfec_dma_read``):

- The slot buffer holds 32 slots of 16 beats. A read is issued only when a slot is
  free for it, so ``RREADY`` stays high and every R beat has a place.
- A requesting client below its cap may take a slot only if the free slots left
  afterwards still cover every other client's unused floor. A round-robin arbiter
  picks among the clients that pass, and the lowest free slot is used. The AR goes
  out through a skid register.
- Each client keeps its slots in request order. An R beat is registered and written
  to its slot at the beat index, as zero with an error flag when it is errored. A
  second round-robin arbiter reads beats back for clients that have room in their
  two-entry output register. A beat reaches its client four cycles after its R
  handshake at the earliest.

.. list-table::
   :header-rows: 1

   * - Read client
     - Floor (slots)
     - Cap (slots)
   * - 0, descriptor fetch
     - 2
     - 4
   * - 1, LDPC decode LLRs
     - 2
     - 20
   * - 2, HARQ read
     - 2
     - 16
   * - 3, encode payload
     - 1
     - 12
   * - 4, polar LLRs
     - 1
     - 8

Write engine (``sfec_dma_write``):

- An AW is accepted from a client, round-robin, only when one of the 32 tracker
  entries is free. W beats are streamed from the client of the oldest AW that has
  already left on AXI, so W never leads AW.
- The tracker keeps the outstanding bursts of each client as a linked list in AW
  order, which is also the order of that client's B responses. The client gets
  ``b_valid`` with its tag and error flag two cycles after the AXI B.

sfec_tbcrc
----------

- Planner (``sfec_tbcrc_plan``). A state machine takes one descriptor at a time,
  when a TB-table entry is free, and works through the rules of the interface
  specification, sections Descriptor checks, Segmentation and rate matching, HARQ
  span and write-back, and Rows and decoding. Its divisions share one 24-bit
  restoring divider, at most seven per TB of 24 cycles each. ``sfec_tbcrc_lift``
  finds Z by comparing K' with Kb times every lifting size at once.
- Command emitter (``sfec_tbcrc_emit``). It walks the blocks of the planned TB, one
  command a cycle, stepping the LLR address by E and the HARQ address by the
  stride. It sets ``skip`` and ``abort`` on commands of a job already in error.
- TB table (``sfec_tbcrc_table``). It has sixteen entries, allocated in ring order,
  and an entry's index is the job tag. An entry holds the cookie, ring index, plan facts, error
  flags from the job events and payload responses, block counters, the XOR of the
  shifted partial TB CRCs, the CB CRC bitmap, iteration statistics and the count of
  open payload bursts. The head entry retires once its blocks are all decoded and
  written, HARQ_DONE has arrived and no payload burst is open.
- Desegmentation (``sfec_tbcrc_deseg``). It takes one block at a time, alternating
  between the engines when both wait. Three set-up cycles look up the job and form the byte
  offset, the CRC exponent and the destination. Then 64 bits a cycle pass a word
  register, a CRC stage (CRC24B over the whole block, CRC24A and CRC16 over its TB
  bits), a realignment to the byte destination and an assembly of 512-bit beats with
  first and last byte offsets.
- Shift-combine (``sfec_tbcrc_combine``). The partial TB CRC of a block starts from
  zero. It is multiplied by x^n modulo the CRC24A polynomial, where n is the number
  of TB bits after the block. The multiplier is a 21-stage pipeline in which stage i
  applies the constant XOR matrix of x^(2^i) when bit i of n is set, so it takes one
  block a cycle. Only a segmented TB has n > 0, and it always carries CRC24A.
- Write buffer (``sfec_tbcrc_wbuf``). It has a 32-beat store, a 16-entry burst
  queue and a 4-entry write queue. Bursts close at 16 beats, at a 4 KB page end or at the
  block's end, and an AW is offered only for a complete burst. Bursts of a job in
  error are dropped and their beats skipped. ``room`` keeps a margin of six beats
  for those still in the desegmentation pipeline.

sfec_ldrr
---------

- Fetch (``sfec_ldrr_fetch``). A block's LLRs are read as the beats covering its
  byte range, split into bursts of up to 16 beats within 4 KB pages. A burst is
  requested only with credits in the 128-beat buffer and a free entry in the
  16-burst tag queue. Every burst, issued or skipped, leaves a record in a 32-entry
  queue. After an error response the job's remaining bursts are skipped. Beats are
  clamped to 6 bits on arrival.
- Set-up (``sfec_ldrr_setup``). It computes the row length E/Qm of each block (a
  division only at Qm = 6) and the circular-buffer position of the first e-index of
  every interleaver row, one row a cycle in filler-free coordinates.
- Align and transpose. Beats become 64-LLR chunks from the block's first byte, with
  zeros for skipped bursts. A double buffer collects 32 symbols and emits Qm runs of
  32 LLRs, one interleaver row each, one run a cycle.
- Walk (``sfec_ldrr_walk``). A run lands on consecutive positions. It is cut into
  pieces where the filler range begins and where the buffer wraps at Ncb, one piece
  a cycle, which keeps the addition order of the interface specification, section
  Rate recovery.
- Accumulate (``sfec_ldrr_accum``). It is a four-stage read-add-write. S0 aligns the piece
  to word lanes and masks the two 32-position words it may touch. S1 reads both
  words from the even and odd banks, forwards from S2 and S3 when they hold the same
  word, and adds with saturation. S2 writes, and S3 keeps the last write for
  forwarding. A flag per word marks it written in the current block, so unwritten
  words read as zero without a clearing pass.
- Read-out (``sfec_ldrr_readout``). It produces one 32-lane group of one column a
  cycle in engine layout. R0 reads the one or two words covering the group. R1 selects the
  lanes, sets columns 0 and 1 to zero and fillers to +31, and zeroes lanes at or
  above Z and positions at or above Ncb. The command leaves with the block's first
  beat.

The store has two halves, so one block accumulates while the previous one is read
out. A half is busy from the start of its block's accumulation to its last read-out
beat. A read error seen up to the end of a block is ORed into that block's
``abort``.

sfec_harq
---------

- Front (``sfec_harq_front``). At a block's first beat the front stalls until the
  block can be set up. The first block of a combining job waits until no older
  interlock entry overlaps its region, and its poison check then sees the outcome of
  those writes. A later combining block waits until no write of its own job is in
  flight. The front decides HARQ_DEP, combining and write-back for the block and
  queues a read run and a write run at the block's stride. For every beat it then
  plans the lanes that add a stored value, the lanes that go to write-back and the
  filler lanes, tracking the position column by column without a multiply.
- Merge (``sfec_harq_merge``). A window of two stored beats yields 32 values of 6
  bits at a running bit offset. They are added with saturation, fillers are forced
  to +31 and the beat leaves through a skid register. Write-back values are packed
  into a 704-bit register that emits a beat every 512 bits. After the block's last
  beat a tail state writes the remaining beats, zero past the span, and drops
  unused stored beats.
- Reader (``sfec_harq_reader``). Bursts are requested against 128 beats of credit
  in a RAM FIFO, so read data never waits.
- Writer (``sfec_harq_writer``). Beats wait in a 256-beat RAM FIFO. An AW is offered
  only when all its beats are buffered and fewer than 32 bursts await B. For a block
  that combines, no write burst is offered until the data of the block's last read
  has returned, so the process is never read while a write to it is outstanding. A
  297-beat block packs up to 167 write beats before its last read can go out, which
  sets the buffer size. Bursts of a
  failed job are dropped unless already presented on AW, and a 4-entry queue of
  taken bursts replays or discards their beats in order.
- Track (``sfec_harq_track``). One interlock entry per job tag holds the job's whole
  HARQ region. It is made when the first block of a write-back job is set up, unless
  the job is skipped or HARQ_DEP, and released once the job's last block has left
  and every write run and burst of the job is acknowledged. One entry is released a
  cycle, lowest tag first. A release of a job in error puts its region in the
  8-entry poison table, or sets the sticky flag when the table is full. A clean
  release of a write-back job that did not combine clears the poison entries inside
  its region (interface specification, section HARQ span and write-back). Job events
  leave one a cycle, errors and HARQ_DEP ahead of HARQ_DONE.

sfec_ldctl
----------

- Dispatch (``sfec_ldctl_dispatch``). Each engine has two banks, and a bank is free,
  loading, full or decoding. A new group takes a free bank, preferring an engine with
  both banks free. The last group started stays open for blocks with the same base
  graph, Z and iteration limit. It closes when it is full, when a block of other
  parameters arrives, or when its engine is idle and no block waits.
  Four blocks share a bank when Z is at most a quarter of the lanes and two when Z
  is at most half, each in its own segment of whole 32-lane groups. Each segment
  keeps its job, index, K', CRC, row count and early-termination flag, and the
  group runs the largest row count. Full banks queue per engine in closing order.
- Generator (``sfec_ldctl_gen``). It walks iterations, rows and read positions,
  looks up the read order in ``sfec_order_pkg`` and the circulant in the sparse
  table, and reduces the shift modulo Z in three pipeline stages. Five stages feed
  an 8-entry queue. Rows take the three layer slots in turn.
- Scheduler (``sfec_ldctl_sched``). One circulant read is issued a cycle. A read
  waits while its column has a write pending (one scoreboard bit per column) and a
  layer's first read waits for its slot to be free. A layer's writes may start five
  cycles after its last read and then stream one a cycle in the write order of the
  ROM. A column's pending bit clears so that its next read is issued five cycles
  after its write decision at the earliest, when the bank holds the new value. The
  order tables only shorten the stalls, since the scoreboard alone keeps the reads
  correct. ``rtl/ldctl/gen_order.py`` generates them by a search over a cycle model
  of this schedule.
- Early termination. The core reports a verdict per layer and segment, and a
  segment passes an iteration when all its own rows passed. At the end of an
  iteration the scheduler drains the pipeline when it is the last iteration or a
  segment with early termination could stop. Candidate segments are then read out
  one at a time. The output buffer is claimed, ceil(K'/Z) systematic columns are
  read, and the CRC verdict commits the block or discards it and resumes decoding.
  In the last iteration every block is committed. The bank is released when no
  segment is left.
- CRC (``sfec_ldctl_crc``). The read-out checks the CRC column-wide. The segment's
  lanes are moved to lane 0 and masked past K', a constant XOR tree per polynomial
  forms the column's remainder, and the state advances as state times x^Z plus the
  column. x^Z is formed at set-up by square-and-multiply, one bit of Z a cycle.
- Output buffer (``sfec_ldctl_out``). It holds 22 columns of all lanes, written by
  the read-out and streamed to ``sfec_tbcrc`` 64 bits a beat.
- ``ENGINE0_BUSY`` and ``ENGINE1_BUSY`` count the cycles the scheduler is not idle.

sfec_ldcore
-----------

Each engine has two banks of 12 RAMs, one per 32-lane group, holding 68 columns of
8-bit values. A load writes the 6-bit LLRs sign-extended, so the APP values start as
the decoder input. Load and engine writes share a RAM's write port but never meet
on one bank.

The read path is counted from the cycle t in which the scheduler issues a read:

- In cycle t + 1 the command reaches the core and the bank is read.
- In t + 2 the bank data arrive, and in t + 4 the rotated A leaves the two shifter
  stages. The row record, read from the check-node store on a layer's first
  circulant, is held for the rest of the layer.
- In t + 5 Q = A − R is registered and written to the Q buffer.
- In t + 6 the running minima, index, parity and signs include the circulant. After
  the layer's last circulant the record is finalized in this cycle, scaled by 0.75,
  and written to the check-node store and to the row record of its slot.

The write path is counted from the cycle w of the write decision:

- In w + 1 the command reaches the core and the Q buffer is read.
- In w + 2 Q and the row record of its slot give the new A = Q + R, registered in
  w + 3.
- In w + 5 the A rotated back by Z − s is written to the bank, with write enables
  per 32-lane group for the segments that take the row.

- Shifter (``sfec_ldcore_shifter``). It makes two full-width rotations, by s and by
  s + Lanes − Z, and a per-lane choice by comparing the lane's position in its
  segment with Z − s. The same structure serves every lifting size and every
  packing.
- Check-node units (``sfec_ldcore_cnu``). A row record holds two 5-bit magnitudes,
  a 5-bit index and 19 signs per lane (34 bits).
- Update (``sfec_ldcore_update``). Besides the new A, it forms per layer the
  parity of the new APP signs and whether any sign differs from the A that was read,
  per segment over the lanes below Z, and reports the verdict two cycles after the
  layer's last update. Hard decisions are the signs of the unrotated bank data during
  the read-out.

Common blocks
-------------

- ``sfec_ram_1r1w`` and ``sfec_ram_1p`` keep arrays of up to 4,096 bits in flops and
  tile larger ones with the ASAP7 macro that gives the smallest area, counting a
  2 µm halo and a fixed charge per macro. Read data appear the cycle after the read
  and hold until the next read. A read of the word written in the same edge returns
  the old word. The macro simulation models in ``rtl/common/macros`` are left out of
  synthesis.
- ``sfec_fifo`` is a first-word fall-through FIFO of flops. ``sfec_ram_fifo`` keeps
  its entries in an ``sfec_ram_1r1w`` with a three-entry flop head, so it streams one
  entry a cycle. ``sfec_skid`` is a registered slice with a skid entry.
- ``sfec_divider`` is a restoring divider, one quotient bit a cycle.
  ``sfec_burst_split`` cuts a run of beats into bursts of up to 16 beats within a
  4 KB page. ``sfec_crc_pkg`` holds parallel CRC steps of up to 64 bits for the six
  polynomials.

RAMs
----

Every RAM of this build is an ``sfec_ram_1r1w`` and maps to fakeregfile macros (a
fakeregfile_128x64 holds 128 words of 64 bits). ``sfec_ram_1p`` has no instance
yet. The table gives width in bits and depth in words at 384 lanes.

.. list-table::
   :header-rows: 1

   * - Memory (module)
     - Instances x width x depth
     - Macro, tiles per instance
   * - DMA read slots (``sfec_dma_read``)
     - 1 x 512 x 512
     - fakeregfile_128x64, 32
   * - payload store (``sfec_tbcrc_wbuf``)
     - 1 x 512 x 32
     - fakeregfile_64x64, 8
   * - LLR beat buffer (``sfec_ldrr``, RAM FIFO)
     - 1 x 385 x 128
     - fakeregfile_128x64, 7
   * - accumulation store (``sfec_ldrr_store``)
     - 4 (two halves, even and odd words) x 192 x 396
     - fakeregfile_128x64, 12
   * - HARQ read buffer (``sfec_harq_reader``, RAM FIFO)
     - 1 x 512 x 128
     - fakeregfile_128x64, 8
   * - HARQ write buffer (``sfec_harq_writer``, RAM FIFO)
     - 1 x 512 x 256
     - fakeregfile_128x64, 16
   * - hard-decision output (``sfec_ldctl_out``)
     - 2 (one per engine) x 384 x 22
     - fakeregfile_64x64, 6
   * - LLR and APP banks (``sfec_ldcore_bank``)
     - 48 (2 engines x 2 banks x 12 groups) x 256 x 68
     - fakeregfile_128x64, 4
   * - check-node store (``sfec_ldcore``)
     - 24 (2 engines x 12 groups) x 1,088 x 46
     - fakeregfile_64x64, 17
   * - Q buffer (``sfec_ldcore``)
     - 2 (one per engine) x 3,456 x 57
     - fakeregfile_64x64, 54

The lane count is the parameter ``Lanes`` of ``sfec_top``, ``sfec_ldctl`` and
``sfec_ldcore``, so that layout can run at a reduced size. It scales the engine RAMs,
and at a reduced size some of them become flops. The shipped configuration is 384.
