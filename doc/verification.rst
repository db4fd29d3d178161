Verification
============

The block is verified against one transaction-level reference model in C++ and against
vectors that py3gpp generates at test time. Both are independent of the RTL. The
model and the tests are written from the interface specification, and expected values
come from the model or from py3gpp, never from the design. A top-level Verilator
harness drives the descriptor rings and serves the memory port, unit testbenches cover
the units that are hardest to reach from the top, and bound checker modules carry the
concurrent assertions into every simulation.

Every test is self-checking and runs on fixed seeds. Verilator builds use
``--assert``, ``--x-assign unique`` and ``--x-initial unique``, and runs use
``+verilator+rand+reset+2``, so flops start from random values and a failed assertion
fails the test. Measured results (pass counts, throughput, engine busy) are reported
in the README and in the design notes (Measured results), not here.

Running the tests
-----------------

- ``make test`` first builds the binaries that several targets share, then runs every
  target of ``TESTS`` in parallel through ``dv/scripts/run_tests.py``. Logs go to
  ``build/logs``, and the last line gives the counts of passed and failed targets. A target named in
  ``dv/known_failures.txt``, with its reason, is reported as a known failure.
- ``make ci`` builds the shared binaries with ``COVERAGE=1``, then runs under one
  runner ``make lint`` (Verilator ``-Wall`` and slang on the whole design), ``make
  elab`` (Yosys reads the design and must report no latch, loop, undriven or multiply
  driven net), every target of ``FORMAL_TARGETS``, every target of ``make test`` with
  coverage and one target per planted fault. ``make coverage-check`` runs once all of
  them have finished and counts in the same closing line. The runner starts as many
  targets at once as the process may use cores (its CPU affinity, so ``taskset`` is
  honoured), in the order given, and reports each target's wall and processor time
  and the sum of processor time over all targets.
- The ``ci`` target starts the longest targets first, so that no long target starts
  last on an otherwise idle machine: ``elab``, the unit tests by length, every
  top-level throughput test and the planted faults with a top-level test (``CI_FIRST``
  in the Makefile). The planted faults of the units follow, and the other top-level
  tests are short and fill the gaps at the end.
- Every Verilator model of ``make ci`` compiles through one compiler cache
  (``build/ccache``, ``OBJCACHE=ccache`` with the tree's root as ccache's base
  folder). The planted-fault copies build with the same variables, coverage included,
  so each copy finds the objects of CI's own clean build in the cache and recompiles
  only the files its fault changes. The unit tests whose model ``make prebuild`` does
  not build (``test-harq``, ``test-dma``, ``test-tbcrc``, ``test-common``,
  ``test-host``) start ahead of their planted faults for that reason. The top's
  Verilator flags for CI and for the copies are set once, as ``CI_TOPTB_FLAGS`` in the
  Makefile, and the planted-fault targets pass them to ``run.py``. The top harness
  keeps the busy flags of ``sfec_ldctl`` public (``dv/tb/top.vlt``), because M55
  leaves them unread, and without them Verilator dropped the signal from the root
  class, whose header every file of the top includes. M55 then recompiled all 152
  files. With the flags public, one of its 152 files differs from the clean top's. CI also hands every
  make run the interpreter's own path as ``PYTHON``, because a version manager's
  ``python3`` wrapper doubled the time each make run spends reading the Makefiles.
- A single test runs as ``make test-<name>``. Each builds in its own folder under
  ``$(BUILD)``, which is ``build/`` unless given on the command line.
- ``.ci/run`` on a clean clone of commit 8abe525, whose ``rtl/`` and ``dv/`` are those
  of the release, on two cores (``taskset -c 0,1``) of an 8-core machine with nothing
  else running and an empty home folder, took 41 min 4 s. The 1-minute load average
  was 0.00 at the start. All 182 targets passed, with 66.8 processor-minutes in the
  targets, and coverage was 95.5% of lines, 98.5% of branches and 33 of 33 cover
  points. Besides the shared builds, the largest targets were ``make
  formal-dma_read`` (340 processor-seconds), ``make mutant-M35`` and ``mutant-M36``
  (303 and 287, each recompiling the encoder's files of the top) and ``make
  formal-host_fetch`` (130).
- An earlier run of the release's ``rtl/`` took 75 min 33 s beside the full-size
  synthesis on the other six cores, at 123.2 processor-minutes against the 66.8
  above, because sharing the machine slows the two cores well below their idle speed.
- The targets' processor time alone (66.8 minutes for the release, 65.2 now) needs more
  than half an hour on two cores, so CI misses the half-hour aim of the requirements.
- ``.ci/run`` on a clean clone of commit bd2950f, whose ``rtl/`` and ``dv/`` are those
  of this tree, on two cores (``taskset -c 0,1``) with an empty home folder took 1 h
  18 min 48 s, over the 60 minutes that a landing may take. The 1-minute load average
  was 1.73 at the start, as a layout ran its last two minutes. All 198 targets passed,
  with 133.5 processor-minutes in the targets, and coverage was 95.5% of lines (3,022 of 3,164),
  98.6% of branches (2,137 of 2,168) and 41 of 41 cover points. The targets took twice
  their time at commit b9a5156 below. ``make mutant-M35`` and ``mutant-M36`` took 668
  and 659 s, but targets that no change since touches slowed as much
  (``formal-dma_read`` 523 s, ``elab`` 251 s), so the cause is not established.
- ``.ci/run`` on a clean clone of commit b9a5156 on two cores (``taskset -c 0,1``) of
  the 8-core machine with nothing else running and an empty home folder took 38 min
  59 s. The 1-minute load average was 1.02 at the start, a layout having ended a
  minute before. All 198 targets passed, with 65.2 processor-minutes in the targets,
  and coverage was 95.5% of lines (3,020 of 3,162), 98.6% of branches (2,137 of
  2,168) and 41 of 41 cover points. An earlier run of the same ``rtl/``, ``dv/`` and
  ``syn/`` (commit 01d96de) took 41 min 37 s at 67.7 processor-minutes.

Reference model
---------------

The model (``dv/model``) covers the LDPC decode job as the interface specification
defines it: descriptor checks, segmentation and rate matching, the HARQ span, rows,
rate recovery with the specified repetition order, HARQ combining and the packed
buffer image, the layered min-sum decoder with early termination, CRCs, desegmentation,
the completion record and the poison table. The tests require the RTL to match it bit
for bit, iteration counts included.

- The shift coefficients are read at run time from py3gpp's own ``bg1.csv`` and
  ``bg2.csv``. The folder is found when the library is built and can be overridden
  with ``SFEC_BG_DIR``. The lifting sets are typed in from TS 38.212 table 5.3.2-1 and
  checked against py3gpp.
- It is used in three ways: the C++ API (``sfec_model.h``), a C interface in the same
  header, and a Python binding over ctypes (``dv/model/sfec_model.py``).
- The caller tells the model which error responses it injected into a job (LLR read,
  HARQ read, HARQ write, payload write, descriptor fetch). The model then gives the
  status, the record, whether the result words are defined, and the writes of the job,
  exact or not.
- ``Model`` keeps memory and the poison table and runs jobs in ring order. That is
  also the order in which jobs on one HARQ region see each other's results.
- The build sizes of the interface specification (``Lanes``, ``PsclLanes`` and
  ``PsclMaxLog2N``) are a configuration of the model, shipped values by default. A
  smaller build gets INVALID_PARAM for a decode job with Z above ``Lanes`` and for a
  polar decode job with N above 2^``PsclMaxLog2N``, and rate-1 nodes of at most
  min(64, ``PsclLanes``) positions. Sizes the specification does not allow are refused.

``make test-model`` runs the model's own checks, which also check the model against
py3gpp:

- The lifting sizes, lifting sets and both shift tables equal py3gpp's.
- Every CRC polynomial agrees with ``nrCRCEncode``.
- The planner's base-graph choice, C, K', Z, K and fillers agree with ``nrDLSCHInfo``
  and ``nrCodeBlockSegmentLDPC``. E, k0, reach, span, rows and stride agree with the
  formulas of the specification, written out again in the test.
- Every INVALID_PARAM condition is rejected and its legal boundary accepted.
- The repetition order agrees with a position-by-position transcription of the
  specification, and whole chains agree with py3gpp's rate matching and recovery.
- The decoder agrees with a Python transcription of the specification text on clean
  and noisy codewords, in bits, iteration count and early-termination decision.
- The three rules of a smaller build are checked at every ``Lanes`` from 32 to 384 and
  against the list-decoder transcription with rate-1 nodes of 16 and 8 positions, on
  inputs that the shorter nodes decode otherwise.
- Job records are checked for 152 blocks, the largest TBS, INVALID_PARAM and
  FETCH_ERROR, and status precedence. HARQ retransmissions whose blocks differ in
  E, poisoning, HARQ_DEP, clearing and the sticky flag are run through the model.

``make bler`` (``dv/unit/model/bler.py``) runs BLER curves of the model against
py3gpp's floating-point ``nrLDPCDecode`` at equal iteration count, for BG1 and BG2 at
rates near 1/3, 1/2 and 0.9. It runs outside ``make test``. The model gets
``round(4L)`` of the channel LLR L and py3gpp gets L. py3gpp's decoder is given only
the base-graph rows that the transmitted bits reach, which makes it about six times
faster. Every later row holds a degree-one parity whose LLR is zero, so it sends only
zero messages and changes no decision. Each curve first checks on 12 noisy frames that
the reduced and the full graph give the same bits, and stops if they differ.

``make bler-precise`` reruns BG2 at R = 0.9 on both sides on two processes, because
its gap lies close to the target:

- Points are added on a 0.1 dB grid until two of them bracket BLER 1e-2.
- Each of those two runs until its standard deviation is at most 0.02 dB. It is
  the standard deviation of log10 BLER for a binomial count, sqrt((1 - p) / errors)
  / ln 10, divided by the slope between the two points in decades per dB.
- The crossing is interpolated in log10 BLER. Its standard deviation follows from
  both counts to first order, and that of the gap from both crossings.

The last run, on the model of commit b013034, gave a gap of +0.247 ± 0.018 dB (model
5.544 ± 0.011 dB, py3gpp 5.297 ± 0.014 dB), so the target lies within one standard
deviation of the point estimate.

Encoder models
~~~~~~~~~~~~~~

The model also runs LDPC encode jobs (``dv/model/ldpc_enc.cpp``) and polar encode jobs
(``dv/model/polar_enc.cpp``). The encode job takes the decode planner with the ring 1
reserved fields cleared, so its checks and its segmentation and rate-matching figures
are the decode job's. It takes them at the shipped ``Lanes``, because the rules of a
smaller build name the decode job only.

- The LDPC encoder inverts the 4Z-by-4Z core of rows 0 to 3 once per graph and Z by
  Gauss-Jordan elimination over GF(2), then solves each extension row through its
  degree-one column. It assumes no core structure beyond what the tables hold, and it
  fails when a row has a second extension column.
- The polar encoder computes N (TS 38.212 section 5.3.1), the pre-frozen set (section
  5.4.1.1), the information set, the CRC interleaver, the kernel and the bit selection.
  The reliability sequence, the CRC interleaver pattern and the sub-block interleaver
  pattern are read from py3gpp's Python sources next to the base-graph folder.
- For an encode job the injected errors are named as for decode jobs. ``llr_read``
  stands for the payload read and ``payload_write`` for the coded-bit write.

``make test-model-encode`` (``dv/unit/model/test_encode.py``) checks the encoders
against py3gpp:

- Codewords of every lifting size reachable on each graph (51 on BG1, 44 on BG2)
  equal py3gpp's, fillers and the punctured 2Z columns included.
- Whole encode jobs equal the py3gpp chain bit for bit, with every Qm, one to four
  layers, every RV, limited Ncb, RV3 wrap, unequal E_r, one to 12 blocks and CRC16
  and CRC24A either side of A = 3,824. The record and the zero bits after the last
  coded bit are checked too.
- Polar encode jobs for every A from 1 to 140 at three E each, PBCH at seven E, and
  the mother-code size of every aggregation level. Repetition, puncturing and
  shortening all occur. The CRC block with its RNTI mask equals ``nrCRCEncode``.
- Every INVALID_PARAM condition of both rings is rejected, legal boundaries pass, and
  reserved fields of ring 1 are ignored.

Polar decode model
~~~~~~~~~~~~~~~~~~

The polar decode job is modelled in ``dv/model/polar.cpp`` (code construction, rate
matching and recovery, the list decoder) and ``dv/model/polar_job.cpp`` (descriptor,
segmentation, payload and record). The list decoder takes log2 N, the kind of every u
position and the 6-bit decoder inputs, and returns the K information bits of the chosen
path, its CRC verdict, its final metric and the number of surviving paths whose CRC
passes. The reliability sequence is read from py3gpp's Python sources next to the
base-graph folder and must be a permutation of 0 to 1,023.

``dv/unit/model/test_polar.py`` runs under ``make test-model`` and checks:

- the reliability sequence and the sub-block interleaver against py3gpp, and CRC6 and
  CRC11 against ``nrCRCEncode``;
- the information set of every N from 32 to 1,024 against py3gpp's
  ``generate_5g_ranking`` where py3gpp carries the step (no PC bits, no pre-frozen
  positions), and N, the pre-frozen set, the information set and the PC positions of
  about 470 UCI codes against a transcription of TS 38.212 sections 5.3.1, 5.3.1.2 and
  5.4.1 in ``dv/tests/polar_image.py``;
- codewords against ``nrPolarEncode`` and repetition against ``nrRateMatchPolar`` and
  ``nrRateRecoverPolar``, with the channel interleaver of the transcription applied,
  since py3gpp has neither the triangular interleaver nor puncturing and shortening;
  those two and the PC bits are checked against the transcription only;
- a noiseless decode at every N from 32 to 1,024 that returns the transmitted bits
  with metric 0;
- the decoder against a Python transcription of the list-decoding rules of the
  specification on 68 codewords, noisy, with equal magnitudes and with CRC failures, in
  bits, CRC verdict, final metric and passing-path count;
- whole jobs with one and two segments, odd A and odd E, the record fields and every
  INVALID_PARAM condition, the LLRs built by the transcription.

The specification needed a reading in these places:

- The PC register of a rate-1 node is updated with the node's u bits, although no code
  with rate-1 nodes has PC bits, so the choice never shows.
- A rate-1 node re-sorts its positions for every path at the node's start, and the flip
  order does not change as paths fork at later steps, as the text says.
- The cost of a rate-0 node or a forked candidate is added to the 10-bit metric in a
  sum that saturates at 4,095, even when the cost alone exceeds 4,095.
- Candidates are ranked by their 12-bit sums, before the subtraction and its
  saturation at 1,023.
- The final metric in the record is the chosen path's metric after the last
  subtraction, so it is 0 whenever the chosen path is the best one.
- With two segments and odd E the last LLR is neither read for decoding nor checked.
  The harness allows reads of it.

``make bler`` also runs ``dv/unit/model/bler_polar.py``: UCI with A = 12 (E = 64),
A = 19 (E = 240) and A = 300 (E = 1,000), BPSK on AWGN with NumPy noise on fixed seeds.
The bit-exact model, fed ``round(2L)`` of the channel LLR L, is compared with a
floating-point list decoder with L = 8 written in NumPy in the same script (plain
LLR-domain SCL with exact path-metric increments, no node shortcuts, no saturation,
the same PC register and CRC-aided choice). py3gpp's ``nrPolarDecode`` is a plain SC
decoder and Sionna's list decoder needs PyTorch with its CUDA packages, so neither is
used. The script reports the Es/N0 at BLER 1e-2 of both and fails on a gap above
0.25 dB.

Constant tables
---------------

``sfec_tables_pkg`` is generated by ``rtl/pkg/gen_tables.py`` from py3gpp's data.
``make test-tables`` prints every entry of the package from a Verilator build and
compares it with py3gpp: lifting sizes and sets, RV start points, the entries, row
starts and row degrees of both base graphs with the shifts of all eight sets, the
1,024-entry polar reliability sequence, the sub-block interleaver pattern (both of
py3gpp's copies) and the CRC interleaver pattern.

Test vectors
------------

Top-level test inputs are case files in ``dv/tests/cases``. Each names transport
blocks and jobs in a few lines (``tb``, ``job``, ``raw`` for a bare descriptor,
``sweep``, ``mix`` and ``sync``). ``dv/tests/ldpc_image.py`` turns a case into a
memory image and a manifest under ``build/toptb/<test>``, and regenerates them only
when the case or the script changes.

- Transport blocks are random bits from NumPy with the case's seed. The TB CRC, the
  code-block segmentation with CRC24B, the LDPC encoding and the rate matching with
  bit interleaving come from py3gpp (``nrCRCEncode``, ``nrCodeBlockSegmentLDPC``,
  ``nrLDPCEncode``, ``nrRateMatchLDPC``).
- With a limited Ncb the rate matching is py3gpp's internal ``_rateMatch`` with the
  k0 and Ncb the script computes, since ``nrRateMatchLDPC`` has no limited buffer.
- Every codeword is checked against the parity-check matrix before use.
- Noise is Gaussian from NumPy with fixed seeds, scaled and rounded to 8-bit LLRs.
- The manifest carries the figures the script computes from the specification, among
  them C and the new span, which the harness compares with the completion record. It
  also names the encoded TB, which an OK payload must equal.
- For a retransmission with ``span=auto`` the stored span is computed in software
  from the rule of the interface specification, section HARQ span and write-back.

Encode vectors
~~~~~~~~~~~~~~

Cases of the encode rings (``enc-*`` and ``penc-*``) go through
``dv/tests/encode_image.py``. Its lines are ``enc`` and ``penc`` for one job,
``enc-sweep`` for every lifting size of a graph, ``penc-sweep`` and ``penc-al`` for
ranges of A and aggregation levels, ``enc-invalid`` and ``penc-invalid`` for
descriptors that fail a check (their buffers are traps), and ``loop`` for an encode
job followed by a decode of its output. Decode lines of ``ldpc_image.py`` can be mixed
in. The expected coded bits of every job are written next to the manifest and
compared with the design's buffer byte by byte.

- LDPC: the payload is random bits from NumPy. The TB CRC, segmentation, encoding and
  rate matching come from ``nrCRCEncode``, ``nrCodeBlockSegmentLDPC``,
  ``nrLDPCEncode`` and ``nrRateMatchLDPC``, with the work-arounds of the decode
  vectors for BG2 at small Z, long CRCs and limited Ncb (listed under What is not
  verified). Because
  ``nrRateMatchLDPC`` takes one layer, each block is matched alone with its own E_r,
  which the script computes from the specification.
- Polar: the CRC block comes from ``nrCRCEncode`` with the RNTI as its mask, over 24
  ones and the padded payload. When E is at least N, ``nrPolarEncode`` with the CRC
  interleaver and ``nrRateMatchPolar`` give the coded bits. Below N, py3gpp has no
  pre-frozen set and no puncturing or shortening, so the script builds the
  information set from py3gpp's reliability order and sub-block interleaver, and
  applies the bit selection of TS 38.212 section 5.4.1.2 itself. N follows section
  5.3.1 in the script in all cases, since ``nrPolarEncode`` takes N as given.
- The script rejects a case line whose descriptor would fail its checks, so every
  valid-looking job is meant to be OK.
- The harness follows the coded-bit writes of every encode job on the bus. A burst
  belongs to the one job in flight whose buffer it overlaps, and its bytes must lie
  inside that buffer. The completion record must not be issued while a write of its
  job still awaits its B response, whatever the status, and no write of the job may
  follow it. A record whose W beat was taken ahead of its AW counts as issued from
  that beat. A job that ends OK must have written every byte of its buffer exactly
  once before its completion record. The specification allows a second write of a
  byte, but the encoder has no reason for one, so the harness counts it as an error.
- A loop-back job writes NumPy noise of its own seed. After the encode completes, the
  harness maps the design's coded bits to ±1, adds the noise, scales and rounds to
  8-bit LLRs and posts the decode job, which must end OK with the original payload.

Polar decode vectors
~~~~~~~~~~~~~~~~~~~~

Cases of ring 2 (``pdec-*``) go through ``dv/tests/polar_image.py``. Its lines are
``pjob`` for a UCI message and ``praw`` for a descriptor that fails a check (its
buffers are traps). LDPC lines of ``ldpc_image.py`` can be mixed in. The payload is
random bits from NumPy, its CRC comes from ``nrCRCEncode``, and segmentation, code
construction, PC bits, the kernel, bit selection and the channel interleaver come from
the script's transcription of TS 38.212, which ``test-model`` checks against py3gpp and
the model. Noise is Gaussian from NumPy on the case's seed, or random, flipped or zero
LLRs for CRC failures. The manifest carries C, K and log2 N, which the harness compares
with the record, and the payload, which an OK job marked ``expect_ok`` must return.
The harness (``dv/tb/polar.cpp``) checks every record word, the payload bytes and the
buffer windows against the model, and a case can require that every path fails its CRC.

Top-level harness
-----------------

The harness (``dv/tb``) is plain C++ around the Verilator model of ``sfec_top``,
linked with the reference model. ``dv/tb/top.mk`` builds one full-size binary and adds
one target per test, each with its own seed.

- ``Sim`` steps the clock, drives every agent, applies resets and runs the watchdog.
  Every test has a cycle limit, and a test that reaches it fails.
- ``AxiLite`` is the register master, with random gaps on its valids and random
  ready on its responses. It can also stream writes, presenting the next address and
  data as soon as both of the last write are taken, with BREADY high. It fails the
  test on any of its readies or responses high in a reset cycle, the first included.
- ``AxiMemory`` serves the memory port from a sparse memory. Bytes never written read
  as a fixed function of their address, so the design and the model see the same
  values. Each burst gets a random latency, R beats of different IDs interleave, B
  responses of different IDs come back in any order, and every ready and valid
  toggles at random. Error rules answer SLVERR or DECERR to chosen bursts by
  direction, ID, address range and count, and an errored read returns random data.
  Traps fail the test on any access to a buffer the design must not touch, and
  ownership windows fail it on any write outside the buffers of posted jobs or on a
  read outside the buffers they read.
  W beats are taken whether or not their AW has been. AXI4 W data carries no ID, so
  the bursts pair with AWs in AW order, and a burst falls due for its B response only
  once both its AW and its WLAST beat are in.
  A share of the AWs (``MemoryConfig::aw_wait``) waits for W before AWREADY, in one of
  three ways drawn when the AW is first presented: WVALID high in the cycle, the first
  beat of its own burst offered, or a beat of its own burst taken in an earlier cycle.
  An AW whose own burst has a beat taken waits no longer, because the master may have
  no more W to offer. WVALID is read before the clock edge, so an AW taken on it fails
  the test if WVALID is low at the edge.
  A hold keeps back the B responses of writes to a chosen range until a release
  condition of the test turns true. Later writes of the same ID wait behind it, as
  AXI orders B responses per ID.
  The memory is reset by the block's own ``rst_n``, synchronously, so in the first
  cycle of a reset it still offers the R beats and B responses that were due, and it
  drops every outstanding burst at the edge that ends that cycle.
- Runs on other seeds than the test targets' can replace the timing of a test from the
  command line. The options are ``+mem_read_latency=MIN,MAX`` and
  ``+mem_write_latency=MIN,MAX`` in cycles, ``+mem_ready=P`` for ARREADY, AWREADY and
  WREADY, ``+mem_aw_wait=P`` for the share of AWs that wait for W,
  ``+mem_valid=P`` for RVALID and BVALID, ``+mem_interleave=0`` and
  ``+mem_reorder=0`` for R beats and B responses in the order they fall due, and
  ``+lite_gap=P`` and ``+lite_ready=P`` for the register master. They are applied
  again in every cycle, so they also override what the test sets later. Tests that
  depend on their own timing (the throughput runs, the stall windows, the held
  responses) are not meant to run with them. ``+trace`` prints every AR, AW and B of the
  memory port and every completion, and for each decode job the bytes where the memory
  differs from the model's writes.
- ``AxiMonitor`` checks the memory port: VALID low in every reset cycle, no R beat
  or B response taken in reset, RREADY and BREADY high outside it, payload stable
  while stalled, legal bursts (INCR, 64-byte beats, at most 16 beats, no 4 KB
  crossing, 40-bit addresses, IDs of this build), W bursts paired with AWs in AW
  order whether they come before or after them, with WLAST on
  the AW's last beat and never past 16 beats, and B only for an outstanding write whose
  WLAST beat has been taken. It fails any HARQ read whose job's region overlaps the
  region of a HARQ write still awaiting its B response, or a read that lies in no
  posted job's region. A HARQ write awaits its response from its AW or from an earlier
  first W beat, so the HARQ reads presented or accepted after such a beat are checked
  once the AW shows which write the beat began. A burst belongs to the jobs whose
  stored or new span holds it and that have not yet read or written one of its beats,
  since a job whose write-back has been acknowledged stays posted until the harness
  takes its completion.
- ``RingDriver`` plays software. It posts descriptors, rings the doorbell in batches,
  services completions on the interrupt or by polling, and checks that
  ``DESC_CONS`` and ``CPL_PROD`` never run past the doorbell or the written records
  and that no descriptor is fetched while its completion slot is unconsumed.
- ``Env`` runs the jobs. At each completion it runs the model on the shadow memory in
  ring order, with the errors injected into that job, and compares the record word by
  word. It then compares the payload and HARQ bytes the job wrote, checks an OK
  payload against the TB py3gpp encoded, and at the end checks that every job
  completed, the indices agree, no ring is busy and no memory transaction is left.
  A buffer that a later job in flight also writes is compared at the end instead.
- After AXI_ERROR the shadow memory takes the bytes the design left in the job's
  buffers, because the specification leaves them open. It reads them when the harness
  takes the completion, so a later overlapping job's writes that have already landed
  are taken too. A later job that combines from such bytes beyond what a clean job in
  between rewrote can then be checked against its own write-back. A HARQ_DEP job
  writes nothing, so its buffers keep the model's values and must still hold them.

The model applies poison decisions in ring order, which leaves one result open. A
combining job whose region overlaps neither the region nor the unsplit entry of the
decision that set the sticky flag may combine or fail with HARQ_DEP when its doorbell
came before that job's completion record was issued. ``Env`` takes the doorbell cycle
as the first check after the write and the completion at the record's AW, or at its W
beat when that was taken first, so the window is never wider than the specification
allows. For such a job the record is compared with the model run on the table without
the flag when the design combined, and with the ring-order run when it did not. A job
that combined has its HARQ reads, HARQ writes and payload checked against that run,
and the flag is kept for the jobs that follow. A job that failed must have issued no
HARQ read and left its payload and HARQ region unchanged. Apart from this case and a
clear written with jobs in flight (below), every job has exactly one expected result.

``HARQ_CTRL[0]`` may be written while ring 0 jobs are in flight. The specification says
what the clear does to the table, but not where it falls among the steps of those
jobs, so ``Env`` places each step between bounds it sees at the ports:

- The clear takes effect in a cycle from the one in which its register write is
  accepted (AW and W both taken) to the one in which its response is taken, both
  included. A decision in the same cycle is applied after it, so a decision is before
  the clear only when it falls wholly before the acceptance, and after it from the
  response cycle on.
- A job's combining check comes after its descriptor read and after the decisions of
  the earlier write-back jobs on its region. It comes before the job's first HARQ
  read, when no other job in flight could have issued that read, and otherwise before
  its completion record. It is after the clear when the descriptor read or one of
  those decisions falls in the response cycle or later.
- A poison decision comes after the decisions of the earlier write-back jobs on its
  region and before its completion record. When every beat of the write-back was
  acknowledged, it comes 4 cycles after the last HARQ write response at the earliest
  and no later than the bound of the interface specification (HARQ span and
  write-back). Otherwise it comes after the job's first error response.
- That bound adds 5 cycles for each decision of another job that can fall in between.
  Decisions are not seen at the ports, so the harness counts every other write-back job whose own
  window meets this one and, among the jobs still in flight, those with a HARQ write
  response on their region or an error response of their own early enough to decide
  inside it. The count is repeated until the window stops growing.

While such jobs are in flight the harness keeps two tables: the ring-order table as if
there had been no clear, and the emptied table with only the decisions taken after the
clear. A check wholly before the clear is run against the first and one wholly after
it against the second. A check that is not ordered against the write may see either
table. The design's status then decides which, and the record, payload and HARQ data
are compared exactly against that run. A decision that is not ordered against the
write fails the test when the two outcomes differ, since the test must keep them
apart.

HARQ reads are counted per beat. They all carry AXI ID 2, and the specification orders
them neither across jobs nor inside the overlap of two regions, so a burst that lies in
the stored span of several jobs in flight cannot be given to one of them. A combining
job reads every beat of its stored span once. Whenever no ring 0 job is in flight,
each beat must have been read exactly as often as the combining jobs completed since
the last such moment needed it, or less often where one of them ended in AXI_ERROR,
because a job in error skips its remaining reads. A HARQ_DEP job is also checked at its
completion: no beat of its stored span may have been read more often than the
combining jobs completed or still in flight that share the beat can account for. A
read by a HARQ_DEP job therefore always shows up, at the latest as one read too many
once the jobs around it have completed, but the harness names the job only when no
other job in flight shares the beat. The check is not exact where a HARQ_DEP job
shares beats with a combining job that ends in AXI_ERROR, because that job's skipped
reads can hide the extra one.

Engine busy under write stalls
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An engine is busy from the start of a block's first iteration to the end of its
read-out, less the cycles in which the decoded block waits for room in the output
buffer. The throughput runs never stall the write channels, so a counter that also
counted the wait would pass them as well. ``test-top-throughput-stall`` tells the two
apart with a bound taken from the ports:

- The 200 blocks are alike and their decode does not depend on memory timing, so each
  adds the same busy cycles under the definition. The run's mean per block, the sum of
  both counters over 200, bounds every block.
- Three times in the run WREADY stays low for 12,000 cycles, with the counters read
  just before and just after. No payload leaves in that time, so the engines can count
  only the decode and read-out of the blocks inside: those whose first LLR read was
  issued before the window ended and whose payload was not wholly acknowledged when it
  began. The sum of both counters may rise by at most that count times the mean.
- With W stalled the output path fills within a few blocks, and every engine that has
  decoded a block then holds it for the rest of the window. A counter that counted the
  wait would therefore rise by close to twice the window, about 24,000 cycles. About
  ten blocks are inside a window, and at the engine time per block of
  ``test-top-throughput`` they allow less than 9,500, so the window is long enough
  that the two cannot meet.

The README gives the rise in each window. Planted fault M55 makes the counters count
the wait, and the test fails on it in the first window with a rise of 24,013 cycles
against a bound of 11,463. The bound is higher than the clean run's because the wait
also raises the mean to 1,146 cycles a block (``make mutant-M55``).

The memory profiles are:

.. list-table::
   :header-rows: 1

   * - Profile
     - Read latency (cycles)
     - Write latency (cycles)
     - Ready and valid probability
     - AWs that wait for W
   * - default
     - 10 to 60
     - 2 to 40
     - 0.7 on AR, AW and W, 0.8 on R and B
     - 1 in 4
   * - fast
     - 4 to 20
     - 2 to 10
     - 1.0
     - none
   * - hostile
     - 20 to 260
     - 5 to 200
     - 0.35 on AR and AW, 0.4 on W and B, 0.5 on R
     - 1 in 2
   * - throughput
     - 200
     - 10 to 30
     - 1.0
     - none

Tests that set the whole memory timing themselves (the throughput runs, the dispatch
holds, ``test-top-dr1-all-slots`` and ``test-top-harq-tag-wrap``) have no AW that
waits for W.

Three invariants of the block are checked in every top-level test:

- Every descriptor completes exactly once and in ring order. The harness fails on a
  completion out of order, a wrong ``desc_index``, a second completion or a job left
  without one, and ``sfec_host_chk`` and ``sfec_tbcrc_chk`` assert the same inside.
- Decoded output equals the model's. Completion words, payload bytes and HARQ bytes
  are compared with the model for every job whose result is defined.
- A HARQ process is never read while a write to it is outstanding. ``AxiMonitor``,
  ``sfec_top_chk``, ``sfec_dma_chk`` and ``sfec_harq_chk`` each check it.

Decode spans
~~~~~~~~~~~~

The top-level build binds a probe into ``sfec_ldctl`` (``dv/tb/sfec_probe_span.sv``)
that watches both engine ports. For each decode it measures the span from the first
decode read (``rd_valid`` without ``rd_readout``) to the last write decision
(``wr_valid``) before the next read-out, both cycles included, and hands it to the
harness with the bank's Z and packing. Both valids leave the scheduler with the same
delay, so the span equals the count of the scheduler's cycle model when the RTL
follows that model. The make target runs ``rtl/ldctl/gen_order.py
rtl/ldctl/sfec_order_pkg.sv --cycles 1 ROWS 8`` when the test starts and passes the
count as ``+span_model``, which ties it to the committed order tables.

``test-top-throughput`` (five rows) and ``test-top-cycles-46`` (all 46 rows) print the
engine cycles an iteration (the span over 8) beside the model's figure. They fail
unless every job has the graph, rows and iterations that the count was taken for,
every decode holds one unpacked block at the case's Z, there is one span a block,
and each span equals the count. The reduced and gate-level builds link the same
harness without the probe, and none of their tests reads the spans.

Group closes
~~~~~~~~~~~~

A second probe (``dv/tb/sfec_probe_group.sv``) is bound into ``sfec_ldctl_dispatch``
and reports every group as it closes through ``sfec_group_close``. The harness keeps
the reports in ``group_closes`` (``dv/tb/tb.h``), one ``GroupClose`` each, in closing
order. An unpacked block is reported as a full group of one.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``cycle``
     - harness cycle in which the dispatch closed the group
   * - ``engine``, ``bank``
     - where the group was loaded
   * - ``segments``
     - blocks in the group
   * - ``capacity``
     - blocks a bank takes at the group's Z (1, 2 or 4)
   * - ``reason``
     - ``GroupReason::full``, ``GroupReason::incompatible`` (a block of other
       parameters started) or ``GroupReason::hold`` (idle engine after the hold)
   * - ``z``, ``max_iter``
     - the group's lifting size and iteration limit
   * - ``wait``
     - cycles from the cycle that took the last beat of the group's last block to the
       close, 0 for a full group and at least 17 for a close by the hold

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Target
     - Unit and harness
     - What it checks
   * - ``test-common``
     - RAM wrappers, FIFOs, skid, divider, burst splitter and CRC functions, in a
       SystemVerilog testbench
     - RAM read and write rules for both wrappers, FIFO and skid order under random
       stalls, quotients and remainders against C division, burst lengths and 4 KB
       splits, every CRC polynomial against vectors from ``nrCRCEncode``
   * - ``test-host``
     - ``sfec_host`` in a C++ harness with memory and pipeline models, three seeds
     - register fields and resets, unmapped addresses, a read and a write in flight
       together, counters, traffic on four rings with a ring that crosses a 4 KB line,
       fetch errors, interrupts, disabling, the completion-slot rule, completion write
       errors with recovery, weighted round-robin shares, index wrap past 2^16 on an
       8-entry ring, reset in traffic with an access in the first cycle after it. In 60
       rounds each, ``DESC_PROD`` and ``CPL_CONS`` are moved back to just ahead of
       ``DESC_CONS`` while a fetch request is held, and the request is taken zero to
       three cycles after the write is performed, which lets the next burst issue in
       either cycle of the hold or after it.
   * - ``test-dma``
     - ``sfec_dma`` in a C++ harness that plays every read and write client, five
       seeds
     - every AR and AW against its request, every W beat in AW order whether it
       leads its AW or not, every returned beat's data, last and error flags, tags and
       errors of B, floors served within a bound and caps never passed, a phase and
       random rounds in which the memory raises ``AWREADY`` only beside ``WVALID``, a
       hog phase in which two clients sit at their caps and the others still
       progress, at least 0.95 beats a cycle on reads, on one client and on writes at
       200-cycle latency, reset with requests held. An overlap probe lets HARQ reads
       ignore open HARQ writes and passes only if the checker stops it.
   * - ``test-tbcrc``
     - ``sfec_tbcrc`` in a C++ harness that plays rate recovery, HARQ, the engines and
       the DMA, five runs of 80 jobs
     - every command field, the payload bytes written once and only inside the
       payload, every completion record, with C up to 152, fetch errors, broken
       descriptors, CRC failures, injected LLR, HARQ and payload errors, fast and slow
       engines and resets in traffic. The generator checks its plans against py3gpp
       and against the model first.
   * - ``test-ldrr``
     - ``sfec_ldrr`` in a C++ harness with a memory model, four seeds
     - every output lane against the model's rate recovery, itself checked against
       ``nrRateRecoverLDPC`` where py3gpp covers the case, every Qm and RV, limited Ncb, RV3 wrap, E above
       three Ncb, BG2 below 10 systematic columns, Z of 2 and 384, skipped and aborted
       blocks and an injected read error. A repetition-order case must tell the
       specified order from plain e-index order. Bursts keep order, stay within 4 KB
       and stop after an error. Reset in traffic. Block spacing stays within
       1.04 times the larger of read-out beats and runs, plus 8 cycles.
   * - ``test-harq``
     - ``sfec_harq`` in a SystemVerilog testbench with its own reference of the
       combining and packing rules
     - combined values and write-back images, the interlock on one region, a full
       circular buffer with Z not a multiple of 32, the smallest Z, read and write
       errors and an LLR abort poisoning their regions, HARQ_DEP, clearing, the sticky
       flag, fillers pinned over arbitrary stored values, a skipped job touching
       nothing, suppression after abort, 0.95 beats a cycle for first transmissions,
       reset in traffic with a first beat right after it
   * - ``test-ldcore``
     - ``sfec_ldctl`` with two ``sfec_ldcore`` behind flat stream ports, at 128 and
       384 lanes
     - hard decisions, iteration count and early stop of every block against the
       model's decoder, on py3gpp codewords with NumPy noise. The 128-lane runs sweep
       lifting sizes with packing, gaps and stalls, one of them with a reset at cycle
       7001. The 384-lane run covers Z from 2 to 384 on both graphs. Each block comes
       back once and ``blocks_done`` pulses once per block. A fourth run of 24 BG1
       blocks at Z = 384 reports the engine's cycles per block and per iteration.
       A monitor on both engine ports checks that every bypassed read names a write of
       its own column made exactly ``rd_source`` + 1 cycles earlier and taken by every
       segment still running, with ``rd_shift`` equal to (s_r − s_w) mod Z, and that every
       other decode read comes at least five cycles after the write of its column. Each
       write must update exactly the running segments that have its row, where a
       segment runs until its block has done the model's iteration count. Every run
       prints its bypassed reads by distance for Z = 2, Z = 384, packed two and packed
       four, the reads held back by a row that a running segment lacks and the bypasses
       from the last row of an iteration into row 0, and fails when a count that its
       cases are built to reach is zero.
   * - ``test-pscl``
     - ``sfec_pscl`` in a C++ harness, codewords from ``dv/unit/pscl/cases.py``
     - every output bit, ``out_last`` and the summary fields against the model's list
       decoder for 89 codewords: every N from 32 to 1,024, with and without PC bits, all
       three rate-matching modes, high and low SNR, equal-magnitude inputs for sorter
       ties, all-zero inputs, 40 random codes, two codewords whose best metric passes
       1,023 before the subtraction, and one (strong inputs on the first E positions,
       weak past them) in which a surviving path saturates at 1,023 after it. Random gaps and stalls on both streams, two seeds,
       one with a reset in mid-decode after which the lost codewords are sent again,
       ``in_ready`` and ``out_valid`` low in reset. That run fails if it ends before the
       reset or if no codeword is inside the decoder when the reset comes. A third run
       sends the N = 1,024, A = 300, E = 1,000 codeword alone and fails above 4,096
       cycles from the first accepted input beat to the last output beat.
   * - ``test-pscl-reduced``
     - ``sfec_pscl`` built with 16 processing elements per path and N up to 256, the
       configuration laid out for sign-off
     - the same checks as ``test-pscl`` on 85 codewords with N up to 256, against the
       model at the same sizes, which the case list carries. Every code of the full list
       that fits is included, and 13 high-rate codewords with all-information nodes of
       32 and 64 positions are added, which this build splits into rate-1 nodes of 16.
       The generator fails unless at least three codewords decode otherwise in the model
       at each other ``PsclLanes``, so a decoder of other lanes than the model's fails.
       Three seeds, one with a reset in mid-decode
   * - ``test-pscl-smallest``
     - ``sfec_pscl`` built with 8 processing elements per path and N up to 128, the
       smallest legal sizes
     - the same checks on 73 codewords with N up to 128. Every code of the full list
       that fits is included, with 40 random codes of this size and 13 high-rate
       codewords with all-information nodes of 16 and 32 positions, which this build
       splits into rate-1 nodes of 8. Five codewords decode otherwise in the model at
       16 and at 32 lanes per path (64 lanes need codes up to 256). Three seeds, one
       with a reset in mid-decode, and the cycles of two N = 128 codewords
   * - ``test-model``
     - the reference model
     - see Reference model above
   * - ``test-tables``
     - ``sfec_tables_pkg``
     - see Constant tables above

Bound checkers
--------------

Every checker is a module ``sfec_<unit>_chk`` bound into its unit with ``bind`` and
listed in the unit's file list after the design. Handshake rules (valid held until
ready, payload stable, valid known) come from ``sfec_chk_handshake``.
The burst rules of a DMA client (4 KB, W after its AW with WLAST in place, no empty
strobes, B only for an outstanding burst, read beats only against a request) come from
``sfec_dma_client_wr_chk`` and ``sfec_dma_client_rd_chk``, bound beside the unit's
own checker into ``sfec_host``, ``sfec_ldrr``, ``sfec_harq``, ``sfec_tbcrc``,
``sfec_tbcrc_enc``, ``sfec_ldenc``, ``sfec_pfront`` and ``sfec_polar_writer``.
The checkers of ``sfec_pfront``, ``sfec_penc`` and the encode side of ``sfec_tbcrc``
take their completion checks from ``sfec_chk_completion``, which holds the record
handshake and the completion order (every accepted descriptor completed once, in ring
order) of ``sfec_chk_ring_order``.

.. list-table::
   :header-rows: 1

   * - Checker
     - Main properties
   * - ``sfec_fifo_chk``, ``sfec_skid_chk``
     - no push into a full FIFO or pop from an empty one, the count follows pushes and
       pops, output handshake
   * - ``sfec_ram_1r1w_group_chk``
     - the falling-edge registers of every RAM group hold at the rising edge the inputs
       of that edge (the enables always, the address and data of an enabled access),
       so the group writes and reads as the plain RAM would
   * - ``sfec_ram_1p_group_chk``
     - the same for the single-port group of the polar LLR store (the enable always,
       the write enable and address of an enabled access, the data of a write)
   * - ``sfec_host_chk``
     - register port quiet in reset, one response per request with OKAY or SLVERR and
       zero data on SLVERR, fetches only from enabled rings that are not halted, within
       ``DESC_PROD``, the completion-slot rule and the ring end, every eligible ring
       fetched within its bound, queue credits in balance, descriptors delivered in
       order, completions in order, ``CPL_PROD`` only after the record's B response
       and never past ``DESC_CONS``, the interrupt following its condition, one-beat
       completion writes inside their ring
   * - ``sfec_dma_chk``
     - nothing offered on the memory port in reset, client response valids low from
       the cycle after a reset cycle, ``RREADY`` and ``BREADY`` high, legal AR and AW, R
       beats and RLAST matching an outstanding AR of the ID, W bursts matched to AWs
       in order with WLAST in place whether W leads or not, B only for a burst whose
       AW and last W beat are both in, at most 32 reads and 32 writes outstanding,
       free and held slots adding up to 32 with the free ones covering every unused
       floor, caps kept, errored beats zero, at most one client granted by each read
       arbiter, no write client passed over without bound or left asked for a beat
       past its bound, HARQ reads never overlapping an unacknowledged HARQ write
   * - ``sfec_tbcrc_chk``
     - output valids low from the cycle after a reset cycle, every descriptor
       completed once and in order,
       FETCH_ERROR exactly for failed fetches, commands of a TB from block 0 in order,
       events and commands only for jobs in the table, hard-decision framing, no
       payload write for a job already in error, 4 KB, W framing, no empty strobes,
       internal queue bounds
   * - ``sfec_ldrr_chk``
     - command ranges, read data never refused, beat credits,
       sop, eop, column and group order, no −32 on the output, zero lanes at or above Z
       and in columns 0 and 1, accumulation and read-out on different halves, internal
       queue bounds
   * - ``sfec_harq_chk``
     - read data always finding buffer room, read responses in order, HARQ reads never
       overlapping an unacknowledged HARQ write, job events only for open jobs, one
       HARQ_DONE per job after its last block and after its last write response, a
       combining block starting only when its job's writes are acknowledged
   * - ``sfec_ldctl_chk``
     - stream handshakes, loads only into a bank the load path owns, the engine taking
       only a full bank and decoding and releasing only its own, never two banks of an
       engine decoding, iteration counts between 1 and the block's limit, a read-out
       started only with room in the output buffer, a read-out of the lowest candidate
       segment whose lane quarters are free, claims only of free lane quarters,
       read-out columns only into the claimed quarters and never into a draining one,
       commit or discard only after the CRC verdict, no commit lost at a full output
       queue, no more queued blocks than quarters held, and a bypassed read only of a
       write that every running segment of the group took
   * - ``sfec_ldcore_chk``
     - no bank read of a column until five cycles after its write command or while its
       write is pending, a bypassed read only of a write of its own column made one to
       four cycles before it, at the age the read names, every write preceded by a read
       of its column, no load into the bank being decoded, engine controls known
   * - ``sfec_ldenc_chk``
     - output valids low from the cycle after a reset cycle, the loader, parity stage
       and serializer never on one codeword bank, a bank's falling-edge write data
       still current at its write, a linear buffer written only while empty and read
       only while full, no write still held ahead of a linear buffer once the output
       stage has it, room for every B response, one job end per open job
   * - ``sfec_pscl_chk``
     - stream handshakes, ``in_last`` and ``out_last`` on the last beat, one header per
       codeword, sizes in range, a path count of 1, 2, 4 or 8, live paths pointing only
       at live slots, a path of metric 0 after every update, distinct survivors and the
       right number of them after a fork, one update in flight, rate-1 steps only on
       ordered positions, one lane operation a cycle, path-memory read enable and every
       group's read address equal to the walk's read of that cycle, no read of a word
       written in the same cycle, controls known
   * - ``sfec_top_chk``
     - HARQ reads on the memory port never overlapping an unacknowledged HARQ write,
       B responses matching writes, ``RREADY`` and ``BREADY`` high

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds one-line RTL faults, one a row, as id, unit, file,
line, kind (control or data), old text, new text and the test that should catch it.
``dv/mutants/draw.py`` draws the lines of a unit with ``shuf`` from a fixed random
source, half of them in control logic, and picks each fault from a fixed list of
operators. Later draws only add rows.

``make mutants`` (``dv/mutants/run.py``) applies each row to a copy of the tree under
``build/mutants``, never to the RTL itself, runs the row's test against it and
records a verdict per row. A survivor needs a new test, or an equivalence proof with
eqy or mcy and a line in ``dv/mutants/waivers.tsv``. At most two waivers may rest on
an argument alone. A build error or a wall-clock time-out gives no verdict and fails
the run. A failed assertion or the testbench's cycle watchdog is a kill.

- ``make mutants`` and ``make mutants-<unit>`` first run each test on a clean copy,
  which sets the time limit to four times the clean run, and then write the new line
  number of any row whose line moved back into the table.
- ``make mutant-<id>`` runs one row against its test alone, with a 30-minute limit.
  CI runs one such target for every row of the table and relies on its own run of the
  same test on the clean tree. The copies build with coverage when the caller does
  (``--make-args COVERAGE=1`` of ``run.py``), so that they share CI's compiler cache.
- A row whose test is a formal job is caught only by a failed assertion of a task
  that does not expect to fail. An error or a time-out of any task of the job gives
  no verdict.
- Every copy links the reference-model library of the main build instead of
  building its own.
- A copy leaves out every build folder of the tree and builds in its own ``build``
  folder, also when the caller gives ``BUILD``. A proof run in the tree itself keeps
  the caller's ``BUILD``.
- A row whose waiver rests on eqy is proved first, against the unmodified tree. Once
  eqy proves it, its test is not run, because an equivalent fault cannot be caught.
  The eqy jobs of M05, M06 and M32 collect the whole module into one partition, which
  is one proof instead of one per net and takes a tenth of the time. That partition of
  ``sfec_ldenc_load`` (M38) was undecided after 15 minutes, so its job groups only the
  column state register with the numerator it selects, which eqy proves by induction.
  The bits of the block context and of the reversed input word are grouped into one
  partition per bus, and every other partition of the module is proved alone. The wide
  column accumulator goes straight to k-induction in Bitwuzla, because the SAT strategy
  ran into its 60-second limit on it and ABC's PDR then took another 69
  processor-seconds, against about 30 for the induction. The proof takes about one
  processor-minute, against about three before.
- ``test-ldcore`` builds its 384-lane model after the 128-lane runs, so a fault that
  those runs catch costs one model build.

Planted faults in the top-level harness
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Twenty-one rows name a top-level test. Sixteen of them do because ``sfec_ldenc``,
``sfec_pfront``, ``sfec_penc`` and the encode side of ``sfec_tbcrc`` have no
testbench of their own, and M55 because the check it is placed for runs at the top
level. M62 to M65 lie in the dispatch's hold. ``test-ldcore`` builds the dispatch too,
but it checks what a group decodes and not when the group closes, which only the group
probe of the top-level hold tests reports.
The top-level tests themselves are short (``test-top-enc-bounds``,
``test-top-enc-cpl-hold``, ``test-top-pdec-mix`` and ``test-top-penc-mix`` take 5 to
13 processor-seconds with coverage), but a clean build of the full top with CI's flags
takes about 8 processor-minutes (``make COVERAGE=1 build/toptb/obj/Vsfec_top``), so a
build per row does not fit CI on two cores. Three remedies were compared:

- A reduced-lane top (``Lanes`` below 384) shrinks the engines, but the mix tests of
  rings 2 and 3 decode ring 0 jobs with Z up to 384, which a narrow engine cannot
  take, and a fault would then be judged on a configuration that is not shipped. Its
  build was not measured.
- A shorter directed test saves little, because the build dominates, except for a
  fault that stalls the encoder, whose run lasts until the harness gives up. Those
  rows name short tests with a tight watchdog (below).
- A compiler cache saves most of the build, and is the one used. With the cache
  filled, a top-level row costs 50 to 95 processor-seconds with coverage (``make
  COVERAGE=1 mutant-M35`` and the other top-level rows), of which Verilator takes
  about 40.

Every copy is built with ccache (``OBJCACHE=ccache``), with the tree's root as
ccache's base folder, so each copy compiles under the same relative paths as the tree
itself. Outside CI, the first top-level row builds the clean top once in a copy of its
own under a lock (``make mutants-cache``, or ``--warm`` of ``run.py``). In CI the top
build that precedes the tests fills the cache instead. A later copy then recompiles only the
generated C++ files whose text its fault changes (one of about 130 for M44).
Verilator is run in every copy, which is not cached. Five settings keep a copy's
build short:

- The copies are verilated with ``--output-groups 0``, because Verilator otherwise
  concatenates its output into four large files, and a fault in any of them
  recompiles that whole quarter of the model.
- They are verilated with ``-fno-dfg``. The cycle breaking of Verilator's DFG
  optimizer took 52 of the 100 processor-seconds of the top's verilation, and the
  top-level tests run as fast without it (``test-top-throughput`` in 76
  processor-seconds against 78).
- The cover-point files are given to Verilator by relative path. Verilator writes the
  file name of every point into the model, so an absolute path differs in every copy
  and cost each copy a recompile of the largest construction file.
- Functions are split at 2,000 statements (``--output-split-cfuncs 2000``). Without
  it, each sequential block of the top is one function of 10,000 to 15,000 lines, and
  GCC at ``-O2`` took 75 processor-seconds on the one that M44 changes, against 4 for
  the file that M44 changes with the split. The split also halves the clean build
  (491 processor-seconds against 1,012), and the top-level tests run as fast.
- Temporaries are not localized (``-fno-localize``). Verilator makes a temporary a
  local variable only where one function uses it, so the temporaries that a split
  function uses in two of its pieces stay members of the root class. A fault that
  changes the length of a split function moves the split points after it, and with
  them that set of members. M42 (a left shift for a right shift) did so, and its copy
  recompiled the whole top. With the flag the header stays the same, and M42's copy
  changes 10 of the generated files (the pieces of its function from the fault on, and
  three construction files). ``make mutant-M42`` with CI's variables then took 94
  processor-seconds against 507 without the flag, and ``make mutant-M41`` 56 against
  77, all on the same loaded machine. The clean top compiled in 520 processor-seconds
  against 479, and ``test-top-throughput`` ran in 80.0 against 79.2, each pair side by
  side on the same cores.

A copy whose fault changes the model's class header (a signal added, removed or
widened) recompiles every file, because each one includes that header through the
precompiled header. No row of the table does so on this tree.

The cache folder is ``build/ccache`` and the stamp of the clean build hashes the RTL,
``dv/tb/top.mk``, the make variables of the copies and the top's Verilator flags, so
a change to the harness alone does not fill the cache again.

M35 names ``test-top-enc-bounds``, which has one-block TBs, blocks that send every
column, error responses on the first and the last coded-bit burst of a job, and
catches it in its first 3,000 cycles. The other rows of ``sfec_ldenc`` and of the
encode side of ``sfec_tbcrc`` (M37 and M39 to M42) stall the encoder or corrupt its
first block. They name ``test-top-enc-short``, four TBs of one and two blocks on
both graphs whose clean run takes about 2,500 cycles, with a watchdog of 8,000
cycles. Under ``test-top-enc-bounds`` a stall was caught only by the harness's limit
of 20,000 cycles without a completion. The rows of ``sfec_pfront`` and ``sfec_penc``
name the mix test of their ring.

M36 lets the encoder's write stage take a B response while the end of a finished job
waits for its completion record, and names ``test-top-enc-cpl-hold``. That test holds
the B responses of ring 1's completion records until the encoder has written nothing
for 3,000 cycles, so the ring's window of 16 completion writes fills and the coded-bit
responses of later jobs arrive behind it. A response taken early leaves the last job
without its end, which the harness's limit of 40,000 cycles without a completion
catches. A version with 18 TBs and a tight watchdog let M36 survive, so the row keeps
the full test.

M44 gives the second stage of the rate-recovery walk in ``sfec_pfront`` a valid index
in the first cycle after reset, which writes a stray LLR into the codeword banks.
Every segment fills its banks before its walk, so no stimulus shows the fault at the
ports, and eqy cannot prove the unit equivalent because the bank contents differ. An
assertion of ``sfec_pfront_chk`` requires the walk pipeline to be empty while the
recovery is idle, and ``test-top-pdec-mix`` catches M44 with it in the first cycles
after reset.

The rows of the hold name ``test-top-dispatch-hold-z96``, whose case has groups closed
full, by an incompatible block and by the hold, with the hold's close required 17
cycles after the last LLR beat. Its clean run takes about 6 seconds once the top is
built.

- M63 loads the hold counter with ones instead of zero at the last beat of a block.
  The counter wraps through zero, so the hold closes a group 18 cycles after that
  beat, and the test fails on group b in cycle 17,112.
- M64 closes a group only on an incompatible block and the hold together, which never
  happens, so a group that is not full stays open on an idle engine. The jobs before
  the case's first idle wait never complete, and the harness's limit of 200,000
  cycles stops the test.
- M65 lets the open flag alone close a group, in the first cycle after it opens, even
  as a compatible block starts and joins it. That block's beats then go to a bank that
  the load path no longer owns, and ``a_load_owned`` of ``sfec_ldctl_chk`` fails in
  cycle 1,295.
- M62 resets the hold counter to ones and survives. ``formal-m62`` proves it
  unobservable (Formal proofs).

Without coverage and with the compiler cache filled by a clean top (94 seconds),
``make mutant-M63``, ``mutant-M64`` and ``mutant-M65`` took 37, 91 and 31 seconds on
the 8-core machine, and ``make mutant-M62`` 6 seconds with its proof. They were not
run with CI's variables.

The first draw gave 30 rows: two for the common blocks, four each for ``sfec_host`` and
``sfec_dma``, and five each for ``sfec_tbcrc``, ``sfec_ldrr``, ``sfec_ldctl`` and
``sfec_ldcore``, half of them in control logic. Later draws added four rows each, two
in control logic, for ``sfec_harq`` (M31 to M34), ``sfec_ldenc`` (M35 to M38), the
encode side of ``sfec_tbcrc`` (M39 to M42, drawn with ``--files``), ``sfec_pfront``
(M43 to M46), ``sfec_pscl`` (M47 to M50) and ``sfec_penc`` (M51 to M54). M57 to
M61 were drawn with ``--since`` over the lines that the write bypass added or changed,
four in ``sfec_ldctl`` (two in control logic) and the one line with an operator in
``sfec_ldcore``. M62 to M65 were drawn the same way over the lines that the dispatch's
hold added or changed (``draw.py ldctl 4 test-top-dispatch-hold-z96 --since 12b5c34^
--files sfec_ldctl_dispatch.sv``), four of the nine lines with an operator, two of
them in control logic. M62 and M63 have the same text, the reset and the clear of the
hold counter, and ``run.py`` takes each at the nearest line that holds it.
``dv/mutants/results.tsv`` records the verdict of each row from its last run.

M55 was placed by hand, unlike the rows drawn with ``shuf``, to show that the stall
check of ``test-top-throughput-stall`` can fail. It feeds the busy counters from the
engines' busy state instead of their working state in ``sfec_ldctl``, so they also
count the cycles in which a decoded block waits for room in the output buffer (see
Engine busy under write stalls). Without coverage and with the compiler cache
filled, ``make mutant-M55`` took 147 seconds on three cores, and the clean run of
``make test-top-throughput-stall`` 39.

M56 was placed by hand for the same reason, to show that the progress property of
``formal-host_fetch`` can fail. The round-robin pick of ``sfec_host_fetch`` starts
from ring 0 instead of the ring of the last turn, which is a fixed priority that
serves ring 0 only when no other ring is ready. The progress task fails on it in
cycle 9 and the four-ring BMC in cycle 11, both on ring 0's bound. With the progress
assertion and its covers removed, the four tasks of the job pass on the copy, so no
other property sees the fault. ``test-host`` also catches it, through
``a_fetch_progress`` of ``sfec_host_chk``. ``make mutant-M56`` took 26
processor-seconds.

Formal proofs
-------------

``make formal`` runs the SymbiYosys jobs in ``dv/formal`` through Yosys
``read_slang``. Each job wraps one design unit in a small environment that drives it
from free inputs, follows the data with a scoreboard and states the properties as
immediate assertions, the form the formal flow accepts. The same wrapper repeats each
property as a concurrent assertion with an implication, and ``make formal-sim`` builds
every wrapper with Verilator and runs it for 200,000 cycles of random stimulus with
resets in traffic, where the concurrent forms are checked. The properties of the host
and the HARQ plan stream are also concurrent assertions in ``sfec_host_chk`` and
``sfec_harq_chk``, so they are on in every test that builds those units.
``FORMAL_TARGETS`` in ``dv/formal/formal.mk`` names one target per job and
``formal-sim``. A counterexample, an undecided proof, a missing tool and a time-out of
15 minutes all fail the target.

Proofs by induction hold for traces of any length. Where a wrapper needs relations
between the design's state and its scoreboard for the induction to close, it states
them as further assertions (induction helpers), which are proved with the rest. A
bounded proof (BMC) covers only traces of its depth from reset.

.. list-table::
   :header-rows: 1

   * - Target
     - Design and size
     - Properties
     - Result
   * - ``formal-fifo``
     - ``sfec_fifo`` with 3 and 4 entries of 2 bits, ``sfec_skid``, ``sfec_ram_fifo``
       with a 2-entry RAM, with and without its write-behind register
     - No word is popped that was not pushed, the word popped under any number is the
       one pushed under it, no more words are held than the depth, and a held word is
       always offered (within two cycles for ``sfec_ram_fifo``).
     - proved (PDR)
   * - ``formal-host_cpl``
     - ``sfec_host_cpl`` with all four rings, a window of four completion writes,
       rings of 2 to 16 entries, pipelines that offer records in ring order, a memory
       that accepts AW and W at random and answers B in any order with OKAY or
       SLVERR, and ring clears of idle rings
     - Records of a ring are written in ring order and once each, to the record's own
       slot and tag, and never to a slot whose write is still open. CPL_PROD passes a
       record only after its write was acknowledged OKAY, and a failed write halts its
       ring. An accepted record is written within two cycles in which AWREADY and
       WREADY are both high.
     - proved (k-induction, depth 4). The cover task reaches a full window and a halt
       with a record waiting.
   * - ``formal-host_fetch``
     - ``sfec_host_fetch`` with all four rings, descriptor queues of 4 entries, a
       route FIFO of 4 bursts, rings of 2 to 16 entries at bases that cross a 4 KB
       line, weights of 0 to 3, enables, halts and register writes at random,
       software posting up to CPL_CONS plus the ring size and moving DESC_PROD (not
       past DESC_CONS) and CPL_CONS back by one at random, and a memory that answers
       bursts in order with SLVERR on chosen addresses. Again with ring 0 alone at 2
       entries (``SIZE_LOG2`` of 1) and queues and route FIFO of 2 entries, and for
       progress alone with rings 0 to 2 at the sizes of the first.
     - Every descriptor delivered to a pipeline is the next of its ring and carries its
       index and the data of its own slot, or zero with the fetch-error flag when its
       beat failed. DESC_CONS never passes DESC_PROD or the slot of an unconsumed
       completion. Every fetch burst lies within the slots of one ring. An eligible
       ring is served within a bound of cycles in which the fetch could issue.
     - bounded, 16 cycles from reset (BMC). Within the bound the covers reach a failed
       fetch delivered as the second descriptor of every ring and a two-beat burst
       ending at a 4 KB line. A ring's fifth descriptor is not reached. The 2-entry
       ring runs 20 cycles, and its third descriptor takes slot 0 again. The reach
       task keeps only an assertion that no such descriptor is delivered and expects
       it to fail (``expect fail``), which shows that one is delivered in cycle 19, so
       the BMC checks the first ring wrap at its earliest cycle. Copies that do not
       mask the slot address to the ring size or do not cut bursts at the ring end
       fail both BMCs in cycle 15 on the burst property. Without that property the
       first copy fails only the wrap BMC, in cycle 19, and the second needs 23
       cycles. A copy whose burst limit at the ring end is one short stalls on the
       ring's last slot, so the reach task fails on it, and the progress property
       fails in cycle 9 of the wrap BMC and cycle 12 of the four-ring BMC. The wrap of
       the 16-bit indices is outside every bound, because their width is a package
       constant and not a parameter of the unit (``test-host`` covers it). With all
       four rings at 2 entries, each step from cycle 16 on took twice as long as the
       one before. PDR ran 25 minutes, 30 minutes with queues of two entries, and 15
       minutes with queues and route FIFO of two entries and rings of two and four
       entries, without a result.

       A ring is eligible while it is enabled and not halted, has descriptors posted
       past DESC_CONS, obeys the completion-slot rule and has queue room. The cover counts the
       cycles in which it is eligible and the fetch could issue (no request waiting
       and room in the route FIFO) but serves another ring or none. The count
       restarts at each burst of the ring and each limit write (a write that can
       shrink the ring's window, interface specification, Arbitration), and stays
       at or below 2 + Σ(4q − 3) over the other rings, where q is a ring's weight (1
       for weight 0). Each other ring can take one turn first, each burst of which
       costs its issue cycle and up to three cycles of waiting, and the ring's own
       limits lag a change by two cycles. The four-ring BMC checks the bound for 16
       cycles, the wrap BMC for 20, and the progress task, which keeps only this
       assertion, for 26 cycles with three rings. The cover task shows every ring
       served at exactly its bound by cycle 14. Covers added to a copy of the wrapper
       show a ring served at its bound of 11 beside one ring of weight 3 in cycle 16,
       and of 16 beside rings of weights 2 and 3 in cycle 23, but not at 20 (both of
       weight 3) within 26 cycles. With four rings no count above 11 is reached
       within 16 cycles, so the larger weights of four rings are outside every bound
       here. The count leaves out memory latency and back-pressure, which the fetch
       does not control, and a ring whose own index is moved backwards every second
       cycle. Posts and completion updates are not limit writes in the wrapper, so
       every property is also checked with the fetch running on limits two cycles
       older than the indices. Copies of the wrapper that leave the backward DESC_PROD
       or CPL_CONS moves out of the limit writes fail both BMCs in cycle 5, on DESC_CONS
       passing DESC_PROD and on a fetch past the completion window.
       ``a_fetch_progress`` in ``sfec_host_chk`` checks the same bound in every test
       that builds the host.
       Before the turn's wait was capped, the four-ring BMC failed in cycle 13. So did
       a two-ring BMC of a copy that allows at most one register write every second
       cycle, as ``sfec_host_regs`` does. Ring 1 kept its turn with quota left while
       writes to its registers held its ``hold_q`` at 2 and 1, and ring 0 waited past
       its bound of 7. ``make formal-host_fetch`` took 110 processor-seconds in CI. Without
       the progress property, its task and the backward moves it took 38 here outside
       CI.
   * - ``formal-dma_read``
     - ``sfec_dma_read`` with two clients and four slots, and again with two slots
       and no floor for the second client, so that the first can hold both. The
       memory returns the bursts of different IDs in any order, interleaves their
       beats and answers SLVERR on chosen addresses.
     - Every beat a client receives is the next beat of its oldest request not yet
       returned, with the data of that address (zero with the error flag on an errored
       beat) and LAST on the burst's last beat. No burst is returned that was not
       requested. While a client holds beats taken from R and keeps its ready high, it
       receives one within five cycles.
     - bounded, 14 cycles from reset (BMC). The slot buffer registers its inputs on
       the falling edge, so this job models both clock edges, two solver steps a cycle
       (28 steps for the BMC, 24 for the covers). The wrapper's clock toggles on every
       step and its free inputs change only with a rising edge. The covers reach all
       four slots held in cycle 7 and each client's second burst in cycle 11, but a
       client's fifth burst, which reuses a slot-order entry, is not reached within 15
       cycles at four slots. At two slots a client's third burst reuses its first
       entry. The two-slot BMC runs the same 14 cycles, and its reach task shows that
       a beat of that burst is delivered within them, in cycle 14. The reach task
       keeps only an assertion that no such beat is delivered and expects it to fail
       (``expect fail``), because the solver of the covers needs about 14 minutes to
       reach that step. A copy whose order pointer stops at the last entry instead of
       wrapping fails the two-slot BMC in cycle 11. On a loaded machine ``make
       formal-dma_read`` took 610 processor-seconds, and the two two-slot tasks alone
       38. The attempts that follow ran on the earlier model of one step a cycle. PDR
       ran 20 minutes, 15 minutes with two slots and 10 minutes with one client and two
       slots, without a result. k-induction of depth 8 at two slots fails on the order property, because the wrapper ties no
       state of the design to its scoreboard. At two slots the covers reach a client's
       second burst in cycle 15, and each BMC step from cycle 13 on takes about three
       times as long as the one before.

   * - ``formal-harq``
     - ``sfec_harq`` at full size, fed by a planner and rate recovery with jobs of one
       to three blocks on two tags, strides of one or two beats at bases among the
       first four beats, combining, write-back, skipped blocks and LLR read errors at
       random, and early commands up to two blocks ahead of their beats. Read and write
       memories take up to two bursts each, return read data in request order and
       answer writes in AW order, with errors at random. Poison clears at random.
     - No read request, accepted or not, overlaps a HARQ write that awaits its B
       response or is taken on AW in the same cycle. No write is offered over a read
       whose last beat has not returned.
     - bounded, 12 cycles from reset (BMC). The covers reach a batch of two blocks at
       step 5, a read request, a block command held by an older overlapping entry and a
       read-ahead, each while a write awaits its response, at step 10, a poisoned region and a reused tag at step
       11, and a block failed with HARQ_DEP at step 14.
   * - ``formal-m33``
     - ``sfec_harq_merge`` and its copy with planted fault M33, under a plan stream
       that opens with a start of block after reset
     - Until the first start of block is taken, no pack beat is offered and the merge
       stays in its stream state at bit offset zero, and taking that beat clears the
       pack register. Before the proof, yosys checks in both copies that the pack
       register feeds only itself and ``pack_data``.
     - proved (k-induction, depth 2), both copies
   * - ``formal-m57``
     - ``sfec_ldctl_sched`` with its generator, beside its copy with planted fault M57,
       both started in one state and reset, under free block commands, verdicts and
       read-out room
     - Every register of the two copies but the valid bits of the write window is equal
       in every cycle, and the valid bits are equal from the fourth cycle after a reset.
     - proved (k-induction, depth 6)
   * - ``formal-m62``
     - ``sfec_ldctl_dispatch`` beside its copy with planted fault M62, both started
       in one state and reset, under free LLR beats, commands, engine busy flags,
       block takes and bank releases
     - Every register of the two copies but the hold counter and every port is equal
       in every cycle, and the hold counters are equal while a group is open.
     - proved (k-induction, depth 2)

The HARQ environment of ``formal-harq`` follows the interface rules of the planner
and rate recovery: the planner sets skip and abort together and keeps them set for
the rest of the job, spans lie within Ncb, and a tag is reused only after the HARQ_DONE
of its previous job. ``a_tag_closed_at_start``, ``a_skip_with_abort``,
``a_skip_to_job_end`` and ``a_spans_within_ncb`` in ``sfec_harq_chk`` assert these
rules in every test that builds the unit. The early commands lead their beats by
at most two blocks. Blocks carry only punctured columns, so the merge reads and writes
all of a block's stored beats at the block's end. The data of the llr and memory beats
is zero, because no address or count depends on it. Non-reset registers start at zero
in the proof.

Regions of one to six beats that start within four beats are equal, nested, partly
overlapping or apart, and a later job's blocks fall inside an earlier job's stride.
With two tags, a later job reuses the tag of an earlier one. Two blocks of lead let
the front decide a block while the previous one streams and its writes are
outstanding. The bound is set by the solver time, since the thirteenth step alone
took about four minutes on a loaded machine. Within 12 cycles a job runs from its
command to its first write, so the bound covers the hand-over from one job's writes to
the next job's reads and one batch, but not a full poison table, a batch closed on its
block count or buffer room, or a second write-back of a region that an earlier job
poisoned. The 8-entry table, the 16-block batch and the 1,024-beat buffer are
constants of ``sfec_harq_pkg`` and not parameters of the unit, so the job cannot
shrink them to reach these cases. On copies of the unit with the front's wait for an
older overlapping entry removed, or with the writer's batch hold removed, the job finds
a counterexample at step 8. A copy whose own reads skip the check for the job's open writes passes the
bound. ``make formal-sim`` runs the same
wrapper in Verilator for 200,000 cycles with resets in traffic, where the concurrent
forms of the properties are checked. ``a_read_request_apart`` and
``a_write_apart_from_open_reads`` in ``sfec_harq_chk`` repeat both properties in every
test that builds ``sfec_harq``.

The read and write beat buffers of the unit are ``sfec_ram_1r1w_grouped`` RAMs, whose
groups register their inputs on the falling edge. This job keeps one solver step a
cycle, so it reads a stand-in (``dv/formal/sfec_ram_1r1w_grouped_formal.sv``), a plain
``sfec_ram_1r1w`` with the same ports and cycle counts. The write-behind register and
bypass of the write buffer are in the proof. That the groups access their tiles as
the plain RAM would is asserted by ``sfec_ram_1r1w_group_chk`` in every test, and
``formal-sim`` runs the real RAMs.

The job was also run once on the real RAMs, with two solver steps a cycle as in
``formal-dma_read``. It proved the same properties to the same 12 cycles and reached
every cover at twice its step, in 270 to 283 processor-seconds instead of 85 to 95.
Mapped to gates and cut to the logic that an assertion, assumption or cover reads, that
model kept no falling-edge register, because no property reads the beat data. The
stand-in therefore leaves out nothing that this proof checks, and the job keeps it.

Two planted faults in ``sfec_harq`` survive ``test-harq`` and are shown to be
unobservable:

- M32 makes the batch-full test of ``sfec_harq_front`` compare with ``>=`` instead of
  ``>``. ``write_beats_q`` is nine bits wide, so twice its value is at most 1,022 and
  neither form ever reaches the 1,024-beat write buffer. eqy proves the module
  equivalent (``dv/mutants/eqy/M32.eqy``), and the planted-fault run uses that proof.
- M33 resets the pack register of ``sfec_harq_merge`` to ones. The register feeds only
  itself and ``pack_data``, and ``pack_data`` is taken only with ``pack_valid``. After
  reset, ``formal-m33`` proves that no beat is taken and no pack beat is offered
  before the first start of block, which clears the register in both copies. From
  that beat on, every register of the two copies is equal. The proof assumes that the
  plan stream opens with a start of block, which ``a_plan_framed`` in
  ``sfec_harq_chk`` asserts in every test that builds the unit. eqy cannot carry the
  assumption, and a miter of the two copies with equality of every register as
  induction helpers gave no result in 10 minutes with yices, bitwuzla, boolector or
  PDR after signal correspondence. ``dv/formal/planted_copy.py`` writes the faulty
  copy from the row of ``dv/mutants/mutants.tsv``.

Planted fault M57 in ``sfec_ldctl_sched`` also survives its test and is shown to be
unobservable. It resets the valid bits of the bypass window to ones, so for four cycles
after a reset the window names writes that were never made. No read is issued in those
cycles, because the generator's queue fills at least six cycles after a block is taken,
and no drain is checked, so the bits are never read before writes decided since the
reset have replaced them. eqy cannot show this, because its induction starts from
states that no reset precedes, where a drain check reads the bits. ``formal-m57``
builds a miter of the scheduler and its faulty copy in one elaboration, starts both in
the same state during a reset and compares the whole register state, written out in
the wrapper, in every cycle. A table read past its end is undefined in the proof, so
``setundef -zero`` gives both copies the same value there, as the same logic would. With
Bitwuzla the proof takes 2 min 26 s (155 processor-seconds) on a busy 8-core machine.
Yices took 8 min 51 s there, and on CI's two cores it ran past the 15-minute limit of
the formal targets. With the copy of M59 in place of M57, the same job fails at step 1
in 32 seconds.

Planted fault M62 in ``sfec_ldctl_dispatch`` survives ``test-top-dispatch-hold-z96``
(38 seconds) and is shown to be unobservable. It resets the hold counter to ones. The
counter is read only by the hold's close and its own increment, and both need an open
group. Reset clears the open flag, and only the last beat of a block sets it, which
clears the counter in the same cycle, so the reset value is never read. ``formal-m62``
builds a miter of the dispatch and its faulty copy as ``formal-m57`` does, and asserts
the ports and the whole register state equal, the counters only while a group is open.
Yosys lists 19 registers in the dispatch, and the wrapper names all of them. With
Bitwuzla the proof takes 8 seconds. An eqy job in the manner of M05, with the counters
unmatched and the module in one partition, does not close. Its induction step failed
at one to four steps, where the counters may differ while a group is open, and the
solver's 300-second limit ended the fifth, after 12 minutes in all and at 1.4 million
variables a step. With the copy of M63 in place of M62, the induction of
``formal-m62`` fails, and a bounded run of 6 steps of the same wrapper finds a
counterexample at step 2.

Coverage
--------

Coverage rides on the normal test runs. With ``COVERAGE=1`` on the make command line,
every simulation model builds with Verilator's line and branch coverage in its usual
build folder, and each test target writes the points of all its runs to
``$(BUILD)/coverage/<target>.dat``. The models built as file targets rebuild when
``COVERAGE`` changes. ``make coverage-check`` merges the data and fails when lines or
branches are below 90% of the design, when a cover point of the plan is missed, or when
a test that simulates RTL left no data file. ``make coverage`` runs every test with
``COVERAGE=1`` and then ``coverage-check``.

The builds at other sizes (``test-pscl-reduced``, ``test-pscl-smallest`` and
``test-top-reduced``) write their data like the others and are merged by source
line in the same way. Of their points, only three in ``sfec_pscl_load`` are missing
from the shipped top, and the build of ``test-pscl-reduced`` has those, so they add
hits to the figure and no points of their own.

``dv/coverage/summary.py`` counts a source point once however many instances carry it,
and a point is hit if any instance in any test runs it. A source line is hit when a
line point that spans it is hit. Branches are Verilator's branch points, the taken and
the untaken side of every ``if``, and each ``case`` item has a line point. The script prints both figures per
unit and in total and lists the points no test reached in
``$(BUILD)/coverage/missed.txt``.

Only whole groups are excluded, each with its reason in ``dv/coverage/exclusions.txt``:

- the bound checkers, which are verification code,
- the simulation models of the ASAP7 memory macros,
- testbench and cover-point code under ``dv``.

No line of design logic is excluded because no test reaches it. The constant
functions that choose a memory macro in ``sfec_ram_1p`` and ``sfec_ram_1r1w`` run during
elaboration only, so their line points are never hit in simulation. They stay in the
figure as missed lines. ``test-model``, ``test-model-encode`` and ``test-tables``
simulate no RTL and write no data.

Cover points
~~~~~~~~~~~~

The cover points are bound into the top-level build from ``dv/coverage``. Those of the
DMA read side and of the list decoder are also bound into the ``test-dma`` and
``test-pscl`` builds.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Condition
   * - ``c_fifo_full_push``
     - a push waits on a full ``sfec_fifo``
   * - ``c_dma_slots_exhausted``
     - every read slot of ``sfec_dma`` is held
   * - ``c_dma_read_error``
     - an R beat arrives with SLVERR or DECERR
   * - ``c_dma_reset_outstanding``
     - reset is asserted while reads are outstanding
   * - ``c_cpl_window_full``
     - a ring's window of completion writes awaiting B is full
   * - ``c_ring_halted``
     - a ring is halted after a failed completion write
   * - ``c_harq_older_overlap``
     - a combining block's region overlaps an older HARQ write
   * - ``c_pack_two``
     - the engine starts a group of two packed blocks
   * - ``c_pack_four``
     - the engine starts a group of four packed blocks
   * - ``c_bypass_distance1``, ``c_bypass_distance2``, ``c_bypass_distance3``,
       ``c_bypass_distance4``
     - the scheduler issues a bypassed read one, two, three and four cycles after the
       write decision of its column
   * - ``c_bypass_refused``
     - a read waits on a write in the bypass window that skipped a running segment
   * - ``c_close_full``
     - the dispatch closes a packed group with the last beat that fills it
   * - ``c_close_incompatible``
     - the dispatch closes a packed group that is not full because a block of other
       parameters starts
   * - ``c_close_hold``
     - the dispatch closes a packed group that is not full on an idle engine after the
       hold
   * - ``c_polar_repeat``, ``c_polar_puncture``, ``c_polar_shorten``
     - a polar code is built with repetition, puncturing or shortening
   * - ``c_polar_pc_weighted``, ``c_polar_pc_unweighted``
     - a code with PC bits is built with E − K + 3 above 192 (one PC bit on the
       minimum-weight row) and at or below it
   * - ``c_uci_two_segments``
     - a valid polar decode job is split into two segments
   * - ``c_pscl_rate0``, ``c_pscl_rate1``
     - the list decoder updates its paths at a rate-0 node or a rate-1 step
   * - ``c_pscl_sort_tie``
     - after a fork, the last survivor and the first dropped candidate have equal
       metrics, so the candidate number decides
   * - ``c_pscl_metric_saturated``
     - a surviving path is more than 1,023 above the best one after the subtraction
   * - ``c_enc_qm1``, ``c_enc_qm2``, ``c_enc_qm4``, ``c_enc_qm6``, ``c_enc_qm8``
     - the LDPC encoder takes a block at Qm of 1, 2, 4, 6 and 8
   * - ``c_enc_limited_ncb``
     - the LDPC encoder takes a block with Ncb below N
   * - ``c_enc_multi_block``
     - the LDPC encoder takes the first block of a TB with C > 1
   * - ``c_enc_crc16``
     - an LDPC encode TB is taken with CRC16
   * - ``c_penc_al1``, ``c_penc_al2``, ``c_penc_al4``, ``c_penc_al8``, ``c_penc_al16``
     - a DCI is encoded with E = 108·AL for AL of 1, 2, 4, 8 and 16
   * - ``c_penc_pbch``
     - a PBCH payload is encoded

``c_cpl_window_full`` is reached by ``test-top-cpl-window``, which also counts the open
completion writes on the bus itself, so it fails without a coverage build when its
stimulus falls short. ``c_dma_slots_exhausted`` is reached by ``test-dma``.
``test-top-dr1-all-slots`` aims at it from the top level, counts the outstanding read
bursts on the bus and fails below 32. ``c_pscl_metric_saturated`` is reached by the
``saturated_metric`` codeword of ``test-pscl``, which the testbench requires to hold a
model metric at 1,023 and checks bit for bit like every other codeword.

Test targets
------------

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``test-model``
     - the reference model against py3gpp and against itself
   * - ``test-model-encode``
     - the LDPC and polar encoder models against py3gpp
   * - ``test-tables``
     - every constant-table entry against py3gpp
   * - ``test-common``
     - the common blocks
   * - ``test-host``
     - ``sfec_host`` alone
   * - ``test-dma``
     - ``sfec_dma`` alone, with the HARQ overlap probe
   * - ``test-tbcrc``
     - ``sfec_tbcrc`` alone
   * - ``test-ldrr``
     - ``sfec_ldrr`` alone, with its throughput bound
   * - ``test-harq``
     - ``sfec_harq`` alone, with its throughput bound
   * - ``test-ldcore``
     - ``sfec_ldctl`` and both engines against the model's decoder, two runs with the
       hard-decision output stalled 97% of cycles so that read-outs wait for output
       buffer lanes still in use. The second (``drain.spec``, groups of four at Z = 32)
       fails unless a read-out passes over a segment whose lanes still drain and a
       bank loads while four committed blocks wait
   * - ``test-top-regs``
     - register reset values, field masks, read-only and write-only behaviour, SLVERR
       on unmapped addresses, ignored address bits, the cycle counter and its clear,
       writes ignored while a ring is enabled, interrupt condition and enable, CMD[0]
   * - ``test-top-rings-invalid``
     - 60 random descriptors on rings 1 to 3 with an out-of-range payload size
       complete in order with INVALID_PARAM and touch no memory, with and without
       interrupts
   * - ``test-top-dec-single``
     - single-block TBs on BG1 and BG2 at several Qm
   * - ``test-top-dec-multi``
     - TBs of two to four blocks with several layer counts and Qm
   * - ``test-top-dec-c152``
     - the largest TB (C = 152, Qm = 8) with 200-cycle read latency
   * - ``test-top-dec-qm``
     - every Qm with one to four layers, hostile memory
   * - ``test-top-dec-rv``
     - every RV on BG1 and BG2
   * - ``test-top-dec-lbrm``
     - limited-buffer rate matching on BG1 and BG2 at several RVs
   * - ``test-top-dec-bg2-short``
     - BG2 with 6, 8 and 9 systematic columns
   * - ``test-top-dec-z2``
     - Z = 2 blocks packed four to a bank
   * - ``test-top-dec-z384``
     - Z = 384 on BG1 and BG2, one block with early termination at low SNR
   * - ``test-top-dec-zsweep``
     - one block at every lifting size on BG1 and on BG2
   * - ``test-top-harq-b2b``
     - back-to-back retransmissions of two processes with combining and write-back,
       hostile memory
   * - ``test-top-invalid``
     - every descriptor check alone between valid jobs, each giving INVALID_PARAM
       with its buffers trapped
   * - ``test-top-err-desc-fetch``
     - DECERR and SLVERR on descriptor fetches of rings 0 and 2 give FETCH_ERROR with
       cookie 0
   * - ``test-top-err-llr-read``
     - SLVERR on an LLR burst of a two-block TB, the jobs around it unaffected
   * - ``test-top-err-harq-read``
     - SLVERR on a HARQ read of a combining job, then HARQ_DEP, a clearing first
       transmission and a normal combine
   * - ``test-top-err-harq-write``
     - DECERR on a late HARQ write-back burst of a three-block TB, then the same flow
   * - ``test-top-err-payload-write``
     - DECERR on a payload burst, the jobs around it unaffected
   * - ``test-top-err-cpl-write``
     - a failed completion write halts ring 0, sets its error bit and interrupt, CMD[1]
       alone does not restart it, and disable, busy and CMD[0] recover it
   * - ``test-top-poison-sticky``
     - nine poisoned regions set ``STATUS[4]``, combining jobs fail until
       ``HARQ_CTRL[0]``
   * - ``test-top-reset-alone``
     - a reset between jobs, register values after it, then a normal run
   * - ``test-top-reset-mid``
     - two resets in traffic among packed decodes, a multi-block TB and write-back,
       the jobs posted again after each
   * - ``test-top-reset-first-access``
     - a register read or write presented in the first cycle after reset is served
   * - ``test-top-reset-one-cycle``
     - twelve resets of exactly one cycle, on the case of ``dr1-all-rings`` with
       every job posted again as soon as it completes, so that decodes with HARQ
       combining, LDPC encodes, polar decodes and polar encodes are all in flight.
       Each reset lands in a cycle with memory reads and writes outstanding, in turn
       with an R beat offered, a W beat held by the design or a B response offered,
       and in six rounds with a register read or write response held over it. The log
       names what was on the bus and which jobs were in flight. After each reset irq
       is low, a read or write presented in the reset cycle or in the first cycle after
       it is served, the registers read their reset values and the lost jobs are
       posted again. Every job must complete at least once, exact against the model.
       A port that takes or starts a transfer in a reset cycle fails the test through
       the checks of ``AxiLite`` and ``AxiMonitor``.
   * - ``test-top-mix-1``, ``test-top-mix-2``, ``test-top-mix-3``
     - 40 random decode jobs each, mixed with rings 1 to 3, hostile memory, random
       doorbell batches, ``mix-2`` without interrupts
   * - ``test-top-throughput``
     - 200 BG1 blocks at Z = 384, five rows, Qm = 4, eight iterations, first
       transmissions with write-back, 200-cycle read latency. It fails below 4.0 Gb/s,
       below 85% busy on either engine, or when a decode span differs from the cycle
       model's count (Decode spans).
   * - ``test-top-cycles-46``
     - 32 BG1 blocks at Z = 384 with E = 66Z, so that all 46 rows run, Qm = 4, eight
       iterations, early termination off. Every decode span must equal the cycle
       model's count (Decode spans).
   * - ``test-top-throughput-stall``
     - the same 200 blocks with WREADY and BVALID random at 0.5, write latency 10 to
       200, and three windows of 12,000 cycles with WREADY low. It fails when the busy
       counters rise in a window by more than the blocks inside can take (see Engine
       busy under write stalls) or exceed the cycles from the first LLR read to the last
       payload write. The throughput targets do not apply.
   * - ``test-top-throughput-retx``
     - the same 200 blocks as RV2 retransmissions, combining with and writing back
       over RV0 values stored by an untimed first pass. A limited buffer of Ncb =
       9,600 keeps RV2 inside the five-row span. It fails on the same bounds.
   * - ``test-top-dr1-retx-latency``
     - six-block retransmissions with combining and write-back at 200-cycle latency,
       with rings 1 to 3 busy
   * - ``test-top-dr2-rv3-wrap``
     - RV3 with E above a limited Ncb
   * - ``test-top-dr2-e-above-3ncb``
     - E above three Ncb at small Z, and C = 1 with E = 78,624
   * - ``test-top-dr3-packed-rows``
     - packed single-block TBs with different row counts, with early termination
   * - ``test-top-dr4-packed-error``
     - SLVERR on the LLR read of one of four TBs packed in one bank
   * - ``test-top-dr5-poison-harq-write``
     - SLVERR on a HARQ write burst of the first of two back-to-back retransmissions
   * - ``test-top-dr5-poison-llr-read``
     - SLVERR on an LLR burst of the first of two back-to-back retransmissions
   * - ``test-top-dr6-unequal-e``
     - blocks with E of 9,600 and 9,604 through RV0, RV2, RV3 and RV1
   * - ``test-top-dr9-early-term``
     - early termination at several SNRs with up to 20 iterations, reporting the
       cycles of each job
   * - ``test-top-rev2-span``
     - queued retransmissions whose stored span software computed, against the span
       the design reports
   * - ``test-top-rev2-own-read``
     - a retransmission reading its region while its own earlier write-backs await B
       responses 300 to 700 cycles late
   * - ``test-top-rev2-late-payload-error``
     - a payload error after all HARQ writes of the job are acknowledged poisons
       nothing
   * - ``test-top-rev2-rep-order``
     - saturating repetitions where the order of addition decides the sums
   * - ``test-top-harq-ring-order``
     - five rounds in which a Z = 384 write-back has its B responses held while a
       Z = 16 TB inside its region fails its LLR read and writes nothing. The failed
       TB's retransmission must be HARQ_DEP, a clean first transmission clears the
       region and a later retransmission combines. The holds end 0 to 3,000 cycles
       after the error, and the rounds make the interlock tags wrap.
   * - ``test-top-harq-trim``
     - a four-block TB poisoned by a HARQ write error, then a clean two-block TB on
       the same process whose retransmission combines, while a retransmission on the
       upper half of the old region stays HARQ_DEP
   * - ``test-top-harq-trim-edges``
     - clean TBs over the start, over the end and strictly inside a poisoned entry.
       Their retransmissions combine, and probes on what is left stay HARQ_DEP.
   * - ``test-top-harq-split-sticky``
     - a clean TB strictly inside one of eight entries finds no free entry, so
       ``STATUS[4]`` is set and every combining job is HARQ_DEP until
       ``HARQ_CTRL[0]``, after which combining is normal
   * - ``test-top-harq-table-random``
     - 48 poisonings, clean first transmissions and combining jobs at random
       overlapping offsets, with ``STATUS[4]`` checked against the model
   * - ``test-top-harq-tag-wrap``
     - 40 rounds in which a clean write-back is released within a few cycles of the
       decision on a larger write-back over its region, swept one cycle a round. Fourteen
       fillers make the tags wrap, and a third write-back with the first one's tag
       overlaps the second while its B responses are held. Every job must complete.
   * - ``test-top-harq-sticky-order``
     - eight poisoned entries, then a clean TB whose split sets ``STATUS[4]`` and,
       right behind it, a retransmission on another process, which may combine or be
       HARQ_DEP and fails the test if its doorbell was not early enough. After a
       ``sync`` a retransmission on a third, unpoisoned process must be HARQ_DEP, and
       after ``HARQ_CTRL[0]`` the same process must combine
   * - ``test-top-harq-clear-flight``
     - ``HARQ_CTRL[0]`` written with jobs in flight, in five rounds: before the
       combining jobs are fetched while a failing write-back on their process holds its
       B response, while blocks decode, while HARQ write responses are held, accepted in
       the first cycle after the latest one in which a poisoning may take effect, and
       answered in the first cycle in which a poisoning may take effect. The last two
       rounds present the write as far ahead as the clear before them took to be
       accepted or answered, with BREADY high, and fail when it misses the cycle aimed
       at. A poisoning taken after the clear or in its cycle stays, so the combining
       jobs behind it are HARQ_DEP, and one taken before it is removed. A job fetched
       before the clear whose check waits behind a held clean write-back must combine,
       although a trimmed entry still covered its region at the fetch. Jobs on
       processes that were never poisoned combine, and a job not ordered against the
       clear may combine or fail. The test fails when a step it aims at one side of the
       clear falls on the other.
   * - ``test-top-harq-payload-error-held``
     - a single-block retransmission and a single-block first transmission whose payload
       write gets SLVERR or DECERR while every HARQ write of the job awaits its B
       response, held until the error has been answered. Neither job may poison its
       region. The retransmission behind the first must combine, the second must clear
       the poisoned entry that its region covers so that the retransmission behind it
       combines, and retransmissions on a third process combine throughout. Each held job
       must issue its completion record after its last HARQ write response.
   * - ``test-top-harq-payload-error-multi``
     - the rounds of ``test-top-harq-payload-error-held`` with a two-block
       retransmission and a three-block first transmission. The error falls on the
       payload burst that holds block 0's first bits, and it is answered after every
       block of the job has issued its whole write-back while a HARQ write of the job
       awaits its B response. No block skips its write-back, so neither job may poison
       its region, and the jobs behind them are checked as in the single-block test.
       The test fails when a block has issued only part of its write-back at the error.
   * - ``test-top-throughput-retx1``
     - 200 single-block retransmissions at Z = 384, each on its own process,
       combining with write-back over values stored by an untimed first pass, at the
       conditions of ``test-top-throughput``. It fails below 85% busy on either engine,
       or when a busy count exceeds the cycles from the first LLR read of the timed jobs
       to their last payload write.
   * - ``test-top-throughput-z96``
     - the same with 200 single-block retransmissions at Z = 96, packed four to a bank.
       It also fails below release 1.0's 5.64 Gb/s, and reports blocks a group from the
       group probe.
   * - ``test-top-throughput-z192``
     - the same with 200 single-block retransmissions at Z = 192, packed two to a bank,
       with blocks a group reported
   * - ``test-top-dispatch-hold-z96``, ``test-top-dispatch-hold-z192``
     - single-block jobs at Z = 96 and Z = 192 rung at chosen times, so that groups fill
       in short gaps, close by the hold with fewer blocks after a long gap, and close on a
       block of other parameters. Every close must match the case in segments, reason,
       Z and iteration limit, a close by the hold must come 17 cycles after the last LLR
       beat, and the last block must complete within 16 cycles of an identical block
       closed without the hold. The test fails when the case lacks any of the three
       kinds of close.
   * - ``test-top-throughput-combine``
     - 25 combine-only TBs of eight blocks at Z = 384 after an untimed first pass
   * - ``test-top-enc-basic``
     - LDPC encode jobs on both graphs with one and several blocks, some with random
       reserved fields
   * - ``test-top-enc-zsweep-bg1``, ``test-top-enc-zsweep-bg2``
     - every lifting size each graph can reach, RV stepping through 0 to 3
   * - ``test-top-enc-qm``
     - every Qm with one to four layers, hostile memory
   * - ``test-top-enc-rv``
     - every RV on both graphs and RV3 selections that wrap past Ncb
   * - ``test-top-enc-lbrm``
     - limited Ncb with every RV on both graphs and the smallest legal Nref
   * - ``test-top-enc-multi``
     - TBs of 3 to 12 blocks with unequal E_r
   * - ``test-top-enc-c152``
     - the largest TB (C = 152) at a rate near 0.9
   * - ``test-top-enc-bg2-short``
     - BG2 with 6, 8 and 9 systematic columns
   * - ``test-top-enc-crc16``
     - CRC16 up to A = 3,824 and CRC24A above it
   * - ``test-top-enc-bounds``
     - seven one-block and four multi-block TBs of both graphs under hostile memory,
       most sending every column of every block, E_r off byte boundaries, SLVERR on
       the first coded-bit burst of one job and on the last of another, with a limit
       of 20,000 cycles without a completion
   * - ``test-top-enc-cpl-hold``
     - 24 one-block TBs on ring 1 with the B responses of the ring's completion
       records held until the encoder has written nothing for 3,000 cycles. It fails
       unless 16 completion writes of the ring are open at once and a coded-bit
       response arrives while they are.
   * - ``test-top-enc-short``
     - one-block and two-block TBs of both graphs with a watchdog of 8,000 cycles
   * - ``test-top-enc-invalid``
     - 14 failing descriptors between valid jobs, touching nothing but their slots
   * - ``test-top-enc-err-read``, ``test-top-enc-err-write``
     - SLVERR on a payload read, SLVERR and DECERR on coded-bit writes, with clean
       jobs after them
   * - ``test-top-enc-reset-mid``
     - two resets while coded bits are being written, a register read in the first
       cycle after each, and the jobs posted afterwards exact
   * - ``test-top-enc-mix``
     - decode jobs behind encode TBs of 36 and 24 blocks under 200-cycle read
       latency, reporting the longest decode latency
   * - ``test-top-enc-loop``
     - loop-back of three TBs from ring 1 through NumPy noise to ring 0
   * - ``test-top-enc-cycles``
     - prints encoder cycles per block (BG1, Z = 384, rates near 1/3 and 0.9) and per
       DCI (AL 1 and AL 16), for one job and for back-to-back jobs, fast memory
   * - ``test-top-penc-a``
     - every DCI size from 1 to 140 with random E and RNTI, random bits past A
   * - ``test-top-penc-al``
     - every aggregation level with E = 108·AL at eight payload sizes
   * - ``test-top-penc-pbch``
     - PBCH with E = 864 and other E, the RNTI field ignored
   * - ``test-top-penc-rnti``
     - one DCI under six RNTIs
   * - ``test-top-penc-e``
     - E from K up to 1,728 around N, with puncturing, shortening and repetition
   * - ``test-top-penc-invalid``
     - 11 failing descriptors between valid jobs
   * - ``test-top-penc-err-write``
     - SLVERR and DECERR on coded-bit writes
   * - ``test-top-penc-reset-mid``
     - resets among polar and LDPC encode jobs
   * - ``test-top-penc-mix``
     - polar encode jobs among LDPC decode and encode jobs, 200-cycle read latency
   * - ``test-top-cpl-window``
     - 80 invalid descriptors on ring 3 with B responses held 2,500 to 3,000 cycles. It
       fails unless the ring has 16 completion writes open on the bus. One ring only,
       because rings sharing the 32 write entries of the DMA stay below 16 each.
   * - ``test-top-dr1-all-slots``
     - combining retransmissions with few LLRs against a full stored span, long LDPC
       encode TBs and polar decodes with E = 32,000 at once, with invalid polar encode
       jobs on a ring of four entries and 1,500-cycle read latency. It fails unless 32
       read bursts are outstanding at once.
   * - ``test-top-doorbell-storm``
     - short jobs on all four rings with weights 3, 0, 7 and 15, and twelve invalid
       descriptors behind them on each of rings 1 to 3 that is not stormed. Ring 3 and
       then ring 1 take streamed register writes until every job has completed, a raise
       of DESC_PROD by one descriptor now and then and otherwise DESC_PROD and CPL_CONS
       written with their own values. It fails when a ring that is eligible with no job
       in flight waits while the other rings fetch more than two turns each, or when no
       fetch comes for 2,000 cycles while a ring is eligible. ``+storm=0`` writes the
       raises alone. When every register write held its ring off for two cycles, ring
       3 was never fetched during its storm, and that led to the limit writes.
   * - ``test-top-aw-waits-w``
     - every AW waits for W, with ``AWREADY`` at 0.4, over three rounds of one job on
       each ring (LDPC decode with HARQ write-back, LDPC encode, polar decode and polar
       encode), one round for each way of waiting. The first round starts with a DCI
       job alone (A = 20, E = 200, RNTI 0x1234), the last with a two-segment polar
       decode whose second LLR burst gets SLVERR and whose record must still be
       written. A round fails unless all six write IDs were written, every AW waited,
       and ``WVALID`` was high ahead of its AW in some cycle. In the round that waits
       for a taken beat, every burst must have a W beat taken ahead of its AW. A job
       with no completion for 20,000 cycles fails the test.
   * - ``test-pscl``
     - ``sfec_pscl`` alone, with the cycle target of the N = 1,024 codeword
   * - ``test-pscl-reduced``
     - ``sfec_pscl`` at 16 processing elements per path and N up to 256
   * - ``test-pscl-smallest``
     - ``sfec_pscl`` at 8 processing elements per path and N up to 128
   * - ``test-top-reduced``
     - the test ``gate`` on the top built with 32 lanes, 16 processing elements per
       path and N up to 256, where the Z = 72 decode and the N = 512 polar decode
       complete with INVALID_PARAM (Gate-level tests)
   * - ``test-top-pdec-modes``
     - repetition, puncturing and shortening at every N from 32 to 1,024, with and
       without PC bits, and two low-SNR jobs
   * - ``test-top-pdec-sizes``
     - A = 12, 19, 20, 300, 359, 360, 361, 1,012, 1,013 and 1,706, one and two segments,
       odd A and odd E, E up to 8,000, hostile memory
   * - ``test-top-pdec-pc``
     - the PC-bit exception on both sides of E = 195 + A for A = 12, 15 and 19
   * - ``test-top-pdec-crc-fail``
     - codewords whose CRC fails on every path, with one and two segments
   * - ``test-top-pdec-invalid``
     - A of 0, 11, 1,707 and 2,047, E_r one below K_r + n_PC at both CRC lengths and
       with two segments, E = 0, each beside its legal boundary
   * - ``test-top-pdec-err-llr-read``
     - SLVERR on the second LLR burst of a two-segment job, the jobs around it unaffected
   * - ``test-top-pdec-err-payload-write``
     - DECERR on the result write of a 1,706-bit payload
   * - ``test-top-pdec-reset-mid``
     - two resets while ring 2 decodes, each followed by a register read in its first
       cycle, with LDPC decodes in flight, the lost jobs posted again
   * - ``test-top-pdec-mix``
     - polar decodes in random order among ring 0 decodes, hostile memory

Targets outside ``make test``: ``lint``, ``elab``, ``mutants``, ``mutants-<unit>``,
``mutant-<id>``, ``formal``, ``coverage``, ``bler``, ``bler-precise``,
``bler-polar``, ``model-lib``, ``synth``, ``pnr``, ``pnr-report``, ``gate-test``,
``gate-reset`` and ``gate-rtl``.
``make throughput`` is a short name for ``test-top-throughput``.

Gate-level tests
----------------

Two targets run the synthesized ``sfec_top`` outside CI, and a third runs the same
test on the RTL at the netlist's sizes. ``GATE_NETLIST`` names the netlist, by
default the one that ``make synth`` writes under ``build/synth``. ``SFEC_LANES``,
``SFEC_PSCL_LANES`` and ``SFEC_PSCL_LOG2N`` must be the sizes it was synthesized
with. The macros are the models in ``rtl/common/macros``.

- ``make gate-test`` builds the top-level harness on the netlist with Verilator and
  runs the test ``gate``. Records, payloads and coded bits are compared with the
  model as in every top-level test. The netlist carries no checkers, so the harness
  and its bus monitor do all the checking.
- ``make gate-reset`` runs ``dv/gate/sfec_gate_reset_tb.sv`` in Icarus, where every
  flop and RAM word starts at X. Reset is held for 16 cycles, then the inputs idle
  for 64 cycles, then the ID register is read. Every cycle, every AXI valid and ready
  of both ports and the four interrupts must be known. In reset the memory port's
  valids and the AXI4-Lite readies and valids must be low, and after it BREADY and
  RREADY must be high and ``irq`` zero, as the interface specification requires.
- ``make gate-rtl`` builds the RTL top with its checkers at the given sizes and runs
  the test ``gate``, so that a reduced top is shown to work before its netlist
  exists. CI runs the same test on the shipped top (``test-top-gate``) and on the
  RTL at the sizes of the synthesized reduced top (``test-top-reduced``, 32 lanes,
  16 processing elements per path and N up to 256). Both targets build in
  ``build/toptb_<Lanes>_<PsclLanes>_<PsclMaxLog2N>`` with the Verilator flags of CI,
  and with coverage under ``COVERAGE=1``.

The test ``gate`` posts seven jobs together. One on each ring fits every build: an
LDPC decode of a single BG2 block with Z = 32 and three iterations, an LDPC encode of
a BG2 block with Z = 72, a UCI decode with A = 19 and E = 240 (N = 256, with PC bits)
and a DCI encode with A = 40. The encoders do not depend on the build's sizes. The
other three jobs are decoded otherwise by the reduced top that is synthesized for
these runs (``Lanes`` 32, ``PsclLanes`` 16, ``PsclMaxLog2N`` 8), by the rules of Build
sizes in the interface specification:

- an LDPC decode of TBS 504 on BG2 (Z = 72), INVALID_PARAM at 32 lanes;
- a UCI decode with A = 40 and E = 400 (N = 512), INVALID_PARAM at N up to 256;
- a UCI decode with A = 203 and E = 220 (N = 256, no PC bits), whose
  all-information nodes of 32 and 64 positions the reduced list decoder splits. The
  model gives OK with 16 lanes per path and CRC_FAIL with 64.

The harness gives the model the build's sizes from ``+lanes``, ``+pscl_lanes`` and
``+pscl_max_log2n``, which ``gate-rtl`` and ``gate-test`` pass from ``SFEC_LANES``,
``SFEC_PSCL_LANES`` and ``SFEC_PSCL_LOG2N``, and ``test-top-reduced`` from its own
build sizes. Without them it takes the shipped sizes, as in ``test-top-gate``. Every record, payload and coded bit is compared with the
model as in the other tests, and a job that the model turns away may touch no buffer.
On a build below the shipped sizes the test fails unless each reduced size changes the
model's result for some job of the case, so a harness told the shipped sizes on the
reduced top fails. The case does not tell 32 lanes from 64 or 16 processing elements
per path from 8, because the Z = 72 decode is turned away at both and the job with
large all-information nodes decodes alike at both. Its polar decodes have N = 256 and
N = 512, so on a build with codes up to 128 no polar decode is left to show the smaller
rate-1 nodes, and the test fails there before it posts a job.

Icarus reads the ASAP7 Verilog cell models of the flow (RVT), whose UDPs carry X.
Verilator is two-state, so ``gate-test`` reads each cell instead as the function
that the flow's Liberty files give it, written out by Yosys (``read_liberty``). On
the netlist of ``sfec_host`` (22,203 cells) the Verilog models gave 3.5 times the
C++ (29.7 against 8.4 MB), 3.3 times the compile time at ``-O0`` and a third more
Verilator memory. The two sets were compared once in Icarus for all 192 cells that
the Liberty files give a function, exhaustively for the combinational cells and over
64 random clock cycles for the sequential ones, and they agree.

Even with these cells, Verilator needed about 18 kB of memory per cell on that
netlist in one piece, so ``gate-test`` verilates every kept module of
``GATE_BLOCK_CELLS`` cells or more (5,000 by default) on its own
(``--hierarchical``), one at a time. Escaped names are made plain first, because
Verilator's wrappers for such blocks print port names unescaped, and every module
gets a file of its own, which each block reads through ``-y``. The first pass reads
the whole netlist to plan the blocks. Verilator hands each block the file list of
the top, so a block would parse the whole netlist again, and the first pass is
therefore run with its block launches made no-ops (``VM_HIER_VERILATOR`` set to
``true`` through ``MAKEFLAGS``). The top's file is then removed from the blocks'
argument files, and the plan's makefile verilates the blocks one at a time and
compiles them. ``GATE_JOBS`` sets the compile jobs and ``GATE_OPT`` (``-O0``) the
C++ optimization, because the test runs about 2,000 cycles. Icarus needs about 11 kB
of memory per cell.

Both runs read the reduced top of this tree, synthesized with ``make synth
SFEC_LANES=32 SFEC_PSCL_LANES=16 SFEC_PSCL_LOG2N=8`` to 1,181,301 cells and 318 macros
(design notes, Top-level synthesis). The netlist's longest module names, those of the
RAM groups of the rate-recovery store, have 153 characters. Verilator hashes such a
name and then looks for a file of the hashed name, so ``gate-test`` cuts every name of
96 characters or more to 60 and a hash of its own before it splits the netlist.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``make test-top-reduced``, and ``make gate-rtl SFEC_LANES=32
       SFEC_PSCL_LANES=16 SFEC_PSCL_LOG2N=8`` on the same build
     - passes, the seven jobs complete in 2,191 cycles. The Z = 72 decode and the
       N = 512 polar decode complete with INVALID_PARAM as the model gives, and the job
       with large all-information nodes matches the model at 16 lanes (OK, metric 1).
       Told the shipped sizes, the harness fails on the N = 512 job's completion
   * - ``make test-top-gate`` (384 lanes, N up to 1,024)
     - passes, the seven jobs complete in 2,534 cycles
   * - ``make gate-reset SFEC_LANES=32 SFEC_PSCL_LANES=16 SFEC_PSCL_LOG2N=8`` on the
       reduced netlist
     - passes, every control output known in the 16 reset cycles and after them, the
       ID register read back after 86 cycles, 4 minutes 51 seconds at a peak of 12.2 GB
   * - ``make gate-test SFEC_LANES=32 SFEC_PSCL_LANES=16 SFEC_PSCL_LOG2N=8`` on the
       reduced netlist
     - passes, the seven jobs complete in 2,191 cycles as on the RTL, with the same
       statuses, and every record, payload and coded bit equals the model's. 40 minutes
       37 seconds in all at a peak of 11.7 GB with ``GATE_JOBS=4``, beside two layouts

The full-size top has no gate-level run. At 11 kB a cell its 2,926,258 cells would
need about 32 GB in Icarus, more than the 24 GiB of the machines here.

What is not verified
--------------------

- Of the polar constant tables, only the entries are checked.
- The descriptor fetch, the DMA read ordering and the HARQ interlock are proved only
  to a bounded depth (see Formal proofs). They are checked in simulation by
  ``sfec_host_chk``, ``sfec_harq_chk``, ``sfec_dma_chk``, ``sfec_top_chk`` and the
  harness.
- BLER curves run on the model outside CI.
- The gate-level targets, ``make synth``, ``make pnr`` and ``make pnr-report`` run outside CI.
- ``test-ldcore`` reports the engine's cycles per block without a bound. The
  throughput target is enforced at the top level only.
- ``test-harq`` compares with its own SystemVerilog reference, not with the model.
  At the top level, HARQ data are compared with the model.
- ``test-top-harq-clear-flight`` rests on the bounds given under Top-level harness.
  The specification places a combining check only among the steps of its job, so the
  harness bounds it by what it sees at the ports. It also lets the clear take effect in
  any cycle from the acceptance of its register write to the response, which the
  design gives 2 cycles after the acceptance. The fourth round is therefore sure to
  see a poison decision only from 3 cycles past the specification's bound. With the
  bound cut in a copy of the harness the test fails at 3 cycles and passes at 1 and 2,
  so the design's clear acts in the response cycle and a decision 1 or 2 cycles late
  goes unseen. The fifth round sees a poisoning that takes effect 1 cycle sooner than
  4 cycles after its last B response, and a clear that acts 1 cycle after its
  response.
- HARQ reads cannot be given to one job where the stored spans of jobs in flight
  overlap, so a read by a HARQ_DEP job is found by the per-beat count and named only
  where no other job in flight shares the beat (see Top-level harness).
- A payload write error that arrives while HARQ writes of the same job await their B
  responses is tested only after every block of the job has issued its whole
  write-back, on one block (``test-top-harq-payload-error-held``) and on two and
  three blocks (``test-top-harq-payload-error-multi``). An error that arrives while a
  block is still issuing its write-back has no test. In both tests the held job's
  payload response is ready only after its whole write-back is on the bus, so the
  hold that waits for this never delays it. A copy of the harness without that hold
  gives the same cycles.
- py3gpp 0.6.0's ``nrLDPCEncode`` fails for BG2 with Z of 64 or less, so the vector
  scripts call py3gpp's own row-by-row encoder with the right lifting set there. For
  long blocks they use a table-driven CRC, checked against ``nrCRCEncode`` on a
  prefix, because ``nrCRCEncode`` takes quadratic time in the length.
- With a limited Ncb the vectors rest on the script's own k0 and Ncb, since py3gpp's
  public rate matcher has no limited buffer. The model's planner is checked against
  the same formulas, not against an outside implementation.
- py3gpp has no triangular channel interleaver, no puncturing or shortening and no PC
  bits, so those steps of the polar decode vectors rest on the transcription in
  ``dv/tests/polar_image.py``, which is checked against the model and not against an
  outside implementation.
- The floating-point list decoder of the UCI BLER comparison is the project's own NumPy code.
- For polar encoding with E below N, py3gpp has no pre-frozen set and no puncturing or
  shortening, so the expected bits rest on the information set and bit selection that
  ``dv/tests/encode_image.py`` builds on py3gpp's reliability order and sub-block
  interleaver. N comes from the script's transcription of TS 38.212 section 5.3.1 in
  every case. py3gpp has no DCI encoder, so the CRC over 24 ones and the payload with
  the RNTI mask is ``nrCRCEncode`` with its mask argument. Sionna's 5G polar encoder
  was not installed or compared.
- BG2 cannot reach Z of 2 to 6, 9 and 13 with a legal descriptor (A of at least 24 and
  a multiple of 8), so the BG2 encode sweep covers 44 lifting sizes.
- The polar decode ring takes no part in the mixed encode tests.
- ``test-top-enc-cycles`` measures with the fast memory profile, and its figures
  include the descriptor fetch, the payload read and the completion write. No target
  is set for them.
- Codes with PC bits (A ≤ 19) have N of at most 256, so PC bits are tested, and enter
  the UCI BLER figures, at N = 32 to 256 only.
- The design review's polar case R2-1, in which all eight path metrics saturate, is
  checked against the model only (``test-pscl``).
- The memory model's AWs wait at most for one W beat of their own burst. A slave that
  holds ``AWREADY`` until it has taken a whole burst is not modelled, because the AXI
  rules let a slave wait for ``WVALID`` and say nothing of ``WLAST``.

Planted-fault results
---------------------

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs. CI runs every row
against the test named in it (``make mutant-<id>``), and a row whose waiver in
``dv/mutants/waivers.tsv`` has the basis ``eqy`` or ``sby`` runs its proof instead of
its test. ``dv/mutants/results.tsv`` holds the verdicts summarized below.

.. list-table::
   :header-rows: 1

   * - Rows
     - Unit
     - Test
     - Result
   * - M01 to M30
     - common, host, dma, tbcrc, ldrr, ldctl, ldcore
     - each unit's own
     - 26 caught, M05 and M06 proved equivalent by eqy, M18 and M30 waived as
       equivalent with the reasons in ``dv/mutants/waivers.tsv``
   * - M31 to M34
     - ``sfec_harq``
     - ``test-harq``
     - M31 and M34 caught, M32 proved equivalent by eqy, M33 proved unobservable by
       SymbiYosys (``make formal-m33``)
   * - M35 to M42
     - ``sfec_ldenc``, encode side of ``sfec_tbcrc``
     - M35 ``test-top-enc-bounds``, M36 ``test-top-enc-cpl-hold``, the others
       ``test-top-enc-short``
     - M35 to M37 and M39 to M42 caught, M38 proved equivalent by eqy
   * - M43 to M46
     - ``sfec_pfront``
     - ``test-top-pdec-mix``
     - all four caught, M44 by an assertion of ``sfec_pfront_chk``
   * - M47 to M50
     - ``sfec_pscl``
     - ``test-pscl``
     - all four caught
   * - M51 to M54
     - ``sfec_penc``
     - ``test-top-penc-mix``
     - all four caught
   * - M55, placed by hand
     - ``sfec_ldctl``
     - ``test-top-throughput-stall``
     - caught
   * - M56, placed by hand
     - ``sfec_host``
     - ``formal-host_fetch``
     - caught by the progress assertion
   * - M57 to M61, drawn over the lines of the write bypass
     - ``sfec_ldctl``, ``sfec_ldcore``
     - ``test-ldcore``
     - M58 to M61 caught, M57 proved unobservable by SymbiYosys (``make formal-m57``)
   * - M62 to M65, drawn over the lines of the dispatch's hold
     - ``sfec_ldctl``
     - ``test-top-dispatch-hold-z96``
     - M63 to M65 caught, M62 proved unobservable by SymbiYosys (``make formal-m62``)

The line of M23 was rewritten by a later change to the read-out of ``sfec_ldctl``.
Its row carries the same operator on the rewritten line rather than a newly drawn one.

The M33 proof checks by machine that the pack register feeds only itself and the pack
data and is cleared before any pack beat. That ``sfec_harq`` takes the pack data only
with its valid is argued, not proved.

HARQ ordering results
---------------------

Three top-level tests check outcomes that the interface specification leaves to the
order of events.

.. list-table::
   :header-rows: 1

   * - Test
     - Required
     - Result
   * - ``test-top-harq-clear-flight``, ``HARQ_CTRL[0]`` written before fetch, during
       decode and during write-back of combining and write-back jobs, B responses held,
       accepted right after the latest cycle of a poisoning decision, and answered in
       its first cycle
     - the interface specification's results
     - every job's status and data as specified
   * - ``test-top-harq-tag-wrap``, HARQ write-back decided in the cycle after an older
       overlapping entry is released, 40 offsets, job tags wrapping
     - no hang, the model's results
     - passes (design review H-4)
   * - ``test-top-harq-sticky-order``, a retransmission on another process rung
       before the job that sets the sticky flag completed, then after a ``sync``, then
       after ``HARQ_CTRL[0]``
     - either result, then HARQ_DEP, then combining
     - combined (checked against the model without the flag), HARQ_DEP, combined

Reference implementations
-------------------------

Expected values come from these references, all at test time:

- py3gpp 0.6.0 gives the constant tables, every CRC, LDPC segmentation, encoding and
  rate matching, polar encoding with the input interleaver, polar rate matching and
  recovery with repetition, and the LDPC floating-point decoder of the BLER curves.
- py3gpp has no DCI encoder, no mother-code-size rule, no pre-frozen set, no PC bits,
  no puncturing or shortening and no triangular channel interleaver. The generators
  build these steps from TS 38.212 on py3gpp's tables (``dv/tests/encode_image.py``,
  ``dv/tests/polar_image.py``) and say so where they do.
- sionna-no-rt is the nearest served package with a 5G polar encoder and a
  floating-point SCL decoder. It is not used, because it pulls several gigabytes of
  torch and CUDA packages, and the floating-point SCL decoder of the UCI BLER
  comparison is the project's own NumPy code (``dv/unit/model/bler_polar.py``).
- Noise comes from NumPy with fixed seeds. Every other expected value comes from the
  C++ reference model in ``dv/model``.

py3gpp 0.6.0 has four defects that the test generators work around, and they say so
where they do:

.. list-table::
   :header-rows: 1

   * - Function
     - Defect
     - Work-around
   * - ``nrLDPCEncode``
     - fails for BG2 with Z ≤ 64, where it derives the submatrix width from K = 10Z
       instead of B
     - py3gpp's own row-by-row encoder with the lifting set of Z
       (``dv/unit/model/chain.py``)
   * - ``nrRateMatchLDPC``
     - takes one layer and no limited Ncb
     - py3gpp's per-block step ``_rateMatch`` with the E_r, k0 and Ncb that the script
       computes from the specification
   * - ``nrRateRecoverLDPC``
     - fails when E is a multiple of the buffer length
     - ``test-ldrr`` compares with it only where it runs, and checks the other cases
       against the model
   * - ``nrCRCEncode``
     - too slow for blocks over 20,000 bits, because its time is quadratic in the
       length
     - a table-driven CRC, checked against ``nrCRCEncode`` on a prefix
