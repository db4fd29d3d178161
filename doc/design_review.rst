Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and
were given only the requirements and the plan. They worked concrete cases through it
and reported the faults they could show. A second review added five more cases, a
review of the HARQ read-ahead and batched write-back three (H-1 to H-3), and a review
of the early block command and the read-ahead across jobs one more (H-4), and a
review of the quartered output buffer of the LDPC engines four low ones (O-1 to O-4),
besides the specification gaps it listed, which the design specification now closes. The table
keeps each case, its severity, the fix, and the test or run that covers it. The review of the
orthogonal row pairs of BG1 is in its own section below.
Tests named ``test-top-*`` are top-level tests (``make test``).

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A multi-block retransmission with combining lets rate recovery prefetch the
       whole TB into all 32 read slots. HARQ then gets no slot for the stored values
       block 0 needs, nothing drains and every ring hangs. A long encode TB starves
       the decoders the same way.
     - high
     - Per-client slot floors and caps in the read engine, with the host and HARQ
       keeping two slots each. A client requests a burst only with room downstream
       for all of it.
     - ``test-top-dr1-retx-latency``, ``test-dma``
   * - DR-2
     - Low-MCS PUSCH with C = 1 and E near 80,000 was rejected by a 32,768-LLR
       staging limit.
     - high
     - Repetitions fold on the write side into an accumulation buffer sized by Ncb,
       so E is unbounded.
     - ``test-top-dr2-e-above-3ncb``, ``test-top-dr2-rv3-wrap``, ``test-ldrr``
   * - DR-3
     - Two single-block TBs packed in one bank need 9 and 25 rows. Running 25 rows
       touches the first block's unloaded columns, running 9 drops the second
       block's parity rows.
     - high
     - Each segment keeps its own row count, and a row updates and checks only the
       segments that need it.
     - ``test-top-dr3-packed-rows``
   * - DR-4
     - An SLVERR on the LLR read of one of two packed TBs dropped its data, so the
       shared bank never filled and ring 0 hung.
     - high
     - Abort is a flush. Errored and skipped data become zeros, every block command
       passes every stage and the failed job's writes are suppressed.
     - ``test-top-dr4-packed-error``, ``test-top-err-llr-read``
   * - DR-5
     - Back-to-back retransmissions of one process where the first aborts before its
       write-back (the interlock entry is never removed) or one write-back burst fails
       (the second job combines a half-written buffer).
     - high
     - Entries are released once issued writes are acknowledged, the region is
       poisoned, a later combining job fails with HARQ_DEP and a clean
       non-combining write-back clears it. A full poison table sets a sticky flag.
     - ``test-top-dr5-poison-harq-write``, ``test-top-dr5-poison-llr-read``,
       ``test-top-poison-sticky``
   * - DR-6
     - Blocks of one TB differ in E by Qm·NL, so one per-block span leaves stale
       values in the shorter blocks or drops values of the longer ones.
     - medium
     - One TB-wide span. Every block writes the union, with zeros where it has no
       value.
     - ``test-top-dr6-unequal-e``
   * - DR-7
     - A per-block interlock lets a retransmission read block 0 while the previous
       job's block 1 write-back is outstanding.
     - medium
     - The interlock entry covers the job's whole HARQ region.
     - assertions ``a_read_after_writes`` in ``sfec_harq_chk`` (job regions) and
       ``a_harq_read_after_write`` in ``sfec_top_chk`` (burst addresses), and the
       harness's per-process check, in every top-level test
   * - DR-8
     - With two layers in flight, BG1 row 4 (three circulants) stalls row 0 of the
       next iteration, giving about 1,015 cycles per block instead of 910.
     - medium
     - Three layers in flight and a Q buffer for three layers.
     - ``test-top-throughput`` (cycles per block and per iteration)
   * - DR-9
     - A CB CRC at 64 bits a cycle returns the verdict of iteration i two iterations
       later, so output and iteration count no longer match the model.
     - medium
     - On a zero syndrome the engine pauses and reads the systematic columns once
       with a column-wide CRC. The same read-out ends every decode.
     - ``test-top-dr9-early-term``, ``test-ldcore``
   * - DR-10
     - Rate-recovery staging in one-port banks serves writes and reads in turn and
       drops engine busy to about 75%.
     - medium
     - The accumulation buffer is 1R1W.
     - ``test-top-throughput`` (engine busy from the counters), ``test-ldrr``
   * - R2-1
     - With A = 89 and E = 1,000 near 1% BLER the correct path's metric reaches
       about 2,260, so all eight 10-bit metrics saturate and tie.
     - high
     - After every metric update the smallest surviving metric is subtracted from
       every path, and candidates are saturated only after that.
     - ``test-pscl`` (two low-SNR codewords whose metrics pass 1,023 before the
       subtraction, bit-exact with the model including the final metric)
   * - R2-2
     - RV2 and RV1 of one process posted back to back. RV1 carries the last reported
       span, which predates RV2's, so RV1 reads too little and drops RV2's values.
     - high
     - The span formula is specified exactly, and software computes the stored span
       from it when it posts a retransmission before the previous one completes.
     - ``test-top-rev2-span``
   * - R2-3
     - A job with C = 2, combining and write-back reads block 1's stored values while
       block 0's write-back is outstanding, which the acceptance invariant forbids.
     - medium
     - A HARQ read also waits for the job's own earlier writes to the region.
     - ``test-top-rev2-own-read`` and the assertion of DR-7
   * - R2-4
     - A payload write error of a job whose HARQ write-back already succeeded
       poisoned a region that a later first transmission had refreshed.
     - medium
     - Poisoning is decided when the job's HARQ writes are all acknowledged, from the
       errors seen until then.
     - ``test-top-rev2-late-payload-error``
   * - R2-5
     - Repeated LLRs that saturate give a different sum in hardware order than in
       received order (BG2, Z = 72, Ncb = 3,600, Qm = 2, E = 14,402).
     - medium
     - The specification states the hardware's order: by 32-symbol group, then by
       bit index, then by symbol.
     - ``test-top-rev2-rep-order``, ``test-ldrr``
   * - H-1
     - Job A writes back without combining on process P, its bursts awaiting B. Job B,
       a new TB inside A's region, fails its LLR read, writes nothing and poisons P at
       once. A then releases and its clear removes B's entry, so C, B's
       retransmission, combines A's values into another TB.
     - high
     - The poison table changes in ring order. A release takes effect only after
       every older overlapping entry, with age kept as a blocker set per entry, never
       read from the wrapping tag. A write-back job always makes an entry, also when
       its first block is aborted.
     - ``test-top-harq-ring-order`` (the exact sequence, five times with different
       hold times of A's B responses), ``test-top-harq-table-random``, ``test-harq``
   * - H-2
     - A large region is poisoned by a HARQ write error and the next TB on the
       process is smaller. Its clean write-back clears nothing, so every
       retransmission on the process fails HARQ_DEP until eight such entries set the
       sticky flag.
     - medium
     - A clean non-combining write-back drops the entries inside its region, trims
       those it overlaps at one end and splits one that holds it strictly inside.
       A split without an entry free before the decision sets the sticky flag.
     - ``test-top-harq-trim``, ``test-top-harq-trim-edges``,
       ``test-top-harq-split-sticky``, ``test-model``
   * - H-3
     - Stored values were requested only at a block's first LLR beat and never across
       a job boundary, so single-block retransmissions paid a read latency a block
       (about 81% busy at Z = 384 and 37% at Z = 96 packed), and combine-only TBs paid
       it on every block.
     - high
     - Rate recovery sends a copy of each block command to ``sfec_harq`` when its
       fetch takes the command, and the stored values are read from that copy across
       jobs and for combine-only jobs once the interlock and poison checks pass.
     - ``test-top-throughput-retx1`` and ``test-top-throughput-combine`` (97.9% and
       97.8% busy), ``test-top-throughput-z96`` (95.3% and 95.1% busy) and
       ``test-top-throughput-z192`` (97.5% and 95.5% busy).
   * - H-4
     - A write-back job J is decided in the cycle after an older entry A over its
       region is released. J keeps A's tag in its blocker set. Sixteen jobs later N
       takes that tag and writes back over J's region while J awaits B, so J waits for
       N, N waits for J and ring 0 hangs.
     - high
     - The blocker set is masked with the entries still valid when the entry is made,
       and a bound assertion requires every blocker to be a valid entry.
     - ``test-top-harq-tag-wrap`` (40 rounds, A's release swept over the cycles
       around J's decision)
   * - O-1
     - Group A at Z = 96 with early termination commits A1 to A3 early and A0 late,
       and A0 drains behind a Z = 384 block of the other engine. Group B converges at
       once. B0 waits for quarter 0, and B1 to B3 wait behind it, lowest segment
       first, although their quarters are free.
     - low
     - The read-out takes the lowest candidate segment whose quarters are free, and a
       bound assertion (``a_lowest_free_candidate``) requires it.
     - ``test-ldcore`` (groups of four at Z = 32 with the output stalled 97% of
       cycles; the read-out passes over a draining segment three times)
   * - O-2
     - The RAM table still listed the hard-decision output on register-file macros.
     - low
     - The table lists eight quarter arrays of 96 x 22 in flops.
     - reading of the RAMs table in the design notes
   * - O-3
     - The busy definition used terms the interface specification does not define
       and left the cycles around a wait open, so the counters could not be checked
       exactly.
     - low
     - The definition is given by events at the ports: the read-out ends at the CRC
       verdict, and an engine is not busy from the first cycle its waiting blocks all
       lack room up to the cycle of the beat that frees it.
     - ``test-top-throughput-stall`` (a bound per write-stall window)
   * - O-4
     - A queued block could have streamed with the tags of the group loaded after it,
       were the queue to point into the bank's segment records. The design keeps a
       copy in each queue entry, and no test loaded a bank while four blocks waited.
     - low
     - The specification states the copy, and the test now reaches the case.
     - ``test-ldcore`` (a bank loads while four committed blocks wait, tags varied in
       every field)

Review of the orthogonal row pairs
----------------------------------

The plan to process BG1 rows 20 to 45 as 13 pairs of orthogonal rows was reviewed by
one reviewer who had no part in it, with the requirements, the plan and the design
notes of ``sfec_ldctl`` and ``sfec_ldcore``, and checked in a cycle model of the
scheduler taken from the order generator. It found no wrong result, hazard or storage
conflict, and three faults in the budget. The write-path bypass is built. The pairs
themselves are not built yet (README, Known issues), so the rows below name what
covers the bypass and leave the pairs open.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P-1
     - A full 46-row BG1 block at Z = 384. With a pair sharing one layer slot and one
       circulant a cycle, every read and write decision of rows 20 to 45 falls in the
       same cycle as before (410 cycles an iteration in the cycle model either way).
       The stalls there are waits on the chains through columns 0 and 1, on the single
       write port, and on columns shared at some pair boundaries, such as (24, 25) to
       (26, 27) through columns 4 and 6, because a read could follow its column's write
       decision only five cycles later.
     - high
     - A write-path bypass lets a read follow its column's write decision by one cycle.
       It serves every row of both base graphs and is used only when every running
       segment of the group takes the writing row. Pairs issued two circulants a cycle
       with a second datapath follow on top of it (not built).
     - ``test-top-cycles-46`` and ``test-top-throughput`` (every decode's cycles equal
       the cycle model's), ``test-ldcore`` (bypassed reads at every distance)
   * - P-2
     - Rows 20 to 45 hold 128 circulants, not 127.
     - low
     - Corrected in the plan.
     - none needed
   * - P-3
     - Two reads and two writes a cycle for pairs, without a shorter loop, give about
       390 to 400 cycles an iteration against 410, not no gain.
     - low
     - The bypass is part of the change. The design notes give the cycle model's
       figures for one circulant a cycle with and without the bypass. The figures for
       two circulants a cycle come with the pairs.
     - design notes (Measured results)

The fixed plan adds cases that the tests must reach. A read in a packed group where one
segment skips the writing row waits for the bank (``test-ldcore``, 502 such reads in
its first run, and the cover point ``c_bypass_refused``). A bypassed read of row 0
from the write of the last row of the iteration before is counted in every run of
``test-ldcore``, whose 384-lane run holds 46-row BG1 blocks, but a wrap from row 45
itself is not counted apart from the others. The cases of pairs (two reads or writes
of one cycle in one column set, a block whose last pair holds row a alone, early
termination in an iteration that ends with a pair, reset and an AXI error in a packed
decode that runs pairs) wait for the pairs.
