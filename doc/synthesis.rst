Altamura-ME synthesis
=====================

The block is synthesized for ASAP7 at the slow corner, with its single clock
at 480 MHz (a period of 2,083 ps). The RAM wrappers are built from the PDK's
memory macros wherever a macro tiling takes less area than flops, and every
other array stays in flops. The largest array in flops is an interpolation
buffer of the 32x32 cluster (five words of 1,904 bits), so the layout config
raises the synthesis memory limit from 4,096 to 16,384 bits.

The whole block does not fit the build machine (24 GB) as one netlist. The
64x64 engine cluster alone has 1.9 million cells and took 12.6 GB to build.
A flat run of ``alt_me_top`` was stopped by the machine running out of memory
at 10 GB after six minutes, before it had written a netlist, and scaled by
cells from the cluster runs it would need about 45 GB. The block is therefore
synthesized unit by unit, from one file list, one layout config and one
constraint file. ``syn/units.txt`` lists the units with their top modules and
parameters. ``make synth`` builds all of them, and ``make synth
SYNTH_UNITS="regs fetch"`` builds the units named.

Constraints
-----------

=========================================  ====================  ===================================
Constraint                                 Value                 Reason
=========================================  ====================  ===================================
Clock ``clk``                              2,083 ps
Input delay on every input but ``clk``     625 ps max, 60 ps     Budget of the neighbouring blocks,
and ``rst_n``                              min                   which launch and capture on
                                                                 ``clk``.
Output delay on every output               625 ps max, -20 ps    As for the inputs.
                                           min
False path from ``rst_n``                                        The reset is asynchronous and
                                                                 feeds only the reset
                                                                 synchronizer, which retimes its
                                                                 release.
False path to the asynchronous pins of                           The reset nets are unbuffered
registers, until clock tree synthesis                            until placement. The layout
                                                                 removes the exception before
                                                                 clock tree synthesis, so recovery
                                                                 and removal are signed off.
=========================================  ====================  ===================================

These are the only timing exceptions. Every unit is constrained by the same
file, so its ports get the block's budgets, as if each neighbouring unit took
625 ps of the period.

Units
-----

A unit that the top level instantiates several times is built once, and the
four 8x8 clusters and their window replicas are represented by the one of
quadrant 0. The other quadrants differ only in constants of their row range.

=============  ======================  ==========================================
Unit           Top                     Parameters
=============  ======================  ==========================================
shell          ``alt_me_top``          Clusters and stores kept as black boxes
regs           ``alt_me_regs``
ctu_ctrl       ``alt_me_ctu_ctrl``
fetch          ``alt_me_fetch``
partition      ``alt_me_partition``
win_store8     ``alt_me_win_store``    ``N=8 RowFirst=0 RowCount=168``
win_store16    ``alt_me_win_store``    ``N=16``
win_store32    ``alt_me_win_store``    ``N=32``
win_store64    ``alt_me_win_store``    ``N=64``
cur_store8     ``alt_me_cur_store``    ``N=8``
cur_store16    ``alt_me_cur_store``    ``N=16``
cur_store32    ``alt_me_cur_store``    ``N=32``
cur_store64    ``alt_me_cur_store``    ``N=64``
cluster8       ``alt_me_cluster``      ``N=8 Part=0``
cluster16      ``alt_me_cluster``      ``N=16 Part=0``
cluster32      ``alt_me_cluster``      ``N=32``
cluster64      ``alt_me_cluster``      ``N=64``
=============  ======================  ==========================================

The shell holds the register unit, the CTU controller, the fetcher, the
partition comparator and the reset synchronizer with their connections, so
the paths between them are timed in place. Synthesis takes a black box's
outputs to settle at 0.4 of the period and its inputs to be needed at 0.6.

Results
-------

Measured by ``make synth``, which took 24 minutes. Slack is the
synthesis estimate of the layout, which counts wires from a rough placement,
the clock tree, and buffers at the ports and on nets of high fan-out.
Synthesis trades every spare picosecond for area, so a slack near zero is
expected. The speed column is the synthesis estimate of the slack that a
build for speed would leave, without loads. It is given only where the clock
is loose, which the shell's is not.

===========  ==========  ==========  =========  ==========  =========  ======
Unit         Slack (ps)  Speed (ps)      Cells  Area (um2)  Registers  Macros
===========  ==========  ==========  =========  ==========  =========  ======
shell                 7                 77,321      13,574     19,995      32
regs                 31         473      8,469       1,268      2,289       0
ctu_ctrl             34         733      8,320       1,233      2,421       0
fetch                 3       1,022     33,394       4,819      8,094       0
partition            13         721     27,475       6,292      7,429       8
win_store8          749       1,141     34,199      57,296      3,264     192
win_store16         521       1,134     39,881      45,184      4,512     144
win_store32         220       1,117     90,220      75,219      7,184     768
win_store64         142       1,104    135,661      81,218     12,304     768
cur_store8          870       1,217      1,397       6,797        170      24
cur_store16         812       1,206      1,710       6,856        328      24
cur_store32         424       1,189      2,323       6,966        644      24
cur_store64         601       1,166      5,757      11,428      1,300     128
cluster8              2         795    468,331      67,553     91,201       0
cluster16            25         788    617,618      90,684    122,390       4
cluster32            28         754  1,283,302     189,300    262,431       5
cluster64            16         754  1,923,233     335,171    335,680     666
===========  ==========  ==========  =========  ==========  =========  ======

Every unit meets the clock, so no RTL path was changed for timing. Counting
each cluster and replica as often as the top level instantiates it, the block
has about 6.85 million cells, 1.27 million registers and 3,599 macros in
1.52 mm2 of cell and macro area.

Worst paths
-----------

===========  ==========  ==========================================================
Unit         Slack (ps)  Path
===========  ==========  ==========================================================
cluster8            1.7  Tag of FME lane 0 (``distortion_tag``) to the rate register
                         ``pass_rate_s1``. The tag selects the rate terms of every
                         lane, which are added before the register.
cluster64          15.8  SATD control (``satd_ctl_s2``) to the Hadamard coefficients
                         (``coefficient_q``) of an FME lane.
cluster16          25.0  As cluster8.
cluster32          28.0  As cluster8.
fetch               3.0  Command register of the fetch planner (``cmd_p0``) to its
                         partial products (``partial_p1``).
shell               6.5  Partial products of the fetch planner (``partial_p1``) to
                         its product register (``product_p2``).
partition          12.9  ``record_pending`` to the read data of a result table.
regs               31.1  ``apb_paddr`` through the write decode of the counter clear
                         to the CTU counter ``perf_ctus_q``.
ctu_ctrl           34.2  Read pointer of the job queue (``u_order``) to the engine
                         job register ``eng_job_q``.
win_store*   142 to 749  Read offset to the window data register, and the write
                         port to the macro pins.
cur_store*   424 to 870  Write port inputs to the macro pins.
===========  ==========  ==========================================================

Unit boundaries
---------------

The paths between the shell's units are timed in the shell. The ports of the
clusters and stores are bounded from the unit runs instead. Outputs settle at
most 591 ps after the clock in a cluster, 157 ps in a store, 206 ps in the CTU
controller and 340 ps in the fetcher. From an input to a register a cluster
needs at most 1,000 ps, a store 1,053 ps, the CTU controller 1,214 ps and the
partition comparator 1,011 ps. The longest path across a cluster or store
boundary is therefore at most 1,805 ps (a cluster output into the CTU
controller), before the clock tree and the wire between the units.

Timing as written
-----------------

The synthesis reports also time each netlist exactly as written, with ideal
clocks, wire loads by fan-out, and no buffering or sizing. That slack is
negative in most units, down to -6,629 ps in win_store64, where one cell
drives 48 macro address pins without a buffer tree. It is not a sign-off
figure, because layout builds those trees and sizes the cells. The register
unit shows the difference. Its counter path is 105 ps short as written and
31 ps clear by the estimate, and after layout the unit's worst setup slack is
305 ps at the slow corner.

Layout
------

``make pnr SYNTH_UNITS=regs`` lays out the register unit from the same config
and constraints, through the stock flow with both corners. The register unit
was chosen because it is the smallest unit whose ports carry the block's
budgets on a real interface (APB), and because its counter path is the one
that misses the clock when timed as written.

===============================  ===========================================
Result                           alt_me_regs
===============================  ===========================================
Standard cells                   10,020, of which 745 repair buffers and
                                 inverters and 125 clock buffers and
                                 inverters
Die and core area                3,399 um2 and 3,160 um2, 43% used
Routed nets                      9,470, 39,851 um of wire
Router DRC violations            0
Wiring faults                    0 (opens and dead ends)
Slow corner, setup and hold      305.0 ps and 38.4 ps
Fast corner, setup and hold      583.1 ps and 36.9 ps
Equivalence with the RTL         Proved, from four clocks of reset, with
                                 registers not paired one to one
Run time                         1 minute 52 seconds
===============================  ===========================================

The equivalence check does not pair registers one to one, because synthesis
removes the register bits that the reset leaves constant (the unwritable bits
of the mode register).

Not run
-------

===================================  ========================================================
Step                                 Reason
===================================  ========================================================
Flat synthesis of ``alt_me_top``     Runs out of the build machine's memory, as above.
Layout of the other units and of     The clusters have 0.47 to 1.9 million cells and the
the block                            larger window replicas 90,000 to 136,000, far past the
                                     40,000 cells that the flow takes whole. The smaller
                                     units could be laid out, but only the register unit was,
                                     to show that the flow closes.
Equivalence of the other netlists    The check runs in ``make pnr``, so only the routed
                                     register unit was proved.
Hold timing of the other units       Synthesis times setup only, and hold is signed off in
                                     layout.
Simulation of the netlist from       Needs a netlist of the whole block, which is not built.
unknown values
===================================  ========================================================

Refinement area
---------------

The interpolation unit (``alt_me_interp``) and the refinement cost unit
(``alt_me_fme_cost``) are most of each cluster. Synthesized alone before the
changes below, the two had 396,000 cells at 8x8 and 1.6 million at 64x64,
against 468,000 and 1.9 million for the whole cluster8 and cluster64 of the
results above.

The arrays that hold samples or sums for longer than one pipeline stage are
listed below with their size at N = 8, 16, 32 and 64, after the changes.

=====================  ====================  ==================================  ============================================
Array                  Bits                  Held in                             Reason
=====================  ====================  ==================================  ============================================
Block rows             2,560, 7,680,         16 wrappers in flops                A block beat writes all 16 banks in one
(interpolation)        19,200, 57,600                                            cycle, and a bank of at most five words has
                                                                                 no macro tiling smaller than its flops.
Intermediate rows      8,192, 23,424,        8 wrappers in flops at 8, then 2    Read one row a bank per cycle. The larger
(interpolation)        76,160, 270,720       of 22 macros at 16, 2 of 42 at 32   sizes use two banks or one, so that the
                                             and 1 of 59 at 64                   macros are deep enough to be used.
Vertical window        4,096, 7,808,         Flops                               All eight rows feed the filter in the same
(interpolation)        15,232, 30,080                                            cycle.
Current rows           1,280, 5,120,         Wrapper, flops at 8, then 4, 5      Written and read one row a cycle.
(cost)                 20,480, 81,920        and 10 macros
SATD coefficients      15,232, 15,232,       Flops                               Every coefficient of a block is updated in
(cost, every lane)     30,464, 60,928                                            every cycle of its eight rows.
Position costs         1,617                 Flops                               The compare tree reads all 49 in one cycle.
(cost)
Rate terms (cost)      868                   Flops                               Read by every lane in the same cycle.
=====================  ====================  ==================================  ============================================

The intermediate rows of one block are ``N + 8`` rows of ``48 (N + 1) + 10 N``
bits, the 16-bit horizontal values of the three fractions and the whole
samples. Before, every size kept them in eight banks, so that any eight
consecutive rows came out in one cycle. At 64x64 that took 656 macros used
9 words deep of 32, and the smaller sizes kept the rows in flops. The vertical
pass now keeps its eight rows in a window that takes one new row a cycle, so
the buffers of the larger sizes can have fewer and deeper banks. Each vertical
filter product is also held at the width of its tap's largest weight instead
of the full sum width, and the SAD and SATD accumulators of a lane have
``2 log2(N) + 11`` bits instead of 23 at every size.

The 64x64 size keeps seven lanes. Each lane takes one PU row of one position
a cycle, and the 49 positions of 64 rows need 3,136 lane cycles, so fewer
lanes cannot meet the 560-cycle budget of a 64x64 refinement.

=============  ===========================================  ===========================================
Unit           Before: cells, area (um2), registers,        After: cells, area (um2), registers,
               macros, slack (ps)                           macros, slack (ps)
=============  ===========================================  ===========================================
interp8        153,068, 22,895, 36,431, 0, 13               153,475, 22,910, 36,245, 0, 164
interp16       267,349, 40,254, 65,146, 0, 10               165,345, 27,978, 33,665, 44, 4
interp32       640,172, 96,397, 160,869, 0, 1               335,070, 56,468, 68,989, 84, 3
interp64       739,411, 163,613, 155,953, 656, 1            692,196, 119,161, 154,985, 59, 26
fme_cost8      243,122, 33,662, 39,124, 0, 20               238,367, 32,933, 38,078, 0, 13
fme_cost64     858,968, 123,809, 128,331, 10, 7             858,274, 123,999, 128,324, 10, 15
=============  ===========================================  ===========================================

Slack is the synthesis estimate of the layout, as in the results above.
Counted as often as the top level instantiates each unit, the parts measured
here lose about 574,000 cells, 161,000 registers, 425 macros and 0.11 mm2 of
cell and macro area. The figures were measured by
``make synth-UNIT SYNTH_UNIT_TABLE=TABLE``, with a table of these rows in the
format of ``syn/units.txt``:

.. code-block:: none

   interp8      alt_me_interp     N=8
   interp16     alt_me_interp     N=16
   interp32     alt_me_interp     N=32
   interp64     alt_me_interp     N=64
   fme_cost8    alt_me_fme_cost   N=8
   fme_cost64   alt_me_fme_cost   N=64

The refinement cycles per PU, from the integer winner to the result, were
measured by ``make test`` (fme_n8 to fme_n64), and the CTU intervals by
``make test`` (top_target_worst_case and top_target_average):

=========================================  ==================  ==================  ===========
Figure                                     Before              After               Target
=========================================  ==================  ==================  ===========
Refinement cycles per PU, 8/16/32/64       71/152/264/489      71/173/285/538      84/190/320/
                                                                                   560
Worst case, cycles per CTU                 2,439               2,445               3,900
Worst case, continuing CTUs                2,064               2,064
Average on the test clips, cycles per CTU  2,326               2,358               1,975
=========================================  ==================  ==================  ===========
