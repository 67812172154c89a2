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
``SYNTH_UNIT_TABLE="syn/units.txt dv/netlist/parts.txt"``. No part has been run
so far.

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

Results
~~~~~~~

Measured by ``make netlist-check``, with the model built by two jobs. Times
are wall-clock seconds and memory is the peak resident size, both from
``time``. The first build is each unit's first model build, and the final run
built every model again and gave the other columns.
The netlists were synthesized by ``make synth`` with two threads for this
check: the register unit and the CTU controller in 11 s, the fetcher, the
partition comparator, the stores and the shell in 185 s at a peak of 0.9 GB,
and the 8x8, 16x16 and 32x32 clusters in 219 s, 245 s and
400 s at peaks of 2.8 GB, 3.6 GB and 6.9 GB.

============  ======  ===========  ================  ================  ================  ================
Unit          Test    Reset        First build       Final build       Test run          Reset check
============  ======  ===========  ================  ================  ================  ================
rtl           pass    fail         -                 15 s, 459 MB      6 s, 79 MB        0 s, 207 MB
regs          pass    fail         42 s, 539 MB      23 s, 549 MB      7 s, 105 MB       2 s, 331 MB
ctu_ctrl      pass    fail         43 s, 522 MB      24 s, 516 MB      8 s, 96 MB        1 s, 291 MB
fetch         pass    fail         39 s, 687 MB      25 s, 684 MB      9 s, 140 MB       3 s, 328 MB
partition     pass    fail         39 s, 654 MB      27 s, 643 MB      8 s, 133 MB       1 s, 347 MB
shell         pass    fail         49 s, 1,051 MB    18 s, 1,071 MB    8 s, 233 MB       1 s, 432 MB
cur_store8    pass    fail         39 s, 505 MB      18 s, 504 MB      7 s, 89 MB        1 s, 298 MB
cur_store16   pass    fail         42 s, 491 MB      15 s, 477 MB      6 s, 86 MB        1 s, 335 MB
cur_store32   pass    fail         53 s, 481 MB      14 s, 485 MB      8 s, 84 MB        1 s, 334 MB
cur_store64   pass    fail         43 s, 524 MB      20 s, 524 MB      6 s, 91 MB        2 s, 328 MB
win_store8    pass    fail         48 s, 821 MB      20 s, 823 MB      8 s, 189 MB       1 s, 400 MB
win_store16   pass    fail         57 s, 945 MB      16 s, 912 MB      7 s, 203 MB       1 s, 400 MB
win_store32   pass    fail         54 s, 1,089 MB    20 s, 1,069 MB    7 s, 219 MB       1 s, 420 MB
win_store64   pass    fail         64 s, 1,406 MB    35 s, 1,406 MB    11 s, 312 MB      2 s, 467 MB
cluster8      pass    fail         118 s, 3,614 MB   83 s, 3,641 MB    19 s, 1,415 MB    3 s, 688 MB
cluster16     pass    fail         118 s, 4,423 MB   95 s, 4,362 MB    22 s, 2,052 MB    4 s, 832 MB
cluster32     pass    fail         168 s, 8,570 MB   225 s, 8,425 MB   38 s, 5,783 MB    6 s, 1,452 MB
============  ======  ===========  ================  ================  ================  ================

Every netlist that was run passes the top-level test bit-exactly. An earlier
run of every unit with ``top_exact_pan10_sad`` itself, which enables only the
16x16 and 32x32 sizes, passed as well. No reset check passes, because
``res_last`` stays unknown for all 40 cycles after reset in every run, the RTL
alone included. It is the only unknown signal in every run, and the partition
comparator drives it. The other requirements of the reset check hold in every
run.

A copy of the register unit's netlist with two faults put in by hand (bit 0 of
``ctu_x`` inverted at the unit's descriptor output, and the reset pin of the
``apb_pready`` register tied off) was run as the unit ``regs_mutant`` to show
that both checks fail on a faulty netlist. Its test failed on the ``ctu_x`` of
the CTU headers and on PU costs against the model, and its reset check failed
on ``apb_pready`` high in reset and in the first three cycles after it.

Findings
~~~~~~~~

==============  ==============================================================
Unit            ``alt_me_partition``
Stimulus        Reset from unknown values, ``rst_n`` low for four clocks, idle
                inputs, in the RTL and with the unit's netlist
Expected        ``res_last`` known (0 or 1) from the release of reset on
Seen            ``res_last`` unknown in each of the 40 cycles after
                ``rst_n`` rises, with ``res_valid`` low
==============  ==============================================================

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
Other top-level tests on the         Each netlist ran ``netlist_exact_pan10_all`` and
netlists                             ``top_exact_pan10_sad`` only.
Netlist simulation with delays       The synthesized netlists run without delays, and no
                                     routed netlist was simulated.
Netlist simulation of the 64x64      The synthesis of the cluster (12.6 GB) or of its parts
cluster                              waited for other heavy jobs on the build machine and was
                                     not run, so neither was its netlist simulation.
===================================  ========================================================
