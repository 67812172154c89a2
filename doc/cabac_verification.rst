Altamura CABAC coder verification
=================================

The coder is verified at its top level by a C++ testbench around
``alt_cabac_top`` against a transaction-level C++ model written from the
interface specification and from ITU-T H.265 (04/2013), clauses 7.3.8, 7.4.9
and 9.3. The simulator builds the design and the testbench once into one
executable, and every top-level test is a run of that executable with its own
arguments. Two independent checks stand beside the model: a slice data parser
written from H.265 that decodes bytes back into records and re-encodes record
files on its own, and the slice data of streams made by two reference
encoders, which the block must reproduce byte for byte. The hardest units
also have testbenches of their own, and the properties that simulation
reaches least often are proved formally.

Reference model
---------------

The model in ``dv/cabac/model`` takes syntax records to substreams and
estimate requests to results. It has no notion of cycles.

===================  ======================================================================
Part                 Job
===================  ======================================================================
``cabac_tables``     Init values of Tables 9-5 to 9-37 by initType, ``rangeTabLps`` and
                     ``transIdxLps`` (Tables 9-46 and 9-47), typed from the standard, and the
                     context initialization of clause 9.3.2.2.
``cabac_records``    Packing and unpacking of every record of the interface specification,
                     and the 80-digit hexadecimal form of the record files.
``cabac_engine``     The arithmetic encoder of the standard's informative encoding process,
                     with ``PutBit``, outstanding bits, bypass and terminate bins and the
                     flush whose last bit is the stop or alignment bit, a bit writer, and
                     the decoder of clause 9.3.4.3 for the self-test.
``cabac_residual``   ``residual_coding`` group by group: scans of clause 6.5.3 to 6.5.5 and
                     scanIdx from the intra modes, last position with the swap of the
                     vertical scan, coded sub-block flags of left-out groups, the
                     ``sig_coeff_flag`` contexts, greater1 context sets, greater2, signs
                     with hiding, Rice adaptation and the Exp-Golomb escape.
``cabac_coder``      The record walk: slice checks, CTU order and actions, SAO, the coding
                     quadtree with picture edges and the CtDepth and skip maps, CU and PU
                     syntax, PCM with flush, alignment, raw samples and restart, the
                     transform tree with every inferred split and flag, ``cu_qp_delta``
                     placement by quantization group, the WPP and dependent-slice stores,
                     end flags, substream framing, the error rule and the counters.
``cabac_estimator``  Request boundaries and malformed requests, and the cost of residual
                     and syntax requests from a context table and the generated cost table.
``cabac_stimulus``   The random generator of valid syntax described below.
===================  ======================================================================

Every record is checked before any of its bins is coded. A record that fails a
check codes nothing, the open substream gets a terminate bin of 1 and the
flush, and records are dropped up to the next slice record. An error in the
middle of PCM samples starts the arithmetic coder afresh before that terminate
bin. The model keeps the bins of each substream with the context state that
coded them, so the testbench can decode the design's bytes along the model's
bins and name the first bin that differs.

The self-test (``test-cabac_model``) codes 20,000 random context, bypass and
terminate bins with PCM-style flushes and restarts and decodes them back,
checks the two bytes of a substream that holds only a terminate bin, known
initial states at QP -12, 0, 26 and 51, the cost table against the probability
model recomputed in C++, record packing, and 60 generated streams of every
slice type and layout, each of which must code without an error and end in its
stop bit. ``test-cabac_package_tables`` compares the package's context index
map, init values, range table and LPS transitions with the tables typed here.

Stimulus
--------

The generator draws slice records within their ranges (slice type, QP -12 to
51, 8 and 10 bits, CTB 16 to 64, every size limit and tool flag), then pictures
as one or more slice segments in one of five layouts: one substream, WPP, tiles
of given columns and rows, an independent segment followed by a dependent one,
or two independent slices with the second starting anywhere. The CTU records
carry the availability, actions, stores and end kinds that the upstream would
set, a dependent segment at a row start under WPP synchronizes, and snapshots
can be requested on any CTU.

Inside a CTU it draws the quadtree (forced splits at the picture edges), skipped,
intra and inter CUs with every part mode the syntax allows (AMP, intra NxN and
inter NxN with its PU record), merge and AMVP fields, mvd values up to the
16-bit limits, PCM CUs with their samples, and transform trees with random
splits, chroma flags that honour their parents, and node flags on first leaves.
Levels are small, escapes or drawn from the whole 16-bit range, and the sign at
the first significant position of every hiding group follows the group's
parity. Fields that the syntax does not code hold noise. Knobs set the
proportions, force sixteen maximal levels in every group, or place all
coefficients in the last transform leaf of each CU.

Testbench
---------

The testbench in ``dv/cabac/tb`` steps the clock itself. Before each rising
edge it samples the outputs and records the transfers that complete at that
edge, and after the edge it drives the inputs for the next cycle. Each
component draws from its own random stream seeded from the test seed.

==================  ========================================================================
Component           Job
==================  ========================================================================
Record driver       Offers syntax records with random idle slots, holds ``rec_valid`` and
                    the record until the transfer, and can hold the stream at a record
                    boundary. Each accepted record goes to the model at once.
Request driver      The same for estimate request records, which go to the request parser.
Output monitor      Drives ``out_ready`` with random backpressure and stalls of 100 to 2,000
                    cycles, checks that a stalled word holds, and collects substreams.
Report monitor      The same for ``rep_ready``, and checks each report against the output.
Result monitor      The same for ``est_res_ready``, and hands each result to the estimate
                    checker.
APB driver          Reads and writes with random idle gaps, noise on the unselected bus,
                    random PPROT, and flags an access phase with PREADY low outside the
                    reset release.
Scoreboard          Compares every substream, report and result with the model.
Watchdog            Fails a run past its cycle limit (4,000,000 by default) or with no
                    transfer for 200,000 cycles while output is still expected.
==================  ========================================================================

Checks
~~~~~~

* Every substream's bytes equal the model's, except for a substream cut by an
  abort, whose bytes depend on when the abort was written. On a difference the
  testbench reports the first differing byte and the first bin that decodes
  differently, with its syntax element, context and state.
* Every word of a substream but its last carries 4 bytes, the last 1 to 4 with
  its unused bytes zero, and ``out_end_slice`` comes only with
  ``out_end_substream``.
* A report is never offered before its substream's last word was transferred,
  its byte count equals the bytes transferred, and its error and end-of-slice
  flags equal the model's.
* Every estimate result has the model's tag, error flag and bits. Its version
  names the table: a request with ``table_init`` must raise the version, and
  every other load is a snapshot, taken in CTU order. Because a snapshot that
  lands before the previous one was applied replaces it, a load may stand for
  several snapshots, and the checker takes the earliest one that reproduces the
  result.
* Versions never go back, and an error result carries bits 0.
* At the end of every test STATUS reads IDLE, the five counters equal the
  model's CTUs, bins, bytes, reports and results since the last clear,
  IRQ_STATUS.ERROR is set exactly when the model raised an error since the last
  clear, and ERROR_INFO holds the kind and CTB address of the first one.
* A write takes effect at the edge where its access completes. A CTU is
  counted two edges after the acceptance of the record that completes it, or
  three when that record is a CU record, and an error is captured two edges
  after its record, or three after a CU record, as the interface gives them.
  After a COUNTER_CLEAR, CTU_COUNT must hold exactly the CTUs counted after
  the clear's edge, because a count at that edge is lost. After a clear of
  IRQ_STATUS.ERROR, the bit and ERROR_INFO must hold exactly the errors
  captured at or after the clear's edge, because an error captured at that
  edge is the first one after the clear. An abort is captured at one of the
  four edges after its write, so only a clear at the second to fourth of them
  may find it or not. A read returns what its register held before the edge
  that completes it, so a read of ERROR_INFO or IRQ_STATUS that completes at
  the fifth edge after the write must show the abort, and
  ``cabac_abort_capture`` times its first read to that edge, reading each
  register first in turn. When IRQ_STATUS.ERROR reads 0, ERROR_INFO must read
  0. BIN_COUNT is not checked after a clear written in traffic, because the
  model counts bins when their records are accepted and the design when it
  codes them.
* While ``rst_n`` is low and for two cycles after it rises, ``apb_pready``,
  ``rec_ready``, ``est_req_ready``, ``out_valid``, ``rep_valid`` and
  ``est_res_valid`` are low, and an APB access started in the cycle that
  releases the reset completes with the right data.

Every build keeps the design's assertions and starts the design from random
register values seeded by the test seed. The build uses the file list
``rtl/alt_cabac.f`` and the common bound checkers.

Record files
------------

Tests exchange records and expected bytes as text files, one item a line.
Lines that start with ``#`` are comments.

==========================================  ==========================================
Line                                        Meaning
==========================================  ==========================================
``r`` and 80 hex digits                     a syntax record, most significant digit
                                            first
``e`` and 80 hex digits                     an estimate request record
``s`` end_slice error and hex bytes         one substream of expected output: its
                                            end-of-slice and error flags (0 or 1) and
                                            its bytes in order, two digits a byte
==========================================  ==========================================

The ``file`` test codes the ``r`` lines with the model, compares the model's
substreams with the ``s`` lines where there are any, sends the ``r`` and ``e``
lines to the design and checks it as in every other test.

Reference encoder streams
-------------------------

The streams are listed in ``dv/tests/cases/cabac_streams.txt`` with their clip,
frame count, required features, encoder and options. The clips are made by
ffmpeg from the lavfi sources of ``dv/tests/cases/cabac_clips.txt``. Every
stream is encoded at test time by x265 or by the HM encoder
(``TAppEncoderStatic``, with the shared settings of
``dv/tests/cases/cabac_hm.cfg``). x265 runs with one thread and one frame at a
time, so its streams are the same on every machine.

The slice data parser in ``dv/cabac/parser`` is written from H.265 and shares
no code with the model. It decodes every slice segment of a stream to its last
bit, and checks the trailing bits, the entry points and the stuffing after the
segment end. It then writes the records and the expected substreams of each
segment into ``build/cabac/streams/NAME.records``. The same file is checked
twice more. The records are coded back into substreams independently of the
decoder (``--reencode``) and must match the stream's bytes, and the expected
substreams are decoded back against the records (``--decode-back``), on the
bits that the syntax codes. Both checks refuse CTU records that break the
segment rules. Decoding back must also notice one changed byte in the longest
substream, and where a stream has PU records, both checks must notice the
``merge_flag`` of PU 2 inverted in the first of them. ffmpeg and the HM
decoder must both decode each stream, and the parser must find in every
stream the features that its settings require, so a setting that stopped
taking effect fails the test. All of this is the stream test
``cabac_stream_NAME``.

Two further tests use the streams. ``cabac_parser_damage`` inverts one bit in
every slice segment of x265_slices_wpp_qp18, and the parser must notice each.
``cabac_parser_actions`` edits the entropy actions in the records of
x265_i_wpp_qp22, and must show that a synchronize or restore from a store that
was never written initializes from the slice record, that a written store is
used, and that actions which the segment rules forbid are refused.

The ten streams of CI:

=======================  =======  ===============================================================
Stream                   Encoder  Content
=======================  =======  ===============================================================
x265_i_wpp_qp22          x265     all intra, QP 22, WPP, SAO
x265_pb10_amp_tskip      x265     10 bits, P and B, AMP, transform skip, sign hiding, crf 24 with
                                  AQ on 16x16 quantization groups
x265_slices_wpp_qp18     x265     B, two slices, WPP, CTB 32, QP 18
x265_noise_lossless      x265     CTB 16, QP 4, lossless CUs, noise clip
hm_tiles_explicit        HM       3x2 tiles of explicit sizes
hm_pcm_patch             HM       PCM from 8x8 to 32x32, QP 8
hm_lossless              HM       transquant bypass on every CU
hm_dependent_wpp         HM       WPP, slices of 10 CTUs, dependent segments of 3 CTUs
hm_ctu64_mincb16         HM       CTB 64, minimum CB 16 with inter NxN, QP 27
hm_b_cabac_init          HM       low-delay B with two references, QP 18, cabac_init_flag 1
=======================  =======  ===============================================================

The long set adds 21 streams: QPs from -12 to 51, 10-bit intra and film
grain, lossless coding at 10 bits, flat content of skipped CUs, CTB 16 and 64,
a minimum CB of 16 with transforms of 8 at most, four slices with 8x8
quantization groups, adaptive QP with quantization groups at depth 2, uniform
tiles and tiles with slices, PCM at 32x32 in Main 10, dependent segments by
byte count, one- and two-CTB-wide pictures under WPP, and B slices with four
references.

The parser counts the contexts that a set of streams uses
(``--context-use``). Besides the contexts that an I slice never codes, no
stream of the whole list uses these:

* initType 0: ``cbf_cb`` and ``cbf_cr`` at trafoDepth 3
* initType 1: ``inter_pred_idc`` with CtDepth 3 and the second ``ref_idx``
  bin
* initType 2: the third ``part_mode`` bin and the second ``ref_idx`` bin

The CI streams alone also leave ``cbf_cb`` and ``cbf_cr`` at trafoDepth 3
unused under initTypes 1 and 2, and ``cu_transquant_bypass_flag`` and the
first ``ref_idx`` bin under initType 2. A P slice with ``cabac_init_flag`` 1
occurs in no stream. All of these contexts are reachable, and the top-level
tests code each of them (cover points ``initType N ...``). ``cabac_deep_inter``
reaches ``inter_pred_idc`` at CtDepth 3, which the random tests did not.

Running
-------

``make test`` builds ``build/cabac_top/cabac_top`` once and runs every test
below, and ``make test-cabac`` runs the coder's tests alone. One test runs
alone as ``make test-cabac_pcm``, or by hand as
``build/cabac_top/cabac_top --test pcm --seed 3`` with these options:

=====================  =================================================================
Option                 Meaning
=====================  =================================================================
``--test``             test function, as in the table below
``--seed``             seed of every random stream of the run
``--slice-type``       0 B, 1 P, 2 I, random when absent
``--ctb``              log2 CTB size, random when absent
``--width``            picture width, random when absent (``--height`` likewise)
``--slices``           slices or rounds of the test
``--requests``         estimate requests sent beside each slice
``--rec-idle``         percent of idle record slots (``--est-idle`` for requests)
``--out-ready``        percent of cycles with ``out_ready`` high (``--rep-ready``,
                       ``--res-ready``)
``--out-stall``        permille of cycles that start a long stall (``--rep-stall``,
                       ``--res-stall``)
``--name``             test name printed with the result
``--records``          record file of the ``file`` and ``stream_throughput`` tests
``--output``           file that the ``file`` test writes with the design's substreams and
                       reports, in the record file format, for decoding back
``--write``            record file that ``write_file`` writes from generated slices, and
                       ``wide_picture`` from its own records, with the model's substreams
``--target``           limit of a throughput test
``--max-cycles``       watchdog limit
``--idle-limit``       cycles without a transfer after which the watchdog fails the run
``--verbose``          prints matching substreams and the records around a difference
``--dump``             prints the first N accepted records at the end
=====================  =================================================================

Tests
-----

=============================  ================================================================
Test                           Covers
=============================  ================================================================
cabac_model                    the model's self-test
cabac_package_tables           the package's tables against the standard's
cabac_regs                     reset values, read-write fields and strobes, PSLVERR on unmapped
                               offsets, read-only writes and a COUNTER_CLEAR read, an abort with
                               nothing open, RW1C, the interrupt pin
cabac_control                  CODER_ENABLE and ESTIMATOR_ENABLE, SLICE_DONE, DROPPING from an
                               error to the next slice record, COUNTER_CLEAR
cabac_reset                    three resets in mid-stream with requests in flight, an access in
                               the first cycle after each, restore and synchronize from empty
                               stores afterwards
cabac_first_intra              an I slice of intra 2Nx2N CUs with residuals, one substream
cabac_random_i, _p, _b         random slices of one type, every layout
cabac_random_ctb16, 32, 64     random slices of every type at one CTB size, with requests
cabac_all_skip                 CTUs of skipped CUs only, P and B
cabac_max_levels               sixteen levels of 32,767 or -32,768 in every group, with and
                               without transquant bypass
cabac_pcm                      PCM at 8, 16 and 32 and both bit depths, PCM bit depths from 1
cabac_wpp_narrow               one-, two- and four-CTU-wide pictures under WPP
cabac_tiles                    tile grids from 1x3 to 3x2
cabac_dependent                dependent slice segments, one starting a row under WPP
cabac_mid_row                  a second slice starting in mid-row, with and without WPP
cabac_qp_extremes              SliceQpY -12 and 51 in every slice type
cabac_min_cu                   every inter part mode at log2CbSize equal to MinCbLog2SizeY,
                               CB sizes 8 to 64
cabac_deep_inter               B slices in CTBs of 64 split down to 8x8 CUs, so
                               ``inter_pred_idc`` takes CtDepth 3, with ``cabac_init_flag`` 0
                               and 1
cabac_c1_last_leaf             review case C1: coefficients only in the last leaf of split
                               64x64 inter CUs and of intra NxN CUs, output ready 15%
cabac_errors                   every error kind 1 to 8, each followed by a valid slice, with
                               ERROR_INFO, IRQ_STATUS and the interrupt pin
cabac_c3_parity_last           review case C3: a parity error in the last group of a slice and
                               a valid slice at once, under five backpressure patterns
cabac_c4_abort                 review case C4: eight aborts at random record positions, between
                               slices and after a whole slice, each followed by a valid slice,
                               then six aborts cleared three to eight cycles after their write
cabac_counter_clear            COUNTER_CLEAR written back to back while CTUs complete and
                               bytes, reports and results leave, a clear at each of twelve
                               offsets around the count of a lone CTU, then a clear when idle
cabac_error_clear              IRQ_STATUS.ERROR written at each of twelve offsets around the
                               acceptance of each of the eight record error kinds
cabac_record_kinds             a record of an unexpected kind after each kind of record, between
                               an inter NxN CU and its PU record and after a slice, and an
                               invalid slice record while dropping
cabac_wide_picture             one-row P slices of skipped CUs 8,192 wide at CTB 16, 32 and 64,
                               and 8,136 wide at CTB 64, which must code without an error
cabac_error_ctu_address        a CTU record as the first record after each of two resets, where
                               a CU, TU or PU record is due, and after the end of a slice
                               segment, and one with action continue after a slice record, each
                               reported in ERROR_INFO at its own CTB, and a CU record where a CTU
                               record is due, reported at the CTB of a CTU record dropped
                               before it
cabac_abort_capture            ABORT written in dense I slices of 64x64 with a third of the
                               records accepted and the coder busy, without backpressure and
                               with ``out_ready`` low from 200 cycles before the write to 600
                               after, then a slice that must match the model
cabac_est_random               residual requests of every size and component, syntax requests
cabac_est_snapshot             requests in flight while CTUs take snapshots
cabac_est_errors               every kind of malformed request, each followed by valid ones
cabac_est_corners              32x32 chroma residual requests, each malformed field of a syntax
                               request, requests cut by a first or syntax record, and dropping
                               ended by a syntax record
cabac_est_throughput           group records per cycle on streams of 4x4, 8x8, 16x16 and 32x32
                               residual requests, a request offered every cycle and results
                               always taken
cabac_file_intra               a record file with expected substreams
cabac_case_p_greater1          a P slice whose residual codes greater1 flags
cabac_case_min_cu_2nx2n        one inter 2Nx2N CU at MinCbLog2SizeY 4
cabac_case_min_cu_nxn          one inter NxN CU with its PU record
cabac_case_wpp_dependent       a dependent segment that starts row 1 under WPP
cabac_throughput               bins per cycle from the first record to the last byte, input
                               every cycle and output always ready, on I, P and B slices at QP
                               22, 18 and 14
cabac_top_stream_NAME          the record file of every CI stream, after its stream test: the
                               model against the encoder's slice data, the design against the
                               model, then the parser's decode of the design's bytes against
                               the records
cabac_target_throughput_NAME   bins per cycle on the record file of a stream at QP 22 and
                               below, as given under Targets
=============================  ================================================================

The record files of the ``cabac_case`` tests and ``cabac_file_intra`` are in
``dv/tests/cases``. The throughput tests print their figures and fail below
the limits given under Targets.

``make test-cabac-top-streams-long`` runs every stream of the list, those of CI
and the long set, outside CI. Each stream is encoded and parsed into records,
run through the design as ``cabac_top_stream_NAME`` is, and decoded back. The
target prints one line per stream and writes them to
``build/results-cabac-top-long.txt``. ``make test-cabac-streams-long`` runs only
the stream tests of the whole list, and ``make test-cabac-target-throughput-long``
measures the throughput of the high-rate streams of both sets (Targets).

Unit testbenches
----------------

The arithmetic coder, the context unit, the residual binarizer, the estimator,
the syntax unit and the merge stage have SystemVerilog testbenches of their own in
``dv/unit``, run by the simulator with the units' assertions bound. Each
compares the unit's outputs with a reference written into the testbench from
the standard, never with the design.

==============  ===================================  ===================================================
Testbench       Tests                                Checked against
==============  ===================================  ===================================================
cabac_bac       cabac_bac_random, _backpressure,     ``alt_cabac_bac`` and ``alt_cabac_pack`` in a
                _runs, _rate, _reset                 chain, against a reference coder that follows
                                                     clause 9.3.4.3 step by step: bytes, reports and
                                                     the state updates returned to the context unit,
                                                     under backpressure, long outstanding runs and a
                                                     reset. ``_rate`` needs 1.95 context bins per cycle
cabac_context   cabac_context_full, _stall,          a sequential reference of the initialization
                _lanes8, _reset                      (clause 9.3.2.2) and the state update (clause
                                                     9.3.4.2.2) with a stand-in for the arithmetic
                                                     coder, every initType at extreme and middle QPs,
                                                     the stores and snapshots, one context at full rate
cabac_context   cabac_context_regs_smoke             ``alt_cabac_regs`` against the register table:
                                                     reset values, PSLVERR, byte lanes, the abort
                                                     pulse, counters, error capture and the interrupt
cabac_residual  cabac_residual,                      the testbench's own ``residual_coding`` of clause
                cabac_residual_random                7.3.8.11, bin by bin, for every size, component,
                                                     scan, transform skip, sign hiding and bypass, with
                                                     aborts and a reset, and the package's Rice
                                                     functions. Dense 32x32 blocks need 2.0 bins per
                                                     cycle
cabac_estimate  cabac_estimate_random,               a sequential reference that costs
                _random_reset, _throughput,          ``residual_coding`` and the CU syntax bin by bin
                _reset_malformed                     from the cost table, the malformed-request rules
                                                     and the table loads, with a malformed first
                                                     record after each reset. ``_throughput`` needs
                                                     one record per cycle at every TU size
cabac_syntax    cabac_syntax, _ready, _stall         directed cases whose bins, context indices,
                                                     residual hand-offs and error kinds are written
                                                     out from the standard, under three backpressure
                                                     settings
cabac_merge     cabac_merge, _stall, _reset          the testbench's own interleaving of the syntax
                                                     and residual queues: order, loss and duplication,
                                                     tokens with random fields, empty blocks, a packet
                                                     every cycle at full rate, a reset in mid-stream
==============  ===================================  ===================================================

Every unit testbench ends a run that hangs. The syntax unit's testbench fails
a run that reaches 20,000 cycles, and its passing runs take 1,100 to 2,700, so a
mutant that hangs the unit is killed by the test and not by the time limit of
the run. The others fail a run that makes no progress for a set number of
cycles or that passes a cycle limit.

The same testbenches run in Verilator for coverage, which starts every
register from a random value where the simulator starts it unknown. The
estimator's testbench drives its reset from high to low at time zero, so the
asynchronous reset acts before the first clock edge as at power-up, and the
check that no ready or valid is high in reset holds from that first edge. The
syntax unit's testbench drives its inputs with blocking assignments on the
falling edge, because Verilator 5.052 with ``--timing`` can keep the earlier of
two nonblocking assignments to one variable in one time step, which dropped a
record sent in the cycle after another. The context unit's testbench copies the
head of its queue of expected snapshots before deleting it, because Verilator
5.052 copies only the first element of an unpacked array that ``pop_front``
returns.

Formal proofs
-------------

``make formal`` runs SymbiYosys on four wrappers in ``dv/formal``, each a small
top around the unit or chain that holds the properties. The wrapper drives the
inputs under assumptions that describe the neighbours, starts in reset, and
checks the properties with immediate assertions. Each job has a prove task
and a cover task. A prove task is k-induction of the stated depth, so it holds
in every reachable state and not only up to that depth, and the wrappers
assert invariants on the internal state that make the properties inductive.
A cover task shows that the interesting cases are reached within its depth.
The ROMs that Yosys infers from constant tables are mapped to logic before the
proof (``memory_map -rom-only``), because an unmapped ROM has free contents in
the induction step. Every property is also written as a concurrent assertion
in ``dv/cabac/sva``, bound in the top level and in the unit's own testbench
where it has one.

===============  =====================  ============  ===================================================  ==================================
Job              Logic                  Prove, cover  Properties                                           Concurrent assertions
===============  =====================  ============  ===================================================  ==================================
cabac_merge      ``alt_cabac_merge``,   depth 1, 12   a packet chosen by the solver leaves after           ``alt_cabac_merge_sva``
                 queue heads as free                  exactly the packets passed before it, so nothing
                 inputs                               is lost, duplicated or overtaken. Residual bins
                                                      pass only inside an opened block and syntax bins
                                                      only outside it, tokens never leave, at most one
                                                      packet is held, and a free output with a packet
                                                      ready takes it, across block switches too
cabac_bac_range  ``alt_cabac_bac_       depth 1, 8    the range stays within 256 to 510 and equals the     ``alt_cabac_bac_range_proof_sva``
                 range``, any packet                  standard's range after every packet. The state
                                                      updates of one or two context bins (the second of
                                                      the same context included) follow a
                                                      ``transIdxLps`` typed apart from the package, and
                                                      the low update of every context, bypass and
                                                      terminate packet is the standard's
cabac_framing    ``alt_cabac_bac`` and  depth 1, 16   every end packet gives one end chunk with its        ``alt_cabac_bac_proof_sva``,
                 ``alt_cabac_pack``,                  flags, and every end chunk one last word and one     ``alt_cabac_pack_proof_sva``
                 packets in any order                 report with its flags, in order. A report never
                                                      comes before its last word, ``out_end_slice``
                                                      only with ``out_end_substream``, and at most five
                                                      ends are in flight
cabac_progress   the framing chain      depth 10, 20  with the output and report streams ready, an         ``alt_cabac_pack_proof_sva``
                                                      offered packet is taken within 3 cycles and an
                                                      unreported end is reported within 8 cycles of
                                                      the previous report. Cycles that write 16 bits of
                                                      a long outstanding run are left out, because the
                                                      input waits for them
===============  =====================  ============  ===================================================  ==================================

Mutants
-------

The coder's 30 mutants are rows M033 to M062 of ``dv/mutants/mutants.tsv``,
with the old and new text of each line. ``dv/mutants/draw.py`` drew them with
shuf from the seed in ``dv/mutants/seed``, 22 over the arithmetic coder, the
packer, the context unit, the registers, the residual binarizer, the estimator
and the merge stage, and 8 over the syntax unit, half of them in control
logic. ``make mutants`` applies each to its own copy of the tree and runs the
test that the table names, the fastest of those that killed it. M062 is proved
equivalent by the miter in ``dv/mutants/proofs/M062`` instead, because the
field that it changes, the count of a PCM end packet, is read by nothing.

=====  =========  =========  ======================================  ==========  ===============================
ID     Unit       Class      Line                                    Operator    Test
=====  =========  =========  ======================================  ==========  ===============================
M033   residual   control    alt_cabac_residual_rice.sv:201          invert      cabac_residual_random
M034   estimate   control    alt_cabac_estimate.sv:68                invert      cabac_estimate_reset_malformed
M035   residual   control    alt_cabac_residual_emit.sv:129          invert      cabac_residual_random
M036   context    control    alt_cabac_context.sv:91                 const_bit   cabac_context_reset
M037   estimate   control    alt_cabac_estimate.sv:386               invert      cabac_estimate_reset_malformed
M038   estimate   control    alt_cabac_estimate_residual.sv:653      invert      cabac_estimate_throughput
M039   residual   control    alt_cabac_residual_rice.sv:196          drop_term   cabac_residual
M040   bac        control    alt_cabac_bac_emit.sv:159               const_bit   cabac_bac_runs
M041   residual   control    alt_cabac_residual_emit.sv:180          const_bit   cabac_residual_random
M042   residual   control    alt_cabac_residual_rice.sv:95           const_bit   cabac_residual
M043   estimate   control    alt_cabac_estimate.sv:93                const_bit   cabac_estimate_random_reset
M044   estimate   datapath   alt_cabac_estimate.sv:218               const_bit   cabac_estimate_random_reset
M045   estimate   datapath   alt_cabac_estimate.sv:292               const_bit   cabac_estimate_reset_malformed
M046   bac        datapath   alt_cabac_bac_low.sv:68                 and_or      cabac_bac_backpressure
M047   residual   datapath   alt_cabac_residual_front.sv:63          add_sub     cabac_residual
M048   estimate   datapath   alt_cabac_estimate_syntax.sv:224        relational  cabac_estimate_reset_malformed
M049   estimate   datapath   alt_cabac_estimate.sv:166               invert      cabac_estimate_random_reset
M050   bac        datapath   alt_cabac_bac.sv:55                     drop_term   cabac_bac_rate
M051   estimate   datapath   alt_cabac_estimate_residual.sv:203      const_bit   cabac_estimate_throughput
M052   estimate   datapath   alt_cabac_estimate_residual.sv:102      eq_ne       cabac_estimate_throughput
M053   estimate   datapath   alt_cabac_estimate_residual.sv:259      add_sub     cabac_estimate_throughput
M054   estimate   datapath   alt_cabac_estimate_syntax.sv:223        const_bit   cabac_estimate_reset_malformed
M055   syntax     control    alt_cabac_syntax_front.sv:432           invert      cabac_syntax
M056   syntax     control    alt_cabac_syntax_neighbour.sv:59        and_or      cabac_syntax_ready
M057   syntax     control    alt_cabac_syntax_pu_bins.sv:42          add_sub     cabac_syntax
M058   syntax     control    alt_cabac_syntax_front.sv:405           const_bit   cabac_syntax
M059   syntax     datapath   alt_cabac_syntax_emit.sv:228            eq_ne       cabac_syntax_stall
M060   syntax     datapath   alt_cabac_syntax_tu_check.sv:126        eq_ne       cabac_syntax_ready
M061   syntax     datapath   alt_cabac_syntax_pair.sv:61             const_bit   cabac_syntax
M062   syntax     datapath   alt_cabac_syntax_emit.sv:127            const_bit   proof
=====  =========  =========  ======================================  ==========  ===============================

Targets
-------

The coding throughput is measured as the bins coded by the arithmetic coder
(context-coded, bypass and terminate), divided by the cycles from the first
record accepted to the last output byte. Records are offered every cycle,
the output and report streams are always ready, and the design starts from
random register values. The bins are counted by the model and equal
``BIN_COUNT``, which every test compares.

Each test also prints two figures that are not pass criteria. The output bits
per cycle are the slice data bytes times eight over the same cycles, printed
beside the plan's real-time rate: 4320p30 at the Level 6.1 High tier rate of
480 Mbit/s is 0.993 bits a cycle at the motion-estimation block's 1,975 cycles
per CTU. The bound of a stream's content is its bins over the fewest cycles in
which its bytes can leave, one 4-byte output word a cycle, which is the most
bins per cycle that any design could reach on it.

The target of 1.5 bins per cycle holds for each reference encoder stream at
QP 22 and below on the textured clips, measured by
``cabac_target_throughput_NAME``. x265_pb10_amp_tskip is left out, because its
rate control (crf 24) sets slice QPs of 29 and 32. The HM streams without a
QP option code at QP 32 and 33 (hm_lossless included, whose CUs bypass the
transform and quantization). The slice QPs in the table are those of the
slice records. x265 moves the slice QP away from ``--qp`` by slice type, and
codes its I slices three below it.

=====================  ========  =======  =======  ======  =============  =======  =========  ======
Stream                 Slice QP  Bins     Cycles   Bins    Context-coded  Bypass   Terminate  Output
                                                   per                                        bits
                                                   cycle                                      per
                                                                                              cycle
=====================  ========  =======  =======  ======  =============  =======  =========  ======
x265_i_wpp_qp22        19        51,850   19,367   2.677   27,965         23,867   18         2.396
x265_slices_wpp_qp18   15 to 20  96,108   34,589   2.779   49,936         46,043   129        2.446
x265_noise_lossless    1         279,886  52,090   5.373   42,195         237,627  64         4.645
hm_pcm_patch           8, 9      230,974  56,469   4.090   55,225         175,528  221        4.019
hm_b_cabac_init        18, 19    55,464   22,793   2.433   34,251         21,129   84         2.219
=====================  ========  =======  =======  ======  =============  =======  =========  ======

``make test-cabac-target-throughput-long`` measures the same, outside CI, on
the streams of the long set whose settings give QP 22 and below, besides the
five above. It prints one line per stream into
``build/results-cabac-target-long.txt``. x265_slices4_qg8 (crf 22) and
x265_b_ref4_merge5 (crf 20) are left out, because their slice QPs are 27 and
25 to 28. The target is missed on hm_pcm32_main10, in which every CTU is one
32x32 PCM CU. Its 24,612 bytes of slice data carry only 105 bins, and at one
output word a cycle they need at least 6,153 cycles, so no design reaches more
than 0.017 bins per cycle on this stream. The design takes 24,717 cycles, about
one byte a cycle, and writes 7.966 output bits per cycle. The miss is listed in
``dv/known_issues.txt``. The bound of every other stream's content is 32.6 to
38.6 bins per cycle.

=====================  ==========  =======  =======  ======  =============  =======  =========  ======
Stream                 Slice QP    Bins     Cycles   Bins    Context-coded  Bypass   Terminate  Output
                                                     per                                        bits
                                                     cycle                                      per
                                                                                                cycle
=====================  ==========  =======  =======  ======  =============  =======  =========  ======
x265_i_ctu16_qp12      9           328,499  93,805   3.502   118,457        209,721  321        3.077
x265_grain10_qp8       5 to 8      245,409  63,761   3.849   76,478         168,910  21         3.194
x265_lossless10        4           462,711  92,854   4.983   83,770         378,927  14         4.214
x265_plain             21          64,501   24,838   2.597   37,071         27,406   24         2.296
x265_b_tools           17 to 20    102,279  38,315   2.669   55,861         46,376   42         2.357
hm_tiles_uniform       22, 23      59,838   26,466   2.261   38,602         21,018   218        2.056
hm_pcm32_main10        4, 5        105      24,717   0.004   73             0        32         7.966
hm_qp_minus12          -12         269,007  57,141   4.708   54,148         214,835  24         3.905
hm_b_two_refs          22, 23      41,328   18,216   2.269   27,914         13,330   84         2.054
=====================  ==========  =======  =======  ======  =============  =======  =========  ======

``cabac_throughput`` measures the same on three generated 128x64 pictures of
dense residuals, also against 1.5 bins per cycle: 3.612 bins per cycle on the I
slice at QP 22, 3.307 on the P slice at QP 18 and 3.584 on the B slice at QP 14
with transquant bypass.

The estimator target is one group record per cycle on residual requests,
measured by ``cabac_est_throughput`` from the first record accepted to the
last, with a record offered every cycle and every result taken at once. The
test fails below 1.0 at any size.

=========  =============  ======  ===============
TU size    Group records  Cycles  Records per
                                  cycle
=========  =============  ======  ===============
4x4        400            400     1.000
8x8        777            777     1.000
16x16      2,002          2,002   1.000
32x32      2,040          2,040   1.000
=========  =============  ======  ===============

Conformance is measured by ``cabac_top_stream_NAME`` on the CI streams and by
``make test-cabac-top-streams-long`` on all 31, as Results gives.

Cover points
------------

The model and the testbench count functional cover points as the syntax passes
them, and every run prints them as ``cover NAME: COUNT``. The points are: CUs
by slice type, size and skip; every intra and inter part mode, at and above
MinCbSizeY; PCM by size and bit depth; transquant bypass; transform skip;
``cu_qp_delta`` coded with luma and with chroma only; residual blocks by
component, size and scanIdx; hidden signs; groups of sixteen levels; groups
left out; escape codes; maximal levels; the Rice parameter reaching 4; SAO
band and edge by component, merges left and up, offsets at their maximum and
SAO at each CTB size; every CTU action, synchronize and restore from empty
stores, dependent stores, snapshots and every end kind; every error kind and
the abort; estimates by kind, size and component, table initializations and
estimates after a snapshot load; and the contexts that no CI stream uses,
listed under Reference encoder streams, by initType.

In the ``make test-cabac`` run under Results every one of these points was reached at least once, summed
over the tests. The counts are of the stimulus that the model coded.

Coverage
--------

``make coverage-cabac`` measures line and branch coverage of the coder's RTL
files and checks its cover points with Verilator 5.052. Its runs are listed in
``COV_CABAC_RUNS`` of ``dv/coverage/coverage.mk``. They were chosen from
``make coverage-all`` by the points that each run adds per second of run time,
before the 11 unit tests of the estimator, the syntax unit and the context unit
ran in Verilator, and those 11 are all run. ``cabac_counter_clear``,
``cabac_error_clear``, ``cabac_est_corners`` and
``cabac_record_kinds`` are always run, because they alone reach the register
unit's two clear cover points, the 32x32 chroma estimate and the checks of the
estimator and the syntax unit that they target. The goal is 90% of lines and of
branches. The 12 exclusions that name the coder's files, each with its reason,
are in ``dv/coverage/exclusions.txt``, beside the rule for branches that are
function returns, which holds for every RTL file.

The figures of the last run are:

=================================  =====================  =================
Unit                               Lines                  Branches
=================================  =====================  =================
arithmetic coder and packer        319 of 319, 100%       114 of 114, 100%
context unit                       177 of 177, 100%       44 of 44, 100%
residual binarizer                 598 of 598, 100%       134 of 134, 100%
syntax unit                        876 of 876, 100%       244 of 244, 100%
estimator                          820 of 823, 99.6%      276 of 276, 100%
merge, registers, package and top  181 of 181, 100%       50 of 50, 100%
coder                              2,971 of 2,974, 99.9%  862 of 862, 100%
=================================  =====================  =================

Every one of the 44 cover points of the checkers in ``dv/cabac/sva``, counted
per bound instance, and of the 111 points of
``dv/coverage/cabac_cover_points.txt`` is hit. One part of the estimator is
not reached: the check of a syntax request with a part mode on
``log2_min_cb_size`` below 3 and ``log2_cb_size`` above 6 or below
``log2_min_cb_size``, which no test sends.

The unit tests of the estimator, the syntax unit and the context unit used to
fail in Verilator alone. The three causes, all in their testbenches, are given
under Unit testbenches, and none was in the units. The context checker counts
the busy cycles of an initialization instead of matching them with a ranged
repetition, which Verilator 5.052 fails on its shortest match, so every build
checks the same property.

Results
-------

``make test-cabac`` and the re-anchored mutants below were run on the coder's
RTL of commit 82e3991 with the testbench of this document, before the three
tests of the second item below were added.
``make coverage-cabac``, ``make test-cabac-target-throughput-long`` and the
mutants of the unit tests were run on the RTL of commit 0d17dd3, with the
testbench before the exact checks of an error capture at the edge of its clear
and of the abort's window were added. The other runs were made on the RTL of
main after the coder's mutants were merged, with the testbench before the
clear, record kind and estimator corner tests were added.

* ``make test-cabac``: all 89 tests pass, the top-level tests, the stream and
  parser tests and the unit tests. The throughput tests meet their limits with
  the figures under Targets, and the unit rate tests measured 2.00 context
  bins per cycle (cabac_bac_rate), 2.66 to 5.54 bins per cycle on dense 32x32
  blocks (cabac_residual) and one record per cycle at every TU size
  (cabac_estimate_throughput). The target took 7 minutes 26 seconds with two
  jobs, the reference streams encoded and parsed in the run.
* ``make test-cabac`` with the three added tests, on the RTL of commit 6e00360:
  all 92 tests pass, in 2 minutes 29 seconds with four jobs. On the RTL
  before its fixes of the last CTB column of a picture 8,192 wide, the address
  of a CTU record's error and the abort capture, the three tests failed, and so
  did ``cabac_record_kinds`` once the model gave an unexpected CTU record its
  own address. The parser's re-encoder and its decode-back reproduced the
  model's substreams of the four slices of ``cabac_wide_picture``, written
  with ``--write``.
* ``make coverage-cabac``: passes with the figures under Coverage. Its 27 runs
  pass, and the target took 7 minutes with two jobs, most of it to build the
  models.
* ``make test-cabac-target-throughput-long``: 13 of the 14 streams meet 1.5
  bins per cycle, and hm_pcm32_main10 misses it, with the figures under
  Targets.
* ``dv/mutants/run.sh`` on the 20 rows whose tests are unit tests of the
  estimator, the syntax unit and the context unit (M034, M036 to M038, M043 to
  M045, M048, M049 and M051 to M061): all 20 are killed, each by a failed
  check and none by a time limit.
* ``dv/mutants/run.sh M038 M048 M051 M052 M053 M054``, after ``--anchor``
  moved these rows to the lines where their text now sits: each was applied at
  its new line and killed by its test.
* ``make test-cabac-top-streams-long``: all 31 streams pass. The design
  reproduced the slice data of every stream byte for byte, and the parser
  decoded the design's bytes back into the records.
* The eight formal tasks of the coder, run one by one with SymbiYosys as
  ``make formal`` runs them, pass. The prove tasks of cabac_merge,
  cabac_framing, cabac_progress and cabac_bac_range took 1, 4, 16 and 29
  seconds, and the slowest cover task (cabac_progress) 101 seconds.
* ``dv/mutants/run.sh`` on rows M033 to M062, as ``make mutants`` runs them,
  with the earlier testbench: 29 are killed by their tests, M062 is proved equivalent (k-induction closed
  at depth 2), and none survives.
* The parser's re-encoder reproduced byte for byte the model's substreams of
  60 record files written by ``--test write_file`` with seeds 1 to 60, three
  slices each of every slice type and layout, with 406 inter NxN PU records
  among them.

Other seeds were not run.
