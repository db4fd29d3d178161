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
   * - ``sfec_pfront``
     - UCI segmentation, polar code construction, rate recovery, payload write
   * - ``sfec_pscl``
     - eight-path successive-cancellation list decoder of polar codewords
   * - ``sfec_penc``
     - DCI and PBCH polar encoder with CRC24C, CRC interleaver and rate matching

Units are joined by SystemVerilog interfaces with modports (``rtl/intf``, and
``sfec_eng_if`` in ``rtl/ldctl``). The package ``sfec_pkg`` holds the widths, the
descriptor and completion structs, the code-block command ``cb_cmd_t`` and the status
codes. ``sfec_tables_pkg`` holds the constant tables of TS 38.212 (lifting sizes and
sets, RV start points, the sparse base graphs with the shifts of all eight sets, and
the polar tables). It is generated from py3gpp's data by ``rtl/pkg/gen_tables.py``.

Targets
-------

The block is built to the targets below. The README gives the results measured
against them, and the figures that no target names are under Measured results.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
   * - Decoded information bits of both LDPC engines together, 200 back-to-back BG1
       blocks with Z = 384, five rows, Qm = 4, 8 iterations with early termination
       off, first transmissions with HARQ write-back, 200-cycle read latency, counted
       from a ``PERF_CTRL`` clear before the first doorbell to the last completion
     - at least 4.0 Gb/s
   * - Busy cycles of each engine in the same run
     - at least 85%
   * - ``sfec_pscl``, N = 1,024, L = 8, UCI A = 300, E = 1,000
     - at most 4,096 cycles
   * - BLER 1e-2 of the bit-exact model on AWGN against py3gpp's floating-point
       decoders at equal iterations or list size, BG1 and BG2 at rates near 1/3, 1/2
       and 0.9, UCI with A of 12, 19 and 300
     - within 0.25 dB
   * - Clock at the slow corner
     - 3.0 ns (333 MHz)
   * - Line and branch coverage of the RTL over every test
     - at least 90% each
   * - Planted faults
     - every one caught or proved equivalent, at most two waived
   * - CI on two cores
     - half an hour, as an aim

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
RAMs have no reset. The readies and responses of the register port and the valids and
readies of the memory port are gated with ``rst_n``, which keeps them low in the first
reset cycle as well. The handshakes between units are not gated. In the first reset
cycle they may still fire on the state from before it, but every control register
behind them clears at the end of that cycle, and a RAM entry written then is written
again before it is read. Gated, they would put ``rst_n`` in front of the falling-edge
input registers of the RAM groups, which leave half a cycle after its input delay.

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
  burst, the ring waits two cycles for its limit to be current again, and its turn
  waits with it rather than passing on. A register write waits likewise only when a
  stale limit could be too large (an index moved backwards, a base, size or index
  clear). A doorbell or a completion update only raises the limit, so the ring goes
  on with the older, smaller one. The turn waits at most four cycles after its burst,
  because backward index writes every second cycle would keep its ring waiting.
- Arbitration. A weighted round-robin turn lasts until the ring has fetched its
  weight in descriptors or is no longer ready. One request register faces the DMA.
- Return path. A 16-entry FIFO records the ring of every burst, so returning beats
  are steered in request order. A burst is issued only against free credits of its
  ring's descriptor queue, so the host never stalls the R channel.
- Descriptor queues (``sfec_host_queue``). Each ring has 8 entries of words 0 to 11
  and a fetch-error flag. The four queues share one 32-entry RAM, and each ring
  keeps only its head in a one-entry output register, refilled from the RAM in two
  cycles, so a ring delivers at most one descriptor every third cycle. Eight entries
  cover one fetch round trip (about 260 cycles at 200-cycle read latency) for the
  fastest consumer, the planner with one single-block TB every 72 cycles, and let a
  ring fetch a whole burst of up to eight descriptors at once.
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
- The slot buffer is built of eight groups (``sfec_ram_1r1w_group``), one for each
  64-bit column of four tiles. Every group registers its write and read inputs on the
  falling clock edge beside its tiles, as the group RAMs of the LDPC engine do, so no
  flop drives more than four macro pins and the pins get half a cycle of hold margin
  against the late macro clock. Accesses keep their rising edges, and the timing at
  the ports is unchanged. The read address has only half a cycle after the client
  ready, so each client's next buffer address is formed ahead of the return grant,
  and the arbiter takes the order of every two clients from its last grant alone.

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
  entries is free. It leaves on AXI through a skid register.
- Accepted bursts queue for the W stream in AW order, and each one streams its
  client's beats as soon as the burst ahead of it has ended, whether or not its AW has
  been transferred. W can therefore lead its AW, which AXI allows, and a slave that
  holds ``AWREADY`` until it sees ``WVALID`` is served.
- A client is asked for the first beat of a burst two cycles after the burst is
  accepted at the earliest. Because it presents a burst only with all its beats
  buffered, it must offer every beat within three cycles of being asked.
- The tracker keeps the outstanding bursts of each client as a linked list in AW
  order, which is also the order of that client's B responses. The client gets
  ``b_valid`` with its tag and error flag two cycles after the AXI B.

sfec_tbcrc
----------

- Planner (``sfec_tbcrc_plan``). A state machine takes one descriptor at a time,
  when a TB-table entry is free, and works through the rules of the interface
  specification, sections Descriptor checks, Segmentation and rate matching, HARQ
  span and write-back, and Rows and decoding. Its divisions share one 24-bit
  restoring divider with four quotient bits a cycle, at most seven per TB of six
  cycles each. The planner's time per TB is counted, not measured, at about 50
  cycles for a single-block TB with a limited buffer. ``sfec_tbcrc_lift``
  finds Z by comparing K' with Kb times every lifting size at once. A build with
  fewer than 384 lanes also rejects a Z above ``Lanes`` (interface specification,
  Build sizes). That compare on the chosen Z joins the limited-buffer check in the
  Ncb cycle, and the shipped build leaves it out at elaboration.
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
- Write buffer (``sfec_tbcrc_wbuf``). It has a 32-beat store in two RAM groups
  of 256 bits (``sfec_ram_1r1w_grouped``), a 16-entry burst queue and a 4-entry write
  queue. Bursts close at 16 beats, at a 4 KB page end or at the
  block's end, and an AW is offered only for a complete burst. Bursts of a job in
  error are dropped and their beats skipped. ``room`` keeps a margin of six beats
  for those still in the desegmentation pipeline.

sfec_ldrr
---------

- Fetch (``sfec_ldrr_fetch``). A block's LLRs are read as the beats covering its
  byte range, split into bursts of up to 16 beats within 4 KB pages. A burst is
  requested only with credits in the 128-beat buffer (four RAM groups, below) and a
  free entry in the
  16-burst tag queue. Every burst, issued or skipped, leaves a record in a 32-entry
  queue. After an error response the job's remaining bursts are skipped. Beats are
  clamped to 6 bits on arrival. Blocks are read one at a time, so a beat that holds
  LLRs of two blocks is read twice.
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
beat.

Each of the four store RAMs (two halves, even and odd words) is built of three groups,
one for each 64-bit column of four tiles, as the group RAMs of the LDPC engine are (see
Group RAMs under ``sfec_ldcore``). Every group registers its write and read inputs on
the falling edge beside its tiles, so no flop drives more than four macro pins, and
the accesses keep their rising edges. The accumulation and read-out form their read
enables and addresses in S0 and R0 from registers, and the store adds only the choice
between the two ports before the falling-edge registers. The S0 lane masks that
enable the reads leave +540 ps of the half cycle in ``make synth SFEC_TOP=sfec_ldrr``.

The fetch's 128-beat buffer of 385-bit beats is an ``sfec_ram_fifo`` of four groups of
128, 128, 128 and 1 bits, each with its inputs registered on the falling edge beside
its storage: six tiles, and flops for the 1-bit group, which is below the wrapper's
limit of 4,096 bits. The beats and the FIFO's ready come
from registers, so no write-behind stage is needed and the unit keeps its cycle counts
(325 cycles a block in ``make test-ldrr``). As one plain RAM its write data missed hold
at the tiles by up to 78.5 ps after the clock tree of the first layout of the unit's
rest.

A copy of every block command goes to the HARQ unit when the fetch takes it, and the
fetch takes a command only when the HARQ unit has room for the copy. Up to eight
blocks lie between the fetch and the read-out, so the HARQ unit sees each command
several blocks before its llr beats.

A read error seen up to the end of a block is ORed into that block's ``abort``.

sfec_harq
---------

The unit sees every block twice. Rate recovery hands over the block command when it
starts the block's llr reads, several blocks ahead of its llr beats, and the front
decides the block from this early command. The llr beats then follow with the same
command, in the same order.

- Front (``sfec_harq_front``). Early commands wait in a 4-entry queue, which keeps
  the decision logic off the path back into rate recovery. The head is looked at for
  one cycle, so that the interlock and poison results for its region are registered,
  and decided in the next cycle or later. The first block of a combining job waits
  until no older interlock entry overlaps its region and no poison update is in
  progress, and its poison check then sees the outcome of those writes. The decision
  gives HARQ_DEP, combining and write-back for the block, queues its read run unless
  it was read ahead, and goes to an 8-entry decision queue. Blocks that combine and
  write back are read in batches (below).
- Stream. At a block's first llr beat the front waits for the block's decision and,
  when it writes back, for a slot in the write run queue. It then queues the write
  run and, for every beat, plans the lanes that add a stored value, the lanes that
  go to write-back and the filler lanes, tracking the position column by column
  without a multiply.
- Merge (``sfec_harq_merge``). A window of two stored beats yields 32 values of 6
  bits at a running bit offset. They are added with saturation, fillers are forced
  to +31 and the beat leaves through a skid register. Write-back values are packed
  into a 704-bit register that emits a beat every 512 bits. After the block's last
  beat a tail state writes the remaining beats, zero past the span, and drops
  unused stored beats.
- Reader (``sfec_harq_reader``). Bursts are requested against 256 beats of credit
  in a RAM FIFO, so read data never waits. The buffer holds two blocks of 113 beats,
  so the next block's stored values are in flight while the current one is merged.
  It is built of eight groups, one for each 64-bit column of two tiles.
- Writer (``sfec_harq_writer``). Beats wait in a 1,024-beat RAM FIFO and write runs
  in a 16-entry queue. An AW is offered only when all its beats are buffered and
  fewer than 32 bursts await B. For a block that combines, no write burst is offered
  until its batch is closed and the data of the batch's last read has returned, so
  the process is never read while a write to it is outstanding. Bursts of a failed
  job are dropped unless already presented on AW, and a 4-entry queue of taken
  bursts replays or discards their beats in order. The buffer is built of 16 groups of
  four tiles, each 64 bits wide and 512 beats deep, two for each column.
- Track (``sfec_harq_track``). One interlock entry per job tag holds the job's whole
  HARQ region. It is made when the first block of a write-back job is decided,
  also when that block is skipped or aborted, and not for HARQ_DEP. It is released
  once the job's last block has left, every write run and burst of the job is
  acknowledged and every older entry that overlapped it when it was made has been
  released. Job events leave one a cycle, errors and HARQ_DEP ahead of HARQ_DONE.

The two beat buffers register their RAM inputs on the falling edge in every group, as
the group RAMs of the LDPC engine do, so no flop drives more than four macro pins.
Their cycle counts are those of the plain RAM FIFO. The read enable and both
addresses come from the FIFO's own counters. The read buffer takes its write data
from the DMA's client register. The merge forms each write-back beat in the cycle it
offers it. Without a register that path left 48 ps of the half cycle in ``make synth
SFEC_TOP=sfec_harq``, so the write buffer first registers every pushed beat for a cycle
(write-behind). A read issued in the cycle after a push meets that write at the same
edge and takes the beat from a bypass register instead.

Poison table
~~~~~~~~~~~~

Tags wrap, so the tag number says nothing about age. When an interlock entry is
made, the valid entries that overlap it are recorded as its blockers, and a release
clears its bit in every blocker set. An entry is released only with an empty
blocker set, so the poison decisions of jobs on one process take effect in ring
order whatever order their B responses come in. The overlap is registered one cycle
before the entry is made, so it is masked with the entries still valid then. A tag
released in that cycle would otherwise stay a blocker, and the next job to take the
tag could be made to wait for the job it blocks itself.

A release is applied to the poison table in the next cycle, one release at a time.

- A job in error adds its region to a free entry, or sets the sticky flag when the
  table is full.
- A clean write-back job that did not combine drops the entries inside its region
  and trims those it overlaps at one end. An entry that holds the region strictly
  inside keeps its lower part and gives its upper part to a free entry. Without a
  free entry it stays whole and the sticky flag is set.
- Splits take one cycle each, lowest entry first, and the update stays in progress
  until none is left. A clean job splits at most as many entries as were free
  before its update, so an entry that it drops never takes an upper part.
- ``HARQ_CTRL[0]`` empties the table and clears the flag. An update applied in the
  same cycle acts on the emptied table.

While a release or an update is in progress, the front's older-overlap result stays
set, so a combining first block never reads the table before an older decision has
taken effect. A clean job that combined changes nothing and is not applied.

Batches
~~~~~~~

The interlock forbids a job to read while any of its own writes awaits B, so within
one job reads and writes take turns. If every block took its own turn, each block
would pay a read latency, its write-back and a write response, about 670 cycles a
block at 200-cycle latency, while the two engines need a block every 412 cycles in
the throughput conditions. The unit therefore reads the blocks of a job that combines and
writes back in batches.

- The block that opens a batch requests its own stored beats when it is decided.
  The front then reads ahead: it requests the stored beats of the job's following
  blocks at the next strides, before their commands arrive, as fast as the reader
  takes runs. The reader's credit keeps this about two blocks ahead of the merge.
- The batch closes when the next block would not fit: the job's last block has been
  read, the batch holds 16 blocks, or the write buffer could not take the write-back
  of one more block. A job in error reads no further ahead, so its batch closes too.
  The stored beats of its blocks already decided are still read, because they were
  requested from the early block command.
- The write-back of every block of the batch is held until the batch is closed and
  the last read of the batch has returned. The writer keeps the closed batches in
  order with their block counts and releases one once that many blocks have had
  their reads answered.
- A block whose stored beats were read ahead needs nothing more to be decided. A
  later block that opens the next batch of its job waits until the job's earlier
  blocks have streamed and every write of the job is acknowledged. Without the first
  condition its early read would withdraw the release of writes not yet queued, and
  two batches of one job would share the write buffer.

Reads of other jobs and of combine-only jobs need no turn. The first block of the
next job is decided, and its stored beats requested, while the previous block is
still merged, so single-block retransmissions and combine-only TBs pay the read
latency only where the reader's credit runs out.

A batch never holds more write beats than the buffer, so the merge of a batch is
never blocked by its own held writes, and the beats of older batches drain on their
own.

The buffer holds 1,024 beats. A turn inside a job costs the drain of the batch's
write-back, a write response and a read latency. For four 297-beat blocks at
200-cycle latencies ``make test-harq`` measures 1,063 cycles a block, against about
870 if no turn fell inside them. A turn is hidden only where it falls between jobs,
since the next job's reads overlap it, so the buffer is sized to hold a whole TB of
the throughput conditions. There a block writes 113 beats, and the eight blocks of a
TB form one batch. A TB with more blocks than a batch (ten or more such blocks, or
four at the largest stride of 297 beats) pays the turn inside the TB.

sfec_ldctl
----------

- Dispatch (``sfec_ldctl_dispatch``). Each engine has two banks, and a bank is free,
  loading, full or decoding. A new group takes a free bank, preferring an engine with
  both banks free. The last group started stays open for blocks with the same base
  graph, Z and iteration limit. It closes when it is full, when a block of other
  parameters starts, or after a hold on an idle engine (Hold, below).
  Four blocks share a bank when Z is at most a quarter of the lanes and two when Z
  is at most half, each in its own segment of whole 32-lane groups. Each segment
  keeps its job, index, K', CRC, row count and early-termination flag, and the
  group runs the largest row count. Full banks queue per engine in closing order.
- Generator (``sfec_ldctl_gen``). It walks iterations, rows and read positions,
  looks up the read order in ``sfec_order_pkg`` and the circulant in the sparse
  table, and reduces the shift modulo Z in three pipeline stages. Five stages feed
  an 8-entry queue. Rows take the three layer slots in turn.
- Scheduler (``sfec_ldctl_sched``). One circulant read is issued a cycle. A layer's
  first read waits for its slot to be free. A layer's writes may start five cycles
  after its last read and then stream one a cycle in the write order of the ROM.
- Read-after-write rule. A column is pending from its read to the write decision of
  the same row (one scoreboard bit per column), and a read of a pending column waits.
  The bank holds the new value from five cycles after the write decision. In the four
  cycles between, the write sits in the scheduler's write window with its column, its
  shift and whether every running segment of the group takes the row. A read of such a
  column is issued as a bypassed read when every running segment takes the writing row,
  and otherwise waits until the write leaves the window. So a read may follow the write
  decision of its column by one cycle when the bypass applies and by five otherwise.
  The rule holds for every row of both base graphs. A group whose segments have
  different row counts therefore bypasses only writes of rows that all its running
  segments share.
- A bypassed read carries ``rd_bypass``, the write's age in ``rd_source`` (0 when the
  write was decided in the cycle before the read, up to 3) and in ``rd_shift`` the
  rotation (s_r − s_w) mod Z from the writing row's frame to the reading row's.
- The order tables only shorten the stalls, since the scoreboard and the window alone
  keep the reads correct. ``rtl/ldctl/gen_order.py`` generates them by a search over
  a cycle model of this schedule for unpacked blocks. ``gen_order.py
  rtl/ldctl/sfec_order_pkg.sv --cycles BG ROWS ITERATIONS`` prints the model's count
  for the committed tables, from the first read of a block (cycle 0) up to and
  including its last write decision, and ``--no-bypass`` gives the count that release
  1.0's rule would need.
- Early termination. The core reports a verdict per layer and segment, and a
  segment passes an iteration when all its own rows passed. At the end of an
  iteration the scheduler drains the pipeline when it is the last iteration or a
  segment with early termination could stop. Candidate segments are then read out
  one at a time. Each time the lowest candidate whose quarters of the output buffer
  are free is chosen, so a segment whose quarters still drain does not hold back the
  rest of its group. Nothing downstream depends on this order, because blocks leave
  the engine in commit order. The segment's quarters are claimed, ceil(K'/Z)
  systematic columns are read, and the CRC verdict commits the block or discards it
  and resumes decoding. In the last iteration every block is committed. The bank is
  released when no segment is left.
- CRC (``sfec_ldctl_crc``). The read-out checks the CRC column-wide. The segment's
  lanes are moved to lane 0, lanes past Z and bits past K' are cleared, a constant
  XOR tree per polynomial forms the column's remainder, and the state advances as
  state times x^Z plus the column. x^Z is formed at set-up by square-and-multiply,
  one bit of Z a cycle.
- Output buffer (``sfec_ldctl_out``). It holds 22 columns in four 1R1W arrays, one
  per quarter of the lanes (96 lanes at 384). Segment k of a bank packed n to a
  bank sits at lane k·Lanes/n and owns the quarters under its lanes, which are all
  four unpacked, quarters 2k and 2k + 1 packed two, and quarter k packed four. At
  ``SFEC_LANES`` = 32 no block is packed, and every block takes all four quarters of
  8 lanes.
- A segment whose first quarter is b writes lanes j·Lanes/4 to (j + 1)·Lanes/4 − 1
  of the lane-0 column from the CRC unit into quarter b + j, with one write enable
  per quarter. The drain reads the same quarters and places quarter b + j at lane
  j·Lanes/4, so the column is again at lane 0. Quarters outside the streaming block
  read as zero.
- The scheduler asserts commit or discard in the cycle after the CRC verdict. A
  commit pushes an entry into a 4-entry queue, and the entry holds its own copy of
  Z, K', job tag, block index, iteration count, converged flag and quarters. A
  discarded segment's quarters are free from the cycle after the discard.
- Blocks stream to ``sfec_tbcrc`` in commit order, one at a time. A block leaves
  the queue when its stream starts, and its fields stay in the stream registers
  until its last beat. A commit starts its stream in the same cycle only when the
  queue is empty and no block is streaming, so an unpacked block drains as it did
  with a single buffer. Every queued or streaming block holds at least one quarter,
  so the queue never fills.
- A block is sent as its K' bits, lane 0 of column 0 first, packed without gaps
  into ceil(K'/64) beats with the first bit in bit 63 and the last beat padded with
  zeros. Below Z = 64 a beat gathers bits of several columns. Only the first
  ceil(K'/Z) columns are fetched, so bits an earlier block left in the arrays never
  reach the output. The block's quarters are free from the cycle after its last
  beat is taken.
- With packing, the segments of one bank never share storage, so each drains while
  the next is read out. A Z = 96 read-out takes about 29 cycles (22 columns and the
  CRC verdict) and its drain about 45 (33 beats and the turns of ``sfec_tbcrc``
  between engines), so with one buffer every later segment of a group waited for
  the drain before it. A segment now waits only for its own quarters while a block
  of an earlier group still drains from them, and segments with free quarters are
  read out meanwhile.
- Four read-outs still cost about 116 cycles a group on top of the decode, because
  the CRC unit checks one segment at a time. No read-out of the Z = 96
  retransmission run waits for free quarters.
- Hold. A group that is not full closes on an idle engine only after ``HoldCycles``
  = 16 cycles (``sfec_ldctl_dispatch``) in which no block started. When the last beat
  of its last block is taken in cycle t, the group closes in the first cycle from
  t + 17 on in which its engine is idle and no block starts. A compatible block that
  starts before then joins the group, and the hold starts again after its last beat.
  A block of other parameters closes the group in the cycle it starts, a group closes
  with the last beat that fills it, and an unpacked block is a full group of one, so
  none of these waits for the hold. On a busy engine the group stays open as before,
  because the engine could not take it anyway.
- The hold bounds the wait for a block that does not come. Against closing at once, a
  group that gets no further block closes at most 16 cycles later, so the last block of
  a run starts its decode, and completes, at most 16 cycles later than without the hold.
- The value covers the gaps of a running stream. Rate recovery and HARQ leave 2 to 11
  idle cycles between the last beat of one block and the first beat of the next when
  the next block is ready, and 38 cycles or more when rate recovery has fallen behind.
  These gaps were measured at the dispatch input in ``make test-top-throughput-z96``
  without the hold, by a probe that is not kept in the tree. With the write bypass an
  engine takes a Z = 96 group every 814 cycles or so, faster than rate recovery fills
  its next bank, so the engine is often idle while that bank loads. A group that
  closed in one of the short gaps ran with fewer blocks and still decoded as long as a
  full one. A hold of 16 cycles spans the longest short gap with margin and costs the
  last group of a run about 2% of a Z = 96 decode.
- Measured in ``make test-top-throughput-z96``, the timed run closed 50 groups, every
  one full, at 109 cycles a block (6.39 Gb/s, both engines 92.9% busy). Without the hold
  it closed 61 groups, 18 of them early, with 3.28 blocks a group at 130 cycles a block
  (5.35 Gb/s), and release 1.0 ran at 124 cycles a block (5.64 Gb/s). At Z = 192 every
  group fills with or without the hold (``make test-top-throughput-z192``, 196 cycles a
  block against 198), and the unpacked runs at Z = 384 take the same cycles as before.
- Each quarter array (96 x 22 bits at 384 lanes) is below the RAM wrapper's limit of
  4,096 bits and is built from flops, where the single buffer took register-file
  macros. The eight arrays of the two engines add about 11,000 um2 to
  ``sfec_ldctl`` at synthesis.
- ``ENGINE0_BUSY`` and ``ENGINE1_BUSY`` count the cycles in which the scheduler is
  not idle, up to and including the CRC verdict of the bank's last segment. Not
  counted are the cycles in which the scheduler waits to select a read-out while no
  candidate has free quarters. Such a wait ends with the cycle in which
  ``sfec_tbcrc`` takes the last beat of a block holding the quarters. The next
  cycle counts as busy, since the quarters are free and the read-out is selected,
  and the first column is read one cycle later. The dispatch still sees a waiting
  engine as busy.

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
  per 32-lane group for the segments that take the row. A bank read from w + 6 on
  sees it, which is a read issued in w + 5 or later.

The new A of a write decision is also kept unrotated, in the frame of the writing
row, from w + 3 to w + 6 (the update's output register and three more registers, the
write bypass). A bypassed read issued in t = w + 1 to w + 4 takes it in t + 2 in
place of the bank data, from the register of age t − w − 1, and the forward shifter
rotates it by (s_r − s_w) mod Z, which gives exactly what a bank read of the written
value would give. The bypass costs three registers of Lanes × 8 bits and a 4:1 and a
2:1 selection in front of the shifter. Hard decisions never take it, since read-outs
start after the drain.

- Shifter (``sfec_ldcore_shifter``). It makes two full-width rotations, by s and by
  s + Lanes − Z, and a per-lane choice by comparing the lane's position in its
  segment with Z − s. The same structure serves every lifting size and every
  packing.
- Check-node units (``sfec_ldcore_cnu``). A row record holds two 5-bit magnitudes,
  a 5-bit index and 19 signs per lane (34 bits).
- Check-node store (``sfec_ldcore_store``). Each 32-lane group has its own RAM of 46
  rows of 1,088 bits.
- Q buffer. Each 32-lane group has its own RAM of 57 words (three layers of 19
  circulants) of 288 bits. At five tiles a group this takes 60 tiles per engine,
  against 54 for one RAM of the whole width.
- Group RAMs (``sfec_ram_1r1w_group``). The banks, the check-node store and the Q
  buffer are built of one RAM per 32-lane group, and every input of a group's RAM is
  registered on the falling clock edge next to its tiles. A read or write still takes
  place at the rising edge it had without the registers, so the cycle counts above
  hold. The half cycle gives the macro pins hold margin against the macro clock, which
  arrives later than the clock of the driving logic. Enables and addresses have their
  own flops in every group, so no flop drives the tiles of more than one group. A bank
  chooses between its load and engine writes before the registers.
- Update (``sfec_ldcore_update``). Besides the new A, it forms per layer the
  parity of the new APP signs and whether any sign differs from the A that was read,
  per segment over the lanes below Z, and reports the verdict two cycles after the
  layer's last update. Hard decisions are the signs of the unrotated bank data during
  the read-out.

Polar front end
---------------

``sfec_pfront`` takes the ring 2 descriptors, builds the code of each UCI segment,
recovers the codeword from the channel LLRs and streams it to ``sfec_pscl`` as N/32
beats of 32 positions with their kinds. It then joins the decoded segments, writes the
payload and completes the jobs in ring order.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``sfec_pfront``
     - descriptor checks, segmentation, job and segment queues, sequence of a job
   * - ``sfec_polar_build``
     - mother code, rate-matching mode, kind of every position (shared with
       ``sfec_penc``)
   * - ``sfec_pfront_fetch``
     - LLR bursts of one segment into the beat store, clamped to ±31
   * - ``sfec_pfront_recover``
     - triangular and sub-block deinterleaving into the codeword banks, codeword stream
   * - ``sfec_pfront_out``
     - payload gather from the decoded bits, result write, completion records
   * - ``sfec_polar_writer``
     - bursts of a short byte run from buffered beats, B-response count (shared)

Flow of a job
~~~~~~~~~~~~~

#. The descriptor is checked and split as the interface specification states. A build
   with ``PsclMaxLog2N`` below 10 also rejects a job whose N would exceed
   2^\ ``PsclMaxLog2N``. N is not built yet, so the check works from n1 and n2 of
   TS 38.212 section 5.3.1. N is too large when K_r is above an eighth of that size
   and E_r above it, unless E_r is within 9/8 of it and 16K_r < 9E_r. A job
   record (cookie, index, A, A'/C, K_r, output address, error flags) enters a
   4-entry queue toward the writer side at once, so an INVALID_PARAM or FETCH_ERROR job
   keeps its ring position without touching memory.
#. Both segments have the same K_r and E_r, so the code is built once per job. The
   build, the triangular set-up and the fetch of segment 0 start together.
#. Rate recovery walks the rate-matching index k of the segment in increasing order,
   which gives the saturating sums of repetitions in the order the specification
   requires, and fills the codeword banks.
#. The codeword is streamed with a segment record (read-error flag, n) pushed to a
   4-entry queue. Segment 1 is fetched while segment 0 streams.
#. The writer side takes the decoded bits of each segment, drops the CRC bits and the
   zero in front of an odd payload, and packs the payload at its byte offset into at
   most five beats. It writes them once the last segment is in, waits for every B
   response and sends the completion. The decoder's output is held until those
   responses return.

Code construction
~~~~~~~~~~~~~~~~~

``sfec_polar_build`` works out n1 and n2 of TS 38.212 section 5.3.1 from K and E with
shifts and compares, and the mode from E ≥ N and 16K ≤ 7E. It then walks the
reliability sequence from its most reliable entry below N downwards, eight entries a
cycle from a ROM row (sixteen in ``sfec_penc``). Each entry is kept when it lies below
N and is not pre-frozen. The pre-frozen test inverts the sub-block interleaver for the
entry and compares the position with N − E or E, and with the low frozen range
ceil(3N/4 − E/2) or ceil(9N/16 − E/4) when puncturing. A running count ranks the kept
entries. Rank below K gives an information bit, and with PC bits the next three ranks
give PC bits, except that rank K stays an information bit when n_PC^wm = 1. The
lightest row among ranks below K is tracked on the way (strictly lighter replaces, so
the more reliable entry wins a tie) and becomes the third PC bit in one last cycle.
The walk stops as soon as K + n_PC entries are ranked. The kind map is 1,024 x 2 flops.

Rate recovery
~~~~~~~~~~~~~

The beat store holds a whole segment, so each burst is requested with room for all of
it. Beats land at their offset from the segment's first beat, and LLR t is read at
byte t + first byte. The triangular interleaver needs T, the number r of full rows and
the length q of the partial row. They are found by counting, one step a cycle, and a
second pass writes the channel index of the top of every column into a 256-entry
table, column j holding min(T − j, r) + (j < q) bits. Set-up takes about 3T cycles (T
= 256 at E = 32,767) and runs during the fetch.

The walk then takes one k a cycle along the rows of the triangle. Its channel index
is the column start plus the row. A five-stage pipeline reads the column table and
the store, maps k to its circular-buffer position (k mod N, k + N − E or k) and that
position to its codeword bit through the sub-block pattern, and adds the LLR into the
codeword banks with saturation. The banks are 32 RAMs of 32 x 6 bits, bank b row r
holding codeword bit 32r + b, so a stream beat is one row of all banks. Before the
walk the banks are filled with +31 when shortening and 0 otherwise in N/32 cycles,
and an index below N replaces the fill instead of adding to it. A position is hit
again only N ≥ 32 indices later, well after its write, so the add needs no
forwarding.

The front end holds one codeword, so segment 1 waits for segment 0 to be sent.
``sfec_pscl`` has two input buffers, so the set-up and rate recovery of the next
codeword run while the current one decodes. Recovery takes one LLR a cycle, so heavy
repetition (E up to 32,767) sets the rate, and the beat store (197 kbit) is sized for
the largest E. For N = 1,024 and E = 1,000 the set-up takes about 130 cycles (the
triangle, T = 45), the walk E cycles plus the fill and the pipeline, and the stream
32 beats.

Errors and abort
~~~~~~~~~~~~~~~~

An LLR read error arrives as zero data, so the segment is still recovered, streamed
and decoded, and the job keeps its place. The writer side then skips the payload
write and reports AXI_ERROR. A write error is taken from the B responses, which are
all awaited before the completion. Every job therefore completes once, in ring order.

LDPC encoder
------------

The encode path has two parts joined by ``sfec_enc_if``: the encode side of the TB
unit (``sfec_tbcrc_enc``), which plans, reads the payload and segments, and
``sfec_ldenc``, which encodes, rate-matches, interleaves and writes. The interface
carries one command per code block, the block's K' bits as 64-bit words (MSB first,
zero after the last bit) and, in the other direction, one job end per job with its
error flag. Jobs run strictly in ring order.

Encode side of the TB unit
~~~~~~~~~~~~~~~~~~~~~~~~~~

- Planning. A second ``sfec_tbcrc_plan`` serves ring 1. Words 0 to 4 and the address
  words of ring 1 sit where ring 0 has them, so the planner reads the descriptor as a
  decode descriptor in which the reserved fields of ring 1 are replaced by
  ``max_iter`` = 1 and no HARQ. The decode checks therefore apply as the interface
  specification asks, and the planner's row count R (from the longest E of the TB)
  is the number of parity rows the encoder computes.
- Job queue. An 8-entry queue holds every accepted descriptor in ring order. Fetch
  errors and rejected descriptors complete from the queue without memory traffic.
  A job that runs waits at the head for its job end from ``sfec_ldenc``.
- Payload reader (``sfec_tbcrc_enc_read``). Bursts come from ``sfec_burst_split``
  and are requested only when the 32-beat RAM FIFO behind them has room for every
  beat, so a long TB holds at most two bursts of DMA slots and the decode clients
  keep theirs (design review DR-1). The words are realigned to the payload's first
  byte by joining each 8-byte word with the next one.
- Segmentation (``sfec_tbcrc_enc_seg``). All boundaries fall on whole bytes, so the
  unit works in bytes: the TB CRC and CRC24B step over up to eight bytes a cycle,
  with one XOR tree per byte count and a select behind them, and a funnel packs the
  bytes of each block into words. A payload word that spans a block boundary is
  split, and its rest opens the next block after the block's CRC24B.

Encoder stages
~~~~~~~~~~~~~~

``sfec_ldenc`` is a pipeline of four stages. Two codeword banks pass from the loader
to the parity stage to the serializer, and two linear buffers from the serializer to
the output stage, so up to four blocks are in flight.

.. list-table::
   :header-rows: 1

   * - Stage
     - Module
     - Work
   * - Loader
     - ``sfec_ldenc_load``
     - set-up divisions, packing of the systematic words into Z-lane columns
       0 to Kb' − 1 (fillers and BG2 columns past Kb are zero)
   * - Parity
     - ``sfec_ldenc_code``
     - core rows, dual-diagonal solve, extension rows 4 to R − 1
   * - Serializer
     - ``sfec_ldenc_ser``
     - walk of the circular buffer from k0, fillers dropped, into 64-bit words
   * - Output
     - ``sfec_ldenc_out``
     - bit selection per interleaver row, interleaving, packing into beats
   * - Writer
     - ``sfec_ldenc_wr``
     - bursts, B tracking and the job end

- Set-up. Two ``sfec_divider`` instances in the loader work out K'/Z, the column
  of the last buffer position and k0/Z on one side, and 64 mod Ncb', E/Qm and
  (E/Qm) mod Ncb' on the other, where Ncb' is Ncb without the fillers. The column
  facts are kept from the first block of a TB. Set-up takes about 80 cycles for a
  first block and 55 for a later one, and overlaps the loading of the words.
- Parity. A walk of the base-graph table feeds a three-stage reduction of the shift
  modulo Z and an 8-entry queue. Each cycle one circulant is read from the bank,
  rotated by ``sfec_ldcore_shifter`` (two register stages, 384 one-bit lanes) and
  added into an accumulator. The core rows give λ0 to λ3 over the systematic
  columns. With a the shift of the first parity column in rows 0 and 3 and b its
  shift in the odd row (row 1 of BG1, row 2 of BG2), p0 = P^−b (λ0 + λ1 + λ2 + λ3),
  p1 = λ0 + P^a p0, p3 = λ3 + P^a p0, and p2 = λ2 + p3 (BG1) or λ1 + p1 (BG2). Both
  a and b are read from the table, so the BG1 set with b = 105 and the BG2 sets with
  a = 1, b = 0 need no special case. The rotation of p0 and the extension rows wait
  until the results they read are written. An extension row reads its circulants
  except its own column and writes the sum as that column's parity. A result write
  takes the one-port bank ahead of the next read, one cycle per row.
- Serializer. It reads the columns from k0's column upwards, wrapping after the
  column of position Ncb − 1, takes Z lanes of a column (fewer in the column of K'
  and in the last one, none in the filler columns) and packs them into words, two a
  cycle. It writes min(E, Ncb') + 64 bits, the compacted circular buffer starting
  at k0. Selected bit t of the block is then word position t mod Ncb', and the 64
  extra bits let any 64-bit window start below Ncb' without wrapping.
- Output. Interleaver row i starts at (i·E/Qm) mod Ncb' and moves on 64 bits per
  round. Each cycle one 64-bit window is read from the even and odd word memories
  and shifted into place. After Qm windows a round buffer (three of them) holds
  Qm·64 bits, and channel bit i + j·Qm of the round is bit j of row i, which is
  fixed wiring for each Qm. The round leaves as 64-bit chunks into a packer that
  places them at the job's running bit offset and emits byte-ordered beats, the
  first at ``out_addr``'s byte offset. The last round of a row takes E/Qm mod 64 bits.
- Writer. Beats wait in a 32-beat RAM FIFO. A burst closes at 16 beats, at the last
  beat of a 4 KB page or at the job's last beat, so all its beats are buffered when
  its address goes out. The strobes cover the bytes of the sequence, and the last
  byte is written whole. A retire queue pairs every closed burst with its B
  response in order, and the job end leaves after the last one.

Errors and reset
~~~~~~~~~~~~~~~~

An errored payload beat arrives as zeros with its flag, and every block of the job
from then on carries an abort flag. The job still passes every stage, so the banks
and buffers turn over as usual, but its bursts from the first aborted block on are
dropped in the writer and never reach the bus. A B error marks the job without
stopping its later bursts. The job end carries the OR of both, and the job completes
with AXI_ERROR in its ring position. Reset clears every pointer, ownership flag and
queue, and no RAM content is used before it is written again.

Cycles
~~~~~~

Each stage works on one block at a time, and a block moves on when the next stage is
free. A bank is held from the loader to the end of the serializer, so with two banks
the pace is the larger of the output stage and half the sum of the three bank
stages. The budget for BG1 with Z = 384 and Qm = 2 is below, with E = 9,388 (rate
near 0.9, one row beyond the core) and E = 25,344 (rate near 1/3, all 46 rows).

.. list-table::
   :header-rows: 1

   * - Stage
     - Rate near 0.9
     - Rate near 1/3
     - Rule
   * - Loader
     - 132
     - 132
     - K/64 words
   * - Parity
     - about 100
     - about 340
     - 67 core circulants, the solve and its drains, and per extension row its
       circulants plus one write
   * - Serializer
     - about 75
     - about 200
     - min(E, Ncb') + 64 bits at 128 bits a cycle
   * - Output
     - 147
     - 396
     - E/64
   * - Block pace
     - about 155
     - 396
     - larger of the output and half the bank stages

The cycles from a block's first systematic word to its last coded bit are the sum
of the four stages, about 460 and 1,070. The first block of a job also waits for the
planner and the payload read latency. With fast memory, ``test-top-enc-cycles``
measures from the doorbell to the completion 574 cycles for one block near rate 0.9
and 1,179 near 1/3, and 268 and 604 cycles per block for TBs of four blocks.

The parity stage computes one circulant a cycle whatever Z is, so TBs of small Z at
low rates are bound by it (about 330 cycles at A = 1,000, Z = 48 and rate 1/3).

Polar list decoder
------------------

``sfec_pscl`` decodes one codeword at a time with eight paths, following the rules of
the interface specification, section Successive-cancellation list decoding. Two module
parameters set its size, and the shipped build uses the defaults. The text below
describes the default build.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``Lanes``
     - 64
     - f and g lanes (processing elements) per path, a power of two from 8 to 64
   * - ``MaxLog2N``
     - 10
     - log2 of the largest mother code, from max(7, log2 ``Lanes`` + 2) to 10

``sfec_top`` passes its parameters ``PsclLanes`` and ``PsclMaxLog2N`` down to them.
The list size stays at eight. Every width and memory size of the unit follows from the
two parameters in each module. Its parts are listed below.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``sfec_pscl_load``
     - two input buffers (channel LLRs and kind map) and the node classification
   * - ``sfec_pscl_walk``
     - depth-first walk of the decoding tree, f and g operations, path updates
   * - ``sfec_pscl_llr``
     - path memory of the tree LLRs, its address registers, operation decode
   * - ``sfec_pscl_llr_path``
     - one per path: source select, f and g lanes, LLR stages in flops, rate-0 cost
   * - ``sfec_pscl_paths``
     - metrics, memory pointers, PC registers, candidate forming, decided-bit words
   * - ``sfec_pscl_sort``
     - ranking of the 16 candidates, two register stages
   * - ``sfec_pscl_order``
     - the seven smallest magnitudes of a rate-1 node for every path
   * - ``sfec_pscl_beta``
     - partial sums of the current node and the left sums of every stage
   * - ``sfec_pscl_out``
     - decided-bit memory, CRC of every path, final choice, result beats

Input buffers
~~~~~~~~~~~~~

The unit keeps two buffers, so the front end loads the next codeword while the current one
decodes. Two 32-lane beats make one 64-position row of the channel memory, which holds
both buffers. With fewer than 64 lanes a read takes one slice of the row. The kind map
is kept as two flags per position (frozen, information) in flops. The flags of every node (all frozen, and up to one word of positions all
information) are AND trees over the flags of the decode buffer, and the walk looks up
the class of the node it moves to in the same cycle and registers it. A code counts
as having PC bits when any position of its kind map is a PC bit, whatever the
``has_pc`` field says. A buffer is released after its last result beat.

Tree walk
~~~~~~~~~

The walk enters a node once its LLRs are computed. A rate-0, rate-1 or leaf node is
decoded as a whole. Any other node starts the f operation of its left child. When a
node is done, a left child stores its partial sums and starts the g operation of its
right sibling, and a right child combines its sums with the left sums of its stage,
one stage a cycle, until it reaches a left child or the root. The root is read
directly from the channel memory, and a root that is itself rate-0 or rate-1 is first
copied into the lanes unchanged.

An operation computes one stage for all paths in lockstep, 64 lanes per path a cycle.

- Stages 6 to 9 (64 to 512 LLRs) are kept in one path memory of 8 slots x 64 lanes x
  8 bits and 15 words. A parent of 128 or more LLRs is read in two cycles per output
  word, first and second half.
- Stages 0 to 5 are kept in flops, so an operation that reads them takes one cycle.
- Every path has a pointer per stage to the slot that holds its LLRs of that stage.
  A path always writes its own slot, and a new path copies its parent's pointers, so
  a path copy never moves LLRs.
- The path memory is built from nine ``sfec_ram_1r1w`` side by side, ten tiles each.
  Every group has its own read-enable, read-address, write-enable and write-address
  registers, kept apart in synthesis, so every tile pin is driven by a flop of its own
  group and no gate drives the pins of all 90 tiles.
- The read registers take the walk's read of the next cycle and its address, so the
  read keeps its cycle. The walk knows both a cycle early, because every set-up moves
  to the issue state at the first word of the first half, and only the issue state
  stays there, stepping to the second half or the next word.
- The lanes write a result register that also holds the LLRs of the node just
  computed. Rate-0 costs are summed from it in an adder tree with one register stage
  and accumulated per operation.
- Everything that is kept per path (source select, hold register, lanes, result
  register, the stages in flops and the rate-0 cost) is in ``sfec_pscl_llr_path``,
  eight instances with the same parameters. A path reads the stages in flops of the
  slot its pointer names, so every instance gets the flop stages of all eight.

The walk enters the child one cycle after an operation from flops, two after one from
the path memory or the channel memory, and three when stages 6 to 9 were written, so
that a read never meets the write of its word. A rate-0 child waits until its cost is
summed, three cycles after an operation from flops and four after one from memory.

Partial sums
~~~~~~~~~~~~

Each path has a 512-bit register of the current node's partial sums. The g
operation takes its left sums from this register, because the right sibling always
starts right after the left child completes. Left sums of stages 0 to 8 are kept per
slot in flops with a pointer per path and stage, like the LLRs, for the combination
when the right child completes. Stage 9 needs no left store, because the root's own
sums are never used.

Path updates
~~~~~~~~~~~~

Every metric update (leaf, rate-0 node, rate-1 step) goes through ``sfec_pscl_sort``.

- In the issue cycle ``sfec_pscl_paths`` forms the 16 candidate metrics at 12 bits.
  A fork uses candidates 2p and 2p + 1. An update without a fork uses only the even
  candidates.
- In the next cycle every candidate counts the valid candidates ahead of it (smaller
  metric, or equal metric and lower number), which is its rank.
- In the third cycle output r takes the candidate of rank r (or, without a fork,
  candidate 2r), subtracts the metric of rank 0 and saturates at 1,023. A fork
  copies the parent's pointers, PC register, partial decided-bit word and rate-1
  flips into path r in the same edge.

So one update takes three cycles. The walk waits for a fork's commit, but goes on
after a rate-0 node or PC leaf while its update is in flight, and only the next
update waits for it. A PC leaf decides at issue, since it does not fork.

For a rate-1 node ``sfec_pscl_order`` finds, for each path as the node is entered, its
positions in increasing magnitude, one every two cycles, by a masked minimum over the
64 lanes split into eight groups. A step t < min(7, m) forks every path into keep and
flip of its own t-th position, looked up through the path's origin at node entry, and
records the flip in a 7-bit mask. At the end the partial sums are the hard decisions
of the origin's LLRs with the recorded flips applied, and the decided bits are their
polar transform. Rate-1 nodes leave the PC registers alone, because a code with
rate-1 nodes has no PC bit that could read them.

Decided bits and result
~~~~~~~~~~~~~~~~~~~~~~~

Information bits are appended to a 64-bit word per path at the common fill count (a
leaf adds one bit, a rate-1 node m bits). A full word is written to the slot of its
path in the decided-bit memory (8 slots x 64 bits, 16 words), and the path's pointer
for that word is set to its own slot. The last partial word is written at the end of
the walk.

``sfec_pscl_out`` then reads the words in order and advances a CRC remainder per path
by 64 bits a cycle. Bits past the count are zero, and trailing zeros do not change
whether the remainder is zero, so the check needs no shift. The choice is a
three-level tree over metric and path number among the paths that pass, or among all
paths when none does. The chosen path's words are sent as result beats, one every
two cycles, with bits past K cleared.

Memories and timing
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Memory
     - Width x depth
     - Macro, tiles
   * - channel memory (two buffers)
     - 384 x 32
     - fakeregfile_64x64, 6
   * - path memory, stages 6 to 9, nine groups
     - 4,096 x 16
     - fakeregfile_32x46, 90
   * - decided-bit memory
     - 512 x 16
     - fakeregfile_64x64, 8

The rest (kind flags of both buffers, LLR stages 0 to 5, left sums and the partial
sums, the first half of a two-cycle read) are flops, about 29,000 of them.

The codeword of the target (N = 1,024, K = 311 with CRC11, no PC bits, A = 300,
E = 1,000) takes 2,387 cycles from its first input beat to its last output beat
(``make test-pscl``), against the target of 4,096 (Targets). About 390 of them are the
set-up cycle that precedes every f or g operation. The walk does not depend on
the LLR values, so every codeword with the same kind map takes the same time.

Before the groups had their own read-address registers, the default build had its worst
path at the path-memory read address, which one gate drove to all 90 tiles, at −373.0 ps
on the mapped netlist. With the registers the default build synthesizes to 652,893 cells
with 104 register-file tiles (``make synth SFEC_TOP=sfec_pscl``). Its worst slack is
+468.4 ps on the mapped netlist and after electrical repair, at an output port, and its
worst path between registers, in the path ordering, has +618.9 ps.

Reduced sizes
~~~~~~~~~~~~~

For layout the unit can be built with 16 lanes per path and codes up to N = 256
(``make synth SFEC_TOP=sfec_pscl SFEC_PSCL_LANES=16 SFEC_PSCL_LOG2N=8``). Nodes of 16
to 128 LLRs then sit in the path memory, which keeps the 15 words of the default build
at 1,024 bits a word, in three groups. The channel memory is read a quarter row at a
time, and at 3,072 bits it is built from flops. This build synthesizes to 239,480 cells
with 23 register-file tiles. Its worst slack is +672.2 ps on the mapped netlist and
after electrical repair, at an output port, and its worst path between registers has
+866.7 ps. The smallest legal build, 8 lanes per path and codes up to N = 128
(``make synth SFEC_TOP=sfec_pscl SFEC_PSCL_LANES=8 SFEC_PSCL_LOG2N=7``), synthesizes to
178,446 cells with 6 tiles, with +737.8 ps at an output port and +972.6 ps between
registers.

A reduced build takes rate-1 nodes only up to one word, 16 positions, and splits a
larger all-information node, as the interface specification sets for such builds
(Build sizes). ``make test-pscl-reduced`` runs the unit testbench on codes up to
N = 256, including codes with all-information nodes of 32 and 64 positions, against
the model configured with the same sizes. ``make test-pscl-smallest`` does the same
at the smallest legal sizes, 8 lanes per path and codes up to N = 128, where rate-1
nodes hold at most 8 positions.

Polar encoder
-------------

``sfec_penc`` encodes one DCI or PBCH payload at a time. The payload comes inline in
the descriptor, so the unit has only a write client.

#. The checks of the interface specification run in the cycle after the descriptor
   is accepted. A DCI below 12 bits is padded with zeros.
#. CRC24C runs over a 192-bit message with the payload right-aligned, 64 bits a cycle.
   Leading zeros leave a zero-start CRC unchanged, so the 24 ones of a DCI are simply
   placed in front of the payload. The RNTI is XORed onto the last 16 CRC bits.
#. The CRC interleaver walks the 164-entry pattern, eight entries a cycle. Entry m is
   taken when it is at least 164 − K, and c'_k is then bit pattern(m) of the bit-reversed
   K-bit word, so no subtraction is needed.
#. ``sfec_polar_build`` runs in parallel with n_max = 9. The information positions
   then take c' in increasing position order, 32 positions a cycle.
#. The first N rows of G_512 are G_N followed by zeros, so one 512-bit XOR network
   serves every N. The sub-block interleaver is wired for each of the five N, and the
   result is tiled to 512 bits.
#. Bit selection is a rotation of that word. A repeated selection reads the same
   512-bit pattern every beat, and a punctured one starts N − E bits in. The same
   rotation also aligns the output to the byte offset of ``out_addr``, so every output
   beat is the rotated word with the bits outside 0 ≤ k < E cleared.
#. ``sfec_polar_writer`` writes the beats (at most five) and counts the B responses,
   and the completion follows.

Common blocks
-------------

- ``sfec_ram_1r1w`` and ``sfec_ram_1p`` keep arrays of up to 4,096 bits in flops and
  tile larger ones with the ASAP7 macro that gives the smallest area, counting a
  2 µm halo and a fixed charge per macro. Read data appear the cycle after the read
  and hold until the next read. A read of the word written in the same edge returns
  the old word. The macro simulation models in ``rtl/common/macros`` are left out of
  synthesis. ``sfec_ram_1r1w_group`` is one group of a wide ``sfec_ram_1r1w`` with its
  inputs registered on the falling edge, for memories whose tiles would otherwise
  share one set of driving flops. ``sfec_ram_1r1w_grouped`` builds a whole memory
  from such groups, cut into columns of ``GroupWidth`` bits and, where ``GroupDepth``
  is below the depth, into banks of ``GroupDepth`` words chosen by the upper address
  bits. It behaves at its ports exactly as ``sfec_ram_1r1w``. Every group takes write
  data only with its own write enable, so synthesis cannot merge the data registers of
  groups that share their data. ``sfec_ram_1r1w_group_chk`` asserts that the
  registered inputs of every group equal its inputs at the next rising edge.
- ``sfec_fifo`` is a first-word fall-through FIFO of flops. ``sfec_ram_fifo`` keeps
  its entries in an ``sfec_ram_1r1w`` with a three-entry flop head, so it streams one
  entry a cycle. With ``GroupWidth`` set it uses an ``sfec_ram_1r1w_grouped`` instead,
  and ``WriteBehind`` delays each write by a register stage and forwards it to a read
  of the same entry, both with the same cycle counts at the FIFO's ports. ``sfec_skid``
  is a registered slice with a skid entry.
- ``sfec_divider`` is a restoring divider. Its ``StepBits`` parameter sets how many
  restoring steps are chained in one cycle (one in ``sfec_ldenc_load`` and
  ``sfec_ldrr_setup``, four in the planner).
  ``sfec_shift_modulo`` reduces a circulant shift modulo Z by restoring subtraction,
  three quotient bits a stage over three stages, for the circulant generators of
  ``sfec_ldctl`` and ``sfec_ldenc``.
  ``sfec_burst_split`` cuts a run of beats into bursts of up to 16 beats within a
  4 KB page. ``sfec_crc_pkg`` holds parallel CRC steps of up to 64 bits for the six
  polynomials.

RAMs
----

The RAMs of this build are ``sfec_ram_1r1w`` instances on fakeregfile macros (a
fakeregfile_128x64 holds 128 words of 64 bits), with three exceptions. The polar LLR
store and the two codeword banks of the LDPC encoder are ``sfec_ram_1p`` instances on
fakeram7 macros, because their writes and reads never overlap. The polar LLR store is
built as ``sfec_ram_1p_group``, which registers every macro input on the falling edge
beside the tiles as ``sfec_ram_1r1w_group`` does (Group RAMs under ``sfec_ldcore``).
The codeword banks register only their write data on the falling edge. Their enable
and column stay on the rising edge, because the enable comes from the serializer's
column walk and would keep only +207.5 ps of its half cycle before placement (``make
synth SFEC_TOP=sfec_ldenc`` with the banks in groups). The clock tree reached the bank
tiles up to about 120 ps after the unit's flops at BC, so writing the data from the
rising edge needed hold buffers on each of its 768 bits. The two linear buffers of the encoder
are each one ``sfec_ram_1r1w_grouped`` group of four tiles, and its writer's beat FIFO
has four groups of four tiles. The serializer decides its writes in the cycle it makes
them, so they are held for a cycle in a write register ahead of the groups. The output
stage reads a buffer no earlier than three cycles after its last write, so no read
meets a write still held, and the encoder keeps its cycle counts. The quarter arrays of
the hard-decision output are below the wrapper's limit of 4,096 bits and are built from
flops. The table gives width in bits and depth in words at 384 lanes.

.. list-table::
   :header-rows: 1

   * - Memory (module)
     - Instances x width x depth
     - Macro, tiles per instance
   * - DMA read slots (``sfec_dma_read``)
     - 8 (column groups) x 64 x 512
     - fakeregfile_128x64, 4
   * - descriptor queues (``sfec_host_queue``)
     - 1 x 385 x 32
     - fakeregfile_32x46, 9
   * - payload store (``sfec_tbcrc_wbuf``)
     - 2 (column groups) x 256 x 32
     - fakeregfile_64x64, 4
   * - LLR beat buffer (``sfec_ldrr``, RAM FIFO)
     - 4 (column groups of 128, 128, 128 and 1 bits) x 128
     - fakeregfile_128x64, 2 (flops in the 1-bit group)
   * - accumulation store (``sfec_ldrr_store``)
     - 12 (two halves, even and odd words, 3 column groups) x 64 x 396
     - fakeregfile_128x64, 4
   * - HARQ read buffer (``sfec_harq_reader``, RAM FIFO)
     - 8 (column groups) x 64 x 256
     - fakeregfile_128x64, 2
   * - HARQ write buffer (``sfec_harq_writer``, RAM FIFO)
     - 16 (8 column groups x 2 banks) x 64 x 512
     - fakeregfile_128x64, 4
   * - hard-decision output (``sfec_ldctl_out``)
     - 8 (2 engines x 4 lane quarters) x 96 x 22
     - none, flops
   * - LLR and APP banks (``sfec_ldcore_bank``)
     - 48 (2 engines x 2 banks x 12 groups) x 256 x 68
     - fakeregfile_128x64, 4
   * - check-node store (``sfec_ldcore_store``)
     - 24 (2 engines x 12 groups) x 1,088 x 46
     - fakeregfile_64x64, 17
   * - Q buffer (``sfec_ldcore``)
     - 24 (2 engines x 12 groups) x 288 x 57
     - fakeregfile_64x64, 5
   * - polar LLR store (``sfec_pfront_fetch``)
     - 1 x 384 x 512, and one beat in flops
     - fakeram7_256x256, 4
   * - codeword banks (``sfec_ldenc``)
     - 2 x 384 x 68
     - fakeram7_128x64, 6
   * - linear buffers (``sfec_ldenc``)
     - 2 (even and odd words) x 64 x 398
     - fakeregfile_128x64, 4
   * - coded-bit beat buffer (``sfec_ldenc_wr``, RAM FIFO)
     - 4 (column groups) x 144 x 32
     - fakeregfile_32x46, 4

The lane count is the parameter ``Lanes`` of ``sfec_top``, ``sfec_ldctl`` and
``sfec_ldcore``, so that layout can run at a reduced size. It scales the engine RAMs,
and at a reduced size some of them become flops. The shipped configuration is 384.

Synthesis and timing
--------------------

``make synth`` maps a unit or the top with Yosys (slang front end) and times the
netlist with OpenROAD at the slow corner, 3.0 ns clock, before placement. The clock
is ideal and wires use the wire-load model. A unit alone has its interface ports at the
top. Every port has a maximum and a minimum delay:

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum delay
     - Minimum delay
   * - inputs except ``clk``
     - 900 ps (30% of the period)
     - 0 ps from the clock's arrival at the unit's flops
   * - outputs
     - 900 ps
     - 50 ps from the clock's arrival at the unit's flops

The maximum delays count from the clock edge at the clock port, for which
``syn/constraint.sdc`` has a virtual clock. Every flop of the block hangs on one
balanced clock tree, so the minimum delays count from the clock's arrival at a flop of
the unit (the reference pin of the SDC) instead. After clock-tree synthesis the
propagated clock gives that arrival at each corner, and before it the arrival is zero.
An input may change from then on and an output holds its value until then, so the hold
of a path between two units is checked once, in the unit that receives it. The output
minimum of 50 ps takes back the clock uncertainty, which that check already counts.
The block's own ports follow the same rule (interface specification, Ports). The two
kinds of delay are set on different clocks, because OpenSTA keeps one reference pin
for both kinds of a port on one clock.

``rst_n`` reaches every flop as one net, which Yosys leaves unbuffered. ``make synth``
therefore leaves it out of the mapped netlist's figures and times it after the
electrical repair has buffered it. Its input delay of 1,200 ps adds 300 ps to the
port's 900 ps for the wires of a tree across the die, which the wire-load model does
not see. The figures are under Synthesis and layout results.

Two rules keep the 384-lane engine in time and in reach of synthesis:

- A net that reaches every RAM tile of an engine leaves a flop. The check-node store
  read enable is registered one stage early instead of being decoded from the read
  tag in its own cycle, and every 32-lane group registers it again for its own 17
  tiles. Decoded by a gate and driving all 204 tiles, it missed the clock by 530 ps
  in ``make synth SFEC_TOP=sfec_ldcore``.
- A per-lane choice among several lanes or slots picks from fixed lanes or from one
  shared vector. A variable index into the whole lane vector inside a per-lane loop
  makes synthesis build a full-width multiplexer for every lane, which stalled the
  synthesis of the 384-lane engine. The update path selects its slot record once for
  all lanes, and the CRC read-out moves a segment to lane 0 with fixed-lane choices.

Layout
------

``make pnr`` runs the stock OpenROAD flow for ASAP7 on every layout piece (Layout
pieces), one after another, with the same ``syn/config.mk`` and ``syn/constraint.sdc``
for every piece. ``syn/pieces.mk`` names each piece after its build folder under
``build/synth`` and gives its make variables and the flow settings it needs beyond
``syn/config.mk``, each with its reason. ``make pnr-<piece>`` lays out one piece, and
``make layout`` lays out ``SFEC_TOP`` with any other variables. ``make pnr`` goes on
past a piece that fails and then fails unless every piece is clean. On this machine
the 39 pieces take about 34 hours one at a time, and the largest need up to 24 GB, so
``make -j`` is safe only with memory to match.

After the flow, ``syn/corners.tcl`` times the routed design with its extracted
parasitics at the WC and BC corners, counts the nets that join two or more pins
without a wire, and counts the cells and macros and their area without the filler
cells. ``syn/pnr_report.py`` prints a table from these reports and the router's
metrics: routed or not, router DRC count, worst and total negative setup and hold
slack at each corner, cell count and area. It fails on a missing report, a report
older than the routed design, a line it cannot parse or a layout that is not clean.
Every layout ends with it, and deletes its old corner report first, so a run that
stops early fails. ``make pnr-report`` prints the table over every piece.

Measured results
----------------

The README gives the results against the targets. The figures below have no target,
and each is measured by the make target given with it.

.. list-table::
   :header-rows: 1

   * - Measure
     - Measured
     - Run
   * - Engine cycles per block and per iteration in the throughput run (Targets)
     - 725 and 90.6, against 824 and 103 before the write bypass
     - ``make test-top-throughput``
   * - DMA read slots held at once at the top level
     - 32 (descriptor fetch 4, LDPC LLRs 8, HARQ 13, encode payload 1, polar LLRs 6
       bursts)
     - ``make test-top-dr1-all-slots``
   * - ``sfec_harq``, multi-block jobs at 200-cycle latencies
     - 1,063 cycles a block for four 297-beat blocks, 371 for 113-beat blocks
     - ``make test-harq``
   * - ``sfec_ldrr``, BG1, Z = 384, E = 9,600
     - 325 cycles per block
     - ``make test-ldrr``
   * - ``sfec_pscl`` at 16 processing elements per path and N up to 256, 85 codewords
       bit-exact with the model at the same sizes, N = 256, A = 40, E = 250
     - 788 cycles
     - ``make test-pscl-reduced``
   * - ``sfec_pscl`` at 8 processing elements per path and N up to 128, its smallest
       legal size, 73 codewords bit-exact with the model at the same sizes
     - passes, 520 and 621 cycles for the largest codes
     - ``make test-pscl-smallest``
   * - LDPC encode, BG1, Z = 384, rates near 1/3 and near 0.9, doorbell to completion
       with fast memory
     - 1,179 and 574 cycles for one block, 604 and 268 per block in a TB of four
     - ``make test-top-enc-cycles``
   * - Polar encode, DCI at AL 1 and AL 16, doorbell to completion with fast memory
     - 98 and 93 cycles for one job, 71 and 73 per job back to back
     - ``make test-top-enc-cycles``

The test ``gate`` on the RTL of the reduced top is reported with the gate-level runs
in the verification notes (Gate-level tests).

Engine cycles an iteration
~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives engine cycles an iteration for unpacked BG1 blocks at Z = 384 with
8 iterations, from the first read of a block to its last write decision, divided by 8.
The cycle model is ``gen_order.py --cycles``, with ``--no-bypass`` for the five-cycle
rule of release 1.0. Every decode of ``make test-top-throughput`` (five rows) and of
``make test-top-cycles-46`` (46 rows) takes exactly the model's count with the bypass
on the current tables. Release 1.0 measured 103 and 412 with ``make
test-top-throughput`` and with its case replaced, as busy cycles a block over 8, which
include the fill, the drain and the read-out.

.. list-table::
   :header-rows: 1

   * - Rows
     - Release 1.0, busy cycles
     - Model, release 1.0 tables, five cycles
     - Model, release 1.0 tables, bypass
     - Model, current tables, five cycles
     - Model and RTL, current tables, bypass
   * - 5
     - 103
     - 97.8 (782)
     - 87.3 (698)
     - 100.9 (807)
     - 85.4 (683)
   * - 46
     - 412
     - 407.1 (3,257)
     - 339.1 (2,713)
     - 443.6 (3,549)
     - 337.1 (2,697)

The current tables were searched for the bypass, so they lose more than the release
1.0 tables would under the old rule. BG2 gains too, from 470 to 339 cycles for four
rows and from 2,660 to 1,928 for 42 rows, both over 8 iterations. These figures are
of one circulant a cycle. Rows 20 to 45 hold 128 of the 316 circulants of BG1, so
the pairs planned for release 1.1 would shorten only the 46-row case.

The model once let a row's first write wait one cycle more than the RTL does, when the
row's writes queued behind those of the row before. It is corrected, and the tables
were searched again with it. The measured spans showed the difference, 2,857 cycles
against the model's 3,019 for 46 rows, before the correction.

Synthesis and layout results
----------------------------

Unit synthesis
~~~~~~~~~~~~~~

Each unit is synthesized alone by ``make synth SFEC_TOP=<unit>`` with its interface
ports at the top, and timed at the slow corner before placement as described under
Synthesis and timing. The worst slack is taken after the electrical repair of
``syn/timing.tcl``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Worst setup slack
     - Run
   * - ``sfec_ldrr``
     - 114,250
     - 29,630
     - +540 ps
     - ``make synth SFEC_TOP=sfec_ldrr``
   * - ``sfec_harq``
     - 114,844
     - 37,529
     - +182.6 ps (``rst_n`` to a falling-edge enable)
     - ``make synth SFEC_TOP=sfec_harq``
   * - ``sfec_host``
     - 22,268
     - 3,906
     - +678.0 ps (``rst_n``)
     - ``make synth SFEC_TOP=sfec_host``
   * - ``sfec_tbcrc``, with the payload store in RAM groups
     - 81,684
     - 13,422
     - +203.5 ps (``rst_n`` to a falling-edge enable)
     - ``make synth SFEC_TOP=sfec_tbcrc``
   * - encode side of ``sfec_tbcrc`` (``sfec_tbcrc_enc``)
     - 27,597
     - 4,765
     - +971.5 ps
     - ``make synth SFEC_TOP=sfec_tbcrc_enc``
   * - ``sfec_dma``, earlier tree, before the read buffer in groups
     - 57,075
     - 16,825
     - +633 ps after sizing
     - ``make synth SFEC_TOP=sfec_dma``
   * - read engine of ``sfec_dma`` (``sfec_dma_read``)
     - 41,110
     - 14,931
     - +68.4 ps (``rst_n`` to a falling-edge enable)
     - ``make synth SFEC_TOP=sfec_dma_read``
   * - write engine of ``sfec_dma`` (``sfec_dma_write``), W ahead of AW
     - 17,330
     - 2,191
     - +682.0 ps
     - ``make synth SFEC_TOP=sfec_dma_write``
   * - ``sfec_ldctl``, 384 lanes, with the write bypass and the dispatch's hold
     - 192,213
     - 25,490
     - +780.7 ps
     - ``make synth SFEC_TOP=sfec_ldctl``
   * - ``sfec_ldcore``, 384 lanes, with the write bypass
     - 689,491
     - 178,231
     - +226.2 ps
     - ``make synth SFEC_TOP=sfec_ldcore``
   * - ``sfec_ldenc``, with the linear buffers and the beat FIFO in RAM groups and the
       codeword banks' write data on the falling edge
     - 124,216
     - 23,778
     - +116.1 ps (``rst_n`` to a falling-edge enable)
     - ``make synth SFEC_TOP=sfec_ldenc``
   * - ``sfec_pfront``, with the polar LLR store in a RAM group
     - 134,757
     - 28,424
     - +209.8 ps (the half cycle from the LLR read response to the store's enable)
     - ``make synth SFEC_TOP=sfec_pfront``
   * - ``sfec_penc``
     - 85,453
     - 9,950
     - +789.5 ps
     - ``make synth SFEC_TOP=sfec_penc``
   * - ``sfec_ldcore``, 32 lanes
     - 46,521
     - 13,807
     - +217.5 ps
     - ``make synth SFEC_TOP=sfec_ldcore SFEC_LANES=32``
   * - ``sfec_pscl``
     - 652,893
     - 84,766
     - +468 ps
     - ``make synth SFEC_TOP=sfec_pscl``
   * - ``sfec_pscl``, 16 processing elements per path, N up to 256
     - 239,480
     - 30,490
     - +672 ps
     - ``make synth SFEC_TOP=sfec_pscl SFEC_PSCL_LANES=16 SFEC_PSCL_LOG2N=8``
   * - ``sfec_pscl``, 8 processing elements per path, N up to 128
     - 178,446
     - 22,023
     - +738 ps
     - ``make synth SFEC_TOP=sfec_pscl SFEC_PSCL_LANES=8 SFEC_PSCL_LOG2N=7``

- The rows for ``sfec_harq``, ``sfec_host``, ``sfec_tbcrc``, ``sfec_tbcrc_enc``,
  ``sfec_dma_read``, ``sfec_dma_write``, ``sfec_ldctl``, ``sfec_ldenc``, ``sfec_pfront``
  and ``sfec_penc`` are of the current tree, with ``rst_n`` timed at 1,200 ps
  (Synthesis and timing). Each run took 12 minutes or less with ``SFEC_CORES=1``. In
  ``sfec_harq``, ``sfec_tbcrc``, ``sfec_dma_read`` and ``sfec_ldenc`` the worst path
  runs from ``rst_n`` through the repaired reset net into the synchronous reset of a
  RAM group's falling-edge enable register, which leaves half a cycle after the
  reset's input delay. On the mapped netlist without the reset their worst slacks are
  +329.0, +990.0, +75.9 and +626.6 ps. The rows for ``sfec_ldrr``, ``sfec_ldcore`` and
  ``sfec_pscl`` ran with ``rst_n`` a false path, on RTL that the current tree has not
  changed.
- In ``sfec_harq`` the mapped netlist's worst path runs from the read data valid into
  the falling-edge registers of the read buffer, so it has half a cycle less the port
  budget. Inside the top it starts at the DMA's client register. In ``sfec_ldctl`` it
  runs from the ready of a hard-decision output into the output stage's accumulator,
  and in ``sfec_ldrr`` from the accumulation's S0 into the falling-edge registers of
  the store.
- The HARQ beat buffers and the accumulation store were synthesized alone before and
  after they were built of RAM groups, with ``make synth SFEC_TOP=<module>`` on the
  tree before the change and on the current tree (table below). A path from an input
  port into a falling-edge register has half a cycle less the port budget.
- In ``sfec_ldcore`` the worst path runs from an input port into a falling-edge
  register (the Q buffer read address), so it has half a cycle less the port budget.
  Inside the top it starts at a register of ``sfec_ldctl``. Paths from registers into
  the falling-edge registers of the banks, the store and the Q buffer have at least
  +987.8 ps, and the paths out of them at least +1,202.7 ps. The bypass selection in
  front of the read shifter leaves +2,237.3 ps, from the registered read age through
  the selection and the shifter's early stages. The 384-lane run with the write bypass
  took 30 minutes of Yosys at 3.1 GB. Before the bypass the unit had 659,688 cells,
  175,224 um2 and +177.8 ps on the same port path, and ``sfec_ldctl`` 190,449 cells
  and +802 ps. The scheduler's worst path between registers ended at the bypass
  shift of the read command, with +1,752.1 ps.
- The output buffer of ``sfec_ldctl`` is built from flops (eight arrays of 96 x 22),
  which adds about 100,000 cells and 11,000 um2 to the unit.
- The three ``sfec_pscl`` builds have their worst path at an output port, from the
  output stage. Their runs took 1 hour 3 minutes at 3.2 GB (default, two cores beside
  the full-size top), 20 minutes at 1.3 GB and 12 minutes at 1.0 GB, and they hold for
  the current tree.
- In ``sfec_dma_read`` the mapped netlist's worst path runs from a client's response
  ready input through the return arbitration into the falling-edge read-address
  registers of the slot buffer, half a cycle less the port budget. Inside the top
  every client holds that ready high. Before the buffer was built of groups the engine
  gave +660.8 ps with 39,481 cells.
- In ``sfec_ldenc`` the mapped netlist's worst path runs from the stream position of
  the output stage into the falling-edge read-address registers of a linear buffer.
  The tree before the groups gave 120,422 cells and +858.9 ps, at the ``word_ready``
  output.
- The worst path of ``sfec_host`` runs from ``rst_n`` into a fetch limit register,
  and on the mapped netlist from the fetch response valid into the descriptor queue's
  register file.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells before, after
     - Worst setup slack before, after
     - Into falling-edge registers, from registers
     - Out of them
   * - ``sfec_harq_writer``
     - 21,189, 30,407
     - +679 ps, +735 ps (both at an output port)
     - +980 ps
     - +1,260 ps
   * - ``sfec_harq_reader``
     - 16,549, 17,774
     - +1,001 ps, +333 ps (from the read data valid port into the buffer)
     - +938 ps
     - +1,243 ps
   * - ``sfec_ldrr_store``
     - 19,120, 21,182
     - +723 ps, +177 ps (from the half select port into the read address)
     - none, every input is a port
     - +1,260 ps
   * - ``sfec_harq``
     - 104,233, 115,311
     - +931 ps, +329 ps
     - +976 ps
     - +1,243 ps
   * - ``sfec_ldrr``
     - 110,222, 112,357
     - +942 ps, +540 ps
     - +540 ps
     - +1,260 ps

The writer gains about 9,200 cells. The group registers take about 2,800, the
write-behind register and its bypass about 4,600, and the gating of the write data by
the bank's write enable about 1,800. Without that gating, synthesis merged the data
registers of the two banks into one set that drove eight macro pins each, and it did
the same for the two halves of the store. The macro counts are unchanged (64, 16, 48,
80 and 55). Every run used ``SFEC_CORES=2`` and took
under five minutes.

Top-level synthesis
~~~~~~~~~~~~~~~~~~~

The full-size ``sfec_top`` (384 lanes, ``make synth``) maps to 2,926,258 cells and
1,059 macros in 631,213 um2. Yosys took 1 hour 51 minutes at a peak of 11.9 GB and
timing 25 minutes at 13.4 GB, with a CI run and a reduced-top synthesis beside them.

- It meets 3.0 ns with the reset timed: +76.3 ps after the electrical repair, with no
  violating endpoint. The worst path runs from ``rst_n`` at 1,200 ps through two gates
  of the reset net into the synchronous reset of a falling-edge read-enable register
  of the DMA read buffer.
- The mapped netlist without ``rst_n`` has +488.5 ps, on the half-cycle path from the
  route queue of the host's descriptor fetch through the return arbitration of the DMA
  into the falling-edge read-address registers of the DMA read buffer.
- The repair resized 16 instances and added no buffer. Yosys builds the reset net as a
  tree of buffers, 535 loads at the port.
- The tree before the port-only reset gating (Flow of a decode job) missed 3.0 ns by
  337.6 ps on 1,182 endpoints, with ``rst_n`` gated into the client handshakes of the
  DMA and the encoder's coded-beat path. Every violating path ran from ``rst_n`` into a
  falling-edge input register of a RAM group: the DMA read buffer, the coded-beat FIFO
  of ``sfec_ldenc_wr``, the LLR store of ``sfec_pfront_fetch`` and the buffer of
  ``sfec_harq_reader``. Its mapped netlist had +445.8 ps and 2,970,667 cells.

Release 1.0 (commit 8abe525, ``rst_n`` a false path) mapped to 2,885,491 cells and
1,059 macros in 621,969 um2 and met 3.0 ns with +445.8 ps, in 2 hours 3 minutes of
Yosys alone on the machine.

The gate-level runs use a reduced top (``Lanes`` 32, ``PsclLanes`` 16,
``PsclMaxLog2N`` 8), synthesized by ``make synth SFEC_LANES=32 SFEC_PSCL_LANES=16
SFEC_PSCL_LOG2N=8``. With the falling-edge write data of the encoder's codeword banks
it maps to 1,181,904 cells and 318 macros in 237,123 um2, in 1 hour 44 minutes (Yosys
1 hour 31 minutes at a peak of 5.4 GB) beside layouts. It meets 3.0 ns with +76.3 ps
on the same reset path as the full-size top and has +488.5 ps on the mapped netlist,
on the same path from the host's route queue. Before that change it mapped to
1,181,301 cells with the same slacks, and both gate-level runs read that netlist
(verification notes, Gate-level tests). Release 1.0 (commit a0e96f6) mapped to
1,172,498 cells with +445.8 ps.

The full-size figures above are those of the tree before the codeword banks took
their write data on the falling edge. The full-size synthesis was not run again after
that change, for lack of machine time beside the layouts. The unit's own synthesis and
the reduced top's, which holds the encoder at full size, were.

Flow settings
~~~~~~~~~~~~~

Every layout runs from the one ``syn/config.mk`` and ``syn/constraint.sdc``, with
separate minimum and maximum delays on every port, and with the settings of
``syn/pieces.mk`` for each piece.

- Hold is repaired with 80 ps of clock uncertainty at the macro clock pins and 50 ps
  elsewhere, and the corner check uses 50 ps everywhere. Detailed routing took up to
  20 ps of hold from the register-file pins of ``sfec_host`` after the flow had
  repaired hold on global-route parasitics.
- The repair aims 5 ps over zero on every endpoint (``HOLD_SLACK_MARGIN``), because
  detailed routing then took about 1 ps from four flop-to-flop paths of ``sfec_host``
  that the repair had left at zero. Two pieces lost up to 7.4 ps of that margin at BC
  and take 10 ps (Layouts). Under the present port budgets detailed routing took up
  to 13 ps, so the later layouts of this tree aim 10 to 20 ps over zero (Layout
  status).
- The hold repair of clock-tree synthesis and global routing may add buffers up to 60%
  of the instances (``HOLD_BUFFER_PERCENT``, ``syn/hold_buffers.tcl``), against the
  resizer's default of 20%. A
  piece's inputs change at the clock's arrival with no clock-to-output time, so every
  short path from an input port and every feedthrough to an output port needs hold
  buffers. Under the present port budgets the rest of ``sfec_penc``, the dispatch of
  ``sfec_ldctl`` and the writer of ``sfec_harq`` without its buffer stopped at the
  default limit after 1,066 to 1,314 hold buffers. The limit only stops the repair, so
  a layout that stays below 20% should not change with it. That is read from the
  option, not shown by running a piece both ways.
- ``SFEC_CORES`` sets the flow's thread count. Detailed routing of ``sfec_host``
  peaked at 9.7 GB with 4 threads, as with 8, and the router's memory follows the die
  rather than the thread count (Layout status).
- Port pins may take every track (``PLACE_PINS_ARGS``), because the interface ports of
  ``sfec_host`` outnumber the pin positions at the default spacing of two tracks. A
  piece can set the variable in ``syn/pieces.mk``.
- The clock pin is placed before the port pins, in the middle of the bottom edge, and
  no port pin comes within eight tracks of it (``syn/clock_pin.tcl``). Clock-tree
  synthesis routes the clock on M5 with twice the signal spacing, so a port pin on the
  next track left a spacing violation in three layouts. Layouts started before this
  rule placed the clock pin with the other pins.

Layout pieces
~~~~~~~~~~~~~

Detailed routing needs about 10 GB at 28,000 cells and about 18 GB at 60,000, so a
layout takes a piece of at most about 40,000 cells after synthesis. A larger unit is
laid out at a reduced size where it has a size parameter, and otherwise in pieces that
together hold all of its logic. A piece is one of the unit's sub-modules synthesized
alone (``SFEC_TOP=<module>``, with ``SFEC_PARAMETERS`` where the unit sets parameters
other than the defaults), or the unit or a sub-module with some of its sub-modules
left out (``SFEC_CUT``, by module or by instance). ``syn/roms.tcl`` removes the
left-out instances after reading the design, and every pin of them except the clock
and reset becomes a port of the piece with the port budgets of the SDC. Paths that
cross a cut are therefore timed only in the synthesis of the whole unit. Where a unit
has two instances of one sub-module with the same parameters, one layout of it covers
both.

The cell counts are those of the sub-modules in the hierarchical report of the reduced
top of the gate-level runs, where every unit is at its layout size. The remainder of a
unit without its cut sub-modules is the unit's count less theirs. ``make pnr`` lays
out every piece with the variables given and the flow settings of ``syn/pieces.mk``.

The RAM groups of the HARQ beat buffers and the accumulation store came after those
counts. Synthesized alone, the whole writer now has 30,407 cells, the reader 17,774
(1,225 more) and the store 21,182, so each of their pieces stays below 40,000 cells.

.. list-table::
   :header-rows: 1

   * - Unit
     - Pieces laid out
     - Cells after synthesis
     - Variables of ``make layout``
   * - ``sfec_host``
     - whole
     - 22,212
     - ``SFEC_TOP=sfec_host``
   * - ``sfec_tbcrc_enc``
     - whole
     - 27,448
     - ``SFEC_TOP=sfec_tbcrc_enc``
   * - ``sfec_dma``
     - read engine, write engine (the unit only maps the clients)
     - 39,736, 17,276
     - ``SFEC_TOP=sfec_dma_read``, ``SFEC_TOP=sfec_dma_write``
   * - ``sfec_tbcrc``
     - TB table, and the unit without it (planner, emitter, desegmentation, combiner,
       write buffer)
     - 41,424, 40,542
     - ``SFEC_TOP=sfec_tbcrc_table``, ``SFEC_TOP=sfec_tbcrc SFEC_CUT=sfec_tbcrc_table``
   * - ``sfec_ldrr``
     - transpose, store, align and read-out, and the unit without these four (fetch,
       set-up, walk, accumulation, queues, half control)
     - 24,405, 19,045, 14,916, 13,714, 38,140
     - ``SFEC_TOP=sfec_ldrr_transpose`` and likewise, ``SFEC_TOP=sfec_ldrr
       SFEC_CUT="sfec_ldrr_transpose sfec_ldrr_store sfec_ldrr_align
       sfec_ldrr_readout"``
   * - ``sfec_harq``
     - merge, track, the writer without its beat buffer, the beat buffer at one eighth
       of its width (64 bits by 1,024 beats, its two groups of four
       fakeregfile_128x64 tiles at their real depth), and the unit without the merge,
       track and writer (front, reader)
     - 33,279, 21,620, 7,299, 3,373 and 8 tiles, 28,562
     - ``SFEC_TOP=sfec_harq_merge`` and likewise for the track,
       ``SFEC_TOP=sfec_harq_writer SFEC_CUT=u_buffer``, ``SFEC_TOP=sfec_ram_fifo
       SFEC_PARAMETERS="Width 64 Depth 1024 GroupWidth 64 GroupDepth 512 WriteBehind
       1"``, ``SFEC_TOP=sfec_harq SFEC_CUT="sfec_harq_merge sfec_harq_track
       sfec_harq_writer"``
   * - ``sfec_ldctl``
     - one engine controller at 32 lanes, and the unit at 32 lanes without the two
       (dispatch)
     - 32,859 and 32,968 for the two engines, 3,719
     - ``SFEC_TOP=sfec_ldctl_engine SFEC_PARAMETERS="Lanes 32"``,
       ``SFEC_TOP=sfec_ldctl SFEC_LANES=32 SFEC_CUT=sfec_ldctl_engine``
   * - ``sfec_ldcore``
     - whole at 32 lanes, the smallest, because lanes come in groups of 32
     - 46,359
     - ``SFEC_TOP=sfec_ldcore SFEC_LANES=32``
   * - ``sfec_ldenc``
     - ``sfec_ldenc_code`` without its shifter, the shifter (one bit wide),
       ``sfec_ldenc_out``, ``sfec_ldenc_load``, and the unit without the code, output
       and load (serializer, writer, bank RAMs and their control)
     - 33,276, 18,245, 20,355, 15,341, 32,441
     - ``SFEC_TOP=sfec_ldenc_code SFEC_CUT=sfec_ldcore_shifter``,
       ``SFEC_TOP=sfec_ldcore_shifter SFEC_PARAMETERS="Width 1"``,
       ``SFEC_TOP=sfec_ldenc_out`` and likewise, ``SFEC_TOP=sfec_ldenc
       SFEC_CUT="sfec_ldenc_code sfec_ldenc_out sfec_ldenc_load"``
   * - ``sfec_pfront``
     - ``sfec_polar_build`` (its defaults are this unit's sizes),
       ``sfec_pfront_recover`` without its column table, the column table, and the
       unit without the build and the recovery (fetch, output, queues, job control)
     - 43,638, 42,301, 20,664, 28,554
     - ``SFEC_TOP=sfec_polar_build``, ``SFEC_TOP=sfec_pfront_recover
       SFEC_CUT=u_columns``, ``SFEC_TOP=sfec_ram_1r1w SFEC_PARAMETERS="Width 15
       Depth 256"``, ``SFEC_TOP=sfec_pfront SFEC_CUT="sfec_polar_build
       sfec_pfront_recover"``
   * - ``sfec_pscl``
     - at 16 processing elements per path and N up to 256: the lanes of one path
       (``sfec_pscl_llr_path``, eight alike), ``sfec_pscl_llr`` whole at 8 processing
       elements per path (path memory, its registers, operation decode and the eight
       paths), ``sfec_pscl_paths`` without its sorter, the sorter, ``sfec_pscl_beta``,
       ``sfec_pscl_load``, ``sfec_pscl_order``, and the unit without the last five
       (walk, result)
     - 11,187 (89,496 for the eight), 48,889 at 8, 36,683, 11,878, 36,171, 25,416,
       13,575, 31,636
     - ``SFEC_TOP=sfec_pscl_llr_path SFEC_PARAMETERS="Lanes 16 MaxLog2N 8"``,
       ``SFEC_TOP=sfec_pscl_llr SFEC_PARAMETERS="Lanes 8 MaxLog2N 8"``,
       ``SFEC_TOP=sfec_pscl_paths
       SFEC_PARAMETERS="Lanes 16 MaxLog2N 8" SFEC_CUT=sfec_pscl_sort``,
       ``SFEC_TOP=sfec_pscl_sort``, ``SFEC_TOP=sfec_pscl_beta SFEC_PARAMETERS="Lanes
       16 MaxLog2N 8"`` and likewise for ``sfec_pscl_load``,
       ``SFEC_TOP=sfec_pscl_order SFEC_PARAMETERS="Lanes 16"``, ``SFEC_TOP=sfec_pscl
       SFEC_PSCL_LANES=16 SFEC_PSCL_LOG2N=8 SFEC_CUT="sfec_pscl_llr sfec_pscl_paths
       sfec_pscl_beta sfec_pscl_load sfec_pscl_order"``
   * - ``sfec_penc``
     - ``sfec_polar_build`` at this unit's sizes, ``sfec_penc_code`` without it, and
       the unit without ``sfec_penc_code`` (job control, result writer)
     - 40,896, 39,373, 4,430
     - ``SFEC_TOP=sfec_polar_build SFEC_PARAMETERS="MaxLog2N 9 Lanes 16"``,
       ``SFEC_TOP=sfec_penc_code SFEC_CUT=sfec_polar_build``,
       ``SFEC_TOP=sfec_penc SFEC_CUT=sfec_penc_code``

- Four pieces are 2% to 9% over 40,000 cells: the TB table, the two sizes of
  ``sfec_polar_build`` and ``sfec_pfront_recover`` without its table. Each is one
  module with nothing left to cut, so a smaller piece needs a change to the RTL. Each
  routed whole (Layouts). The rest of ``sfec_tbcrc`` is 1% over and can give its
  write buffer (14,289 cells) a piece of its own.
- ``sfec_ldcore`` at 32 lanes, its smallest size, is 16% over. It routed whole
  (Layouts), so the cut into ``sfec_ldcore_cnu`` (15,385 cells) and the rest (30,974)
  was not needed.
- ``sfec_ldctl`` at 32 lanes has about 69,550 cells, so its two engine controllers
  are laid out apart from the dispatch.
- The beat buffer of ``sfec_harq_writer`` has 16 groups of four tiles, two for each
  64-bit column. Its piece holds the FIFO's pointers, read rule and bank select at the
  real depth, and one column of the write-behind register, bypass, three-entry head,
  write-data gating and read-out, which repeat alike in every column. The fanout of
  the enables and addresses to the 16 groups of the real buffer is timed only in the
  unit's synthesis, as are the paths across every cut. The whole writer did not route
  (Layout status).
- The ``sfec_pscl`` figures are from each piece's own ``make synth`` with the
  variables above. The rest of the unit with ``sfec_pscl_order`` left in has 43,770
  cells, so the ordering is a piece of its own.
- ``sfec_pscl_llr`` at 16 processing elements per path without its lanes (18,577
  cells and 23 tiles, most of the cells buffers that copy the memory data and the flop
  stages to the cut instances) has 22,837 ports. The die that their pins need, 307 um
  wide, took more than 21.7 GB in detailed routing (Layout status), so the module is
  laid out whole at 8 processing elements per path, its smallest size, where it has
  48,889 cells, 22% over 40,000, and meets 3.0 ns with +416.9 ps before placement
  (``make synth SFEC_TOP=sfec_pscl_llr SFEC_PARAMETERS="Lanes 8 MaxLog2N 8"``). Its
  own logic at 16 processing elements per path has no layout.
- Every other piece with parameters or a cut has been read and cut as above (the
  first step of ``make synth``, with the same variables). Apart from those of
  ``sfec_pscl``, no piece has been synthesized alone except as the first step of its
  layout. The sub-module figures of ``sfec_tbcrc`` and ``sfec_penc`` agree within 5%
  with those of their own runs (``make synth SFEC_TOP=sfec_tbcrc``, for example 40,872
  cells for the TB table).

The pieces of ``sfec_pscl`` synthesized alone at the slow corner give the figures
below. A worst path that starts or ends at a port is measured against the 0.9 ns port
budget at that end. Inside the unit such a path runs between registers of two pieces
and is timed only in the synthesis of the whole unit. Electrical repair changed no
piece's worst slack. Each run took up to five minutes of Yosys with a peak of at most
330 MB.

.. list-table::
   :header-rows: 1

   * - Piece
     - Cells
     - Area (um2)
     - Worst setup slack, mapped and after repair
     - Worst between registers
   * - ``sfec_pscl_llr_path``
     - 11,187
     - 1,302
     - +825.1 ps, input port to the result register
     - +1,891.6 ps
   * - ``sfec_pscl_llr`` without the lanes
     - 18,577 and 23 tiles
     - 3,718
     - +886.9 ps, port to port
     - +2,615.0 ps
   * - ``sfec_pscl_paths`` without the sorter
     - 36,683
     - 3,917
     - +412.0 ps, port to port (candidate metrics)
     - +2,153.8 ps
   * - ``sfec_pscl_sort``
     - 11,878
     - 1,399
     - +980.7 ps, register to output port
     - +1,934.5 ps
   * - ``sfec_pscl_beta``
     - 36,171
     - 4,019
     - +1,051.4 ps, input port to a register
     - +2,255.5 ps
   * - ``sfec_pscl_load``
     - 25,416
     - 3,636
     - +618.1 ps, port to port (node class)
     - +2,365.1 ps
   * - ``sfec_pscl_order``
     - 13,575
     - 1,732
     - +858.6 ps, between registers
     - +858.6 ps
   * - ``sfec_pscl`` without the five
     - 31,636
     - 3,825
     - +253.9 ps, port to port (result bits)
     - +1,208.3 ps

Layouts
~~~~~~~

The table gives the final layout of each piece, from ``make pnr-report`` over its
build folder. Every clean layout has every net routed. The last column gives any flow
setting that the layout needed beyond ``syn/config.mk``, with its reason.

.. list-table::
   :header-rows: 1

   * - Piece
     - Run
     - Cells after placement
     - WC setup / hold
     - BC setup / hold
     - Router DRC
     - Time, peak memory
     - Setting beyond ``syn/config.mk``
   * - ``sfec_host``, whole
     - ``make layout SFEC_TOP=sfec_host``
     - 30,568 and 9 macros, 4,678 um2
     - +643.8 / +58.9 ps
     - +928.9 / +0.7 ps
     - 0
     - 1 h 28 min, 9.7 GB
     - none
   * - ``sfec_tbcrc_enc``, whole
     - ``make layout SFEC_TOP=sfec_tbcrc_enc``
     - 31,809 and 12 macros, 5,202 um2
     - +519.0 / +56.2 ps
     - +995.2 / +3.5 ps
     - 0
     - 1 h 40 min, 10.0 GB
     - none
   * - ``sfec_dma_read`` (read engine of ``sfec_dma``)
     - ``make layout SFEC_TOP=sfec_dma_read``
     - 54,442 and 32 macros, 16,173 um2
     - +262 / +59 ps
     - +510 / +4 ps
     - 0
     - 1 h 34 min, 21.7 GB
     - none
   * - ``sfec_dma_write`` (write engine of ``sfec_dma``)
     - ``make layout SFEC_TOP=sfec_dma_write``
     - 22,621, 2,593 um2
     - +733.7 / +59.6 ps
     - +969.4 / +4.0 ps
     - 0
     - 1 h 31 min, 7.0 GB
     - none
   * - ``sfec_tbcrc_table`` (TB table of ``sfec_tbcrc``)
     - ``make layout SFEC_TOP=sfec_tbcrc_table``
     - 41,326, 5,489 um2
     - +518 / +58 ps
     - +821 / +3 ps
     - 0
     - 1 h 1 min, 13.5 GB
     - none
   * - ``sfec_tbcrc`` without the TB table, payload store in two RAM groups
     - ``make layout SFEC_TOP=sfec_tbcrc SFEC_CUT=sfec_tbcrc_table``
     - 49,478 and 8 macros, 8,740 um2
     - +566 / +52 ps
     - +675 / +1 ps
     - 0
     - 47 min, 17.7 GB
     - none
   * - ``sfec_ldrr_transpose``
     - ``make layout SFEC_TOP=sfec_ldrr_transpose``
     - 26,672, 3,377 um2
     - +1,421 / +59 ps
     - +1,745 / +4 ps
     - 0
     - 1 h 32 min, 8.5 GB
     - none
   * - ``sfec_ldrr_store`` (accumulation store of ``sfec_ldrr``)
     - ``make layout SFEC_TOP=sfec_ldrr_store``
     - 30,014 and 48 macros, 16,674 um2
     - +96 / +76 ps
     - +530 / +12 ps
     - 0
     - 1 h 2 min, 17.4 GB
     - none
   * - ``sfec_ldrr_align``
     - ``make layout SFEC_TOP=sfec_ldrr_align``
     - 15,729, 1,711 um2
     - +911 / +59 ps
     - +1,039 / +4 ps
     - 0
     - 54 min, 8.1 GB
     - none
   * - ``sfec_ldrr_readout``
     - ``make layout SFEC_TOP=sfec_ldrr_readout``
     - 15,939, 1,854 um2
     - +917 / +58 ps
     - +1,045 / +4 ps
     - 0
     - 46 min, 4.9 GB
     - none
   * - ``sfec_ldrr`` without its four pieces (fetch, set-up, walk, accumulation,
       queues, half control), LLR beat buffer in groups
     - ``make layout SFEC_TOP=sfec_ldrr SFEC_CUT="sfec_ldrr_transpose sfec_ldrr_store
       sfec_ldrr_align sfec_ldrr_readout" HOLD_SLACK_MARGIN=10``
     - 48,262 and 6 macros, 8,031 um2
     - +626 / +67 ps
     - +599 / +7 ps
     - 0
     - 40 min, 17.3 GB
     - ``HOLD_SLACK_MARGIN=10``, because earlier layouts missed BC hold by 1.7 ps and
       2.4 ps on a flop-to-flop path through clock skew
   * - ``sfec_harq_merge``
     - ``make layout SFEC_TOP=sfec_harq_merge SETUP_SLACK_MARGIN=150``
     - 36,259, 4,427 um2
     - +48 / +60 ps
     - +658 / +4 ps
     - 0
     - 1 h 24 min, 13.6 GB
     - ``SETUP_SLACK_MARGIN=150``, because the first layout missed WC setup by 39.1 ps
   * - ``sfec_harq_track`` (interlock tracker of ``sfec_harq``)
     - ``make layout SFEC_TOP=sfec_harq_track``
     - 22,239, 2,903 um2
     - +1,021 / +59 ps
     - +1,094 / +4 ps
     - 0
     - 48 min, 7.7 GB
     - none
   * - ``sfec_harq_writer`` without its beat buffer
     - ``make layout SFEC_TOP=sfec_harq_writer SFEC_CUT=u_buffer``
     - 7,466, 947 um2
     - +580 / +60 ps
     - +898 / +4 ps
     - 0
     - 17 min, 4.0 GB
     - none
   * - beat buffer of ``sfec_harq_writer`` at one eighth of its width, 64 bits by
       1,024 beats
     - ``make layout SFEC_TOP=sfec_ram_fifo SFEC_PARAMETERS="Width 64 Depth 1024
       GroupWidth 64 GroupDepth 512 WriteBehind 1"``
     - 5,043 and 8 macros, 2,784 um2
     - +525 / +56 ps
     - +537 / +2 ps
     - 0
     - 16 min, 3.6 GB
     - none
   * - ``sfec_harq`` without the merge, track and writer (front, reader)
     - ``make layout SFEC_TOP=sfec_harq SFEC_CUT="sfec_harq_merge sfec_harq_track
       sfec_harq_writer" CORE_UTILIZATION=25 PLACE_PINS_ARGS="-min_distance 2
       -min_distance_in_tracks"``
     - 36,619 and 16 macros, 9,144 um2
     - +196 / +60 ps
     - +545 / +4 ps
     - 0
     - 39 min, 20.1 GB
     - ``CORE_UTILIZATION=25``, because 40% overflowed in global routing, and pins two
       tracks apart, because of a M5 spacing violation between the clock pin and a
       neighbouring port pin
   * - ``sfec_ldctl_engine`` at 32 lanes (one engine controller, two alike)
     - ``make layout SFEC_TOP=sfec_ldctl_engine SFEC_PARAMETERS="Lanes 32"``
     - 34,444, 4,370 um2
     - +889 / +55 ps
     - +1,021 / +2 ps
     - 0
     - 1 h 6 min, 11.5 GB
     - none
   * - ``sfec_ldctl`` at 32 lanes without ``sfec_ldctl_engine`` (dispatch)
     - ``make layout SFEC_TOP=sfec_ldctl SFEC_LANES=32 SFEC_CUT=sfec_ldctl_engine
       CORE_UTILIZATION=25``
     - 5,950, 746 um2
     - +627.2 / +61.7 ps
     - +911.6 / +4.8 ps
     - 0
     - 44 min, 3.0 GB
     - ``CORE_UTILIZATION=25``, because its 4,287 ports outnumber the pin positions at
       40%
   * - ``sfec_ldcore``, 32 lanes
     - ``make layout SFEC_TOP=sfec_ldcore SFEC_LANES=32``
     - 51,608 and 30 macros, 14,225 um2
     - +456 / +53 ps
     - +501 / +1 ps
     - 0
     - 1 h 12 min, 19.6 GB
     - none
   * - ``sfec_ldenc_code`` without its shifter
     - ``make layout SFEC_TOP=sfec_ldenc_code SFEC_CUT=sfec_ldcore_shifter``
     - 36,418, 4,652 um2
     - +616 / +59 ps
     - +904 / +3 ps
     - 0
     - 41 min, 13.2 GB
     - none
   * - ``sfec_ldcore_shifter``, one bit wide (shifter of ``sfec_ldenc_code``)
     - ``make layout SFEC_TOP=sfec_ldcore_shifter SFEC_PARAMETERS="Width 1"``
     - 19,067, 2,185 um2
     - +1,277 / +129 ps
     - +1,700 / +40 ps
     - 0
     - 36 min, 6.6 GB
     - none
   * - ``sfec_ldenc_out``
     - ``make layout SFEC_TOP=sfec_ldenc_out PLACE_PINS_ARGS="-min_distance 2
       -min_distance_in_tracks"``
     - 22,533, 3,032 um2
     - +920 / +58 ps
     - +1,077 / +2 ps
     - 0
     - 52 min, 7.4 GB
     - pins two tracks apart, because the first layout left a M5 spacing violation
       between the clock pin and each neighbouring port pin
   * - ``sfec_ldenc_load``
     - ``make layout SFEC_TOP=sfec_ldenc_load``
     - 16,033, 1,854 um2
     - +725 / +58 ps
     - +1,030 / +3 ps
     - 0
     - 1 h 15 min, 5.5 GB
     - none
   * - ``sfec_ldenc`` without the code, output and load (serializer, writer, banks and
       linear buffers), linear buffers and beat FIFO in RAM groups
     - ``make layout SFEC_TOP=sfec_ldenc SFEC_CUT="sfec_ldenc_code sfec_ldenc_out
       sfec_ldenc_load"``
     - 42,534 and 36 macros, 13,319 um2
     - +339 / +60 ps
     - +400 / +2 ps
     - 0
     - 44 min, 18.5 GB
     - none
   * - ``sfec_polar_build`` at the sizes of ``sfec_pfront``
     - ``make layout SFEC_TOP=sfec_polar_build``
     - 43,297, 5,143 um2
     - +1,051 / +58 ps
     - +1,781 / +4 ps
     - 0
     - 1 h 35 min, 16.5 GB
     - none
   * - ``sfec_pfront_recover`` without its column table
     - ``make layout SFEC_TOP=sfec_pfront_recover SFEC_CUT=u_columns``
     - 50,577, 6,268 um2
     - +292 / +59 ps
     - +752 / +3 ps
     - 0
     - 1 h 0 min, 14.9 GB
     - none
   * - ``sfec_ram_1r1w``, 15 bits by 256 (column table of ``sfec_pfront_recover``)
     - ``make layout SFEC_TOP=sfec_ram_1r1w SFEC_PARAMETERS="Width 15 Depth 256"``
     - 24,736, 3,222 um2
     - +1,162 / +70 ps
     - +1,576 / +8 ps
     - 0
     - 52 min, 7.3 GB
     - none
   * - ``sfec_pfront`` without the build and the recovery (fetch, output, queues, job
       control), polar LLR store in a single-port group
     - ``make layout SFEC_TOP=sfec_pfront SFEC_CUT="sfec_polar_build
       sfec_pfront_recover"``
     - 36,078 and 4 macros, 15,672 um2
     - +447 / +56 ps
     - +479 / +0.3 ps
     - 0
     - 41 min, 21.1 GB
     - none
   * - ``sfec_pscl_llr_path`` at 16 lanes and N up to 256 (lanes of one path, eight
       alike)
     - ``make layout SFEC_TOP=sfec_pscl_llr_path SFEC_PARAMETERS="Lanes 16 MaxLog2N 8"``
     - 13,625, 1,470 um2
     - +381.7 / +60.1 ps
     - +1,241.2 / +4.4 ps
     - 0
     - 53 min, 4.9 GB
     - none
   * - ``sfec_pscl_llr`` whole at 8 lanes and N up to 256
     - ``make layout SFEC_TOP=sfec_pscl_llr SFEC_PARAMETERS="Lanes 8 MaxLog2N 8"``
     - 54,194 and 10 macros, 7,482 um2
     - +134 / +60 ps
     - +1,135 / +4 ps
     - 0
     - 1 h 2 min, 19.7 GB
     - none
   * - ``sfec_pscl_paths`` at 16 lanes and N up to 256 without its sorter
     - ``make layout SFEC_TOP=sfec_pscl_paths SFEC_PARAMETERS="Lanes 16 MaxLog2N 8"
       SFEC_CUT=sfec_pscl_sort``
     - 37,166, 3,972 um2
     - +120 / +60 ps
     - +626 / +5 ps
     - 0
     - 41 min, 13.1 GB
     - none
   * - ``sfec_pscl_sort`` (the sorter of ``sfec_pscl``)
     - ``make layout SFEC_TOP=sfec_pscl_sort``
     - 11,974, 1,391 um2
     - +436 / +63 ps
     - +1,282 / +5 ps
     - 0
     - 1 h 4 min, 4.2 GB
     - none
   * - ``sfec_pscl_beta`` at 16 lanes and N up to 256
     - ``make layout SFEC_TOP=sfec_pscl_beta SFEC_PARAMETERS="Lanes 16 MaxLog2N 8"``
     - 36,219, 4,035 um2
     - +752 / +59 ps
     - +1,469 / +4 ps
     - 0
     - 37 min, 13.0 GB
     - none
   * - ``sfec_pscl_load`` at 16 lanes and N up to 256
     - ``make layout SFEC_TOP=sfec_pscl_load SFEC_PARAMETERS="Lanes 16 MaxLog2N 8"``
     - 30,348, 4,064 um2
     - +218 / +59 ps
     - +694 / +4 ps
     - 0
     - 49 min, 9.3 GB
     - none
   * - ``sfec_pscl_order`` at 16 lanes
     - ``make layout SFEC_TOP=sfec_pscl_order SFEC_PARAMETERS="Lanes 16"``
     - 15,552, 1,885 um2
     - +444 / +58 ps
     - +1,772 / +3 ps
     - 0
     - 45 min, 4.8 GB
     - none
   * - ``sfec_pscl`` at 16 lanes and N up to 256 without its five pieces (walk,
       result)
     - ``make layout SFEC_TOP=sfec_pscl SFEC_PSCL_LANES=16 SFEC_PSCL_LOG2N=8
       SFEC_CUT="sfec_pscl_llr sfec_pscl_paths sfec_pscl_beta sfec_pscl_load
       sfec_pscl_order" CORE_UTILIZATION=20``
     - 28,026, 3,521 um2
     - +15 / +61 ps
     - +621 / +4 ps
     - 0
     - 1 h 0 min, 15.2 GB
     - ``CORE_UTILIZATION=20``, because its 11,126 ports outnumber the 8,196 pin
       positions at 40%
   * - ``sfec_polar_build`` at the sizes of ``sfec_penc``
     - ``make layout SFEC_TOP=sfec_polar_build SFEC_PARAMETERS="MaxLog2N 9 Lanes 16"
       HOLD_SLACK_MARGIN=10``
     - 40,973, 4,779 um2
     - +508 / +60 ps
     - +1,772 / +7 ps
     - 0
     - 1 h 25 min, 23.8 GB
     - ``HOLD_SLACK_MARGIN=10``, because the first layout missed BC hold by 0.9 ps
   * - ``sfec_penc_code`` without ``sfec_polar_build``
     - ``make layout SFEC_TOP=sfec_penc_code SFEC_CUT=sfec_polar_build``
     - 40,773, 4,741 um2
     - +143 / +60 ps
     - +1,020 / +3 ps
     - 0
     - 41 min, 13.8 GB
     - none
   * - ``sfec_penc`` without ``sfec_penc_code`` (job control, result writer)
     - ``make layout SFEC_TOP=sfec_penc SFEC_CUT=sfec_penc_code``
     - 5,568, 554 um2
     - +998.8 / +59.3 ps
     - +1,078.8 / +3.9 ps
     - 0
     - 29 min, 2.1 GB
     - none

The layouts in this table are those of release 1.0. They ran from ``syn/config.mk``
without the raised hold buffer limit and from ``syn/constraint.sdc`` as it was before
the port minimum delays counted from the clock tree (500 ps at inputs and 20 ps at
outputs, from the clock port), so none of them holds for the present port budgets.
Their RTL is that of release 1.0, except for two changes that leave the logic
unchanged: the DMA arbiter inside ``sfec_dma_write`` has since been rewritten to the
same grant function, checked over every request pattern, and the FIFO wrapper inside
``sfec_tbcrc_enc`` has gained parameters whose defaults build the same FIFO. The
layouts of this tree under the present budgets are under Layout status.

- Detailed routing of the largest pieces peaks near 20 GB or more, so each of them
  must run alone on the machine: ``sfec_dma_read`` (21.7 GB), ``sfec_ldcore``
  (19.6 GB), ``sfec_polar_build`` at the encoder's sizes (23.8 GB), the rest of
  ``sfec_pfront`` (21.1 GB), the rest of ``sfec_harq`` (20.1 GB) and ``sfec_pscl_llr``
  at 8 lanes (19.7 GB). ``sfec_ldrr_store`` (17.4 GB) runs alone as well.
- Earlier layouts of ``sfec_dma_read`` and of the rests of ``sfec_tbcrc``,
  ``sfec_pfront`` and ``sfec_ldenc`` stopped in clock-tree synthesis, because the hold
  repair ran out of buffers at the write-data pins of plain RAM tiles, which fanned out
  from one set of flops. These memories are therefore built of groups with their
  inputs registered on the falling edge beside the tiles (RAMs).
- The least margins of the clean layouts are the +15 ps WC setup of the rest of
  ``sfec_pscl``, whose path was not read, and the +0.3 ps BC hold of the rest of
  ``sfec_pfront``.
- Most layouts ran beside others, so their times are a guide only. They leave out
  steps that were stopped and run again or taken from an earlier run of the same piece,
  and most waits for the router.

Layout status
~~~~~~~~~~~~~

Every one of the 39 pieces under Layout pieces has a clean layout on the RTL of
release 1.0 under the earlier port minimum delays (Layouts), so ``make pnr`` was passed
for that release. Under the present port budgets the pieces below have layouts on the
RTL of this tree, with the commands in Layouts and the settings of the last column.
The rest of ``sfec_penc`` and the writer of ``sfec_harq`` without its buffer first
stopped in clock-tree synthesis at the resizer's buffer limit of 20% and ran clean at
60%, which ``syn/config.mk`` now sets (Flow settings). The first layout of
``sfec_dma_read`` missed BC hold by 3.8 ps and the dispatch of ``sfec_ldctl`` by 1.3 ps
at 100%, so detailed routing took up to 8.8 ps of the 5 ps that the repair aims over
zero. The later layouts therefore aim 10 ps over zero, and 15 ps where release 1.0
took 10 ps, as did the second layout of ``sfec_dma_read``, and 20 ps on the rest of
``sfec_harq``, whose routing took 13 ps. These later layouts ran the
flow commands of ``make layout`` (as ``make -n layout`` prints them) in parts, to global
routing with two threads and from there with the thread count of the last column (the
last ones to detailed routing with it, and on with two), so that no two detailed
routings that together need more than the machine's memory ran at once. Their time
leaves out the waits between the parts, and they ran beside other layouts except where
the column says alone. The peak memory is that of the largest
process.

.. list-table::
   :header-rows: 1

   * - Piece
     - Cells after placement
     - WC setup / hold
     - BC setup / hold
     - Router DRC
     - Hold buffers
     - Time, peak memory
     - Beyond the command in Layouts
   * - ``sfec_host``
     - 36,873 and 9 macros, 5,181 um2
     - +558.6 / +61.3 ps
     - +886.4 / +4.3 ps
     - 0
     - 9,109
     - 56 min, 9.5 GB
     - ``HOLD_SLACK_MARGIN=10``; 3 threads
   * - ``sfec_tbcrc_enc``
     - 38,086 and 12 macros, 5,681 um2
     - +614.5 / +64.5 ps
     - +971.0 / +0.5 ps
     - 0
     - 9,604
     - 51 min, 10.4 GB
     - ``HOLD_SLACK_MARGIN=10``; 3 threads
   * - ``sfec_tbcrc_table``
     - 41,961, 5,501 um2
     - +394.6 / +70.8 ps
     - +723.8 / +6.1 ps
     - 0
     - 3,115
     - 52 min, 14.1 GB
     - ``HOLD_SLACK_MARGIN=10``; 6 threads
   * - ``sfec_tbcrc`` without the TB table
     - 52,666 and 8 macros, 8,970 um2
     - +549.7 / +19.3 ps
     - +617.3 / +2.1 ps
     - 0
     - 8,941
     - 46 min, 17.6 GB
     - ``HOLD_SLACK_MARGIN=10``; 6 threads
   * - ``sfec_dma_read``
     - 61,435 and 32 macros, 16,680 um2
     - +270.0 / +80.7 ps
     - +401.1 / +4.7 ps
     - 0
     - 13,142
     - 1 h 37 min, 21.7 GB
     - ``HOLD_SLACK_MARGIN=15``; 5 threads after global routing, alone
   * - ``sfec_dma_write``
     - 23,314, 2,651 um2
     - +720 / +61 ps
     - +951 / +3 ps
     - 0
     - 2,196
     - 49 min, 7.2 GB
     - none
   * - ``sfec_ldrr_transpose``
     - 28,188, 3,481 um2
     - +1,356 / +52 ps
     - +1,713 / +3 ps
     - 0
     - 3,367
     - 40 min, 9.1 GB
     - none
   * - ``sfec_ldrr_store``
     - 29,987 and 48 macros, 16,663 um2
     - +132.2 / +40.7 ps
     - +474.8 / +3.2 ps
     - 0
     - 11
     - 1 h 3 min, 17.8 GB
     - ``HOLD_SLACK_MARGIN=10``; 6 threads
   * - ``sfec_ldrr_align``
     - 16,761, 1,784 um2
     - +809.6 / +62.5 ps
     - +991.3 / +3.5 ps
     - 0
     - 1,438
     - 32 min, 5.7 GB
     - ``HOLD_SLACK_MARGIN=10``; 3 threads
   * - ``sfec_ldrr_readout``
     - 17,020, 1,934 um2
     - +878 / +57 ps
     - +1,027 / +0.0 ps
     - 0
     - 2,224
     - 35 min, 5.0 GB
     - none
   * - ``sfec_ldrr`` without its four pieces
     - 56,407 and 6 macros, 8,625 um2
     - +574.1 / +11.5 ps
     - +595.7 / +11.5 ps
     - 0
     - 13,387
     - 1 h 13 min, 18.2 GB
     - ``HOLD_SLACK_MARGIN=15``; 6 threads
   * - ``sfec_harq_merge``, not clean
     - 41,114, 4,771 um2
     - +103.1 / +68.0 ps
     - +670.3 / −0.5 ps
     - 0
     - 6,443
     - 2 h 36 min, 14.0 GB
     - ``SETUP_SLACK_MARGIN=150``, ``HOLD_SLACK_MARGIN=10``; 6 threads
   * - ``sfec_harq_track``
     - 23,111, 2,935 um2
     - +1,291.9 / +52.4 ps
     - +1,717.6 / +3.7 ps
     - 0
     - 1,547
     - 36 min, 7.3 GB
     - ``HOLD_SLACK_MARGIN=10``; 3 threads
   * - ``sfec_harq_writer`` without its beat buffer
     - 8,762, 1,047 um2
     - +788 / +18 ps
     - +983 / +3 ps
     - 0
     - 2,198
     - 20 min, 3.0 GB
     - none
   * - beat buffer of ``sfec_harq_writer`` at one eighth of its width
     - 5,251 and 8 macros, 2,799 um2
     - +471 / +55 ps
     - +512 / +2 ps
     - 0
     - 442
     - 20 min, 3.0 GB
     - none
   * - ``sfec_harq`` without the merge, track and writer
     - 49,461 and 16 macros, 9,951 um2
     - +322.3 / +16.6 ps
     - +447.4 / +10.2 ps
     - 0
     - 12,168
     - 1 h 50 min, 21.1 GB
     - ``MACRO_PLACE_HALO="6 6"``, ``HOLD_SLACK_MARGIN=20``; 6 threads
   * - ``sfec_ldctl_engine`` at 32 lanes
     - 36,692, 4,512 um2
     - +852.9 / +21.4 ps
     - +1,007.5 / +4.8 ps
     - 0
     - 3,809
     - 1 h 7 min, 11.3 GB
     - ``HOLD_SLACK_MARGIN=10``; 4 threads
   * - ``sfec_ldctl`` at 32 lanes without ``sfec_ldctl_engine`` (dispatch)
     - 9,998, 1,047 um2
     - +638.3 / +19.0 ps
     - +920.5 / +2.4 ps
     - 0
     - 4,671
     - 22 min, 4.0 GB
     - ``HOLD_BUFFER_PERCENT=100``, ``HOLD_SLACK_MARGIN=10``; 4 threads
   * - ``sfec_ldcore`` at 32 lanes
     - 57,486 and 30 macros, 14,907 um2
     - +432.1 / +51.9 ps
     - +488.6 / +2.5 ps
     - 0
     - 5,123
     - 1 h 12 min, 21.0 GB
     - ``HOLD_SLACK_MARGIN=10``; 6 threads, alone
   * - ``sfec_ldenc_code`` without its shifter
     - 38,948, 4,831 um2
     - +612.1 / +64.0 ps
     - +903.3 / +7.5 ps
     - 0
     - 4,821
     - 47 min, 11.5 GB
     - ``HOLD_SLACK_MARGIN=10``; 4 threads
   * - ``sfec_ldcore_shifter``, one bit wide
     - 19,208, 2,196 um2
     - +1,294.4 / +60.2 ps
     - +1,655.7 / +5.8 ps
     - 0
     - 147
     - 35 min, 6.3 GB
     - ``HOLD_SLACK_MARGIN=10``; 3 threads
   * - ``sfec_ldenc_load``
     - 16,525, 1,884 um2
     - +753.3 / +67.4 ps
     - +1,013.6 / +6.7 ps
     - 0
     - 1,102
     - 32 min, 5.6 GB
     - ``HOLD_SLACK_MARGIN=10``; 3 threads
   * - ``sfec_ldenc_out``
     - 23,389, 3,101 um2
     - +715.2 / +70.1 ps
     - +1,528.4 / +6.3 ps
     - 0
     - 1,800
     - 42 min, 7.3 GB
     - ``HOLD_SLACK_MARGIN=10``; 3 threads
   * - ``sfec_ldenc`` without the code, output and load, codeword banks with falling-edge
       write data
     - 44,672 and 36 macros, 13,677 um2
     - +394.2 / +39.8 ps
     - +466.0 / +0.4 ps
     - 0
     - 4,901
     - 1 h 44 min, 19.3 GB
     - ``HOLD_SLACK_MARGIN=10``; 6 threads
   * - ``sfec_polar_build`` at the sizes of ``sfec_pfront``
     - 43,694, 5,171 um2
     - +1,011.8 / +69.0 ps
     - +1,783.3 / +7.1 ps
     - 0
     - 594
     - 2 h 42 min, 17.5 GB
     - ``HOLD_SLACK_MARGIN=10``; 6 threads
   * - ``sfec_pfront_recover`` without its column table
     - 51,004, 6,294 um2
     - +167.3 / +67.9 ps
     - +698.1 / +7.9 ps
     - 0
     - 6,692
     - 1 h 15 min, 15.5 GB
     - ``HOLD_SLACK_MARGIN=10``; 6 threads
   * - ``sfec_ram_1r1w``, 15 bits by 256 (column table of ``sfec_pfront_recover``)
     - 24,804, 3,227 um2
     - +1,003.3 / +56.8 ps
     - +1,525.9 / +7.6 ps
     - 0
     - 3,891
     - 45 min, 7.2 GB
     - ``HOLD_SLACK_MARGIN=10``; 3 threads
   * - ``sfec_pfront`` without the build and the recovery
     - 40,822 and 4 macros, 15,999 um2
     - +414.6 / +6.1 ps
     - +501.8 / +2.2 ps
     - 0
     - 7,962
     - 1 h 15 min, 21.2 GB
     - ``HOLD_SLACK_MARGIN=10``; 6 threads
   * - ``sfec_pscl_llr`` whole at 8 lanes and N up to 256
     - 54,499 and 10 macros, 7,505 um2
     - +89.0 / +70.0 ps
     - +1,097.6 / +8.0 ps
     - 0
     - 3,239
     - 1 h 48 min, 19.7 GB
     - ``HOLD_SLACK_MARGIN=10``; 6 threads
   * - ``sfec_pscl_paths`` at 16 lanes and N up to 256 without its sorter
     - 37,553, 4,000 um2
     - +109.8 / +53.4 ps
     - +631.0 / +6.8 ps
     - 0
     - 402
     - 39 min, 11.8 GB
     - ``HOLD_SLACK_MARGIN=10``; 6 threads, alone
   * - ``sfec_pscl_sort``
     - 12,928, 1,462 um2
     - +452 / +61 ps
     - +1,292 / +4 ps
     - 0
     - 953
     - 33 min, 4.4 GB
     - none
   * - ``sfec_pscl_beta`` at 16 lanes and N up to 256
     - 36,845, 4,081 um2
     - +728.8 / +68.3 ps
     - +1,440.3 / +8.3 ps
     - 0
     - 956
     - 50 min, 11.0 GB
     - ``HOLD_SLACK_MARGIN=10``; 4 threads
   * - ``sfec_pscl_load`` at 16 lanes and N up to 256
     - 31,484, 4,142 um2
     - +244.3 / +54.2 ps
     - +709.4 / +0.8 ps
     - 0
     - 5,364
     - 48 min, 8.8 GB
     - ``HOLD_SLACK_MARGIN=10``; 3 threads
   * - ``sfec_pscl_order`` at 16 lanes
     - 16,261, 1,935 um2
     - +439 / +58 ps
     - +1,682 / +3 ps
     - 0
     - 836
     - 29 min, 4.9 GB
     - none
   * - ``sfec_pscl_llr_path`` at 16 lanes and N up to 256
     - 13,651, 1,472 um2
     - +306 / +57 ps
     - +1,218 / +4 ps
     - 0
     - 61
     - 37 min, 4.3 GB
     - none
   * - ``sfec_pscl`` at 16 lanes and N up to 256 without its five pieces
     - 35,331, 4,053 um2
     - +55.9 / +3.5 ps
     - +638.4 / +1.9 ps
     - 0
     - 8,880
     - 1 h 7 min, 16.9 GB
     - ``HOLD_SLACK_MARGIN=10``; 6 threads
   * - ``sfec_penc_code`` without ``sfec_polar_build``
     - 42,232, 4,847 um2
     - +141.6 / +39.9 ps
     - +992.7 / +0.8 ps
     - 0
     - 2,520
     - 1 h 1 min, 13.8 GB
     - ``HOLD_SLACK_MARGIN=10``; 6 threads
   * - ``sfec_penc`` without ``sfec_penc_code``
     - 6,483, 620 um2
     - +934 / +60 ps
     - +1,080 / +4 ps
     - 0
     - 1,105
     - 17 min, 2.7 GB
     - none

The rows without a thread count ran ``make layout`` whole with ``SFEC_CORES`` of 2 or 4,
beside other layouts and simulations.

The dispatch of ``sfec_ldctl`` stopped in clock-tree synthesis at the buffer limit of
20% (1,066 hold buffers) and at 60% (3,197). At 100% of its instances it routed
without DRC violations but missed BC hold by 1.3 ps with the repair aiming 5 ps over
zero. Aiming 15 ps, the repair reached the limit on an input register that it could not
raise above +10.1 ps, and aiming 10 ps the layout is clean. The first layout of ``sfec_dma_read``
under the present budgets routed without DRC violations and missed BC hold by 3.8 ps,
−18.4 ps in all, on registers of the R data from the ``r_data`` input port, which
needed 37.3 ps of clock skew, 50 ps of uncertainty and 9.5 ps of hold time; with the
repair aiming 15 ps over zero the second is clean.

``sfec_harq_merge`` routed without DRC violations at its first attempt under the
present budgets and misses BC hold by 0.5 ps on one endpoint. ``syn/pieces.mk`` has
its repair aim 15 ps over zero, as for the other pieces whose detailed routing took
more than 10 ps, and that second attempt was not run for lack of machine time.

The rest of ``sfec_harq`` first stopped in global routing with 5,965 overflow left
after 30 extra iterations, nearly all in the 40 um beside the die's left edge, where
the macro placer had set ten of the 16 tiles 4 um apart and 2 um from the pins. With
halos of 6 um (``MACRO_PLACE_HALO="6 6"``) its second attempt routed without DRC
violations but missed BC hold by 3.1 ps (−7.2 ps in all) on paths from the ``cb_next``
command input to the command queue's registers, as detailed routing took 13 ps of the
10 ps that the repair aimed over zero. With the repair aiming 20 ps over zero the third
is clean.

The rest of ``sfec_ldenc`` stopped in clock-tree synthesis at its first attempt. Its
codeword banks then took their write data straight from the ``u_code.bank_wdata`` input
port, and the clock reached the bank tiles up to about 120 ps after the unit's flops at
BC (222 to 346 ps, against 252 ps at the register that the minimum input delay refers
to). Hold repair put 22,776 buffers on these paths, and detailed placement could not
place 7,914 instances at 40% utilization (DPL-0036). With the write data registered on
the falling edge (RAMs) the second attempt is clean with 4,901 hold buffers.

``sfec_polar_build`` at the sizes of ``sfec_penc`` has no layout under the present
port budgets, as the machine's time ran out before it. On release 1.0 its detailed
routing took 23.8 GB, so it needs the machine alone.

Two earlier ways of cutting the design did not finish detailed
routing and are kept below. The whole ``sfec_harq_writer`` (30,407 cells after
synthesis and 64 tiles) had no layout after two attempts, and is now laid out in two
pieces instead, the writer without its beat buffer and the beat buffer at one eighth
of its width (Layout pieces). These two pieces ran side by side with four router
threads each. The 16-lane ``sfec_pscl_llr`` without its lanes (18,577 cells after
synthesis and 23 tiles) was replaced by the whole module at 8 lanes.

.. list-table::
   :header-rows: 1

   * - Piece
     - Attempts
     - Best figure
   * - ``sfec_harq_writer``, whole
     - - At ``CORE_UTILIZATION=25`` with pins two tracks apart, global routing stopped
         with 32,977 overflow left after 10 of 30 extra iterations.
       - At ``CORE_UTILIZATION=20`` with halos of 10 by 2 um (``MACRO_PLACE_HALO="10
         2"``) on a 335 um die, global routing ended without overflow, and detailed
         routing was killed for memory in its first pass at 22.9 GB with four threads
         and at 23.2 GB with eight.
     - global routing without overflow at 20% utilization
   * - ``sfec_pscl_llr`` at 16 lanes and N up to 256 without its lanes
     - - At ``CORE_UTILIZATION=4`` with the tiles packed in a corner, global routing
         stopped with 74,909 overflow left after 20 of 30 extra iterations.
       - With the tiles fenced in the middle of the 307 um die and the cells spread
         (``MACRO_PLACE_HALO="12 12" RTLMP_FENCE_LX=60 RTLMP_FENCE_LY=60
         RTLMP_FENCE_UX=245 RTLMP_FENCE_UY=245 PLACE_DENSITY=0.1``), global routing
         ended without overflow, and detailed routing was killed for memory in its
         first pass at 21.7 GB with six threads.
     - global routing without overflow

The router's memory follows the die rather than the thread count. At 10% of the first
pass the writer's router held 17.4 GB with eight threads and 16.5 GB with four. These
two dies hold 8.4 and 9.1 million V1 shapes of the power grid, against 1.0 to 1.2
million on the dies of about 100 um that routed in 13 to 14 GB.
