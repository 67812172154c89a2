Altamura-ME verification
========================

The top level is verified by a C++ testbench around ``alt_me_top``. The
simulator builds the design and the testbench once into one executable, and
every top-level test is a run of that executable with its own arguments.
Expected results come from the transaction-level reference model, which is
written from the design and interface specifications. The testbench drives
every port as the interface specification describes it and checks every
result record, the protocol of every port and a set of rules that hold
whatever the model says.

Testbench
---------

The testbench steps the clock itself. Before each rising edge it samples the
outputs and records the handshakes that complete at that edge, and after the
edge it computes the inputs for the next cycle. Every component draws from
its own random stream, seeded from the test seed, so a failing run repeats
exactly.

===================  ====================================================================
Component            Job
===================  ====================================================================
APB driver           Issues reads and writes with random idle gaps, drives noise on the
                     unselected bus, honours ``apb_pready`` and flags an access phase with
                     ``apb_pready`` low outside the reset release window.
AXI memory           Holds the pictures in the stripe format. Each burst gets a latency of
                     10 to 200 cycles, ARREADY and RVALID are stalled at random, data
                     returns in order and the idle data lines carry noise. Chosen bursts
                     answer SLVERR or DECERR while still returning the true data.
Result monitor       Drives ``res_ready`` with random backpressure and long stalls, checks
                     that a stalled beat holds, and parses headers and PU records.
Scoreboard           Compares every CTU with the model in push order and applies the
                     independent checks below.
Watchdog             Fails a test that runs past its cycle limit, or that waits for results
                     with no AXI or result traffic for 200,000 cycles.
===================  ====================================================================

The AXI memory checks every request: ARSIZE 5, INCR, ARLEN at most 15, a
start aligned to 32 bytes, no burst across a 4 KB boundary, at most eight
bursts outstanding, the constant AR fields, a payload that holds while
ARVALID waits, and every byte inside one of the loaded pictures. A burst that
reads past the end of a stripe into the gap before the next one is counted
and reported.

During reset and for the two cycles after ``rst_n`` rises, the testbench
checks that ``apb_pready``, ``axi_arvalid``, ``axi_rready``, ``res_valid`` and
``irq`` are low. The power-on reset is checked from its second cycle, because
random start values reach the flops behind the reset synchronizer only at the
first clock edge. An APB access whose setup phase is the cycle in which
``rst_n`` rises must see ``apb_pready`` low in its first access cycle and high
in the next, the second edge after the rise having released the internal
reset.

Every build keeps the design's assertions and the bound checkers of
``dv/sva``, and every run starts the design from random register values.
The seed of those values is the test seed.

Expected results
~~~~~~~~~~~~~~~~

At each push the testbench resolves the descriptor from the register values
it wrote, applies the validation rules of the interface specification and,
for a valid descriptor, runs the model's ``run_ctu`` on the same planes.

The read-error flag is predicted from the window continuation rule of the
design specification. The testbench keeps its own window record, knows which
stripes each CTU fetches, and marks a window slot poisoned when the chosen
burst falls in the fetch of its stripe. A CTU is expected to carry the flag
when one of its 14 slots is poisoned, or when the chosen burst lies in its
current block. A padded stripe is built from the edge samples of stripe 0 or
of the last stripe, so its slot takes over the poison of that stripe's slot
when it is written. The testbench follows the fetch order of the design
specification for this: the stripes inside the picture, then those padded
right of it, then those padded left of it. Every chosen burst must be read
exactly once, by the CTU the prediction names. A reference error target may
not name the last stripe.

Checks
~~~~~~

Each streamed CTU is compared field by field: tag, position, both flags, PU
count, total evaluated count, and for every PU record its size, position,
vector, cost, evaluated count and charged count. These checks are applied as
well, without the model's search:

* every vector lies in -256 to 256 quarter samples,
* every cost equals the cost recomputed for the reported vector with the
  model's interpolation, SAD or SATD and rate term,
* evaluated <= charged <= cap for every PU, and charged = cap under
  DEBUG.NOSTOP,
* the records are in z-order, each is aligned to its size and inside the
  picture, and together they cover every 8x8 cell of the CTU inside the
  picture exactly once,
* a record of a size that is not enabled is a forced block, so its parent
  crosses the picture edge and no smaller size is enabled,
* a CTU with sizes 32 and 64 and 48 rows inside the picture, and whole in
  width, streams exactly the 32x32 PUs at (0, 0) and (32, 0) and the 16x16
  PUs at (0, 32), (16, 32), (32, 32) and (48, 32), has no 16x16 PU in its
  upper half, and its header's evaluated count is the sum over these six,
  so no other PU was searched,
* reserved bits are zero, ``res_last`` is on the last beat, and a header with
  the bad-descriptor flag has no records.

Each ``run`` test ends by waiting for STATUS to read 0x803 and then checks
PERF_CTUS and the sticky IRQ_STATUS events of the run.

Clips
-----

Test pictures are raw 4:2:0 clips generated by ffmpeg from lavfi sources.
``dv/tests/cases/clips.txt`` lists one clip a line (name, size, frames, pixel
format and filter graph), and ``dv/tests/make_clips.sh`` writes them to
``build/clips`` and checks each file's size. The random sources draw other
samples on another processor count, so ffmpeg runs with its processor count
and its filter threads forced to one, and the clips are the same on every
machine. The testbench takes
the luma of frame 0 as the reference and of frame 1 as the current picture,
converts both to the stripe format at random bases above 2^39 with a random
pitch padding, and checks that the stripe image converts back to the plane.

=========  ========  ==========================================================
Clip       Size      Content
=========  ========  ==========================================================
pan10      320x176   test pattern, half-sample pan, 10 bits
pan8       320x176   test pattern, half-sample pan, 8 bits
mpan10     320x176   Mandelbrot, half-sample pan, 10 bits
mpan8      256x144   Mandelbrot, half-sample pan, 8 bits
mandel10   256x144   Mandelbrot zoom, 10 bits
mandel8    256x144   Mandelbrot zoom, 8 bits
zoom10     192x128   test pattern zooming in, 10 bits
noise10    320x176   uniform noise over 0 to 1023 with a pan of (5, -3)
grain10    320x176   test pattern with noise, pan of (27, -9)
edge64     320x176   smooth noise, pan of (62, -61)
beyond64   320x176   smooth noise, pan of (-70, 67), outside the search range
flat10     192x128   one grey level, 10 bits
flat8      192x128   one grey level, 8 bits
tex10      1024x320  noise blurred with a sigma of 4 samples, pan of (9, -5)
octave10   320x176   noise blurred with sigmas of 1, 2, 4, 8 and 16 samples,
                     each scaled to the same amplitude and averaged, pan of
                     (3, -2)
octave10b  320x176   the octaves of ``octave10`` on another noise field, at
                     three quarters of the gain and weighted 3, 2, 2, 1 and 1
                     from the finest, pan of (-4, 3)
mpan10b    320x176   Mandelbrot at (-0.7453, 0.1127) and scale 0.002, pan of
                     (-11, 9) before the halving scale
=========  ========  ==========================================================

The texture clips have no ramps and no flat block. ``tex10`` serves the
targets and the partial-CTU tests, which crop it to widths the other clips do
not reach. ``octave10`` and ``octave10b`` have detail at every scale from 2
to 32 samples in every 16x16 block, as a camera picture has. ``mpan10`` and
``mpan10b`` have the Mandelbrot set's detail at many scales, with a few
smoother blocks. These four serve the planted-motion target. ``octave10b``
stays clear of the sample range, so none of its blocks saturates, and
``mpan10b`` shows the set's boundary at a deeper zoom than ``mpan10``.

The heights 176 and 112 leave 48 rows in the last CTU row, and widths such as
304 and 208 leave 48 and 16 columns in the last CTU column. A test crops a
clip with ``--size``.

Descriptor lists
~~~~~~~~~~~~~~~~

A test pushes one descriptor per CTU of its ``--ctus`` list (``all``, or
items such as ``3:1``, ``0-3:1`` and ``*:2``), or the lines of a case file in
``dv/tests/cases``. A case line gives ``ctu_x`` and ``ctu_y`` and then the
fields that differ from the command line: ``cap``, ``sizes``, ``sel``,
``lambda``, ``mvp``, ``satd``, ``hq``, ``nostop``, ``depth``, ``tag``, and the
raw picture registers ``width``, ``height``, ``pitch``, ``ref_base`` and
``cur_base`` or offsets to them (``pitch_add``, ``ref_base_add``,
``cur_base_add``). Raw picture registers may only make a descriptor invalid.
The field ``picture=N`` pushes the CTU on picture ``N`` instead, which takes
the clip frames ``N`` after the chosen reference and current frames and sits
at its own addresses, so a valid descriptor can change the picture.

The item ``edges`` pushes, eleven times over, the last row's second-to-last
CTU, the corner CTU and the CTU above the corner, so a picture whose width and
height leave partial CTUs gets the bottom, corner and right shapes.
``--walk N`` then overrides the size mask and the refinement modes of the
list. It steps through the eleven masks of two to four sizes, holding each for
one push (three with ``edges``), and gives the push the metric and search
mode number ``(m + 2p + g + N) mod 4`` (bit 0 SATD, bit 1 half then
quarter), where ``m`` is the mask index, ``p`` counts the passes over the
masks and ``g`` is the push's place among those holding the mask. Two passes
at walks 0 and 1 therefore give every mask all four modes.

The item ``inside`` belongs to planted motion. It pushes one CTU on every
shifted pair, the first from the top left in each direction whose 16x16
blocks take their source samples, with the filter margin, from inside the
picture.

Running
-------

``make test`` builds the testbench into ``build/top``, generates the clips
of both lists into ``build/clips`` and ``build/clips-8k`` and runs the list
below, each test writing PASS or FAIL to
``build/results.txt`` and its log to ``build/tests/NAME/log``. The log ends
with the counts of compared CTUs and records, the AXI traffic and the cycles
per CTU, measured from the first push to the last beat and between the last
beats of consecutive CTUs. ``make test-long`` runs whole frames of every clip
at cap 240, the targets on whole frames and longer rows of the texture clip,
and the 328-column partial picture, and writes ``build/results-long.txt``. It
is not part of CI.

A single test is run as ``build/top/top --test TEST [options]``. The options
are:

==================================  ==========================================================
Option                              Meaning
==================================  ==========================================================
``--test``                          ``run``, ``regs_reset``, ``regs_access``,
                                    ``irq_counters``, ``queue_full``, ``shadow``,
                                    ``quiesce``, ``reset_traffic``, ``op_points`` or
                                    ``push_pop``
``--name``                          name printed with the result
``--seed``                          seed of every random stream and of the start values
``--clip``                          clip name
``--clip-list``                     clip list, ``dv/tests/cases/clips.txt`` by default
``--clip-dir``                      folder of the generated clips, ``$(BUILD)/clips`` under make
``--ref-frame``, ``--cur-frame``    frames taken as reference and current picture
``--size WxH``                      picture size, cropped from the clip's top left
``--depth``                         8 or 10, the samples are shifted from the clip's depth
``--ctus``, ``--case``              descriptor list or case file
``--cap``, ``--sizes``              cap and size mask of every descriptor
``--sel``                           SIZE_SEL of every descriptor
``--lambda``, ``--mvp X,Y``         lambda and predictor of every descriptor
``--satd``, ``--hq``                SATD and half-then-quarter refinement
``--nostop``                        DEBUG.NOSTOP for every descriptor
``--random-modes``                  sizes, cap, lambda, predictor and refinement drawn per CTU
``--walk N``                        size masks and refinement modes stepped per push
``--plant``                         every 16x16 block planted at its own vector, see Targets
``--plant-range``                   largest planted vector component in samples, 64 by default
``--shift N``                       N shifted picture pairs, the list pushed on each, see Targets
``--shift-draw``                    number of vectors drawn, 16 by default
``--shift-first``                   the draw's vector taken by the first pair
``--shift-seed``                    seed of the vector draw
``--shift-range``                   integer parts drawn over -range to range - 1, 64 by default
``--shift-bands``                   a band draw of 80 vectors, 16 in each band, see Targets
``--latency MIN:MAX``               burst latency in cycles
``--arready``, ``--rvalid``         percentage of cycles without a stall
``--zero-latency``                  no latency and no stalls
``--res-ready``                     percentage of cycles with ``res_ready`` high
``--res-stall``                     long ``res_ready`` stalls per thousand cycles
``--error``                         ``ref:STRIPE`` or ``cur:STRIPE:ROW``, optionally followed
                                    by ``one`` for a single beat and ``decerr`` for DECERR.
                                    ``ref/N`` and ``cur/N`` name picture ``N``
``--check-passes``                  checks the model's pass count of every PU against its bound
``--cycles-per-ctu-limit``          fails when the cycles between last beats exceed the limit
``--print-cycles``                  prints the cycles between the last beats of every CTU
``--target``, ``--target-limit``    ``worst_case``, ``average``, ``traffic`` or ``planted``,
                                    measured against the limit as Targets describes
``--target-row``                    the one row that the average counts
``--require-edge48 N``              fails unless the 32-and-64 check over 48 rows ran on N CTUs
``--require-tie64 N``               fails unless the model ties the 64x64 block with its split
                                    on N whole CTUs
``--dry-run``                       runs only the expected path and the independent checks
``--verbose``                       prints every CTU and PU record
==================================  ==========================================================

Targets
-------

Each target test prints its figures as ``target NAME: measured X, limit Y``
and fails when a figure is worse than the limit. A target that is missed stays
a failing test in the known-issues list. Each target has one measurement,
chosen from the stimulus that the requirement implies. Harder stimulus runs
as stress cases, which hold the same limits and are listed in the known
issues where they miss them.

Throughput is measured over whole CTU rows, pushed as fast as the queue takes
them, with the memory's random latency and stalls and with ``res_ready``
always high, because backpressure belongs to the consumer. A row is a run of
valid pushes with one ``ctu_y``. Its cycles run from its first push, or from
the last beat of the row before when that is later, to the last beat of its
last CTU. The first row therefore carries the pipeline fill, every row
carries its own row-start reload, and no cycle is charged to two rows.

==============  ===========================================  ======================================  ============
Target          Stimulus                                     Figure                                  Limit
==============  ===========================================  ======================================  ============
worst case      ``tex10`` at 448x128, two rows of seven      the largest interval between the last   3,900
                CTUs in one stream, all sizes, cap 240,      beats of consecutive CTUs, and the
                SATD, 48 positions, DEBUG.NOSTOP             worst row, in cycles per CTU
average         row 1 (120 CTUs) of every clip of            cycles over CTUs of row 1, summed over  1,975
                ``clips_8k.txt`` at 7680x128, after the      every clip
                last four CTUs of row 0, all sizes, cap
                240, SATD, 48 positions, lambda 1.0,
                predictor zero
planted motion  64 pictures, each a clip frame shifted by    16x16 PUs that carry the planted        at least 95%
                one vector, 16 on each of ``octave10``,      vector, among those whose source lies
                ``mpan10``, ``octave10b`` and ``mpan10b``    inside the picture, in percent
                at 256x176, vectors within -16 to 15.75
                samples, sizes 8 and 16, cap 240, lambda
                0, predictor zero, SAD, 48 positions
traffic         row 2 of ``tex10`` at 448x320 and 10 bits    AXI beats times 32 bytes per CTU,       6 GB/s
                                                             times 8,160 CTUs and 30 frames
==============  ===========================================  ======================================  ============

Worst case
~~~~~~~~~~

The worst case is measured both ways. Every interval between the last beats
of consecutive CTUs must stay within the limit, the first CTU of the stream
excepted because it has no earlier beat, so a row's first CTU, which reloads
its window, counts on its own. Each row's cycles per CTU must stay within the
limit as well. Under DEBUG.NOSTOP the scoreboard asserts that every PU record
is charged the cap.

The worst case measured by ``make test`` (``top_target_worst_case``) has a
worst row of 2,398 cycles per CTU, and its largest interval is 3,416 cycles,
at the first CTU of row 1, whose reload finishes its last ten stripes only
after the previous CTU has released its window. Before the reload overlap
this interval was 4,614 cycles.

Average
~~~~~~~

The limit of 1,975 cycles is the 4320p30 budget, 480 MHz over 120 x 67.5 x 30
CTUs a second, so the average is measured on rows of 120 CTUs, as a 4320p
picture has them. A row's first CTU reloads its window, and that reload
weighs 24 to 40 times more in the three to five CTUs of a CI clip's row than
in a 4320p row.

Each clip of ``dv/tests/cases/clips_8k.txt`` repeats the top 128 rows of a
content clip side by side to 7680 samples at 10 bits, so a row holds 120 CTUs
and every CTU sees the content and motion that it sees in the CI clip.
``mandel8`` has no such clip because it differs from ``mandel10`` only in its
sample format. The target measures row 1 of every clip, the twelve of the
list, none left out. The run pushes CTUs 116 to 119 of row 0 and then the
whole of row 1 in one stream, so row 1 starts with its reload behind a row
that is still being searched, as every row of a picture but the first does.
Only row 1 counts (``--target-row 1``), and the run fails unless that row is
whole and follows another. Every CTU of both rows is compared with the model.
Each clip is one test (``top_average_CLIP_8k``), printing its cycles and
CTUs, and ``top_target_average`` sums them with ``dv/tests/average.awk``. It
fails when a clip test is missing or failed, or when the sum is above 1,975.
The clips are generated by ``make test`` into ``build/clips-8k``.

The short-row stress case keeps the measurement of the CI clips' own rows.
``top_short_rows_CLIP`` runs rows 0 and 1 of one content clip, in the modes
of the target, and ``top_stress_short_rows`` sums them and holds
them to 1,975. The texture and planted-motion clips are left out of it.

Planted motion
~~~~~~~~~~~~~~

For planted motion, ``--shift`` makes each picture pair from one clip frame,
the reference, and that frame shifted as a whole by one quarter-sample
vector, the current picture. The model's ``shift_plane`` computes the shift
with its ``predict``, the luma sample interpolation of H.265 (8-tap filters,
the intermediate shifts of the standard and the rounding of default weighted
prediction back to the bit depth), so the expected vector does not depend on
the design. Pair ``p`` of a run takes clip frame ``p`` mod 3 as its
reference.

Every block of 16 pairs in a draw gets the 16 fractional phases in a shuffled
order, and the integer parts on each axis come from as many equal strata of
``-range`` to ``range - 1`` samples as the draw has vectors, one stratum a
pair in a shuffled order, drawn uniformly inside it.

The target's content has detail at every scale in every 16x16 block, as
camera pictures have it: ``octave10``, ``mpan10``, ``octave10b`` and
``mpan10b``. Each clip takes a draw of its own of 16 vectors at range 16, so
the integer parts lie in 16 strata of two samples over -16 to 15 on both
axes, every phase occurs once a clip, and every vector lies within the reach
of the first search's dense expansions (the rings at 1, 2, 4 and 8 and the
diamond at 16). The seeds are 1 for ``octave10``, 2 for ``mpan10``, 3 for
``octave10b`` and 4 for ``mpan10b``. Each clip's run (``top_planted_CLIP``)
has 16 pairs, cropped to 256x176.

Each pair pushes one CTU, the first from the top left in each direction
whose 16x16 blocks take their source samples, with the filter margin, from
inside the picture (the item ``inside``), in the modes of the table. A 16x16
PU is counted when its source block, widened by three samples before and four
after on an axis with a fraction, lies inside the picture. Other PUs are left
out, because the edge padding makes their vector ambiguous, and their number
is printed. The block reports only the chosen partition, so sizes 8 and 16
are enabled with lambda 0. A 16x16 PU that finds its vector then costs 0, and
the merge keeps it because *own* wins an equal cost. Every hit therefore
appears in the partition, and a block that shows 8x8 PUs or another vector is
a miss. Each miss is printed with its pair, position, the planted vector and
what the block reported, and the run checks that no counted block is flat.
Each clip's run prints its pairs and its figure without holding the limit,
and ``top_target_planted`` sums the clips with ``dv/tests/planted.awk`` and
holds the limit.

The full-range stress case keeps the measurement over the whole search
range. It takes one draw of 16 vectors at range 64 on seed 1: pairs 0 to 3
go to ``noise10``, 4 to 7 to ``grain10``, 8 to 11 to ``mpan10`` and 12 to 15
to ``octave10`` (``top_planted_range_CLIP``), and
``top_stress_planted_range`` sums them and holds them to 95%. On white noise
the SAD has no slope toward the true vector, so a search of at most 240
candidates in a window of 129 x 129 positions lands on a displaced block only
by chance, at most 240 / 16,641 (1.4%), and this stimulus cannot measure the
requirement.

With ``--plant`` every 16x16 block of the current picture is instead the
reference predicted at a quarter-sample vector of its own, each component
drawn uniformly within +-64 samples. A vector that would take whole sample
columns or rows from beyond the picture edge is drawn again.
``top_stress_planted_blocks`` runs it on ``tex10`` at 448x128 in the same
modes and holds it to the same 95%. It is a stress case, harder than the
requirement's whole-picture shift.

Search reach
~~~~~~~~~~~~

``top_planted_bands_CLIP`` shows how far the search from the zero vector
reaches. It takes a band draw of 80 vectors over the whole +-64 range on seed
5 (``--shift-bands``), 16 in each band of the larger vector component, in
whole samples rounded down: 0 to 3, 4 to 7, 8 to 15, 16 to 31 and 32 to 64.
Each block of 16 has every phase once, and its integer parts are drawn
uniformly on both axes until the vector falls in its band. A uniform draw
over the range would put one vector in 256 in the lowest band. The runs cover
the four target clips and ``noise10`` and ``grain10``, in the modes of the
target, and count PUs as the target does. They run the model alone
(``--dry-run``), because they characterize the search and hold no limit, and
every CTU of the target and stress runs compares the design with the same
model. ``top_planted_bands`` prints the table of hits per clip and band.

Traffic
~~~~~~~

The traffic figure counts every beat at the AXI port, reads past a stripe's
end included, in units of 10^9 bytes. A continuing CTU fetches four stripes
of 200 rows and its current block, so the bytes per CTU of a whole row do not
depend on its length. Row 2 of a 320-row picture has its window whole in
height, as every 4320p row but the first and last has.

Long runs
~~~~~~~~~

``make test-long`` measures the targets and stress cases on longer rows and
whole frames: the worst case on 1024x128 (16 CTUs a row), the full-range
stress case on a draw of 64 vectors on seed 2, all 64 pairs on each of its
four clips (``top_long_planted``), the per-block stress case on the whole
texture clip and on ``edge64``, traffic on a row of 16 CTUs, and the average
on whole frames of every content clip.

``make test-long-8k``, which ``make test-long`` also runs, measures rows 0
and 1 of every clip of ``clips_8k.txt``, each row a run of its own from an
idle block, in the modes of the average and with the memory's random
latency. Row 0 carries the pipeline fill and row 1 its reload without a row
before it. A clip's figure is printed by ``top_long_average_CLIP_8k`` and is
not held to the limit, and ``top_long_target_average_8k`` sums every row of
every clip and fails above 1,975.

Figures
~~~~~~~

Every figure below was measured on the release RTL, which this test plan's
changes leave as it was, by the make target named with it. The tests of
``make test`` compared every CTU with the model and matched on all of them.

The average per clip, in cycles per CTU. The target column is ``make test``
(``top_average_CLIP_8k`` and ``top_target_average``), the short-row column
``make test`` (``top_short_rows_CLIP`` and ``top_stress_short_rows``), and
the last column ``make test-long-8k``, whose rows each start from an idle
block. The 7680-wide clips are all at 10 bits, so ``pan8``, ``mpan8`` and
``flat8`` run at 8 bits only in the short rows. The target passes at 1,849
cycles per CTU. Three clips are above 1,975 on their own, ``mpan10``
(2,026), ``edge64`` (1,992) and ``beyond64`` (2,072), and the limit holds for
the sum over every clip. The short rows stay at 2,163, because each row's
first CTU takes about 3,000 cycles while its reload finishes.

``make test-long-8k`` ran on the release RTL with the release testbench, in
parts to share the machine: its own run took the rows of the first six clips
and row 0 of ``flat10``, and the other eleven rows ran as the make targets of
their rows (``test-top_long_average_CLIP_8k_rowN``), summed with
``dv/tests/average.awk`` as the target sums them. Every row passed and
matched the model, and the 24 rows measured 1,853 cycles per CTU. The figure
of 1,805 given before was measured before the refinement area change and on
clips generated with another processor count.

==========  ==================  ==================  ==================
Clip        Target, row 1 at    Short rows, rows 0  7680 wide, rows 0
            7680 wide           and 1               and 1 alone
==========  ==================  ==================  ==================
pan10       1,694               1,978               1,690
pan8        1,892               1,937               1,831
mandel10    1,853               2,275               1,860
mandel8     no clip             2,233               no clip
zoom10      1,562               2,020               1,557
noise10     1,710               2,038               1,705
grain10     1,854               2,218               1,914
flat10      1,845               1,942               1,839
flat8       1,845               1,840               1,839
mpan10      2,026               2,411               2,050
mpan8       1,838               2,247               1,874
edge64      1,992               2,362               2,018
beyond64    2,072               2,392               2,060
all clips   1,849               2,163               1,853
==========  ==================  ==================  ==================

The planted-motion target, measured by ``make test`` (``top_planted_CLIP``
and ``top_target_planted``). The design matched the model on every CTU, so
the model alone gives the same figures.

==========  ==========================  ==========================
Clip        Vectors                     16x16 PUs exact
==========  ==========================  ==========================
octave10    16 within +-16, seed 1      189 of 256 (73.8%)
mpan10      16 within +-16, seed 2      154 of 256 (60.2%)
octave10b   16 within +-16, seed 3      155 of 256 (60.5%)
mpan10b     16 within +-16, seed 4      109 of 256 (42.6%)
all clips                               607 of 1,024 (59.3%), none
                                        left out
==========  ==========================  ==========================

The full-range stress case, measured by ``make test``
(``top_planted_range_CLIP`` and ``top_stress_planted_range``) with the same
figures as on release 1.0, where it was the target.

==========  =========  =====================  ==========================
Clip        Pairs      Vectors                16x16 PUs exact
==========  =========  =====================  ==========================
noise10     0 to 3     draw of 16, seed 1     0 of 64 (0.0%)
grain10     4 to 7     draw of 16, seed 1     1 of 64 (1.6%)
mpan10      8 to 11    draw of 16, seed 1     15 of 64 (23.4%)
octave10    12 to 15   draw of 16, seed 1     6 of 64 (9.4%)
all clips                                     22 of 256 (8.6%), none left
                                              out
==========  =========  =====================  ==========================

The search reach, measured by ``make test`` (``top_planted_bands``) on the
model: the 16x16 PUs with the exact vector among the 256 of each band, by the
larger vector component in whole samples.

==========  ==============  ==============  ==============  ==============  ==============
Clip        0 to 3          4 to 7          8 to 15         16 to 31        32 to 64
==========  ==============  ==============  ==============  ==============  ==============
octave10    256 (100.0%)    211 (82.4%)     186 (72.7%)     98 (38.3%)      39 (15.2%)
mpan10      233 (91.0%)     176 (68.8%)     167 (65.2%)     150 (58.6%)     66 (25.8%)
octave10b   255 (99.6%)     189 (73.8%)     149 (58.2%)     81 (31.6%)      20 (7.8%)
mpan10b     210 (82.0%)     131 (51.2%)     80 (31.2%)      63 (24.6%)      21 (8.2%)
noise10     156 (60.9%)     31 (12.1%)      6 (2.3%)        18 (7.0%)       2 (0.8%)
grain10     179 (69.9%)     59 (23.0%)      34 (13.3%)      28 (10.9%)      9 (3.5%)
all clips   83.9%           51.9%           40.5%           28.5%           10.2%
==========  ==============  ==============  ==============  ==============  ==============

``make test-long`` ran on the release RTL with the release testbench. Every
run of its list passed but the two per-block stress cases and the whole-frame
average, which hold their limits as stress cases do: the per-block case
measured 221 of 1,280 16x16 PUs (17.3%) on the whole texture clip and 74 of
220 (33.6%) on ``edge64``, and the average over whole frames of every content
clip (``top_long_average``) measured 2,012 cycles per CTU, a figure of short
rows of three to five CTUs. The worst case on rows of 16 CTUs measured a
largest interval of 3,406 cycles and a worst row of 2,221, and traffic 5.20
GB/s. Its four runs of the full-range draw of 64 vectors
(``top_long_planted``) and the sum over them were stopped before they ended,
to leave the machine to ``make test``, and have no figure.

Test plan
---------

Requirement names refer to the requirements' corner cases and targets, and
R-numbers to the findings of the design review.

============================  =============================================================  ==================================
Test                          Stimulus and check                                             Covers
============================  =============================================================  ==================================
top_regs_reset                every register after reset, PUSH reads 0, irq low              reset values
top_regs_access               masks, byte strobes, address bits 1:0, PSLVERR on unmapped     register access rules
                              addresses and on writes to read-only registers, no effect
top_irq_counters              CTU_DONE, CTU_ERROR and QUEUE_LOW with watermarks 0, 2 and     interrupts and counters
                              8, RW1C, the enable mask, PERF_CTUS, PERF_BUSY, PERF_CLEAR
top_queue_full                eight pushes under STOP with exact STATUS, a ninth push        push with the queue full
                              answered PSLVERR with OVERFLOW, then the eight stream out
top_shadow                    OP_C6, OP_C10, DEBUG and staging registers rewritten after     R9, a mode change in mid-frame
                              pushes, one push invalid through OP_C6
top_quiesce                   STOP then IDLE with descriptors held and exact QUEUE_FREE,     R8, quiescing
                              no traffic while stopped, restart, a reset drops held ones
top_reset_traffic             reset with bursts outstanding and reset inside a streamed      R8, reset
                              CTU, an APB access in the first cycle after each, then a
                              clean run next to the last window held
top_invalid_middle            invalid descriptors of every rule between valid ones           R10, descriptor validation
top_invalid_row_break         row breaks crossed with two invalid descriptors, with valid,   R10, window reload, read errors
                              invalid, valid, and with picture changes, one with two
                              invalid descriptors, and reloads of two further pictures
                              with SLVERR and DECERR, whole and single-beat, in their four
                              lowest stripes and in the stripes that fall in the slots the
                              previous CTU leaves free
top_push_pop                  STOP holds invalid descriptors, some behind a valid one, and   a push in the cycle a descriptor
                              pushes follow its clear back to back at offsets of 0 to 5      leaves the queue
                              cycles, QUEUE_FREE exact after each round
top_exact_pan10_sad           bit-exact, 10 bits, SAD, 48 positions                          conformance
top_exact_pan8_satd_hq        bit-exact, 8 bits, SATD, half then quarter                     conformance
top_exact_mpan10_satd         bit-exact, bottom CTU row of 48 rows                           conformance, partial CTUs
top_exact_mpan8_sad_hq        bit-exact, 8 bits, nonzero predictor                           conformance
top_exact_mandel10_satd_hq    bit-exact on zoom content                                      conformance
top_exact_mandel8_sad         bit-exact, lambda 0, bottom row of 16 rows                     conformance, partial CTUs
top_mode_change               modes, predictors and bit depth change between neighbours      a mode change in mid-frame
top_random_modes              random sizes, cap, lambda, predictor and refinement per CTU    a mode change in mid-frame
top_edge_partial              right column of 48 and bottom row of 48                        partial CTUs
top_edge_narrow               right column of 16 and bottom row of 48                        partial CTUs
top_corners                   the four corner CTUs with predictors and zoom pulling out      windows clipped at picture corners
top_flat_lambda0              flat picture, every candidate ties                             flat content
top_tie_64                    flat picture at lambda 0 with six size masks that hold 64x64   a 64x64 tie in a whole CTU
                              and a smaller size, the model ties the 64x64 block with its
                              split on all six whole CTUs
top_flat_mvp                  flat picture, lambda and predictor nonzero                     flat content
top_noise_full10              noise over 0 to 1023, largest lambda, extreme predictor        full-scale 10-bit content
top_noise_full10_satd         noise over 0 to 1023 with SATD                                 full-scale 10-bit content
top_backpressure              results accepted in 8 percent of cycles, long stalls, memory   R3, result backpressure
                              without latency, pushes without APB gaps
top_slow_memory               burst latency of 150 to 200 cycles, ARREADY and RVALID         memory latency
                              mostly stalled
top_tiny_picture              a 16x16 picture, every window stripe and row padded            windows clipped at picture corners
top_strip_row                 a picture 16 rows high, five CTUs                              partial CTUs
top_strip_column              a picture one stripe wide, three CTUs                          partial CTUs
top_tight_pitch               PITCH equal to the stripe size, every CTU of an 8-bit          memory format
                              picture with random modes
top_read_errors               SLVERR on all beats of a reference burst and on one beat of    read errors
                              a current burst, exactly the predicted CTUs flagged
top_read_errors_decerr        DECERR and single-beat errors at 8 bits                        read errors
top_read_error_stripe0        SLVERR on reference stripe 0 in the first reload, a single-    read errors at the left edge
                              beat DECERR on it in a reload at ``ctu_x`` 1 and a single
                              beat in a row-start reload below the first row, each
                              padding stripes from the failed stripe
top_r2_runs                   two rows of five consecutive CTUs on noisy content             R2
top_r3_fme_race               cap 1 with SATD on a memory without latency or stalls          R3
top_r4_edge_walk              pan beyond the range at cap 240, model pass bound              R4
top_r4_edge_near              pan of (62, -61) at cap 240, model pass bound                  R4
top_r11_nostop                DEBUG.NOSTOP on static noise, every PU charged the cap,        R11
                              cycles per CTU at most 3,900
top_sizes_walk10_a            the eleven size masks over 22 CTUs at 10 bits with the metric  size subsets, a mode change in
                              and search rotating, walk 0, rows of 48 included               mid-frame
top_sizes_walk10_b            the same on noisy content at walk 1, so every mask meets       size subsets
                              every metric and search at 10 bits
top_sizes_walk8_a             the eleven masks over 22 CTUs at 8 bits, walk 0                size subsets
top_sizes_walk8_b             the eleven masks over 24 CTUs at 8 bits, walk 1                size subsets
top_op_points                 OP_C0, OP_C6 and OP_C10 selected through SIZE_SEL, rewritten   R9, operating points, a mode
                              with DEBUG.NOSTOP once two CTUs are in search and others       change in mid-frame
                              queued, again while CTUs stream, one push invalid
top_caps                      caps 1, 2, 16, 17 and 240 over size masks, NOSTOP and both     candidate cap, R4, R11
                              bit depths, model pass bound
top_partial_w200              every mask on the bottom, corner and right CTUs of a 200x176   partial CTUs, R12, S1
                              picture at 8 bits (8 columns and 48 rows left)
top_partial_w216              the same on 216x112 at 10 bits (24 columns, 48 rows)           partial CTUs, R12, S1
top_partial_w240              the same on 240x176 at 10 bits (48 columns, 48 rows)           partial CTUs, R12, S1
top_edge48_sizes_32_64        sizes 32 and 64 on a bottom row of 48 rows, the exact          S1, partial CTUs
                              partition and evaluated count on all five CTUs
top_cycles_8_16               sizes 8 and 16 at cap 240 with NOSTOP and res_ready always     R6, 8x8 pass issue, contexts
                              high, the cycles of every CTU printed
top_target_worst_case         worst-case target, the largest interval between last beats     R5, R11, worst-case target
                              and the worst row, see Targets
top_average_CLIP_8k           row 1 of one 7680-wide clip after the last four CTUs of row    average target
                              0, one test a clip
top_target_average            average target over the clip tests, see Targets                R5, average target
top_short_rows_CLIP           rows 0 and 1 of one content clip in the average's modes, one   average, short-row stress case
                              test a clip
top_stress_short_rows         the short rows of every content clip held to 1,975             average, short-row stress case
top_planted_CLIP              16 pictures of one clip shifted by one vector each within      planted-motion target
                              -16 to 15.75, one CTU a picture, misses and left-out PUs
                              printed, one test a clip
top_target_planted            planted-motion target over the clip tests, see Targets         planted-motion target
top_planted_range_CLIP        four pictures of one clip shifted by vectors over +-64         planted motion, full-range stress
top_stress_planted_range      the full-range pictures of four clips held to 95%              planted motion, full-range stress
top_planted_bands_CLIP        80 pictures of one clip, 16 in each band of the larger vector  search reach
                              component, model alone
top_planted_bands             the table of hits per clip and band                            search reach
top_stress_planted_blocks     every 16x16 block of ``tex10`` planted at its own vector       planted motion, stress case
                              within +-64, see Targets
top_target_traffic            reference traffic, see Targets                                 reference traffic
============================  =============================================================  ==================================

Every test starts the design from random register values, and runs with
random backpressure, memory latency and stalls unless its row says
otherwise.

Coverage
--------

``make coverage`` measures line, branch and functional coverage with
Verilator, because the simulator counts none. It builds the top-level
testbench once with every assertion, the bound checkers, and the cover points
and covergroups of ``dv/sva/alt_me_cover.sv``. Modules are not inlined in that
build, so that engines and banks of one size share their code. Each unit
testbench that a run needs is built once, without optimization, and tests
that differ only in their seed share a model. The target runs the tests
listed in ``dv/coverage/coverage.mk``, merges their data and writes the
figures of every file of ``rtl/`` and of the whole design to
``build/coverage/summary.txt``, with the uncovered lines in
``build/coverage/uncovered.txt``. It prints the line, branch, cover point and
bin figures, and fails when:

* the lines or the branches of ``rtl/`` are below 90%,
* a cover point is missed, or a covergroup bin that is not excluded,
* an excluded bin is hit,
* the data holds no line, branch, cover point or bin of the cover file,
* a run fails that the known issues do not list.

``make coverage-all`` runs every test of ``make test`` in the same way, but
for the 7680-wide rows of the average target, which take ten minutes each
without coverage, and the band runs, which run the model alone. It is not
part of CI. The list of ``make coverage`` was chosen from the data of each
of its runs: runs were taken in order of the points they add per second of
run time, until the list reached every line, branch, cover point and bin that
the whole set reached, and runs that the others made redundant were then
dropped. The cover tests below are always in the list. A test that leaves
the list still runs in ``make test``.

A line is covered when a statement block that contains it has run. The
branches are both arms of every ``if`` and of every conditional operator, and
case items count as lines. Points are merged over instances, parameter copies
and runs, so a line is covered once any instance reaches it in any test.
Continuous assignments carry no point.

``dv/coverage/exclusions.txt`` lists the excluded lines and bins, each with
its reason: functions that are evaluated only at elaboration, state defaults
that only an unused encoding reaches, function arms that end in a
``return``, and cross bins that no descriptor can reach. Verilator 5.052
never counts a function arm that ends in a ``return`` even when it runs, so
those arms are checked only through the results.

Cover points
~~~~~~~~~~~~

The cover points observe the nets between the units of ``alt_me_top`` and its
ports. The slide and reload labels of a window fetch follow the window
continuation rule of the design specification, applied to the descriptors
that leave the queue.

==============================  ==============================================================
Cover point                     Event
==============================  ==============================================================
``c_ctu_interior``              a whole CTU with a neighbour on every side
``c_ctu_top_left``              the CTU at (0, 0), whose window is clipped on two sides
``c_ctu_bottom_right``          the last CTU of the picture
``c_ctu_one_stripe``            a CTU with 16 columns in the picture
``c_ctu_forced``                a searched block of a size that is not enabled
``c_desc_invalid``              an invalid descriptor leaves the queue
``c_desc_slide``                a CTU continues the window
``c_queue_full_push``           a push refused with the queue full
``c_push_with_pop``             a push accepted in the cycle a descriptor leaves the queue
``c_stop_held``                 STOP with descriptors held and STATUS.IDLE high
``c_error_flag_streamed``       a header with the read-error flag is taken
``c_nostop_at_cap``             a PU under NOSTOP charged exactly its cap
``c_cap_reached``               a PU without NOSTOP that reaches its cap
``c_stopped_early``             a PU that stops below its cap
``c_tie_*``                     own and split cost equal in the merge of a whole CTU, at
                                16x16, 32x32 and 64x64
``c_vector_at_range``           a PU vector at -256 or 256 quarter samples
``c_vector_quarter``            a PU vector at odd quarter samples in both directions
``c_eight_outstanding``         eight bursts outstanding
``c_result_stall``              ``res_valid`` held for 32 cycles without ``res_ready``
``c_reset_with_bursts``         ``rst_n`` falls with bursts outstanding
``c_reset_with_result``         ``rst_n`` falls with a result beat offered
``c_apb_after_reset``           an APB setup phase in the first cycle after ``rst_n`` rises
==============================  ==============================================================

Covergroups
~~~~~~~~~~~

The covergroups sample a valid descriptor as it leaves the queue for the CTU
controller, and a fetch command as it ends with an error response. Every
cross is plain, so every combination of its points' bins is a bin. Verilator
5.052 ignores ``binsof`` and returns 0 from ``get_coverage()``, so the
summary reads each bin's count from the coverage data, and a cross bin that
cannot be reached is excluded by name.

=============  ===============================  =====================================================
Covergroup     Sampled when                     Points and bins
=============  ===============================  =====================================================
``cg_desc``    a valid descriptor leaves the    ``cp_sizes``: the eleven masks of two to four sizes.
               queue                            ``cp_cap``: caps 1, 2, 16, 17, 239 and 240.
                                                ``cp_nostop``: DEBUG.NOSTOP clear and set.
                                                ``cp_depth``: 8 and 10 bits.
                                                ``cp_metric``: SAD and SATD.
                                                ``cp_search``: all 48 positions, and half then
                                                quarter.
                                                ``cp_edge``: a whole CTU, a CTU cut by the right
                                                edge, by the bottom edge or by both, and a narrow
                                                CTU with 16 columns or fewer in the picture.
``cg_change``  a valid descriptor leaves the    ``cp_change``: the same modes, lambda and predictor
               queue after another since reset  as the valid descriptor before, or a change of the
                                                size mask, cap, bit depth, metric, search, NOSTOP,
                                                lambda or predictor (one bin each).
                                                ``cp_window``: the CTU slides or reloads the window.
``cg_error``   a fetch command ends with an     ``cp_phase``: the current block, the window stripes
               error response                   of a continuing CTU, and those of a reload.
                                                ``cp_depth``: 8 and 10 bits.
=============  ===============================  =====================================================

=================================  ====  ==========================================================
Cross                              Bins  Reached by
=================================  ====  ==========================================================
``cg_desc.x_sizes_refinement``     88    size mask, bit depth, metric and search, from the walks of
                                         the size-subset tests
``cg_desc.x_edge_sizes``           55    edge case and size mask, from the partial-CTU tests
``cg_desc.x_edge_depth``           10    edge case and bit depth
``cg_desc.x_cap_nostop``           12    cap and NOSTOP
``cg_change.x_change_window``      18    change and window, the bit depth with a slide excluded
                                         because the continuation rule compares the bit depth
``cg_error.x_phase_depth``         6     phase and bit depth of the failed fetch
=================================  ====  ==========================================================

Cover tests
~~~~~~~~~~~

The tests of ``dv/tests/cover/tests.mk`` reach the bins that no other test
reaches. They run in ``make test`` and ``make coverage`` and are checked
against the model like every other top-level test.

=====================  =================================================================
Test                   Stimulus
=====================  =================================================================
top_cover_cap239       three CTUs of ``mpan8`` at cap 239, one of them with NOSTOP
top_cover_edges8       whole, right, bottom and corner CTUs of a 240x112 picture at 8
                       bits (48 columns and 48 rows left)
top_cover_errors       a row of three CTUs at 10 bits and one at 8 bits, with an error in
                       the reload of each row, in the slide of its third CTU and in the
                       current block of one CTU, every error the first burst of its stripe
=====================  =================================================================

Figures
~~~~~~~

The figures below were measured by ``make coverage`` in the release 1.1 run
of ``.ci/run``, with the exclusions of ``dv/coverage/exclusions.txt`` applied
to its data. Excluded points are left out of the counts.

==================  ==================
Figure              Measured
==================  ==================
Lines of ``rtl/``   2,044 of 2,044
                    (100.0%)
Branches of         794 of 796
``rtl/``            (99.7%)
Cover points        24 of 24
Covergroup bins     234 of 234, 1
                    excluded
==================  ==================

The two branches missed are taken only by a reduced-lane build of the
refinement cost unit, which the block never instantiates: the skip of a step
outside the current lane group (``alt_me_fme_cost``) and the repeat of a pass
(``alt_me_interp``). The unit tests fme_lanes1_n64 and fme_lanes3_n8 build
such a unit, but the coverage run does not. The release 1.0 figures were
2,042 of 2,042 lines and 792 of 792 branches.

The partition's header state waiting for its header push,
is reached by ``partition_16`` since its testbench holds result headers back.
It adds two phases to the partition unit testbenches: long result stalls of
100 to 400 cycles with short bursts between them, so that the stream stops
while the next CTU is merged, and jobs offered in 1% of cycles, so that every
engine is done before its job arrives. Before them the three partition tests
reached 65 of the unit's 66 branches, and ``partition_16`` alone 63.

``make coverage`` has 18 runs: the top-level tests that the list in
``dv/coverage/coverage.mk`` names, among them the three cover tests and the
directed tests of the two cover points that had been missed
(``top_push_pop`` and ``top_tie_64``), and the unit tests
``ctu_ctrl_one_engine`` and ``partition_16``, which each reach branches that
no top-level test reaches. The list was chosen from the data of ``make
coverage-all``, which is not part of CI. That target last ran before the
release's changes to the CTU controller, the TZ engine and the refinement,
when the TZ engine's unit testbenches still failed under Verilator, and it
has not been run on the release.

``make coverage`` was timed on two cores of a shared eight-core machine
(``taskset -c 0,1``), whose load average was 5 to 10 during the run. The
top-level build took 6 minutes (627 s of processor time) and the rest 3
minutes, in which the two unit models were built and the 16 runs ran, the
longest for 24 s. In a run of ``.ci/run`` on two cores of the same machine
under a load average near 14, the target took 16.5 minutes, 785 s of them in
the top-level build. CI runs the target after ``make test``, whose clips it
uses. With the run-time code built at -O2, ``make coverage-all`` ran its 102
runs in 20 minutes with four jobs on the same machine under a load average of
20 to 27. The run with the new partition phases used one job on a machine
under a load average of 7 to 13 and took 27 minutes, 18 of them in the
top-level build.

Formal proofs
-------------

``make formal`` proves, with SymbiYosys, the properties of seven units that
random simulation reaches least often. Each unit has a wrapper in
``dv/formal``: a small top that instantiates the unit, or the part of it that
holds the property, at a reduced size, drives its inputs under assumptions that
describe what its neighbours do, and checks the properties with immediate
assertions. A job has one task per size. The tasks run at once, each in its own
folder under ``build/formal``, and the target prints one line per task with its
name, mode, depth and result. It fails on any result other than a pass, and on
a task that does not run or does not finish within 15 minutes. The whole target
took six minutes on an eight-core machine shared with other jobs, most of it in
the cover task of the CTU controller. The fetcher and register proofs took 26
and 1 seconds.

The properties are proved by k-induction of depth 1 (mode ``prove``, depth 1),
which holds in every state the wrapper can reach and not only up to a depth.
Each wrapper also asserts invariants on the internal state of its unit (queue
pointers against occupancy, the descriptors in flight against the pop order,
the slot states against the progress of the engines, the commands in flight
against the window of each slot, the read position of the unpacker against the
beats it has taken and its row against the fills, the charge and pass counts
of each TZ context), which make the properties inductive at depth 1. The
invariants are proved with the properties. A failed property is reported with
its step and a trace in the task folder. An induction step that fails without
a counterexample ends as unknown, which fails the target as well. The register
and fetcher jobs map the ROMs that Yosys infers from constant case statements
to logic before the proof (``memory_map -rom-only``), because an unmapped ROM
has free contents in the induction step.

Each job also has a cover task (mode ``cover``), a bounded search that must
reach the cases of its properties in one trace within the stated depth, so that
the assumptions cannot leave a proof vacuous. The cover of the CTU controller
runs on one row of valid descriptors against a fetcher that completes every
command in the next cycle, which brings the trace down to 38 cycles. The merge
of a fetched CTU takes about 90 cycles, beyond the reach of a cover in the time
available, so the partition cover streams a bad descriptor only.

The fetcher proof takes the command queue, the read data queue, the unpacker
and the store writer of ``alt_me_fetch``, with the read channel glue of the
fetcher copied into the wrapper. The wrapper hands over unpack commands as the
planner builds them from one stripe (window or current block, padded or not, 8
or 10 bits, any start chunk, one to four fetched rows) in any order, and an
abstract memory returns the beats of the queued commands in order, with random
stalls that hold the beat, and may answer SLVERR or DECERR on any beat. A
padded stripe takes no beats and is written as 25 fills of eight rows from the
four edge banks, while a stripe read from memory is written two rows at a time.
One command chosen by the solver is followed from its push to its done pulse.
The register proof drives the APB port freely and follows one accepted push
chosen by the solver through the descriptor queue.

Every property is also written as a concurrent assertion in the checker of its
unit in ``dv/sva``, so each simulation that binds the checkers checks it as
well. Where the wrapper follows one token, the checker keeps a copy of every
entry in push order and compares each one that leaves, which is the token
argument applied to every entry. The invariants on internal state are aids to
the induction and are not repeated in simulation.

=====================  =========================================  ================  ===========  ===============================
Tasks                  Properties                                 Size              Mode, depth  Concurrent assertions
=====================  =========================================  ================  ===========  ===============================
``fifo_entries*``      A push chosen by the solver leaves with    width 4, depth    prove, 1     ``alt_fifo_sva``:
                       its data after exactly the entries held    1, 3, 4 and 16                 ``a_out_in_order``,
                       when it went in, so nothing is lost,                                      ``a_count_is_occupancy``,
                       duplicated or reordered. The count equals                                 ``a_no_push_when_full``,
                       the occupancy, and ``in_ready`` and                                       ``a_ready_when_not_full``,
                       ``out_valid`` follow it.                                                  ``a_no_pop_when_empty``,
                                                                                                 ``a_valid_when_not_empty``
``fetch_issue_prove``  At most eight bursts are outstanding.      full, runs of 1   prove, 1     ``alt_me_fetch_sva``:
                       ARVALID holds with a stable address and    to 255 beats at                ``a_outstanding``,
                       length until ARREADY. ARLEN is at most     any address                    ``a_ar_held``,
                       15, the address is a multiple of 32 and                                   ``a_ar_aligned``,
                       no burst crosses 4 KB. The bursts of a                                    ``a_ar_within_page``,
                       run follow each other and cover it                                        ``a_burst_in_run``,
                       exactly.                                                                  ``a_run_complete``
``ctu_ctrl_engines*``  A start never finds its slot in search,    engines 0x01 and  prove, 1     ``alt_me_ctu_ctrl_sva``:
                       so at most two CTUs are in search. No      0x41, pictures                 ``a_start_slot_free``,
                       window command is offered for a slot in    up to 504x248,                 ``a_window_write_free``,
                       the window of a started CTU that a         16 fetch                       ``a_start_window_settled``,
                       present engine has not released, and no    commands in                    ``a_part_in_pop_order``,
                       CTU starts while a window command for one  flight, 4                      ``a_start_with_part``,
                       of its slots is offered or in flight.      partition jobs                 ``a_part_after_start``
                       Partition jobs leave in pop order, one
                       per descriptor, with its bad flag. A
                       start leaves with the first offer of its
                       partition job, and every fetched job
                       starts before it is accepted.
``partition_size*``    A stalled beat holds. Every job gets one   engines 0x80 and  prove, 1     ``alt_me_partition_sva``:
                       header, in job order and with its flags,   0x30                           ``a_res_held_until_taken``,
                       and only records of that job follow it.                                   ``a_first_beat_is_header``,
                       The done pulse comes with the last beat                                   ``a_header_in_job_order``,
                       of every CTU and names its slot. A                                        ``a_header_has_job``,
                       fetched CTU is merged only once every                                     ``a_bad_header_alone``,
                       present engine has reported it done. No                                   ``a_header_last_when_empty``,
                       beat is pushed into a full output queue.                                  ``a_record_follows_header``,
                                                                                                 ``a_done_on_last_beat``,
                                                                                                 ``a_regs_done_with_ctrl``,
                                                                                                 ``a_done_slot``,
                                                                                                 ``a_done_bad_flag``,
                                                                                                 ``a_done_error_flag``,
                                                                                                 ``a_merge_after_engines``,
                                                                                                 ``a_no_beat_lost``
``fetch_error_prove``  Every done pulse ends a command that the   full widths,      prove, 1     ``alt_me_fetch_error_sva``:
                       unpacker took. The unpacker takes a        stripes of 1 to                ``a_done_has_command``,
                       command only once every beat of the        4 fetched rows,                ``a_load_after_beats``,
                       commands before it is taken, and while it  up to 4 beats a                ``a_beat_of_command``,
                       holds the command it takes only that       command                        ``a_done_after_beats``,
                       command's own beats, in order. The done                                   ``a_done_error``
                       pulse of the command comes after all its
                       beats, and its error flag is set exactly
                       when one of them was answered with SLVERR
                       or DECERR.
``regs_prove``         An accepted push chosen by the solver      full, queue of 8  prove, 1     ``alt_me_regs_sva``:
                       leaves with its descriptor after exactly                                  ``a_desc_in_order``,
                       the descriptors held when it went in. The                                 ``a_count_is_occupancy``,
                       queue count equals the occupancy and                                      ``a_valid_when_held``,
                       ``regs_ctrl_desc_valid`` follows it. A                                    ``a_full_push_refused``,
                       push to a full queue completes with                                       ``a_push_taken_with_room``,
                       PSLVERR and leaves the queue unchanged, a                                 ``a_overflow_set``,
                       push with room is accepted, the refused                                   ``a_overflow_sticky``
                       push sets OVERFLOW, and OVERFLOW stays
                       set until a write of one clears it.
``tz_control_n*``      The charge of a PU never passes its cap,   ``N`` of 64, 32   prove, 1     ``alt_me_tz_engine_sva``:
                       and its evaluated count never passes its   and 8 (contexts                ``a_charge_within_cap``,
                       charge. A PU takes at most                 1, 2 and 4),                   ``a_evaluated_within_charge``,
                       ``1 + ceil((cap - 1) / 16)`` passes.       caps 1 to 240                  ``a_pass_bound``
``tz_control_timing``  With neighbours that issue a pass within   one context       prove, 1     ``alt_me_tz_engine_sva``:
                       two cycles of its context becoming ready,  (``N`` = 64),                  ``a_cycle_bound``,
                       decide it 76 cycles after it starts and    caps 1 to 240                  ``a_ready_wait``,
                       take the copy at once, a PU enters its                                    ``a_decision_delay``
                       copy at most ``2 + 80 (1 + ceil((cap -
                       1) / 16))`` cycles after its dispatch
                       (1,282 cycles at cap 240).
``fifo_cover``         The token leaves a FIFO that was full.     depth 4           cover, 12    none, reachability
``fetch_issue_cover``  Eight bursts are outstanding, with a       as the proof      cover, 16    none, reachability
                       stalled address and a run cut at a page
                       end.
``ctu_ctrl_cover``     Two CTUs are in search, with a window      engines 0x41      cover, 48    none, reachability
                       write and a bad descriptor after a
                       start.
``partition_cover``    A bad descriptor is streamed behind a      engines 0x80      cover, 12    none, reachability
                       stall.
``fetch_error_cover``  A command with a read error on one of      as the proof      cover, 16    none, reachability
                       two or more beats is followed by a
                       command done without error, and in
                       another trace by a fill write.
``regs_cover``         The token leaves a descriptor queue that   as the proof      cover, 16    none, reachability
                       refused a push meanwhile.
``tz_control_cover``   A PU at cap 33 takes three passes and      one context,      cover, 32    none, reachability
                       enters its copy exactly at that bound.     caps up to 33
=====================  =========================================  ================  ===========  ===============================

These are not proved:

==================  ==============================================================
Left out            Reason
==================  ==============================================================
Progress            A popped descriptor reaching its partition job, a job
                    reaching its header, and a fetch command reaching its done
                    pulse need longer traces than the 18 fetch commands of a CTU,
                    the 85-step merge and the 100 row pairs of a window stripe
                    allow. The simulation watchdogs check for hangs.
Reset in operation  The CTU controller, partition and fetcher wrappers leave
                    reset after the first cycle. The FIFO, issue, register and
                    TZ control wrappers allow a reset in any cycle.
All eight engines   One and two engines are proved.
TZ cycles           The cycle bound is proved for one context, whose neighbour
                    timing the engine checker asserts in every simulation at
                    ``N`` = 64. The passes of several contexts share the issue
                    port, and a copy waits for the refinement unit, so neither
                    is bounded by the proof.
Data                Fetch command contents, sample data, block maps, merge
                    results and the PU count against the records are checked by
                    the unit and top-level testbenches.
Fetch planner       The planner that turns a fetch command into unpack commands
                    and runs is not proved. The fetcher proof assumes the command
                    shapes it builds.
==================  ==============================================================

Limits
------

The worst-case and traffic targets are measured on rows of seven CTUs, so
the pipeline fill and the row-start reload weigh more than in a 4320p row of
120 CTUs. The average's 7680-wide rows are 128 rows high, so the windows of
row 1 are padded below the picture, where an interior row of a 4320p picture
fetches every window row. Planted motion shifts whole pictures, one CTU a
picture pair, and its vectors lie within -16 to 15.75 samples. Larger
motion is measured by the full-range and per-block stress cases and by the
band runs.
