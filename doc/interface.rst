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

Every input is sampled by flops on the block's one clock tree, and every output comes
from such flops or from ``rst_n`` through gates. An input must hold its value until the
clock edge has reached those flops, the tree's insertion delay after the edge at
``clk``, and every output holds its value until then. An integrator meets this by
driving the inputs, ``rst_n`` among them, from flops on a tree balanced with the
block's and by meeting the hold time of each receiving flop in its own input path.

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

Build sizes
-----------

``sfec_top`` takes its sizes as parameters. The block is shipped with the values
below, and smaller builds are made for layout and gate-level runs only. A smaller
build behaves exactly as the shipped one except in the three rules after the table.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Shipped
     - Allowed
     - Meaning
   * - ``Lanes``
     - 384
     - 32 to 384, a multiple of 32
     - lanes of each LDPC engine
   * - ``PsclLanes``
     - 64
     - 8, 16, 32 or 64
     - processing elements per path of the list decoder
   * - ``PsclMaxLog2N``
     - 10
     - 7 to 10, and at least log2(``PsclLanes``) + 2
     - largest mother code of the list decoder, N = 2^\ ``PsclMaxLog2N``

- An LDPC decode job whose lifting size Z is above ``Lanes`` completes with
  INVALID_PARAM (LDPC decode job, Descriptor checks).
- A polar decode job whose mother code N is above 2^\ ``PsclMaxLog2N`` completes with
  INVALID_PARAM (Polar decode job, Segmentation and code construction).
- A rate-1 node has at most min(64, ``PsclLanes``) positions (Successive-cancellation
  list decoding).

None of the three can occur in the shipped build.

Reset
-----

While ``rst_n`` is low no port accepts or starts a transfer: ``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid`` and ``s_axil_rvalid`` are
low, and every VALID of the memory port is low. Outstanding memory transactions are
abandoned, so the memory system must be reset together with the block. The
register-port master must also be reset with the block, because an access accepted
before the reset gets no response. Reset clears every register to the value given in
the register map, so every ring is disabled with zero indices. Reset also empties the
poison table, so a region that was poisoned or being written back must be written
whole before it is combined again. An AXI4-Lite access presented in the first cycle
after ``rst_n`` rises is served normally. RAM contents are not relied on after reset.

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
     - code blocks decoded by both engines. Blocks of jobs that complete with
       AXI_ERROR or HARQ_DEP may be counted.

An LDPC engine decodes up to four code blocks of the same base graph, Z and
``max_iter`` together, four when Z is at most 96 and two when Z is at most 192. Blocks
join the last group started until it is full or a block of other parameters starts,
which begins a new group. A group that is not full is closed when its engine is idle
and a hold of 16 cycles has passed with no new block. If the last llr beat of its
last block is taken in cycle t, that is the first cycle from t + 17 on in which the
engine is idle and no block starts. The last block of a run therefore starts its
decode at most 16 cycles later than its engine could take it. When a block may stop, its hard decisions are read out of the
engine, and the read-out ends at the block's CRC verdict. The hard decisions then wait
in the engine's output buffer until desegmentation has taken the block's last 64-bit
beat. A read-out needs room in that buffer in proportion to the block's lanes (all of
it, a half or a quarter). The room is held from the start of the read-out up to and
including the cycle of the block's last beat. When the check fails and decoding
resumes, the room is released without a beat, and no waiting block needs it.

An engine is busy from the first cycle of its blocks' first iteration up to and
including the cycle of the CRC verdict on the last of them. It is not busy from the
first cycle in which blocks wait for a read-out and none of them has room, up to and
including the cycle of the last beat that frees room for one of them. A stalled
engine is not busy.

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
- After ``CTRL[0]`` is cleared, descriptors below the ``DESC_CONS`` read after the
  write may still be read from memory, and they run to completion and are written
  normally. No later one is fetched.
- A descriptor slot rewritten by software after ``DESC_PROD`` covered it may be
  fetched with either content.
- The completion of descriptor i is written only after every write of job i (data
  and HARQ) has its B response. ``CPL_PROD`` moves past i only after the completion
  record's own B response. Completions of one ring are written in index order.

When a completion write receives SLVERR or DECERR, the ring's error bit is set and the
ring halts: it fetches no more descriptors, and completions of its jobs still in
flight are discarded when they arrive, so ``CPL_PROD`` stops at the failed record. A
record accepted before the halt may still be written to its slot, but ``CPL_PROD``
does not pass the failed record. Jobs whose completions are discarded run to the end,
with their payload and HARQ writes and their poison decisions. ``CMD[1]`` clears the
error bit, and only ``CMD[0]`` or reset ends the halt. Software recovers by disabling
the ring, waiting for ``RING_STATUS.busy`` to clear, and writing ``CMD[0]``.

Arbitration
~~~~~~~~~~~

A ring is eligible for fetch when it is enabled, not halted, has ``DESC_CONS`` ≠
``DESC_PROD``, obeys the completion-slot rule above and its pipeline has queue space.
The host serves eligible rings in weighted round-robin order. A ring's turn lasts
until it has fetched ``weight`` descriptors or is no longer eligible. One fetch burst
reads contiguous descriptors, at most 8 and at most the rest of the turn's weight, and
never wraps the ring. The order in which different rings' jobs run is free, and each
ring's completions are in its own index order.

A write that can shrink a ring's fetch window holds off that ring's next burst for
two cycles, so that the burst sees the new value. Such writes are a ``DESC_PROD`` or
``CPL_CONS`` write that moves the index backwards (the new value minus the old, modulo
2^16, is 2^15 or more) and every write to ``DESC_BASE_*``, ``SIZE_LOG2`` and ``CMD``.
Other writes, such as a doorbell or a ``CPL_CONS`` update, hold off nothing. Backward
moves of one ring's index every second cycle hold off that ring until they stop, but
not the other rings, because a turn ends when its ring cannot fetch within four
cycles of its previous burst.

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

Words 0 to 4 have the layout of ring 0. ``max_iter``, ``early_term``, ``harq_combine``
and ``harq_writeback`` are reserved.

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
     - [0], [7:4], [10:8], [13:12], [27]
     - ``base_graph``, ``qm``, ``layers``, ``rv``, ``lbrm_enable``
     - as in ring 0
   * - 3
     - [31:0]
     - ``coded_bits``
     - G, the number of coded bits of the transport block
   * - 4
     - [31:0]
     - ``tbs_lbrm``
     - TBS_LBRM, used when ``lbrm_enable`` is set
   * - 6, 7
     - [31:0], [7:0]
     - ``in_addr``
     - byte address of the A payload bits
   * - 8, 9
     - [31:0], [7:0]
     - ``out_addr``
     - byte address of the G coded bits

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

Bits that no field names are zero.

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
     - the descriptor's own beat of the fetch received SLVERR or DECERR
   * - 5
     - HARQ_DEP
     - the job combines from a HARQ region whose last write-back failed

When several apply, the first in the order FETCH_ERROR, INVALID_PARAM, AXI_ERROR,
HARQ_DEP, CRC_FAIL is reported. After FETCH_ERROR and INVALID_PARAM
the result words are zero. After AXI_ERROR and HARQ_DEP the result fields are not
defined. After AXI_ERROR the payload and HARQ buffers of the job may hold any mix of
old and new data.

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

LDPC encode result
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 2
     - [15:8]
     - ``num_cb``
     - C

Polar decode result
~~~~~~~~~~~~~~~~~~~

Segment fields of a job with one segment are zero for segment 1.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 2
     - [1:0]
     - ``num_seg``
     - number of segments, 1 or 2
   * - 2
     - [4], [5]
     - ``seg_crc_ok``
     - the chosen path of segment 0 (bit 4) or 1 (bit 5) passed its CRC
   * - 2
     - [11:8]
     - ``log2_n``
     - n of the mother code, the same for both segments
   * - 3 + s
     - [9:0]
     - ``metric``
     - final path metric of the chosen path of segment s
   * - 3 + s
     - [19:16]
     - ``crc_paths``
     - number of surviving paths of segment s whose CRC passed, 0 to 8
   * - 3 + s
     - [30:20]
     - ``k``
     - K_r of segment s, payload and CRC bits

Polar encode result
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 2
     - [3:0]
     - ``log2_n``
     - n of the mother code
   * - 2
     - [23:16]
     - ``k``
     - K, padded payload and CRC bits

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
  aligned;
- Z is above the build's ``Lanes`` (Build sizes).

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
stage, so a payload write error of block 0 of a long TB can cause it. This holds
also when the job's first block is already aborted, so a write-back job that writes
nothing still poisons its region. A job that writes back without combining and does
neither of these is clean. An error that arrives after the decision (a payload write
of a single-block job, say) fails the job with AXI_ERROR and changes no poison entry.
Jobs that complete with INVALID_PARAM or HARQ_DEP change no poison entry.

The poison table changes in ring order. The decision of a write-back job takes effect
only after the decisions of every earlier write-back job of ring 0 whose region
overlaps its own, so a job whose writes are acknowledged first never overtakes an
older job on the same process. The combining check of a job sees the effects of
every earlier overlapping write-back job and of no later one.

When a job has written every beat of its write-back, its decision takes effect 4
cycles after the cycle in which the B response of its last HARQ write is taken on the
memory port (BVALID and BREADY high with BID 1), or at most 5 cycles after the last
decision of an earlier overlapping write-back job takes effect, if that is later.
Decisions take effect one at a time, so each decision of another write-back job that
takes effect in between can add at most 5 cycles to this. A write-back job that
writes nothing, or whose later bursts were dropped after a write error, decides after
the error response that caused it and before its completion record is written.

A poisoning adds the job's region to the table. A clean job removes what its region
covers:

- an entry that lies wholly inside the region is dropped;
- an entry that the region overlaps at its start or its end keeps only the part
  outside the region;
- an entry that holds the region strictly inside keeps both outer parts, the upper
  one in an entry that was free before this job's decision. Without such an entry the
  whole entry stays and the sticky flag is set.

A later job that combines from a region overlapping a poisoned one completes with
HARQ_DEP. It reads its LLRs, but reads and writes no HARQ data and writes no payload.
The poison table holds 8 regions, one entry for each poisoning, without merging. When
it is full and another region is poisoned, that region is not recorded, the sticky
flag (``STATUS[4]``) is set and every combining job fails with HARQ_DEP until
``HARQ_CTRL[0]`` is written. ``HARQ_CTRL[0]`` empties the table and clears the flag. A
decision that takes effect in the same cycle as the clear is applied after it.

With jobs in flight, the clear takes effect between the acceptance of the register
write and its response. A decision or a combining check that takes effect after it
sees the emptied table, so a poisoning decided after the clear stays. A combining job
fetched before the response, whose check is ordered neither before nor after the
clear by the rules above, may combine or fail with HARQ_DEP.

The sticky flag is set when the decision that sets it takes effect. The combining
check of a job whose region overlaps neither that job's region nor the entry it
could not split is not ordered against that moment, so such a job posted before the
setting job has completed may combine or fail with HARQ_DEP. Both results are
correct, because the table it is checked against still holds every entry the
setting job would have kept. A combining job posted after the setting job has
completed always fails with HARQ_DEP.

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

A block whose selection holds none of its systematic bits can decode to zeros, and an
all-zero TB passes the CRCs of TS 38.212, so such a job can complete OK with a zero
payload.

Two jobs whose output buffers overlap write in an order that is not defined. A job
whose LLR buffer overlaps an output or HARQ buffer of an earlier job reads either
value.

LDPC encode job
---------------

An encode job reads A payload bits from ``in_addr``, attaches the TB CRC, segments
the transport block, encodes every block and writes G coded bits to ``out_addr``.
Segmentation, lifting size, fillers, Ncb, E_r, k0 and the bit interleaver are those of
the decode job (Segmentation and rate matching, above), so a decode job with the same
fields reads every coded bit at the position the encoder gave it.

- The TB CRC is CRC24A when A > 3,824, else CRC16, as in TS 38.212 section 5.1. When
  C > 1 every block carries CRC24B over its K' − 24 TB bits.
- Filler bits are zero for encoding. Each block is encoded with the parity-check
  matrix of its base graph and Z (TS 38.212 section 5.3.2), giving codeword bits 0 to
  N + 2Z − 1, of which bits 0 to 2Z − 1 are not transmitted.
- Block r selects E_r bits from circular-buffer position k0 upwards, skipping filler
  positions and wrapping at Ncb, and interleaves them with Qm rows. The coded bits of
  all blocks are written as one G-bit sequence, block 0 first.

Descriptor checks
~~~~~~~~~~~~~~~~~

An encode job completes with INVALID_PARAM, touching no memory but its completion
slot, when any check of the decode job fails that does not involve ``max_iter``, the
HARQ fields or the build's ``Lanes``. The encoder takes every lifting size in every
build.

Outcome
~~~~~~~

An error response on the payload read or the coded-bit write completes the job with
AXI_ERROR. The coded-bit buffer may then hold any mix of old and new data. Otherwise
the status is OK.

Polar decode job
----------------

A polar decode job decodes one UCI message of A bits (12 ≤ A ≤ 1,706) from E
channel LLRs, following TS 38.212 sections 5.2.1, 5.3.1, 5.4.1 and 6.3.1 for UCI on
PUCCH and PUSCH. Payload sizes below 12 use other codes and are not carried.

Segmentation and code construction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Two segments are used (C = 2) when A ≥ 1,013, or when A ≥ 360 and E ≥ 1,088.
  Otherwise C = 1.
- A' = C·ceil(A/C). With two segments and odd A, one zero is placed in front of the
  payload, and segment r carries bits r·A'/C to (r + 1)·A'/C − 1 of that sequence.
- L = 6 (CRC6) when A ≤ 19, else 11 (CRC11). K_r = A'/C + L and E_r = floor(E/C).
  With odd E and two segments the last LLR is not used.
- The LLRs of segment r start at byte ``llr_addr`` + r·E_r.
- N, the pre-frozen set and the information set follow TS 38.212 sections 5.3.1
  and 5.3.1.2 with n_max = 10, I_IL = 0 and the 1,024-entry reliability sequence.
- When A ≤ 19 there are n_PC = 3 parity-check bits. n_PC^wm = 1 when
  E_r − K_r + 3 > 192 (E > 195 + A), else 0. The PC bits and the information bits
  together take the K_r + 3 most reliable positions that are not pre-frozen.
  The n_PC − n_PC^wm PC bits are placed on the least reliable of them, and the
  n_PC^wm PC bit on the position of smallest row weight among the K_r most reliable
  of them, the more reliable one on a tie. The row weight of position i is 2 to
  the number of ones in i.
- Rate matching uses the sub-block interleaver of section 5.4.1.1 and the triangular
  channel interleaver of section 5.4.1.3 (I_BIL = 1). Bit selection repeats when
  E_r ≥ N, punctures when K_r/E_r ≤ 7/16, and shortens otherwise.

A job completes with INVALID_PARAM, touching no memory but its completion slot, when
A is below 12 or above 1,706, when a segment has E_r < K_r + n_PC, or when N is above
2^\ ``PsclMaxLog2N`` of the build (Build sizes).

Rate recovery
~~~~~~~~~~~~~

Each LLR x is clamped to −31..31 on entry, as on the LDPC path. The channel
deinterleaver puts every LLR back at its rate-matching output index k (0 to
E_r − 1). The LLR of index k is added to circular-buffer position k mod N (repetition),
k + N − E_r (puncturing) or k (shortening), in increasing k, starting from zero and
saturating to −31..31 after every addition. Punctured positions (0 to N − E_r − 1)
read 0 and shortened positions (E_r to N − 1) read +31. The decoder input λ_j for
codeword bit j is the value of the circular-buffer position that the sub-block
interleaver maps codeword bit j to.

Successive-cancellation list decoding
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decoder keeps up to eight paths with L = 8. Every rule below is exact, because
the reference model must match the list of paths, the chosen path and its metric.

LLRs inside the decoding tree are 8-bit and saturate to −127..127. A value is
negative when below zero, and its hard decision h is 1 when it is negative, else 0.
A node of size 2m with LLRs α_0 to α_2m−1 gives its left child
α_l,i = f(α_i, α_i+m) and, once the left child's partial sums β_l are known, its
right child α_r,i = g(α_i, α_i+m, β_l,i), for i below m. The node's partial sums are
β_i = β_l,i XOR β_r,i and β_i+m = β_r,i. The root has size N and α_j = λ_j.

- f(a, b) has magnitude min(\|a\|, \|b\|) and is negative when exactly one of a and b is
  negative (a zero magnitude gives 0).
- g(a, b, 0) = sat(b + a) and g(a, b, 1) = sat(b − a).

Positions 0 to N − 1 are frozen, information or PC bits. Starting at the root, a node
is decoded as a single node when one of these holds, and is split into its two
children otherwise:

- rate-0: every position of the node is frozen (any size, including one);
- rate-1: the node has 2 to 64 positions (fewer in a smaller build, see Build sizes),
  every one an information bit, and the code has no PC bits;
- leaf: the node has one position (an information or PC bit).

A code with PC bits therefore has no rate-1 nodes. A subtree that holds a PC bit is
always split down to the PC bit's leaf.

Each path has a metric. Decoding starts with one path, numbered 0, with metric 0. A
decision that differs from the hard decision of its LLR adds the LLR's magnitude to
the metric.

- Frozen leaf and rate-0 node: every bit is 0. Every path adds the sum of \|α_i\| over
  the node's negative α_i.
- PC leaf: every path takes its PC register's bit (below) and adds \|α\| when that bit
  differs from h. Paths are not forked.
- Information leaf: each of the P current paths forks into candidates for u = 0 and
  u = 1, numbered 2p + u for path p, the one that differs from h adding \|α\|.
- Rate-1 node of size m: each path takes β_i = h(α_i) with no cost. It then orders
  its positions by increasing \|α_i\|, lower i first on equal magnitudes, and for
  step t = 0 to min(7, m) − 1 every current path forks into candidate 2p (keep)
  and candidate 2p + 1, which flips β at the path's t-th position of that order and
  adds its \|α\|. A path created at step t keeps its parent's order for later steps.

After each fork the 2P candidates are ranked by metric, lower candidate number first
on equal metrics. The first min(2P, 8) survive and become paths 0 to min(2P, 8) − 1
in rank order. Metrics are formed at 12 bits, adding a cost to a 10-bit metric and
saturating at 4,095. After every metric update (every leaf, rate-0 node and rate-1
step), the smallest metric of the surviving paths is subtracted from every path and
each result saturates at 1,023.

Each path has a 5-bit PC register y_0 to y_4, zero at the start. For every position
i in increasing order the register rotates (y_0 takes y_1, y_1 takes y_2, y_2 takes
y_3, y_3 takes y_4, y_4 takes the old y_0). Then an information bit u sets y_0 to
y_0 XOR u, and a PC bit takes the value y_0. Frozen positions only rotate. A forked
candidate inherits its parent's register.

At the end, each path's information bits (the u values at the information
positions, in increasing order) are checked with the segment's CRC. The chosen path
is the lowest-numbered path of smallest metric among those whose CRC passes, or
the lowest-numbered path of smallest metric when none passes. Its information bits
are the segment's output.

Output and outcome
~~~~~~~~~~~~~~~~~~

The payload is the first A'/C bits of each segment's output, segment 0 first,
without the zero placed in front of an odd payload. Its A bits are written to
``out_addr`` as a bit sequence. The status is CRC_FAIL when the chosen path of any
segment failed its CRC, and AXI_ERROR when the LLR read or the payload write received
an error response.

Polar encode job
----------------

A polar encode job encodes one DCI (``pbch`` = 0) or one PBCH payload (``pbch`` = 1)
taken from the descriptor, following TS 38.212 sections 7.3 and 7.1.4 to 7.1.5 with
n_max = 9, I_IL = 1, n_PC = 0 and I_BIL = 0.

- A DCI of fewer than 12 bits has zeros appended up to 12 bits. A' is the padded size.
- DCI: the 24 CRC24C parity bits are computed over 24 ones followed by the A' payload
  bits, and the RNTI (bit 15 first) is XORed onto the last 16 of them. PBCH: the
  CRC24C parity bits are computed over the 32 payload bits as given. The PBCH payload
  interleaver is left to software.
- K = A' + 24. The CRC interleaver of TS 38.212 section 5.3.1.1 (K_max = 164), the
  polar code of section 5.3.1 and the rate matching of section 5.4.1 follow, with
  repetition, puncturing or shortening.
- The E coded bits are written to ``out_addr`` as a bit sequence.

A job completes with INVALID_PARAM, touching no memory but its completion slot, when
a DCI has A = 0 or A > 140, a PBCH has A ≠ 32, or E < K or E > 1,728. An error
response on the coded-bit write completes it with AXI_ERROR. Otherwise the status is OK.
