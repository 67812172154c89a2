Altamura synthesis
==================

The motion-estimation block is synthesized for ASAP7 at the slow corner, with
its single clock at 480 MHz (a period of 2,083 ps). The CABAC coder is built
the same way and is described in its own section below. The RAM wrappers are
built from the PDK's memory macros wherever a macro tiling takes less area
than flops, and every other array stays in flops. The largest array in flops
is an interpolation buffer of the 32x32 cluster (five words of 1,904 bits), so
the layout config raises the synthesis memory limit from 4,096 to 16,384
bits.

The whole block does not fit the build machine (24 GB) as one netlist. The
64x64 engine cluster alone has 1.9 million cells and took 12.6 GB to build.
A flat run of ``alt_me_top`` was stopped by the machine running out of memory
at 10 GB after six minutes, before it had written a netlist, and scaled by
cells from the cluster runs it would need about 45 GB. The block is therefore
synthesized unit by unit, from one file list, one layout config and one
constraint file. ``syn/units.txt`` lists the units with their top modules and
parameters. ``make synth`` builds every unit but the clusters' parts, and
``make synth SYNTH_UNITS="regs fetch"`` builds the units named.

Constraints
-----------

=========================================  ====================  ===================================
Constraint                                 Value                 Reason
=========================================  ====================  ===================================
Clock ``clk``                              2,083 ps
Latency of ``clk`` until clock tree        100 ps                An estimate of the tree's insertion
synthesis                                                        delay. Ports count from the same
                                                                 clock, so it moves ports and
                                                                 registers alike.
Reference of every port delay              The clock at the      The neighbouring units hang on the
                                           clock pin of one      same tree, so their registers are
                                           register              clocked with this unit's, at each
                                                                 corner.
Input delay on every input but ``clk``     625 ps max, 32 ps     Budget of the neighbouring units,
                                           min                   and the earliest launch of their
                                                                 flops (below).
Output delay on every output               625 ps max, -37 ps    Budget of the neighbouring units,
                                           min                   and the largest hold time of their
                                                                 flops (below).
Clock slew at every register               At most 60 ps         The hold times below are taken at
                                                                 this slew. The layout check fails
                                                                 a unit whose tree is slower.
False path to the asynchronous pins of                           The reset nets are unbuffered
registers, until clock tree synthesis                            until placement. The layout
                                                                 removes the exception before
                                                                 clock tree synthesis, so recovery
                                                                 and removal are signed off.
Clock uncertainty, jitter and derate       None                  The PDK gives no figure for
                                                                 on-chip variation and the clock's
                                                                 source lies outside the block, so
                                                                 sign-off carries neither
                                                                 uncertainty nor derate.
=========================================  ====================  ===================================

The minimum port delays stand for a register of the neighbouring unit on the
same clock tree. They are taken from the RVT sequential library of the PDK
(``asap7sc7p5t_SEQ_RVT``, NLDM tables of the FF and SS corners) over the flops
that synthesis may use (DFFHQNx1 to DFFHQNx3, DFFHQx4 and DFFASRHQNx1). A
launch is earliest at the least clock slew and load of the tables (5 ps and
0.72 fF). A hold time is largest at the least data slew of the tables (5 ps)
and grows with the clock slew, so it is read at the 60 ps that the layout
check allows, between the tables' columns at 40 and 80 ps.

===================================  ==========  ==========  ======================
Figure                               BC          WC          Flop
===================================  ==========  ==========  ======================
Earliest clock-to-output delay       32.2 ps     68.9 ps     DFFHQNx1
Largest hold time, 60 ps clock slew  20.2 ps     36.7 ps     DFFASRHQNx1, falling
                                                             data
===================================  ==========  ==========  ======================

One constraint file serves both corners, so the minimum input delay is the
launch at the fast corner and the minimum output delay the hold time at the
slow corner, each rounded toward the safe side. Each is pessimistic at the
other corner (by 37 ps for inputs at WC and 17 ps for outputs at BC), which
costs hold buffers and nothing else.

That false path is the only timing exception. Every unit is constrained by
the same file, so its ports get the block's budgets, as if each neighbouring
unit took 625 ps of the period. ``rst_n`` is timed like any other input. In a
unit it is the output of the block's reset synchronizer, a register on
``clk``, so each unit's layout signs off the release of its reset. At the
block's port it reaches only the synchronizer.

Units
-----

A unit that the top level instantiates several times is built once, and the
four 8x8 clusters and their window replicas are represented by the one of
quadrant 0. The other quadrants differ only in constants of their row range.

=============  ======================  ================================  ====================
Unit           Top                     Parameters                        Layout
=============  ======================  ================================  ====================
regs           ``alt_me_regs``                                           Whole
ctu_ctrl       ``alt_me_ctu_ctrl``                                       Whole
fetch          ``alt_me_fetch``                                          Whole
partition      ``alt_me_partition``                                      Whole
cur_store8     ``alt_me_cur_store``    ``N=8``                           Whole
cur_store16    ``alt_me_cur_store``    ``N=16``                          Whole
cur_store32    ``alt_me_cur_store``    ``N=32``                          Whole
cur_store64    ``alt_me_cur_store``    ``N=64``                          Whole
win_store8     ``alt_me_win_store``    ``N=8 RowFirst=0 RowCount=168``   Whole
win_store16    ``alt_me_win_store``    ``N=16``                          Whole
win_store32    ``alt_me_win_store``    ``N=32``                          Whole
win_store64    ``alt_me_win_store``    ``N=64``                          Whole
shell          ``alt_me_top``          Clusters and stores kept as       Whole
                                       black boxes
cluster8       ``alt_me_cluster``      ``N=8 Part=0``                    As tz8, interp8, fme8
cluster16      ``alt_me_cluster``      ``N=16 Part=0``                   As tz16, interp16,
                                                                         fme16
cluster32      ``alt_me_cluster``      ``N=32``                          As tz32, interp32,
                                                                         fme32
cluster64      ``alt_me_cluster``      ``N=64``                          As tz64, interp64,
                                                                         fme64
tzN            ``alt_me_tz_engine``    As the cluster of size N          Whole
interpN        ``alt_me_interp``       As the cluster of size N          Whole
fmeN           ``alt_me_fme_cost``     As the cluster of size N          Whole
=============  ======================  ================================  ====================

A part (``tzN``, ``interpN``, ``fmeN``) is synthesized alone only for layout
and for the area by submodule. ``make synth`` builds the clusters whole.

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

Every unit and part is laid out alone, with the block's port budgets on its
ports (625 ps of input and output delay against a period of 2,083 ps). The
budgets bound a path between two units only if each side keeps to its share,
and a unit laid out alone is not held to that. Its outputs need only arrive
1,458 ps after the clock, and a path from an input to its registers may take
up to 1,458 ps, so two units that each meet their own budgets can together
take more than the period. Inside the shell the paths between the
register unit, the CTU controller, the fetcher and the partition comparator
are timed in place.

The synthesis runs give the ports' own delays. Outputs settle at most 591 ps
after the clock in a cluster, 157 ps in a store, 206 ps in the CTU
controller and 340 ps in the fetcher. From an input to a register a cluster
needs at most 1,000 ps, a store 1,053 ps, the CTU controller 1,214 ps and the
partition comparator 1,011 ps. The longest path across a cluster or store
boundary is therefore at most 1,805 ps (a cluster output into the CTU
controller), before the clock tree and the wire between the units.

Top-level timing
~~~~~~~~~~~~~~~~

``make timing-top`` times the paths between the laid-out units at the top
level. The routed layout of each unit, with its parasitics and its clock
propagated through its own tree, is written as a timing model and an abstract
at both corners. A model stands for every black box of the shell with the
unit's module and size (``N``), so the replica of quadrant 0 stands for all
four. A cluster is laid out as its three parts, so its view at the top is its
glue (the clock gate and the OR of its enables), synthesized from a row of
``syn/timing_units.txt`` with the parts as black boxes, and the parts' models
inside it. The shell's netlist is then timed with the boxes in place at both
corners, with the clock propagated. It comes from the shell's layout, with its
parasitics and clock tree, or from synthesis, where its registers have no
tree. A box without a model is left out, and no path through it is timed. The
clock reaches each model's clock pin without a tree at the top, so a path into
a unit sees that unit's own tree alone.

=======================  ===============================  ==============================
Variable                 Default                          Meaning
=======================  ===============================  ==============================
``TIMING_SHELL``         ``shell``                        Unit row of the shell
``TIMING_SHELL_FROM``    ``layout``                       ``layout`` or ``synthesis``
``TIMING_SHELL_LAYOUT``  ``TIMING_LAYOUTS``/shell          Layout folder of the shell
``TIMING_UNITS``         Every unit that ``make pnr``     Units that give models
                         lays out, but the shell
``TIMING_LAYOUTS``       ``build/pnr``                    Layout folders of the units,
                                                          which are only read
``TIMING_WHOLE``                                          Layout folder of the whole
                                                          block, timed the same way
``TIMING_VIEWS``         Every row of                     Clusters given a view
                         ``syn/timing_units.txt``
``TIMING_DIR``           ``build/timing``                 Models, netlists and reports
=======================  ===============================  ==============================

``top/timing.rpt`` gives the worst setup and hold slack of the whole top at
each corner, the worst path into and out of each unit from the shell's
registers and the other units at each corner, and the worst of those. A path
from a block input or to a block output counts in the whole top's figures
only. ``top/paths.rpt`` holds the five latest and five earliest paths at each
corner. Units that gave no model are listed as left out.

The coder is timed this way from the layouts of its eight units on the RTL of
commit ``cbcc236`` (see Layout under CABAC coder), by ``make
timing-top TIMING_SHELL=cabac_shell TIMING_LAYOUTS=DIR`` with
``TIMING_UNITS`` naming the eight units and their layout folders in ``DIR``.
The synthesized shell (``TIMING_SHELL_FROM=synthesis``), the routed shell of
``make pnr-cabac_shell`` and the whole layout (``TIMING_WHOLE``) are of the
same commit. Slack is in ps.

=====================================  ===========  ===========  ===========
Path                                   Models,      Models,      Whole
                                       synthesized  routed       layout
                                       shell        shell
=====================================  ===========  ===========  ===========
Worst setup between units, WC               -281.9       -281.9        272.6
Worst hold between units, WC                  14.3         35.0         77.0
Worst setup between units, BC                948.3        948.3      1,213.6
Worst hold between units, BC                 -20.2         -1.2         28.4
Out of the arithmetic coder, WC setup       -281.9       -281.9        296.7
Out of the packer, WC setup                  -41.3        -41.3        569.6
Into the arithmetic coder, WC setup          450.9        450.9        272.6
Whole top, WC setup                         -281.9       -281.9        263.0
Whole top, WC hold                          -152.8        -66.2         30.6
Whole top, BC hold                           -87.2        -32.9         23.2
=====================================  ===========  ===========  ===========

The models find a setup failure that the whole layout does not have. The
arithmetic coder's bin count (``bin_count``) leaves its unit 1,222.9 ps after
the clock at the slow corner and is required by 941.1 ps inside the register
unit, so the pair misses by 281.9 ps, although each unit meets its own
budgets. The whole layout times the same path, from ``bc_op_q`` to
``bin_count_q``, with 296.7 ps to spare, because there the placer and the
sizer work on both halves of the path at once. The packer's ready
(``bac_chunk_ready``) into the same counter misses by 41.3 ps. The models are
also optimistic where the wire between units is long: the context unit's
packet into the arithmetic coder has 450.9 ps by the models, which count no
wire and no tree at the top, and 272.6 ps in the whole layout, where the path
from ``out_packet_q`` into the range update (``range_q``) is the worst between
units.

Hold depends on the clock trees, which the models do not balance. With the
synthesized shell its registers have no tree while every unit brings its own
(32 to 231 ps by clock tree synthesis), so a path from a shell register into a
unit misses hold by up to 20.2 ps at the fast corner, from the syntax queue's
count into the syntax unit's ready. With the routed shell the worst between
units is 1.2 ps short at the fast corner, from the merge unit's packet into
the context unit, whose trees of 32 and 153 ps no tree at the top balances.
The whole top's worst hold is a block input that goes straight into a unit's
registers (``est_req_data`` into the estimator). The whole layout has positive
setup and hold slack on every path between units.

The motion-estimation block is timed from the layouts of the layout table
below, on commit ``cbcc236`` (win_store64 with the row setting of
``1fb6f0b``), by ``make timing-top TIMING_LAYOUTS=DIR`` with one folder per
unit in ``DIR``. The shell is its routed layout, with its parasitics and
clock tree, and every unit and part gives a model. The refinement cost parts
of 32x32 and 64x64 are timed from their one-lane layouts. The run took
30 minutes on six threads. Slack is in ps.

=============================  ========
Path                           Slack
=============================  ========
Worst setup between units, WC     431.6
Worst hold between units, WC     -342.1
Worst setup between units, BC   1,213.8
Worst hold between units, BC     -174.5
Whole top, WC setup               -41.4
Whole top, BC setup               549.6
=============================  ========

Every path between units meets setup, by at least 431.6 ps (a 16x16
refinement cost part's result into the partition comparator). The whole top
misses setup by 41.4 ps at the slow corner on a path from a part into its
cluster's glue. The 64x64 interpolation unit's busy flag (``interp_busy``)
leaves the unit 1,684.7 ps after its clock pin and passes the OR of the
enables into the cluster's clock gate, which checks its enable against the
clock before the gate. The part meets its own output budget, which counts
from the clock at one of its registers, behind its own tree of 663 ps.

Hold fails between units by up to 342.1 ps at the slow corner and 174.5 ps
at the fast one, from the 16x16 current stores' rows (``cur_fme_data``) into
the refinement cost parts, and by up to 290.6 ps from the 8x8 current stores.
The stores take the block's clock straight, while each part takes it through
its cluster's clock gate, one ICGx1 in the view with the three parts' clock
pins as its only load and no buffer after it, and then through its own tree,
which no tree at the top balances. A layout of the block would build a tree
after each gate, so the figures between the stores and the parts are not
those of such a layout. The shell's parasitics are read onto the top netlist,
but on the 1,486 nets between the shell and the units their resistance is
dropped, because the shell's ports, which the parasitics name, are no longer
pins once the units are joined.

The whole top's hold figures at the block's inputs are not read here, because
the constraint file counts port delays from the clock at the first register
that it finds, and the top balances no tree between that register and the
units that an input reaches.

Timing as written
-----------------

The synthesis reports also time each netlist exactly as written, with ideal
clocks, wire loads by fan-out, and no buffering or sizing. That slack is
negative in most units, down to -6,629 ps in win_store64, where one cell
drives 48 macro address pins without a buffer tree. It is not a sign-off
figure, because layout builds those trees and sizes the cells. The register
unit shows the difference. Its counter path is 105 ps short as written and
31 ps clear by the estimate, and the layout table gives its slack after
layout.

Layout
------

``make pnr`` takes the units of ``syn/units.txt`` through layout one after
another, in the table's order, from the same layout config and constraint
file as synthesis. ``make pnr-UNIT``, or ``make pnr PNR_UNITS="UNIT ..."``,
re-runs the units named. Each unit is synthesized again, laid out by the
stock OpenROAD-flow-scripts from the floorplan to the final report with both
corners, checked on the routed layout, and its routed netlist is proved equal
to its RTL. ``syn/pnr_report.py`` then prints one line per unit and fails on
a missing report or line, a failed step, an unrouted net, a router DRC
violation, negative slack at either corner, or an equivalence check that did
not end in a proof. The files and tools of each step are described in
``tools/README.rst``.

The register unit, the CTU controller, the fetcher, the partition
comparator, the eight stores and the shell are laid out whole. The flow has
no layout view of the shell's black boxes, so the shell is laid out as its
own logic, in which every net between that logic and a cluster or store is a
port. These ports are budgeted by the same constraint file as every unit's
ports. The nets that join boxes only (the window and current-block reads) or
a box and a port of the block, and the boxes' clock, stay outside the
layout. For the equivalence check the boxes are put back into the routed
netlist, and they are compared at their pins. The four
clusters (0.47 to 1.9 million cells, far past the 40,000 cells that the
requirements let a layout take whole) are laid out as their parts, the TZ
engine, the interpolation unit and the refinement cost unit of each size,
each with the block's port budgets on its own ports. The clock gate of a
cluster and the OR of its enables lie outside the parts and are not laid out.

The equivalence check starts both designs from four clocks of reset. It does
not pair registers one to one, because synthesis removes registers that the
reset leaves constant, and it proves that every run of the routed netlist is
a run of the RTL, whose registers without reset may power up as suits. The
stricter check, that the two agree for every power-up of those registers,
fails on the CTU controller of the release RTL, where synthesis has replaced
bits 101 and 102 of the fetch command register (``row0``), which has no
reset, by constants.

Measured by ``make pnr-UNIT`` for each unit, one at a time in each of several
lanes side by side, with two threads (``PNR_JOBS=2``), on the RTL and layout
config of commit ``cbcc236``, and for win_store64 with the row setting of
commit ``1fb6f0b`` (below). Time is the wall time of synthesis, layout, check
and equivalence together, and peak is the largest memory of any of those
steps. Cells and area count standard cells and macros without fill and
decoupling cells, and utilization is that area over the core. Hold buffers are
those that clock tree synthesis and global routing inserted. Clock slew is the
largest slew at a register's clock pin, which the layout check holds to 60 ps,
and tree is the latest clock arrival at a register that clock tree synthesis
reports.

===========  =======  =======  ====  ========  =======  ========  =======  =======  ===  =======  ===========  =========  ====  =====  ====
Unit         Cells    Area     Util  WC setup  WC hold  BC setup  BC hold  Hold     DRC  Routed   Equivalence  Clock      Tree  Time   Peak
                      (um2)    (%)   (ps)      (ps)     (ps)      (ps)     buffers       nets                  slew (ps)  (ps)  (min)  (GB)
===========  =======  =======  ====  ========  =======  ========  =======  =======  ===  =======  ===========  =========  ====  =====  ====
regs          10,004    1,370    43     287.5     52.4     571.1     19.9       84    0    9,448  Proved            39.9   123    1.3   0.4
ctu_ctrl      10,150    1,364    44     732.2     22.6     784.6     14.5       12    0    9,826  Proved            38.4   145    1.4   0.4
fetch         38,252    5,190    43     212.4      5.6   1,167.7     12.1      290    0   37,279  Proved            38.9   172    2.5   1.0
partition     33,081    6,676    42     432.8     28.5     762.9     24.8        1    0   31,880  Proved            39.5   311    2.5   0.7
cur_store8    10,031    7,297    42     957.6     32.1   1,184.0     15.8      151    0    6,035  Proved            39.0   218    1.5   0.5
cur_store16   10,612    7,385    42     937.2     30.1   1,170.8     12.4      423    0    6,794  Proved            37.5   190    1.8   0.5
cur_store32   12,771    7,561    43     871.8     28.0   1,151.0     14.9      434    0    7,839  Proved            38.0   223    1.3   0.5
cur_store64   33,520   15,272    44     654.0     23.3   1,026.5     15.8    1,982    0   23,690  Proved            37.7   448    1.7   0.9
win_store8   105,373   61,484    42     779.0     41.3   1,103.2     21.6      801    0   69,727  Proved            37.9   423    8.6   2.7
win_store16  100,987   48,881    42     772.5     33.7   1,067.4     18.5    1,245    0   73,278  Proved            38.0   395    7.0   2.4
win_store32  252,479   98,216    43     715.3     33.4   1,047.6     24.3    3,475    0  194,541  Proved            38.9   671   16.3   4.0
win_store64  322,541  105,726    44     510.4     24.6     938.4     15.6    8,411    0  256,374  Proved            39.2   652   18.6   4.9
shell         89,188   14,353    42     155.4     34.0     544.0     18.8      191    0   85,316  Proved            38.6   433    5.5   1.4
tz8           88,715   11,788    44     362.5     37.2     747.8     11.6      614    0   91,593  Proved            37.0   296    4.7   2.1
tz16         144,854   19,117    44     484.3     11.0     683.8     14.5      838    0  149,770  Proved            39.0   330    9.2   2.7
interp8      171,213   24,171    42     422.3     26.3     769.9     16.5      720    0  182,030  Proved            39.2   319    8.4   2.7
tz32         234,167   31,153    44     436.8     33.4     685.5     14.0    1,528    0  244,449  Proved            39.0   351   15.8   4.1
fme16        259,813   34,328    42     452.6     29.4     956.1     18.9    2,373    0  288,124  Proved            36.5   542   14.3   4.0
fme8         261,215   34,335    42     441.0     36.2   1,003.3     22.4       48    0  289,950  Proved            39.3   388   12.5   4.1
interp16     196,864   30,705    43     437.6     35.1     772.7     15.9    1,062    0  210,113  Proved            38.5   362    9.2   2.9
tz64         426,034   55,448    45     378.4     36.4     644.1     17.6    3,301    0  446,593  Proved            40.9   440   28.0   6.4
fme32         98,776   13,947    42     433.2     28.4     968.5     21.2      197    0  107,934  Proved            38.2   387    5.4   1.7
interp32     397,920   61,975    43     406.5     28.6     767.6     10.2    3,058    0  425,152  Proved            38.5   471   14.6   5.5
interp64     814,352  127,341    43     341.4     36.8     755.0      9.8    7,901    0  873,175  Proved            39.9   663   32.5   8.9
fme64        175,446   25,178    43     432.7      7.5     962.3     18.7    2,209    0  194,032  Proved            38.5   516    8.0   2.6
===========  =======  =======  ====  ========  =======  ========  =======  =======  ===  =======  ===========  =========  ====  =====  ====

Every unit and part that was laid out routed every net with no router DRC
violation, has positive setup and hold slack at both corners and a clock slew
under 60 ps, and its routed netlist was proved equal to its RTL, so no RTL
path was changed for timing. The smallest margins are the hold slacks of the
fetcher (5.6 ps) and of the 64x64 refinement cost part (7.5 ps), both at the
slow corner.

Hold repair added up to 8,411 buffers to a unit (win_store64). Counted by the
end of each chain of hold buffers in the routed netlist, nearly all of them
pad outputs in the stores and the TZ engines (4,956 of 5,618 chains in
win_store64, 2,273 of 2,661 in win_store32, 3,176 of 3,194 in tz64 and every
chain in tz32), because the minimum output delay of -37 ps asks an output to
change no earlier than 37 ps after the clock at the reference register. In the
refinement cost parts they pad paths into registers (438 of 793 chains in
fme16 and 872 of 1,053 in fme64).

The 8x8 and 16x16 refinement cost parts are laid out at full size. Those of
32x32 and 64x64 are laid out at a reduced size, with one lane (``Lanes=1`` in
their rows of ``syn/units.txt``) instead of seven, which takes them from
444,000 and 858,000 cells in synthesis to 86,000 and 149,000. A lane, its
adder tree, the rate terms, the select and the current rows keep their full
width. The latest paths in synthesis are of the same kinds as in the full
parts, and the multiplexer over the seven steps that the reduced build puts
in front of its lane had 479 ps of slack in the 32x32 build.

The routed netlists of the fetcher and of the shell, which holds it, are
proved with the RTL's unknown values taken as any value that serves, as the
marker ``x:any`` of their rows in ``syn/units.txt`` asks. The write unit
holds the left and right edge samples of each bank in RAM wrappers of 25
words (``u_left_edge`` and ``u_right_edge`` of ``alt_me_fetch_write``), whose
five-bit read address can pass the end of the array, and the RTL reads an
unknown value there. The stricter check, in which the netlist must agree with
the RTL whatever that value is, found no relation between the registers of
the two designs and ended without an answer within budgets of up to 24
minutes on four threads.

A regfile macro has its signal pins in one column of 24 nm squares of metal 4
along one edge, on every second track, and in the 128x64 macro of the stores
its own metal 4 supply bars end 24 nm inside the pins. The macro placer sets
a macro at any position, and where a metal 5 track runs over the pin column
the router drops vias from it onto the pins, whose landings break the spacing
to the neighbouring pins and to the supply bars. The layout config therefore
blocks the cut layer above the pins over every regfile macro once the supply
grid has its vias (``syn/macro_vias.tcl``), so the router reaches each pin on
metal 4 from outside the macro. Blocked before the supply grid is built, the
cut layer would leave the grid no way to join the macros' bars to the metal 5
straps that cross them.

The pins of the 32x32 and 64x64 TZ engines are placed on every track, because
the 13,716 ports of the 32x32 engine need more positions than every second
track of the die edge gives. The rows of win_store64 keep 4 um above and
below its macros, because the macro placer leaves pockets of rows between its
staggered macros that no metal 5 strap of the supply grid reaches. Beside
the macros they keep 2 um, as in every other unit, because the macros' clock
pins face lanes of about 6 um between macro columns, and a gap of 4 um
leaves those lanes without rows and puts the clock buffers of those pins up
to 60 um away, past the clock slew limit. The hold repair of
the 16x16 interpolation unit aims 15 ps above zero (``HOLD_SLACK_MARGIN``),
because without a margin it met hold after global routing and missed it by
0.8 ps at the fast corner after detailed routing.

Area by submodule
-----------------

The parts of each cluster size were synthesized by ``make area`` with every
module kept, after optimization across the module borders, so that each cell
and register is counted in the module that holds it. Registers are the
flip-flop cells. The sum of a cluster's three parts differs from the flat
cluster run of the results table by up to 10% (515,000 cells against 468,000
at 8x8, 606,000 against 618,000 at 16x16, 1,282,000 against 1,283,000 at
32x32 and 1,972,000 against 1,923,000 at 64x64), and the registers by at
most 2.6%. Figures are in thousands. They were measured before the change
to the intermediate buffer described under Refinement area below, which took
the interpolation units of 16x16 and larger down by 47,000 to 305,000 cells. The rows of
the 32x32 and 64x64 refinement cost parts in ``syn/units.txt`` now name one
lane for their reduced layouts, so ``make area`` builds those two at one lane,
while the figures below have all seven.

TZ engine, with its 16 SAD trees, the SAD datapath that holds the current
rows and the accumulators, the candidate issue, the search control with its
rate terms, and the compare tree:

================================  ======  ======  ======  ======  ======  ======  ======  ======
Size                                   8x8            16x16           32x32           64x64
--------------------------------  --------------  --------------  --------------  --------------
Submodule                          Cells    Regs   Cells    Regs   Cells    Regs   Cells    Regs
================================  ======  ======  ======  ======  ======  ======  ======  ======
SAD trees (16)                      12.1     1.9    24.5     3.6    49.9     7.4    99.5    14.5
SAD rows and accumulators           23.8     5.1    45.4     8.9    83.0    15.9   127.2    21.1
Issue                               13.2     3.1    27.9     4.3    34.9     6.9    82.9    12.0
Control with rate                   15.6     4.6     8.8     2.5     9.1     2.5     6.4     1.6
Compare                              4.1     0.8     4.1     0.7     3.9     0.7     3.9     0.7
Engine top                           6.3     0.2     6.6     0.2     9.2     0.2    13.8     0.2
Total                               75.0    15.6   117.4    20.3   190.1    33.7   333.7    50.1
================================  ======  ======  ======  ======  ======  ======  ======  ======

Interpolation, with the horizontal filter, the vertical column filters, the
raw block and intermediate row buffers (RAM wrappers), and the tap rows and
control of the unit itself:

================================  ======  ======  ======  ======  ======  ======  ======  ======
Size                                   8x8            16x16           32x32           64x64
--------------------------------  --------------  --------------  --------------  --------------
Submodule                          Cells    Regs   Cells    Regs   Cells    Regs   Cells    Regs
================================  ======  ======  ======  ======  ======  ======  ======  ======
Horizontal filter                    9.5     1.7    16.6     3.1    30.7     5.8    59.1    11.3
Vertical column filters             81.6    13.2    73.5    12.6   143.2    24.5   320.9    48.4
Vertical rounding and output         8.0     0.8     6.5     0.7    12.6     1.3    24.2     2.6
Block and intermediate buffers      51.7    17.4   125.7    40.8   375.7   113.8   202.9    63.4
Tap rows and control                24.0     4.3    45.0     8.0    85.9    15.4   170.2    30.3
Total                              174.9    37.3   267.3    65.1   648.2   160.9   777.2   156.0
================================  ======  ======  ======  ======  ======  ======  ======  ======

Refinement cost, with its lanes (14 at 8x8, where each pass filters two
vertical fractions, and 7 otherwise), their adder trees, the rate terms, the
select of the best position and the buffer of current rows:

================================  ======  ======  ======  ======  ======  ======  ======  ======
Size                                   8x8            16x16           32x32           64x64
--------------------------------  --------------  --------------  --------------  --------------
Submodule                          Cells    Regs   Cells    Regs   Cells    Regs   Cells    Regs
================================  ======  ======  ======  ======  ======  ======  ======  ======
Lanes, SAD and SATD                210.0    29.1   174.1    27.9   372.7    54.9   744.9   109.0
Lane trees                          22.9     4.3    22.2     3.9    46.2     7.4    90.9    14.4
Rate                                 3.5     1.1     3.7     1.1     3.7     1.1     3.8     1.1
Select                              18.3     3.8    18.2     3.8    18.1     3.8    18.0     3.8
Current rows                         4.7     1.4     0.0     0.0     0.0     0.0     0.0     0.0
Cost top                             5.6     1.1     3.2     0.6     3.2     0.6     3.2     0.6
Total                              264.9    40.6   221.5    37.2   444.0    67.8   860.8   128.9
================================  ======  ======  ======  ======  ======  ======  ======  ======

Macros count as cells. From 16x16 on the current rows are regfile macros (4,
5 and 10 of them), and the 64x64 interpolation buffers include 656. The
cluster's clock gate is one library clock-gate cell with the OR of four
enables in front of it, outside every part.

The top level has four 8x8 clusters, two 16x16, one 32x32 and one 64x64.
Counted that way from the part runs, the refinement cost units hold 2.81
million cells and 434,000 registers, the interpolation units 2.66 million and
596,000, and the TZ engines 1.06 million and 187,000. Three items make up
most of it:

* The refinement lanes, with their trees, hold 2.58 million cells (38% of the
  block) and 383,000 registers (30%). Each lane takes a whole PU row a cycle,
  and its SATD column transform adds or subtracts the row's transform into all
  64 coefficients of every 8x8 segment in every cycle. A 64x64 lane therefore
  has 512 coefficient adders of 17 bits.
* The interpolation buffers, which are RAM wrappers held in flops at every
  size but for the 64x64 intermediate rows, hold 1.04 million cells and
  328,000 registers (26% of the block's registers).
* The vertical column filters of the interpolation hold 0.94 million cells,
  one filter of eight taps for each of the 3 (N+1) fractional and N whole
  columns.

Sample arrays
~~~~~~~~~~~~~

The arrays below hold samples or coefficients beyond a pipeline's few stages.
Sizes are the bits of one part, over all its copies. The RAM wrapper
(``alt_ram_1r1w``) maps an array of over 4,096 bits to regfile macros where
their tiling takes less area than flops (0.292 um2 a bit).

=========================  ====================  =======  =======  =======  =======  ======================
Array                      Register              8x8      16x16    32x32    64x64    Held in
=========================  ====================  =======  =======  =======  =======  ======================
Raw block rows             ``u_raw``             2,560    7,680    19,200   57,600   Wrapper, flops
Intermediate rows          ``u_buffer``          8,192    23,424   76,160   270,720  Wrapper, flops; 656
                                                                                     macros at 64x64
Tap rows                   ``taps_frac_s2``,     4,096    7,808    15,232   30,080   Flops
                           ``taps_whole_s2``
Column products            ``product_s1``        12,240   11,688   22,824   45,096   Flops
SATD coefficients          ``coefficient_q``     15,232   15,232   30,464   60,928   Flops
SATD pairs                 ``pair_s4``           8,064    8,064    16,128   32,256   Flops
Refinement current rows    ``u_cur``             1,280    5,120    20,480   81,920   Wrapper, flops at 8x8;
                                                                                     4, 5 and 10 macros
Current PU lines           ``line_q``            2,560    5,120    9,600    9,600    Flops
Current rows at the trees  ``current_row_q``     1,280    2,560    5,120    10,240   Flops
=========================  ====================  =======  =======  =======  =======  ======================

The first four arrays are in the interpolation unit (the column products in
each ``alt_me_interp_column``), the SATD arrays in each refinement lane
(``alt_me_fme_lane``), the refinement current rows in ``alt_me_fme_cost``,
and the last two in the SAD datapath of the TZ engine (``alt_me_tz_sad``).

The raw block rows are the window block of the PU with its filter margin,
written 16 rows a beat into 16 banks and read one row a cycle by the
horizontal filter. No bank has more than 3,600 bits (five words of 720 bits
at 64x64), so each stays in flops. Merged into one array of 16 rows a word,
it would still be five words deep, and its best macro tiling at 64x64 (251
macros of 32x46) takes 20,686 um2 against 16,819 um2 of flops, so it stays in
flops either way.

The intermediate rows hold, for each row of the block, the three horizontal
fractions of N+1 columns at 16 bits and the N whole samples at 10 bits. The
16 bits are what the standard's intermediate values need. A bank stays in
flops up to 32x32, where its five words of 1,904 bits take 2,780 um2 in flops
against 3,461 um2 in the smallest tiling, and goes to 82 macros a bank at
64x64.

The tap rows are eight rows of the intermediate buffer after the bank
rotation, registered once more in front of the column filters. The filters
read every bit in every cycle, so no RAM can hold them. They repeat the
buffer's own read register, and whether the rotation can move behind that
register is a timing question for the interpolation unit.

The column products are one pipeline stage of every column filter. The RTL
holds each product at the sum width (23 bits for the fractions and 18 for the
whole samples), although taps 0, 1, 6 and 7 weigh by at most 4 and taps 2
and 5 by at most 11. Synthesis already merges most of the copied sign bits,
keeping 188 registers a column on average at 8x8 against 219 declared.

The SATD coefficients accumulate the column transform of every 8x8 segment.
All 64 coefficients of a segment are read, updated and written in every row
cycle, so a RAM with one read port cannot hold them. Their 17 bits are what a
coefficient of 10-bit samples needs (64 times 1,023 is under 2^16). The
pairs that follow are one pipeline stage of absolute values, read whole.

The current rows of the refinement cost unit are a copy of the PU's current
samples for two jobs, read one row a cycle. They sit behind the wrapper and
go to macros from 16x16 on.

The current PU lines of the SAD datapath hold the current rows of each PU
context as a shift register, and each of the 16 banks reads its own depth in
the same cycle. A RAM with one read port cannot serve them, so they stay in
flops although they pass 4,096 bits at 16x16 and above. The current rows at
the trees are one register a bank, a pipeline stage.

Distortions are carried at 23 bits at every size, which a 64x64 SATD needs.
At 8x8 a SAD needs 16 bits and a rounded SATD 17, so the 16 SAD accumulators
of the TZ engine (``accumulator_q``) and the two accumulators of each
refinement lane (``sad_acc_q``, ``satd_acc_q``) are 6 or 7 bits wider than
their values there. That is a few hundred bits a part.

Netlist simulation
------------------

``make netlist-check`` puts the synthesized netlist of one unit at a time into
the RTL of the top level and runs two checks on it. The netlist is simulated
with the PDK's standard cell models and with behavioural models of the memory
macros (``dv/netlist``), which behave as the RAM wrappers' own models do. A
unit built with parameters stands in for every instance with the same
parameters, and the others keep their RTL. The 8x8 window replica therefore
replaces the replicas of quadrants 0 and 1, whose parameters are equal, and the
8x8 cluster replaces the cluster of quadrant 0 alone. The checkers bound to a
replaced unit watch its internal signals, so they are left out of its run, but
they stay on the RTL instances of a unit built with parameters.
``NETLIST_UNITS`` picks the units, ``NETLIST_TEST`` the top-level test and
``NETLIST_SYNTH_DIR`` the synthesis folder. The unit ``rtl`` runs both checks
on the RTL alone. For a cluster too large to build whole, ``dv/netlist/parts.txt``
lists its TZ engine, interpolation unit and cost unit in the format of the unit
table, for ``make synth`` and ``make netlist-check`` with
``SYNTH_UNIT_TABLE="syn/units.txt dv/netlist/parts.txt"``. A part stands in
for its own module in the one cluster of its size, and the rest of that cluster
keeps its RTL. The 64x64 cluster has been run this way.

The top-level test is ``netlist_exact_pan10_all``, which is
``top_exact_pan10_sad`` (four CTUs of a 10-bit pan) with all four PU sizes
enabled, so that every engine and store size is used. Its vectors, costs and
counts are compared with the model, and the candidate count of each header sums
every searched PU of every size. As in ``make test``, the C++ model starts
every register and macro word from random values.

The reset check (``alt_me_reset_x_tb``) runs in four states. Every register,
memory and macro word starts unknown, ``rst_n`` is asserted for four clocks and
released between two edges, and the inputs are held idle. It requires the
following.

=======================  ===========================================  =================
When                     Signals                                      Value
=======================  ===========================================  =================
Last cycle of reset      ``apb_pready``, ``axi_arvalid``,             0
                         ``axi_rready``, ``res_valid``, ``irq``
Each of the 40 cycles    ``irq``, ``apb_pready``, ``apb_pslverr``,    known
after ``rst_n`` rises    ``axi_arvalid``, ``axi_rready``,
                         ``res_valid``, ``res_last``
Each of the 40 cycles    ``axi_arid``, ``axi_arsize``,                as the interface
                         ``axi_arburst``, ``axi_arlock``,             specifies
                         ``axi_arcache``, ``axi_arprot``,
                         ``axi_arqos``
Each of the 40 cycles    The valid, ready, stop and idle signals      known
                         between the units, the internal reset and
                         the store read valids of every engine
Each of the 40 cycles    In every cluster, the clock enable, the      known
                         busy signals and the valid and ready
                         signals between the TZ engine, the
                         interpolation unit and the cost unit
First three cycles       ``apb_pready``                               0
After the 40 cycles      ``apb_pready``                               1
After the 40 cycles      ``axi_arvalid``, ``res_valid``, ``irq``      0
=======================  ===========================================  =================

The shell netlist has no nets between its units by their RTL names, so its
run checks the shell's outputs at the ports of the cluster and store instances
of engine 0 (``ctrl_eng_start_valid``, ``fetch_win_wr_valid`` and
``fetch_cur_wr_valid``) in their place, and leaves out the signals inside the
clusters and between the stores and the clusters. A cluster's run leaves out
the signals inside the clusters, which its netlist renames, and checks its
outputs at the top level.

The coder's units (``cabac`` and the other rows synthesized from its own file
list) are put into the coder's top level in the same way. Their top-level test
is ``NETLIST_CABAC_TEST``, by default ``cabac_random_i``, run by the coder's
C++ harness and compared bit-exactly with its model, and the unit
``cabac_rtl`` runs both checks on the coder's RTL alone. The coder's checkers
stay in the run, and those bound inside a replaced unit bind to nothing. Its
reset check (``alt_cabac_reset_x_tb``) starts from unknown values in the same
way and requires ``rec_ready``, ``est_req_ready``, ``out_valid``,
``rep_valid``, ``est_res_valid``, ``apb_pready`` and ``irq`` to be 0 in each
of the four cycles of reset. In each of the 40 cycles after ``rst_n`` rises
it requires those signals and ``apb_pslverr`` to be known, and ``apb_pready``
to be 0 in the first three. After the 40 cycles ``apb_pready`` must be 1 and
``out_valid``, ``rep_valid``, ``est_res_valid`` and ``irq`` 0.

Results
~~~~~~~

Measured by ``make netlist-check``, the clusters on the release RTL and the
other units before the refinement area change, which does not touch them,
with the model built by
two jobs, while other jobs shared the build machine. Times are wall-clock
seconds and memory is the peak resident size, both from ``time``. The netlists
were synthesized by ``make synth`` for this run. An earlier run on the RTL
before the release's changes to the CTU controller, the TZ engine and the
refinement gave the same verdicts for the test and found ``res_last`` unknown
after reset (see Findings).

============  ======  ======  =================  =================  =================
Unit          Test    Reset   Model build        Test run           Reset check
============  ======  ======  =================  =================  =================
rtl           pass    pass    20 s, 469 MB       27 s, 88 MB        3 s, 378 MB
regs          pass    pass    22 s, 544 MB       23 s, 111 MB       4 s, 476 MB
ctu_ctrl      pass    pass    22 s, 551 MB       25 s, 105 MB       4 s, 497 MB
fetch         pass    pass    25 s, 686 MB       20 s, 149 MB       3 s, 465 MB
partition     pass    pass    21 s, 663 MB       18 s, 148 MB       4 s, 509 MB
shell         pass    pass    25 s, 1,070 MB     19 s, 241 MB       7 s, 723 MB
cur_store8    pass    pass    23 s, 504 MB       25 s, 97 MB        4 s, 475 MB
cur_store16   pass    pass    27 s, 482 MB       34 s, 93 MB        5 s, 482 MB
cur_store32   pass    pass    29 s, 485 MB       25 s, 93 MB        4 s, 459 MB
cur_store64   pass    pass    25 s, 531 MB       21 s, 98 MB        4 s, 511 MB
win_store8    pass    pass    26 s, 852 MB       17 s, 195 MB       4 s, 563 MB
win_store16   pass    pass    27 s, 930 MB       20 s, 212 MB       4 s, 572 MB
win_store32   pass    pass    29 s, 1,110 MB     16 s, 231 MB       4 s, 667 MB
win_store64   pass    pass    34 s, 1,401 MB     19 s, 310 MB       5 s, 750 MB
cluster8      pass    pass    100 s, 3,625 MB    27 s, 1,383 MB     6 s, 1,053 MB
cluster16     pass    pass    91 s, 3,844 MB     42 s, 1,672 MB     10 s, 1,086 MB
cluster32     pass    pass    272 s, 6,680 MB    235 s, 4,061 MB    34 s, 1,675 MB
tz_engine64   pass    pass    125 s, 3,247 MB    21 s, 1,038 MB     13 s, 1,022 MB
interp64      pass    pass    191 s, 4,850 MB    32 s, 2,538 MB     12 s, 1,366 MB
fme_cost64    pass    pass    317 s, 6,339 MB    53 s, 3,906 MB     19 s, 1,452 MB
cabac_rtl     pass    pass    10 s, 185 MB       11 s, 28 MB        0.4 s, 126 MB
cabac         pass    pass    18 s, 1,278 MB     16 s, 19 MB        2 s, 353 MB
============  ======  ======  =================  =================  =================

The coder's RTL row was run on the release RTL with the model built by four
jobs. Its netlist row was run on commit ``cbcc236`` with the model built by
two jobs, from the whole coder's netlist of its layout run (58 s and 1.2 GB of
synthesis).

The three parts of the 64x64 cluster were run on the RTL of commit
``d89a617``, one at a time, by ``make netlist-check NETLIST_UNITS=UNIT`` with
``SYNTH_UNIT_TABLE="syn/units.txt dv/netlist/parts.txt"`` and the model built
by two jobs, while other jobs shared the build machine. Each was synthesized
by ``make synth-UNIT`` with the same table.

=============  =========  =========  ==========  =========
Part           Cells      Registers  Synthesis   Peak (GB)
                                     (s)
=============  =========  =========  ==========  =========
tz_engine64      338,012     50,094         205        1.9
interp64         692,379    154,984         277        3.9
fme_cost64       863,605    128,324         410        4.9
=============  =========  =========  ==========  =========

Every netlist that was run passes the top-level test bit-exactly and the reset
check. The coder's units were not run alone. The 64x64 cluster was run as
its three parts, and its whole netlist has not been simulated.

A copy of the register unit's netlist with two faults put in by hand (bit 0 of
``ctu_x`` inverted at the unit's descriptor output, and the reset pin of the
``apb_pready`` register tied off) was run as the unit ``regs_mutant`` to show
that both checks fail on a faulty netlist. Its test failed on the ``ctu_x`` of
the CTU headers and on PU costs against the model, and its reset check failed
on ``apb_pready`` high in reset and in the first three cycles after it.
A stand-in for the coder's top level, whose ``out_valid`` comes from a
register without reset and whose other outputs are tied to 0, failed the
coder's reset check on ``out_valid`` unknown in each of the 40 cycles, and on
``apb_pready`` low after them.

Findings
~~~~~~~~

==============  ==============================================================
Unit            ``alt_me_partition``
Stimulus        Reset from unknown values, ``rst_n`` low for four clocks, idle
                inputs, in the RTL and with the unit's netlist
Expected        ``res_last`` known (0 or 1) from the release of reset on
Seen            ``res_last`` unknown in each of the 40 cycles after
                ``rst_n`` rises, with ``res_valid`` low
Fixed           ``res_last`` is now low while ``res_valid`` is low, as the
                interface specification states, and the partition checker
                asserts it
==============  ==============================================================

Not run
-------

===================================  ========================================================
Step                                 Reason
===================================  ========================================================
Flat synthesis of ``alt_me_top``     Runs out of the build machine's memory, as above.
Other top-level tests on the         Each netlist of the motion-estimation block ran
netlists                             ``netlist_exact_pan10_all`` and ``top_exact_pan10_sad``
                                     only, and the coder's netlist ``cabac_random_i`` only.
Netlist simulation with delays       The synthesized netlists run without delays, and no
                                     routed netlist was simulated.
Netlist simulation of the whole      Its three parts were run one at a time in its place. The
64x64 cluster                        part models took up to 6,339 MB to build, and the whole
                                     cluster has about as many cells as the three together.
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
``make test`` (top_target_worst_case, and the average on the test clips'
own rows, which is now the short-row stress case top_stress_short_rows):

=========================================  ==================  ==================  ===========
Figure                                     Before              After               Target
=========================================  ==================  ==================  ===========
Refinement cycles per PU, 8/16/32/64       71/152/264/489      71/173/285/538      84/190/320/
                                                                                   560
Worst case, cycles per CTU                 2,439               2,445               3,900
Worst case, continuing CTUs                2,064               2,064
Average on the test clips, cycles per CTU  2,326               2,358               1,975
=========================================  ==================  ==================  ===========

For layout alone, the cost unit's parameter ``Lanes`` (7 by default) can be
lowered, which keeps that many whole lanes beside the full rate terms,
position select and current rows. With ``Lanes=1`` the 64x64 part has 148,920
cells and the 32x32 part 86,040, and their latest paths are those of the full
parts (``make synth-UNIT SYNTH_UNIT_TABLE=TABLE`` on the RTL of commit
``d89a617``). A reduced unit gives the cluster's results only behind an
interpolation unit that repeats each pass (see the design specification,
Throughput), so the clusters keep the default.

CABAC coder
-----------

The coder (``alt_cabac_top``) is synthesized from ``rtl/alt_cabac.f`` under
its own constraint file, ``syn/alt_cabac.sdc``, with the layout config,
libraries and slow corner of the motion-estimation block. Its rows in
``syn/units.txt`` name that file list and constraint file. ``make synth``
builds the whole coder (``cabac``), each of its eight units and the shell,
and ``make synth SYNTH_UNITS="cabac cabac_bac"`` builds the units named. The
coder has no memory macro, because none of its arrays goes through the RAM
wrapper.

The whole coder has about 168,000 cells and its layout fits the build
machine, so ``make pnr`` lays it out whole, from
the same config as the motion-estimation block. Its unit rows are marked
``layout:block`` and are laid out only when named (``make pnr-UNIT``). The shell is the top level with the eight units as black
boxes. It holds the reset synchronizer, the two bin queues in front of the
merge unit and the gating of the input streams after reset.

Constraints
~~~~~~~~~~~

===========================================  ====================  ===================================
Constraint                                   Value                 Reason
===========================================  ====================  ===================================
Clock ``clk``                                2,083 ps
Latency of ``clk`` until clock tree          100 ps                An estimate of the tree's insertion
synthesis                                                          delay. Ports count from the same
                                                                   clock, so it moves ports and
                                                                   registers alike.
Reference of every port delay                The clock at the      The neighbouring units hang on the
                                             clock pin of one      same tree, so their registers are
                                             register              clocked with this unit's, at each
                                                                   corner.
Input delay on every input but ``clk``       625 ps max, 32 ps     As for the motion-estimation block.
                                             min
Output delay on every output                 625 ps max, -37 ps    As for the motion-estimation block.
                                             min
Clock slew at every register                 At most 60 ps         As for the motion-estimation block.
False path to the asynchronous pins of                             As for the motion-estimation block.
registers, until clock tree synthesis
Clock uncertainty, jitter and derate         None                  As for the motion-estimation block.
===========================================  ====================  ===================================

That false path is the coder's only timing exception. ``rst_n`` is timed
like any other input. In a unit it is the output of the block's reset
synchronizer, a register on ``clk``, so each unit's layout signs off the
release of its reset (recovery and removal). At the block's port it reaches
only the synchronizer.

The port delays count from the clock at one register rather than from a
virtual clock with a fixed source latency, because the tree's insertion delay
differs from corner to corner and a fixed latency matches it at one corner
only.

Synthesis results
~~~~~~~~~~~~~~~~~

Measured by ``make synth-UNIT`` with two threads, as the first step of each
unit's layout run on the RTL of commit ``cbcc236``. The whole coder took
58 s and 1.2 GB. Slack is the synthesis estimate of the layout, as for the
motion-estimation block.

==============  ========================  ==========  ==========  =======  ==========  =========
Unit            Top                       Slack (ps)  Speed (ps)  Cells    Area (um2)  Registers
==============  ========================  ==========  ==========  =======  ==========  =========
cabac           ``alt_cabac_top``                  0         537  167,781      22,845     29,479
cabac_regs      ``alt_cabac_regs``                86         530      950         144        193
cabac_merge     ``alt_cabac_merge``              591         646      157          24         43
cabac_pack      ``alt_cabac_pack``                13         849    1,819         254        352
cabac_bac       ``alt_cabac_bac``                 15                3,013         350        222
cabac_context   ``alt_cabac_context``             17         587   18,898       2,695      3,690
cabac_residual  ``alt_cabac_residual``            12       1,078   29,512       4,109      5,965
cabac_estimate  ``alt_cabac_estimate``             9         732   72,527       9,445     10,484
cabac_syntax    ``alt_cabac_syntax``               5         690   32,806       4,716      6,893
cabac_shell     ``alt_cabac_top``, units         222                7,193       1,058      2,000
                as black boxes
==============  ========================  ==========  ==========  =======  ==========  =========

Every unit and the whole coder meet the clock. The speed column is left
empty where synthesis did not find the clock loose. The report of the shell
counts its eight black boxes as macros. Each unit is timed alone with the
budgets on its ports, and the whole coder times the paths between the units
in place.

==============  ==========  ==============================================================
Unit            Slack (ps)  Latest path
==============  ==========  ==============================================================
cabac                  0.2  Pending segments of the syntax emitter (``pending``) to its
                            held item (``held``).
cabac                  2.5  Header stage of the estimator's residual costing
                            (``header_s2``) to its last-position cost (``last_cost_s3``).
cabac                  6.6  Low register of the arithmetic coder (``low_q``) to its chunk
                            valid register (``bc_valid_q``).
cabac_syntax           5.3  Read pointer of the item FIFO to the emitter's held item
                            (``held``).
cabac_estimate         8.8  Held record (``held_record``) to the residual costing's
                            first header stage (``header_s1``).
cabac_bac             15.1  ``context_packet`` through the two-bin range update to
                            ``range_q``.
cabac_context         17.3  ``context_packet_ready`` to the live context table
                            (``live_q``).
cabac_residual        12.2  State of the residual emitter (``u_emit.state_q``) to the job
                            register of the emitter (``job_emit_job``).
cabac_pack            12.8  Fill count (``fill_q``) to itself.
==============  ==========  ==============================================================

The two-bin range update of the arithmetic coder (``alt_cabac_bac_range``)
starts at the context unit's output register (``out_packet_q``). It reads the
first bin's LPS row, subtracts and renormalizes, chooses the second bin's row
by the first bin's outcome, and subtracts and renormalizes again into
``range_q``. In the whole coder it is not among the three latest paths, the
last of which has 6.6 ps of slack. Alone, from its input at
the 625 ps budget, it has 15.1 ps.

Before the re-pipelined syntax unit was merged (RTL of commit ``34baba1``),
the syntax unit missed the clock by 454 ps and the whole coder by 805 ps,
with these paths. Synthesis then aims at what is in reach, so other paths of
the whole coder may miss as well. The same coder with the syntax unit as a
black box met the clock with 6.4 ps, and its latest paths were
``apb_paddr`` to the byte counter of the register unit and the two-bin range
update (8.2 ps). That run used ``make synth-UNIT SYNTH_UNIT_TABLE=TABLE`` with
the row ``cabac_nosyntax alt_cabac_top list:rtl/alt_cabac.f
sdc:syn/alt_cabac.sdc blackbox:alt_cabac_syntax``.

============  ==========  ==========================  ==========================================
Unit          Slack (ps)  Start and end               Logic
============  ==========  ==========================  ==========================================
cabac_syntax      -453.8  ``u_item_fifo``             The item FIFO's read multiplexer, the
                          read pointer to             emitter's segment decode of the work item,
                          ``syntax_packet_valid``     the searches for the first and second
                                                      pending segments, the pair and split
                                                      decision, and the pair unit's merge test.
cabac_syntax      -361.9  ``u_item_fifo`` read        As above, then the emitter's next index
                          pointer to its count        and done flag into ``item_ready``, which
                                                      moves the FIFO's count and read pointer.
cabac_syntax      -308.9  ``rec_data`` to the item    The record checks of the front unit, the
                          FIFO's storage              accept decision and the item's fields into
                                                      the FIFO's write data.
cabac             -805.2  ``u_item_fifo`` read        As the second row, in place.
                          pointer to its count
cabac             -709.7  ``rec_data`` to the item    As the third row, in place.
                          FIFO's storage
============  ==========  ==========================  ==========================================

The paths between the units are timed in place by the whole coder's
synthesis and layout. Each unit's own layout holds them to the port budgets
only, and ``make timing-top`` times them from the units' layouts (see Unit
boundaries).

Layout
~~~~~~

Measured by ``make pnr-UNIT`` for each unit, one after another, with two
threads, on the RTL of commit ``cbcc236``. The columns are those of the
motion-estimation block's layout table.

==============  ======  =====  ====  ========  =======  ========  =======  =======  ===  ======  ===========  =========  ====  =====  ====
Unit            Cells   Area   Util  WC setup  WC hold  BC setup  BC hold  Hold     DRC  Routed  Equivalence  Clock      Tree  Time   Peak
                        (um2)  (%)   (ps)      (ps)     (ps)      (ps)     buffers       nets                 slew (ps)  (ps)  (min)  (GB)
==============  ======  =====  ====  ========  =======  ========  =======  =======  ===  ======  ===========  =========  ====  =====  ====
cabac_regs       1,227    159    45     253.8     38.2     593.8     23.1        1    0   1,150  Proved            36.2    72    1.1   0.4
cabac_merge        349     36    62     613.5      8.7     726.4     16.7        3    0     380  Proved            40.4    32    1.2   0.4
cabac_pack       2,256    280    44     480.1     29.8     988.1     20.9        3    0   2,075  Proved            38.7    83    1.9   0.4
cabac_bac        3,510    376    43     115.3     47.8     482.6     21.4       17    0   3,408  Proved            35.4    77    1.5   0.4
cabac_context   22,247  2,926    44     590.8     38.1     711.4     22.3       26    0  21,713  Proved            39.1   153    2.6   0.6
cabac_residual  32,304  4,297    42     502.7     39.6   1,063.2     22.3       18    0  31,402  Proved            38.0   170    2.7   0.7
cabac_syntax    37,290  5,034    43     421.0     40.3     748.9     19.1       89    0  36,026  Proved            38.6   178    3.0   1.0
cabac_estimate  79,775  9,896    42     338.3     30.7     756.1     22.5        4    0  81,589  Proved            38.7   231    6.5   4.4
cabac_shell      8,211  1,123    43     663.7     20.5     747.5     23.0        5    0   7,749  Proved            39.1   112    1.6   0.4
==============  ======  =====  ====  ========  =======  ========  =======  =======  ===  ======  ===========  =========  ====  =====  ====

Every unit and the shell routed every net with no router DRC violation, has
positive setup and hold slack at both corners and a clock slew under 60 ps,
and its routed netlist was proved equal to its RTL. Hold repair added at most
89 buffers to a unit, in the syntax unit.

The shell is laid out as its own logic, with the nets to its eight units as
ports, and proved with the units as black boxes compared at their pins.

The whole coder is laid out by ``make pnr-cabac``, which ``make pnr`` runs in
place of the unit rows. It holds the shell's logic and times the paths between
the units after layout. Its row was measured by ``make pnr-cabac`` on the RTL
of commit ``cbcc236``, with two threads.

=====  =======  ======  ====  ========  =======  ========  =======  =======  ===  =======  ===========  =========  ====  =====  ====
Unit   Cells    Area    Util  WC setup  WC hold  BC setup  BC hold  Hold     DRC  Routed   Equivalence  Clock      Tree  Time   Peak
                (um2)   (%)   (ps)      (ps)     (ps)      (ps)     buffers       nets                  slew (ps)  (ps)  (min)  (GB)
=====  =======  ======  ====  ========  =======  ========  =======  =======  ===  =======  ===========  =========  ====  =====  ====
cabac  183,971  23,905    42     263.0     30.6     584.3     23.2      229    0  183,038  Proved            39.2   331   11.5   6.0
=====  =======  ======  ====  ========  =======  ========  =======  =======  ===  =======  ===========  =========  ====  =====  ====

Synthesis took 1.0 minutes, layout
6.5, the check 0.2 and the
equivalence check 3.9.

The routed netlists of the whole coder and of its shell are proved without
the equivalence check's guard against pulses on clocks and resets, as the
marker ``pulses:timed`` of their rows in ``syn/units.txt`` asks. With the
guard, the check finds no register of the RTL to pair with the netlist's
register of the reset synchronizer (``u_reset_sync.rst_sync_n``) and gives no
answer. The units, which hold no synchronizer, are proved with the guard.
Without it, glitches that the netlist adds on the clock and the resets are
not looked for, and the release of each reset is signed off by the recovery
and removal checks of the layout.

Not run
~~~~~~~

===================================  ========================================================
Step                                 Reason
===================================  ========================================================
Netlist simulation of the coder's    Only the whole coder's netlist has run the top-level
units                                test and the reset check (see Netlist simulation).
Area by submodule                    ``make area`` was not run on the coder's units.
Hold timing in synthesis             Synthesis times setup only, and hold is signed off in
                                     layout.
===================================  ========================================================
