Interface specification
=======================

This document defines what is seen at the ports of ``sfec_top``: the signals, the
register map, the descriptor and completion formats, the memory formats and the
numeric rules of every job. A reference model and tests can be written from it
alone. The standard cited throughout is 3GPP TS 38.212, "Multiplexing and channel
coding".

Ports
-----

The block has one clock and one synchronous active-low reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 333 MHz clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axil_*``
     - slave
     - 32-bit data, 12-bit address
     - AXI4-Lite register port: AW, W, B, AR and R channels without PROT
   * - ``m_axi_*``
     - master
     - 512-bit data, 40-bit address, 4-bit ID
     - AXI4 memory port: AW, W, B, AR and R channels without LOCK, CACHE, PROT and QOS
   * - ``irq``
     - out
     - 4
     - one level interrupt per ring

The memory port issues INCR bursts of full 64-byte beats (``AxSIZE`` = 6), at most
16 beats long, never crossing a 4 KB boundary. Partial beats are written with
``WSTRB``. ``RREADY`` and ``BREADY`` are held high outside reset. The AXI ID of every
transfer names its client, so responses of one client return in request order.

.. list-table::
   :header-rows: 1

   * - ID
     - Read client
     - Write client
   * - 0
     - descriptor fetch
     - completion records
   * - 1
     - LDPC decode LLRs
     - HARQ write-back
   * - 2
     - HARQ read
     - decoded payload
   * - 3
     - encode payload
     - encoded bits
   * - 4
     - polar decode LLRs
     - polar decode results
   * - 5
     - (unused)
     - polar encode results

Reset
-----

While ``rst_n`` is low no port accepts or starts a transfer: ``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid`` and ``s_axil_rvalid`` are low,
and every VALID of the memory port is low. Outstanding memory transactions are abandoned, so the memory system must be
reset together with the block. Reset clears every register to the value given in
the register map, so every ring is disabled with zero indices. An AXI4-Lite access
presented in the first cycle after ``rst_n`` rises is served normally. RAM contents
are not relied on after reset.

Registers
---------

Registers are 32 bits wide and word aligned. Address bits [1:0] and the byte
strobes are ignored, and every write updates the whole register. Write-only
registers read as zero, and writes to read-only registers have no effect. Both
answer OKAY. An access to an address not listed here returns
SLVERR, with read data zero, and has no effect. Bits not listed read as zero and
ignore writes.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5FEC0001
     - block identifier
   * - 0x004
     - ``STATUS``
     - RO
     - 0
     - [3:0] error bit of each ring, [4] HARQ poison sticky flag
   * - 0x008
     - ``HARQ_CTRL``
     - WO
     - 0
     - [0] write 1 to clear the poison table and the sticky flag
   * - 0x00C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [3:0] interrupt enable of each ring
   * - 0x010
     - ``IRQ_STATUS``
     - RO
     - 0
     - [3:0] interrupt condition of each ring before the enable
   * - 0x014
     - ``PERF_CTRL``
     - WO
     - 0
     - [0] write 1 to clear all four counters in the same cycle
   * - 0x018
     - ``CYCLE_COUNT``
     - RO
     - 0
     - cycles since reset or clear, wrapping
   * - 0x01C
     - ``ENGINE0_BUSY``
     - RO
     - 0
     - cycles in which LDPC engine 0 was decoding
   * - 0x020
     - ``ENGINE1_BUSY``
     - RO
     - 0
     - cycles in which LDPC engine 1 was decoding
   * - 0x024
     - ``BLOCKS_DECODED``
     - RO
     - 0
     - code blocks decoded by both engines

An engine is busy in a cycle when it holds a block between the start of its first
iteration and the end of its hard-decision read-out, cycles in which the read-out
waits for room in the output buffer included.

Ring registers
~~~~~~~~~~~~~~

Ring r (0 LDPC decode, 1 LDPC encode, 2 polar decode, 3 polar encode) has its
registers at 0x100 + 0x40·r.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``DESC_BASE_LO``
     - RW
     - 0
     - descriptor ring address [31:6]; bits [5:0] read as zero
   * - 0x04
     - ``DESC_BASE_HI``
     - RW
     - 0
     - descriptor ring address [39:32] in bits [7:0]
   * - 0x08
     - ``CPL_BASE_LO``
     - RW
     - 0
     - completion ring address [31:6]; bits [5:0] read as zero
   * - 0x0C
     - ``CPL_BASE_HI``
     - RW
     - 0
     - completion ring address [39:32] in bits [7:0]
   * - 0x10
     - ``SIZE_LOG2``
     - RW
     - 1
     - [3:0] log2 of the number of entries, 1 to 12; other values are ignored
   * - 0x14
     - ``CTRL``
     - RW
     - 0x100
     - [0] enable, [11:8] weight (0 acts as 1)
   * - 0x18
     - ``CMD``
     - WO
     - 0
     - [0] write 1 to zero all four indices, [1] write 1 to clear the error bit
   * - 0x1C
     - ``RING_STATUS``
     - RO
     - 0
     - [0] error, [1] busy
   * - 0x20
     - ``DESC_PROD``
     - RW
     - 0
     - [15:0] descriptor producer index (doorbell)
   * - 0x24
     - ``DESC_CONS``
     - RO
     - 0
     - [15:0] index of the next descriptor to fetch
   * - 0x28
     - ``CPL_PROD``
     - RO
     - 0
     - [15:0] index of the next completion to write
   * - 0x2C
     - ``CPL_CONS``
     - RW
     - 0
     - [15:0] completion consumer index

Indices are 16-bit counters that wrap. Entry i of a ring of size S sits at slot
i mod S, at the ring base plus 64·(i mod S). The completion of descriptor i is
written to completion slot i mod S of the completion ring. Software advances
``DESC_PROD`` and ``CPL_CONS``; hardware advances ``DESC_CONS`` and ``CPL_PROD``.
Software must keep ``DESC_PROD`` − ``CPL_CONS`` (modulo 2^16) at or below S.

A ring is busy while it holds fetched descriptors whose completions have been
neither written nor discarded. Outside a halt this is ``DESC_CONS`` ≠ ``CPL_PROD``.
The interrupt
condition of a ring is (``CPL_PROD`` ≠ ``CPL_CONS``) or its error bit, and
``irq[r]`` is that condition and ``IRQ_ENABLE[r]``, registered, so it follows the
condition one cycle later. ``DESC_CONS`` advances when a descriptor's fetch is
issued, before its data returns.

Requests that meet on a ring have these outcomes:

- ``DESC_BASE_*``, ``CPL_BASE_*`` and ``SIZE_LOG2`` writes are ignored while the
  ring is enabled or busy. ``CMD[0]`` is ignored unless the ring is disabled and not
  busy.
- ``DESC_PROD`` may be written at any time. Descriptors between ``DESC_CONS`` and
  the new value become eligible for fetch. A write that moves the index backwards
  past ``DESC_CONS`` is not defined.
- ``CPL_CONS`` may be written at any time. Hardware fetches descriptor i only while
  i − ``CPL_CONS`` < S, so an unconsumed completion is never overwritten.
- Clearing ``CTRL[0]`` stops further fetches of the ring. Descriptors already
  fetched run to completion and are written normally.
- A descriptor slot rewritten by software after ``DESC_PROD`` covered it may be
  fetched with either content.
- The completion of descriptor i is written only after every write of job i (data
  and HARQ) has its B response. ``CPL_PROD`` moves past i only after the completion
  record's own B response. Completions of one ring are written in index order.

When a completion write receives SLVERR or DECERR, the ring's error bit is set and
the ring halts: it fetches no more descriptors, and completions of its jobs still in
flight are discarded when they arrive, so ``CPL_PROD`` stops at the failed record.
A record accepted before the halt may still be written to its slot, but
``CPL_PROD`` does not pass the failed record. ``CMD[1]`` clears the error bit, and
only ``CMD[0]`` or reset ends the halt. Software recovers by disabling the ring, waiting
for ``RING_STATUS.busy`` to clear, and writing ``CMD[0]``.

Arbitration
~~~~~~~~~~~

A ring is eligible for fetch when it is enabled, not halted, has ``DESC_CONS`` ≠
``DESC_PROD``, obeys the completion-slot rule above and its pipeline has queue
space. The host serves eligible rings in weighted round-robin order. A ring's turn
lasts until it has fetched ``weight`` descriptors or is no longer eligible. One
fetch burst reads up to 16 contiguous descriptors and never wraps the ring. The
order in which different rings' jobs run is free, and each ring's completions are
in its own index order.

Descriptors
-----------

Descriptors and completion records are 64 bytes, little-endian 32-bit words, with
word w at byte offset 4·w. Reserved fields should be written as zero and are
ignored.

Ring 0, LDPC decode
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - [15:0]
     - ``cookie``
     - returned in the completion
   * - 1
     - [20:0]
     - ``tbs``
     - transport block size A in bits
   * - 2
     - [0]
     - ``base_graph``
     - 0 for BG1, 1 for BG2
   * - 2
     - [7:4]
     - ``qm``
     - modulation order, 1, 2, 4, 6 or 8
   * - 2
     - [10:8]
     - ``layers``
     - number of layers NL, 1 to 4
   * - 2
     - [13:12]
     - ``rv``
     - redundancy version
   * - 2
     - [20:16]
     - ``max_iter``
     - iteration limit, 1 to 20
   * - 2
     - [24]
     - ``early_term``
     - early termination enable
   * - 2
     - [25]
     - ``harq_combine``
     - combine with the stored soft buffer
   * - 2
     - [26]
     - ``harq_writeback``
     - write the soft buffer back
   * - 2
     - [27]
     - ``lbrm_enable``
     - limited-buffer rate matching (I_LBRM)
   * - 3
     - [31:0]
     - ``coded_bits``
     - G, the number of LLRs of the transport block
   * - 4
     - [31:0]
     - ``tbs_lbrm``
     - TBS_LBRM, used when ``lbrm_enable`` is set
   * - 5
     - [15:0]
     - ``harq_span``
     - stored span, positions held in the HARQ buffer
   * - 6, 7
     - [31:0], [7:0]
     - ``llr_addr``
     - byte address of the first LLR
   * - 8, 9
     - [31:0], [7:0]
     - ``out_addr``
     - byte address of the decoded payload
   * - 10, 11
     - [31:0], [7:0]
     - ``harq_addr``
     - 64-byte aligned address of the HARQ buffer of the process

Ring 1, LDPC encode
~~~~~~~~~~~~~~~~~~~

Words 0 to 4 are as in ring 0, without ``max_iter``, ``early_term`` and the HARQ
flags. Words 6 and 7 hold ``in_addr``, the byte address of the A payload bits, and
words 8 and 9 hold ``out_addr``, the byte address of the G coded bits.

Ring 2, polar decode
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - [15:0]
     - ``cookie``
     - returned in the completion
   * - 1
     - [10:0]
     - ``payload_bits``
     - UCI payload size A, 12 to 1,706
   * - 2
     - [14:0]
     - ``coded_bits``
     - E, the number of LLRs
   * - 3, 4
     - [31:0], [7:0]
     - ``llr_addr``
     - byte address of the first LLR
   * - 5, 6
     - [31:0], [7:0]
     - ``out_addr``
     - byte address of the decoded payload

Ring 3, polar encode
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - [15:0]
     - ``cookie``
     - returned in the completion
   * - 1
     - [7:0]
     - ``payload_bits``
     - payload size A, 1 to 140 (DCI) or 32 (PBCH)
   * - 1
     - [8]
     - ``pbch``
     - 0 for DCI, 1 for PBCH
   * - 1
     - [31:16]
     - ``rnti``
     - RNTI scrambling the last 16 CRC bits of a DCI
   * - 2
     - [10:0]
     - ``coded_bits``
     - E, 1 to 1,728
   * - 3 to 7
     - bytes 12 to 31
     - ``payload``
     - payload bits, MSB first from byte 12
   * - 8, 9
     - [31:0], [7:0]
     - ``out_addr``
     - byte address of the E coded bits

Completion records
------------------

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - [15:0]
     - ``cookie``
     - the descriptor's cookie, zero after a fetch error
   * - 0
     - [23:16]
     - ``status``
     - status code, below
   * - 1
     - [15:0]
     - ``desc_index``
     - ring index of the descriptor
   * - 2 to 9
     -
     - ``result``
     - ring-specific result
   * - 10 to 15
     -
     -
     - zero

.. list-table::
   :header-rows: 1

   * - Code
     - Status
     - Meaning
   * - 0
     - OK
     - the job ran and every CRC passed
   * - 1
     - CRC_FAIL
     - the job ran and a CB or TB CRC failed
   * - 2
     - INVALID_PARAM
     - a descriptor field failed its check; no memory was touched
   * - 3
     - AXI_ERROR
     - a read or write of the job received SLVERR or DECERR
   * - 4
     - FETCH_ERROR
     - the descriptor fetch received SLVERR or DECERR
   * - 5
     - HARQ_DEP
     - the job combines from a HARQ region whose last write-back failed
   * - 6
     - UNSUPPORTED
     - this build has no pipeline for the ring

When several apply, the first in the order FETCH_ERROR, INVALID_PARAM, AXI_ERROR,
HARQ_DEP, CRC_FAIL is reported. After FETCH_ERROR, INVALID_PARAM and UNSUPPORTED
the result words are zero. After AXI_ERROR and HARQ_DEP the result words are not
defined and the payload and HARQ buffers of the job may hold any mix of old and new
data.

LDPC decode result
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 2
     - [0]
     - ``tb_crc_ok``
     - the TB CRC of the decoded bits is zero
   * - 2
     - [15:8]
     - ``num_cb``
     - C
   * - 2
     - [20:16]
     - ``iter_max``
     - largest iteration count of any block
   * - 3
     - [31:0]
     - ``iter_sum``
     - sum of the blocks' iteration counts
   * - 4
     - [14:0]
     - ``harq_span``
     - the new span (below), also when write-back is off
   * - 5 to 9
     - 160 bits
     - ``cb_crc_ok``
     - bit r (word 5 + r/32, bit r mod 32) is set when block r's CRC passed

Memory formats
--------------

- Channel LLRs are signed 8-bit bytes in transmission order. A positive value means
  bit 0 is more likely.
- Bit sequences (TB payloads, coded bits, polar payloads) are packed MSB first: bit
  k of a sequence is bit 7 − (k mod 8) of byte k/8 from the buffer's address.
  Buffers of bit sequences and LLRs may start at any byte. Bytes outside the
  sequence are not written. The last byte of a sequence whose length is not a
  multiple of 8 is written whole, with zeros after the last bit.
- HARQ buffers are 64-byte aligned. Each code block r of a job owns a stride of
  ``ceil(Ncb·6/512)`` beats starting at ``harq_addr + 64·r·stride``. Position p of
  the block's circular buffer is held as a 6-bit two's complement value in bits
  6p (least significant) to 6p + 5 of the block's bit stream, where stream bit b is
  bit b mod 8 of byte b/8. A stored value of −32 is used as −32. The job's HARQ region is ``harq_addr`` up to ``harq_addr + 64·C·stride``.

LDPC decode job
---------------

Descriptor checks
~~~~~~~~~~~~~~~~~

A decode job completes with INVALID_PARAM, touching no memory but its completion
slot, when any of these holds:

- ``tbs`` is below 24, above 1,277,992 or not a multiple of 8;
- ``qm`` is not 1, 2, 4, 6 or 8, or ``layers`` is 0 or above 4;
- ``max_iter`` is 0 or above 20;
- C > 152, or C > 1 and B is not a multiple of 8·C;
- ``coded_bits`` is 0, is 2^24 or more, or is not a multiple of ``layers``·``qm``,
  or some block gets E = 0;
- ``lbrm_enable`` is set and Nref ≤ K − 2Z (the buffer must be longer than the
  systematic part);
- ``harq_combine`` is set and ``harq_span`` exceeds Ncb;
- ``harq_combine`` or ``harq_writeback`` is set and ``harq_addr`` is not 64-byte
  aligned.

Segmentation and rate matching
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The transport block follows TS 38.212 sections 5.1, 5.2.2, 5.3.2, 5.4.2 and 5.5
with C' = C:

- L = 24 (CRC24A) when A > 3,824, else 16 (CRC16). B = A + L.
- Kcb is 8,448 (BG1) or 3,840 (BG2). C = 1 when B ≤ Kcb, else C = ceil(B / (Kcb − 24))
  and every block carries CRC24B. K' = B/C + 24 when C > 1, else B.
- Kb is 22 for BG1. For BG2 it is 10 when B > 640, 9 when B > 560, 8 when B > 192,
  else 6. Z is the smallest lifting size with Kb·Z ≥ K'. K = 22Z (BG1) or 10Z (BG2),
  and the F = K − K' filler bits are codeword bits K' to K − 1.
- N = 66Z (BG1) or 50Z (BG2). Ncb = N, or min(N, floor(3·TBS_LBRM / (2C))) when
  ``lbrm_enable`` is set.
- E_r = NL·Qm·floor(G / (NL·Qm·C)) for r ≤ C − 1 − ((G / (NL·Qm)) mod C), else
  NL·Qm·ceil(G / (NL·Qm·C)).
- k0 = floor(n·Ncb / (66Z))·Z for BG1 with n = 0, 17, 33, 56 for RV 0 to 3, and
  floor(n·Ncb / (50Z))·Z for BG2 with n = 0, 13, 25, 43.
- Circular-buffer position p holds codeword bit p + 2Z. The filler positions are
  K' − 2Z up to K − 2Z. Block r takes E_r bits from position k0 upwards, skipping
  filler positions and wrapping at Ncb.
- Block r's E_r bits are bit-interleaved with Qm rows (section 5.4.2.2): channel
  bit i + j·Qm of the block is e-bit i·E_r/Qm + j. Blocks are concatenated in order.

The LLR of channel bit t of block r is byte ``llr_addr`` + sum of E for blocks
below r, + t.

Rate recovery
~~~~~~~~~~~~~

Each LLR x is clamped to −31..31 on entry. Block r's LLRs are summed into its
circular buffer, position by position, starting from zero at every position. A sum
is saturated to −31..31 after every addition. Repetitions are added in this order:
by group of 32 channel symbols counted from the block's first symbol (symbol j is
channel bits j·Qm to j·Qm + Qm − 1), then by bit index i within the symbol, then by
symbol. The last group of a block may be short.

The decoder input at codeword bit k of the block is:

- 0 for k < 2Z (punctured columns);
- +31 for filler bits K' ≤ k < K;
- otherwise the combined value at position p = k − 2Z, which is the sum above when
  not combining; when combining and p < ``harq_span`` it is the stored value plus
  the sum, saturated to −31..31; positions at or above Ncb read 0.

HARQ span and write-back
~~~~~~~~~~~~~~~~~~~~~~~~

The reach of block r is the smallest x ≤ Ncb such that positions k0 up to x hold E_r
non-filler positions, or Ncb when the selection wraps. The new span of the job is
the largest reach of its blocks, raised to ``harq_span`` when combining. Software
posting a retransmission before the previous transmission of the process has
completed computes the stored span with this rule.

With ``harq_combine`` each block reads ``ceil(harq_span·6/512)`` beats of its
stride. With ``harq_writeback`` each block writes ``ceil(span·6/512)`` beats of its
stride with the new span: positions below the new span carry the decoder input
values (fillers +31), and positions at or above it in the last beat are written as
zero.

A HARQ read of a job is never issued while a HARQ write to an overlapping region,
of an earlier job or of the same job, is awaiting its B response. A block's
write-back therefore starts only after all of its own reads have been answered.
Jobs on one region see each other's results in ring order.

Poisoning is decided when the job's last HARQ write is acknowledged. A job with
``harq_writeback`` poisons its region when it has received an error response on an
LLR read, a HARQ read or a HARQ write, or when some of its blocks skipped their
write-back. Blocks skip it once any error of the job is known as they pass the HARQ
stage, so a payload write error of block 0 of a long TB can cause it. A job that
writes back without combining and does neither of these clears the poison entries
that lie wholly inside its region. An error that arrives after the decision (a
payload write of a single-block job, say) fails the job with AXI_ERROR and changes
no poison entry.

A later job that combines from a region overlapping a poisoned one completes with
HARQ_DEP. It reads and writes no HARQ data and writes no payload. The poison table
holds 8 regions, one entry for each poisoning, without merging. When it is full and
another region is poisoned, that region is not recorded, the sticky flag
(``STATUS[4]``) is set and every combining job fails with HARQ_DEP until
``HARQ_CTRL[0]`` is written. A clear in the same cycle as a new poisoning keeps the
new region.

Rows and decoding
~~~~~~~~~~~~~~~~~

A block is decoded over rows 0 to R − 1 of its base graph, where
R = ceil((span + 2Z) / Z) − Kb', clamped to 4..46 (BG1) or 4..42 (BG2), with Kb' =
22 (BG1) or 10 (BG2) and span the new span. Columns 0 to Kb' + R − 1 take part.

Shift coefficients are those of TS 38.212 table 5.3.2-2 or 5.3.2-3 for the set of
Z, taken modulo Z. Row m, lane l of a circulant with shift s in column c checks
codeword bit c·Z + ((l + s) mod Z).

The decoder is layered normalized min-sum with APP values A (8-bit, −127..127),
check messages R (6-bit, −31..31) and variable messages Q (8-bit, −127..127).
At the start A is the decoder input and every R is zero. Each iteration visits the
rows in increasing order. For row m and every circulant c of the row, for every
lane:

- Q_c = sat127(A − R_old,c), with A read at the circulant's codeword bit.
- Over the row, min1 and min2 are the smallest and second smallest magnitudes of Q_c (min2 is
  127 when the row has one circulant) and S is the XOR of the signs (a value is
  negative when below zero).
- The new magnitude is min(31, floor(3·M/4)), where M is min2 for the circulant
  that holds min1 and min1 otherwise. A tie between circulants gives min1 = min2, so
  the choice of circulant does not matter. The new R_c has the sign S XOR sign(Q_c).
- A = sat127(Q_c + R_new,c).

Hard decision bit k is 1 when A < 0.

Early termination, when enabled, is checked at the end of every iteration,
including the last. The block stops when every row's parity of the signs written in
this iteration was even for every lane, no A value written in this iteration
differs in sign from the value its row read, and the block's CRC over hard-decision bits 0 to K' − 1 has remainder
zero (CRC24B when C > 1, the TB CRC when C = 1). The block's iteration count is
then the number of the iteration, from 1. A block that does not stop runs
``max_iter`` iterations. The output is the hard decisions when the block stops.

Desegmentation and result
~~~~~~~~~~~~~~~~~~~~~~~~~

Block r's CRC passes when its K' output bits have CRC24B remainder zero (C > 1) or
TB CRC remainder zero (C = 1). The TB bits are the first K' − 24 bits of each block
in order (all K' bits when C = 1). ``tb_crc_ok`` is set when they have TB CRC
remainder zero. The first A TB bits are written to ``out_addr`` as a bit sequence.
Status is CRC_FAIL when ``tb_crc_ok`` or any block's CRC fails.

Two jobs whose output buffers overlap write in an order that is not defined. A job
whose LLR buffer overlaps an output or HARQ buffer of an earlier job reads either
value.

Polar jobs
----------

Path metrics in the list decoder are 10-bit unsigned and saturate at 1,023. After
every metric update, frozen bits included, the smallest surviving metric is
subtracted from every path. Candidate metrics are formed at 12 bits and saturated
to 10 bits after that subtraction, so the differences between surviving paths are
kept.
