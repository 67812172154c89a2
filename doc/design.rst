Altamura-ME design specification
================================

Altamura-ME estimates the motion of one 64x64 luma CTU at a time against one
reference picture. For every enabled PU size (8x8, 16x16, 32x32 and 64x64) it
runs a TZ integer search over a window of +-64 samples, refines the integer
winner at the 48 quarter-sample positions around it with the luma
interpolation filters of H.265, and merges the sizes bottom-up into one
quadtree partition. This document gives the exact algorithms. Ports,
registers, memory format and stream format are in the interface
specification (``interface.rst``). A transaction-level model written from
these two documents must reproduce every vector, cost and count of the block.

Notation
--------

``X`` and ``Y`` are the picture coordinates of the CTU's top-left sample
(``X = 64 * ctu_x``, ``Y = 64 * ctu_y``). ``W`` and ``H`` are the picture
width and height, both multiples of 8. A PU of size ``N`` at ``(px, py)``
inside the CTU covers picture samples ``X + px`` to ``X + px + N - 1`` and
``Y + py`` to ``Y + py + N - 1``. Integer vectors are in samples, fractional
vectors in quarter samples. ``>>`` is an arithmetic shift. ``ref(x, y)`` is
the reference picture sample after padding:

.. code-block:: none

   ref(x, y) = R(clip(x, 0, W - 1), clip(y, 0, H - 1))

which is the reference sample padding of H.265. ``cur(x, y)`` is the current
picture sample. Samples are 8 or 10 bits wide as the CTU's mode selects.

Blocks and z-order
------------------

Blocks of size ``n`` in a CTU are numbered in z-order: the index of the block
at ``(bx, by)`` interleaves the bits of ``bx / n`` (even positions) and
``by / n`` (odd positions). For 16x16 blocks the index is ``4 * q + j``, where
``q`` is the 32x32 quadrant (0 top left, 1 top right, 2 bottom left, 3 bottom
right) and ``j`` the 16x16 block within it in the same order.

A block is *inside* when it lies wholly within the picture, *absent* when its
top-left sample lies outside (``X + bx >= W`` or ``Y + by >= H``) and
*crossing* otherwise. Because ``W`` and ``H`` are multiples of 8, an 8x8 block
is never crossing.

Enabled, searched and competing blocks
--------------------------------------

The descriptor's size mask names the enabled sizes. For each block the
job unit decides whether it is searched:

* an inside block of an enabled size is searched,
* an inside block of a size that is not enabled is *forced*, and searched,
  when its parent crosses the picture edge and no enabled size is smaller,
* no other block is searched.

A forced block tiles the inside area of its crossing parent with the largest
size that fits when the edge would otherwise force a split below the
smallest enabled size. The search map (one bit per block, per size) drives the
engines and the partition comparator alike, so a size that is enabled nowhere
in a block's subtree never competes there, even when the same CTU has forced
blocks of that size elsewhere. The CTU's effective size mask is the set of
sizes with at least one searched block. It only starts engines and enables
their clocks.

For example, at ``H = 2160`` the CTU at ``Y = 2112`` has 48 rows. With sizes
32 and 64 enabled the 64x64 block crosses, the upper two 32x32 blocks are
inside and searched, the lower two cross, and the four 16x16 blocks in rows
32 to 47 are forced. The upper 32x32 blocks are never split, because no
enabled size is smaller than 32.

Search window
-------------

For the CTU at ``(X, Y)`` the window holds picture rows ``Y - 68`` to
``Y + 131`` (window rows 0 to 199) and the 14 stripes ``X/16 - 5`` to
``X/16 + 8`` (window columns 0 to 223, picture columns ``X - 80`` to
``X + 143``). Every integer candidate within +-64, the 8-tap filter support
of every fractional candidate and the refinement block of any integer winner
lie inside it.

Window stripe ``i`` (0 to 13) of a CTU is picture stripe ``X/16 - 5 + i``
(possibly negative, or beyond the last stripe of the picture). The store has
18 column slots, so the 14 stripes of one CTU and the four stripes that the
next CTU fetches first fit at once. Window stripe ``i`` is held in slot
``(win_base_slot + i) mod 18``, where ``win_base_slot`` is the CTU's base slot
that the window continuation rules below assign. A read address is a window
row ``w`` (0 to 199) and a slot column ``c`` (0 to 287): sample ``c mod 16``
of slot ``c / 16``. The window column ``x`` of a CTU maps to slot column
``(16 * win_base_slot + x) mod 288``. A read of ``m`` samples at slot column
``c`` returns columns ``c`` to ``c + m - 1``, wrapping at 288.

Rows and stripes outside the picture are written with padded samples as
``ref`` above defines them, so readers never see the picture edge. A padded
stripe costs no memory traffic. The fetcher fills it from the edge samples it
kept when it wrote stripe 0 or the last stripe of the same window rows, so the
job unit issues a padded stripe only after that edge stripe, with no window
stripe of other rows in between. Current-block stripes may come between them,
because they keep no edge samples. A stripe read from memory is written two
rows per store write and a padded stripe eight rows per store write, so a
padded stripe takes 25 writes.

Window continuation
~~~~~~~~~~~~~~~~~~~

The job unit keeps a record of the window that the store holds: the picture
registers (reference base, pitch, width, height), the bit depth, ``ctu_x``,
``ctu_y``, the base slot and a valid bit. Reset clears it, so the base slot
is 0 after reset. It is written only when the window fetch of a CTU begins. A
CTU *continues* the window when the record is valid, names the same picture
registers, bit depth and ``ctu_y``, and the CTU's ``ctu_x`` is the record's
plus one. Every other CTU *reloads*. A descriptor that fails validation never
touches the record.

With ``R`` the base slot of the record and ``a`` the number of the CTU's
window stripes left of the picture (5 when ``ctu_x = 0``, 1 when
``ctu_x = 1``, otherwise 0), a CTU takes the base slot

.. code-block:: none

   win_base_slot = (R + 4) mod 18        continuing CTU
   win_base_slot = (R + 14 - a) mod 18   reloading CTU

Both rules put the first stripe that the CTU fetches into slot
``(R + 14) mod 18``, so its first four stripes go to the four slots outside
the recorded window.

A continuing CTU fetches only its four new window stripes 10 to 13 (picture
stripes ``X/16 + 5`` to ``X/16 + 8``), in ascending order. A reloading CTU
fetches all 14 in window order from its first stripe inside the picture,
window stripes ``a`` to 13 and then 0 to ``a - 1``. The stripes inside the
picture come first in ascending order, then the padded stripes right of the
picture and last those left of it, as the padded-stripe rule requires.

For example, the first row of a picture that starts after reset has base
slots 9, 13, 17, 3, 7, 11 and 15 for ``ctu_x`` 0 to 6. The reload at the start
of the next row takes ``(15 + 14 - 5) mod 18 = 6``. Its picture stripes 0 to 3
go to slots 11 to 14, which the last CTU of the row above (slots 15 to 10)
does not use.

CTU pipeline
------------

Only descriptors that pass validation are *fetched CTUs*. Fetched CTUs are
numbered in order, and CTU ``k`` uses slot ``k mod 2``: one half of the
current-block buffer and one set of result tables. A CTU passes three stages:

* F, the fetch of its window stripes and its current block,
* S, the search of its PUs by the engine clusters,
* P, the merge and streaming of its results.

The release rules below refer to fetched CTUs only. Invalid descriptors take
no slot and are skipped when counting ``k - 1`` and ``k - 2``.

* The fetch of CTU ``k`` starts when slot ``k mod 2`` is free, that is when
  CTU ``k - 2`` has been streamed out. Every engine has then released
  ``k - 2``'s window and current block.
* The fetch issues the first four window stripes of CTU ``k``, then its
  current block, and for a reloading CTU then its remaining ten window
  stripes. The first four stripes go to the slots outside the window of CTU
  ``k - 1`` and the current block to half ``k mod 2``, so neither waits for
  CTU ``k - 1``.
* The remaining ten stripes of a reload wait until every engine has released
  the window of CTU ``k - 1``, because they overwrite its slots.
* The engines get CTU ``k`` when all its fetch commands have completed. An
  engine cluster works on CTUs in order, and a free PU context may start a PU
  of CTU ``k + 1`` while other contexts still work on CTU ``k``.
* An engine releases a CTU's window after its last window read for that CTU
  (an integer pass or a refinement block copy). It reports the CTU done after
  the last result of that CTU has been written into the result table, which is
  also after its last current-block read.
* The partition comparator takes CTUs in descriptor order. It merges CTU ``k``
  when every engine cluster has reported it done, and streams it. Slot
  ``k mod 2`` is free once the last beat of CTU ``k`` has been accepted.

An invalid descriptor produces a result header with the bad-descriptor flag
and no PU records, in descriptor order.

TZ integer search
-----------------

Each searched PU is searched on its own. The search evaluates candidates, each
an integer vector ``v = (vx, vy)``. A candidate is *in range* when
``|vx| <= 64`` and ``|vy| <= 64``.

Cost
~~~~

The cost of a vector ``v`` in quarter samples is

.. code-block:: none

   cost(v) = D(v) + ((lambda * R(v)) >> 16)
   R(v)    = len(vx - mvp_x) + len(vy - mvp_y)
   len(d)  = 2 * floor(log2(u)) + 1, u = 2 * d for d > 0, u = 1 - 2 * d for d <= 0

``lambda`` is the descriptor's unsigned Q8.16 value, ``mvp`` its signed
predictor in quarter samples, and ``len`` the length of the signed
Exp-Golomb code. The product is exact (at most 31 bits) and costs are
unsigned 32-bit values. In the integer search, ``D`` is the SAD of the PU
against the reference block at the integer vector, and ``v`` is four times
the integer vector.

Tie order
~~~~~~~~~

Candidate ``a`` is *better* than ``b`` when it has the lower cost, then on
equal cost the lower ``|vx| + |vy|``, then the lower ``vy``, then the lower
``vx``, all in quarter samples and signed. This total order decides in the
integer search, the refinement and every comparator tree, so a parallel
compare gives the same winner as a sequential one.

Expansions
~~~~~~~~~~

An expansion lists 16 points ``(dx, dy)`` around a centre ``c`` in a fixed
order. A square ring at distance ``d`` lists

.. code-block:: none

   (0,-d) (-d,0) (d,0) (0,d) (-d,-d) (d,-d) (-d,d) (d,d)

and a diamond at distance ``d`` with ``q = d/4`` lists

.. code-block:: none

   (0,-d) (-d,0) (d,0) (0,d)
   (-q,-3q) (q,-3q) (-q,3q) (q,3q)
   (-2q,-2q) (2q,-2q) (-2q,2q) (2q,2q)
   (-3q,-q) (3q,-q) (-3q,q) (3q,q)

===========  =========================================
Expansion    Points
===========  =========================================
E1           square ring 1, then square ring 2
E2           square ring 4, then square ring 8
E3           diamond 16
E4           diamond 32
E5           diamond 64
===========  =========================================

Search procedure
~~~~~~~~~~~~~~~~

The search keeps the best candidate so far (by the tie order), a charge
count and an evaluated count.

1. The centre pass evaluates the zero vector alone and charges 1. It becomes
   the best.
2. An iteration around centre ``c`` (the best at its start) runs E1 to E5 in
   turn. Before each expansion the charge left is ``cap - charged``. The
   expansion charges ``min(16, left)`` points, its first points in the listed
   order. Every charged point is counted, and a charged point that is in range
   is evaluated. If some evaluated point is better than the best, the best
   becomes the best of them and the expansion is a *hit*, otherwise a *miss*.
3. The iteration ends after three misses in a row, after E5, or when the cap
   is reached. Hits and misses compare with the running best, which an
   earlier expansion of the same iteration may have moved, and the count of
   misses starts again at zero with every iteration.
4. When the cap is reached the search ends. Otherwise, when the best moved
   during the iteration (it is not ``c``), a new iteration starts around the
   best. Otherwise the search ends.

With the descriptor's no-stop bit, rule 3 ends an iteration only after E5
or at the cap, and rule 4 always starts a new iteration until the cap is
reached, so every PU is charged exactly the cap. Points outside the range are
charged but not evaluated, so no PU evaluates more candidates than the cap,
and a PU takes at most ``1 + ceil((cap - 1) / 16)`` passes. An expansion whose
charged points are all out of range is a miss. A vector evaluated twice is
never better than itself. The integer winner is the best at the end, with its
cost, charge and evaluated count.

Fractional refinement
---------------------

Around the integer winner ``b`` (in quarter samples ``4b``) the refinement
evaluates the 49 positions ``p = 4b + (fx, fy)`` with ``fx, fy`` in -3 to 3.
A position with ``|px| > 256`` or ``|py| > 256`` is excluded.

Interpolation
~~~~~~~~~~~~~

The predicted block at ``p`` follows the luma sample interpolation process of
H.265 (8.5.3.3.3.1) and the default weighted sample prediction for one list
(8.5.3.3.4.2). With ``B`` the bit depth, ``xi = floor(px / 4)``,
``xf = px mod 4``, and likewise for ``y``:

.. code-block:: none

   shift1 = B - 8          shift2 = 6        shift3 = 14 - B
   f[1] = -1 4 -10 58 17 -5 1 0
   f[2] = -1 4 -11 40 40 -11 4 -1
   f[3] =  0 1 -5 17 58 -10 4 -1

   a(x, y)   = ref(x, y) << shift3                                  xf = 0, yf = 0
   a(x, y)   = (sum_i f[xf][i] * ref(x + i - 3, y)) >> shift1        xf != 0, yf = 0
   a(x, y)   = (sum_i f[yf][i] * ref(x, y + i - 3)) >> shift1        xf = 0, yf != 0
   h(x, y)   = (sum_i f[xf][i] * ref(x + i - 3, y)) >> shift1        xf != 0
   a(x, y)   = (sum_i f[yf][i] * h(x, y + i - 3)) >> shift2          xf != 0, yf != 0
   pred      = clip(0, 2^B - 1, (a + (1 << (shift3 - 1))) >> shift3)

for the sample at ``(X + px0 + x + xi, Y + py0 + y + yi)`` of a PU at
``(px0, py0)``. The integer position returns the reference samples unchanged.
The horizontal intermediate ``h`` fits in 16 signed bits at both bit
depths. The second-stage value ``a`` does not, and reaches 33,247 at 10 bits
when both fractions are half-sample, so it is kept at full width until the
final rounding.

Distortion
~~~~~~~~~~

With the SAD metric ``D`` is the sum of ``|cur - pred|`` over the PU. With
the SATD metric the PU is cut into 8x8 sub-blocks. For each sub-block the
difference ``e = cur - pred`` is transformed by the unnormalised 8x8 Hadamard
transform, ``T = H8 * e * H8`` with ``H8`` the Sylvester matrix of order 8,
and the sub-block contributes ``(sum |T| + 2) >> 2``. ``D`` is the sum over the
sub-blocks. The integer position is measured with the same metric as the
others.

Search modes
~~~~~~~~~~~~

The cost of each position is ``D + ((lambda * R(p)) >> 16)`` as above.

* In the 48-position mode the result is the best of the 49 positions that are
  not excluded.
* In the half-then-quarter mode the best ``h`` of the integer position and
  the eight half-sample neighbours ``(+-2, 0)``, ``(0, +-2)``, ``(+-2, +-2)``
  is found first, then the result is the best of ``h`` and its eight
  quarter-sample neighbours ``h + (+-1, 0)``, ``(0, +-1)``, ``(+-1, +-1)``.
  Excluded positions do not compete.

The PU's reported vector and cost are the refinement's result. Its reported
charge and evaluated counts are those of the integer search.

Partition merge
---------------

The merge walks the CTU bottom-up. For each block it computes a best cost and
the partition that achieves it:

* an inside block of size ``n`` has the option *own* when it is searched
  (its reported cost), and the option *split* when some enabled size is
  smaller than ``n`` (the sum of its four children's best costs),
* the best of an inside block is the lower option, and on equal cost *own*,
* a crossing block is always split, and its best is the sum over its
  children that are not absent,
* an absent block has none and contributes nothing.

The partition is read out from the 64x64 block down. The result stream lists
the PUs of the chosen partition in z-order (depth first, children in
z-order). The CTU header's PU count is the number of these records, and its
total evaluated count is the sum of the evaluated counts of every searched
PU of the CTU, chosen or not.

Read errors
-----------

A window slot written by a fetch that got an error response on any beat is
poisoned until it is written again without error. A current-block half is
poisoned when any of the stripes that its CTU fetched into it got an error
response.
A CTU gets the read-error flag when any of its 14 window slots or its current
half is poisoned when its last fetch command completes. Its PU records are
still sent and still bit-exact with the model run on the data as the memory
returned it.

Throughput
----------

Each engine compares 16 candidates in one pass of ``N`` cycles, reading one
row of every candidate per cycle from its own replica of the window. Tree
``b`` is wired to bank ``b`` of 16, and bank ``b`` holds the window rows with
``w mod 16 = b``. In cycle ``t`` of a pass bank ``b`` serves candidate
``k = (b - t) mod 16``, which reads its row ``(t - d_k) mod N`` with
``d_k = (w_k - k) mod 16`` and ``w_k`` its top window row, so every bank is
read once per cycle wherever the candidates lie. Candidate ``k`` takes its
current row ``d_k`` rows behind the incoming one, from a line that holds at
least the 15 rows before it (7 for 8x8). Because ``d_k`` is below 16 (below 8
for 8x8), no read falls outside the line. The centre pass gives its
candidate ``k = w_k mod 16``. An 8x8 engine has two copies of eight banks,
each holding the rows with ``w mod 8 = b``, and each copy serves one group
of eight candidates by the same rule taken mod 8, so a pass is 8 cycles.
Its replica holds only the 168 window rows that its 32x32 quadrant can reach
(rows 0 to 167 for the upper quadrants, 32 to 199 for the lower ones). The
refinement block of a PU is copied from the banks between passes in
``ceil((N + 8) / 16)`` cycles, one cycle for 8x8. An engine interleaves PU contexts (four for
``N = 8``, two for 16 and 32, one for 64) so that a pass of one PU is issued
while another waits for its decision. Interleaving never changes a result.

Every RAM of the block is an ``alt_ram_1r1w`` wrapper with one read and one
write port, and many of their depths are not powers of two (a window bank, the
100-word edge buffers, the interpolation buffers). Each address is a row or beat
number below its own count (a window row below 200, a block row below
``N + 8``) combined with a slot index below the slots of one row, so it stays
below the depth, and the wrapper's bound checker asserts this on every enabled
read and write in simulation.

The refinement filters one row of the PU's block a cycle horizontally into an
intermediate buffer, then streams it vertically, one PU row of one pass a cycle,
through a window of the eight rows that the vertical filter needs. A pass fills
the window from the buffer and then takes one new row a cycle. The buffer of the
8x8 size has eight banks, so a fill takes one cycle. The 16x16 and 32x32 sizes
have two banks and the 64x64 size one, so that their buffers map to fewer and
deeper memory macros, and a pass then costs 3 or 7 more cycles.

The refinement cost unit has one lane for each of the seven horizontal
offsets ``fx`` and each vertical offset that a pass filters (two at 8x8, one
at the other sizes), and every lane takes one PU row a cycle. Its parameter
``Lanes`` (1 to 7, by default 7) gives a reduced build for layout. The
interpolation unit, built with ``PassRepeats`` equal to ``ceil(7 / Lanes)``,
then sends each pass that many times in a row, and in repeat ``g`` lane ``l``
takes the offset ``fx = g * Lanes + l - 3``. The results are unchanged, but a
refinement takes about ``ceil(7 / Lanes)`` times as many cycles, so the
clusters use the defaults and only they meet the budget below.

The refinement of one PU must finish within these cycle counts, from the
integer winner to the final result:

===  ====  ====  ====  ====
N    8     16    32    64
===  ====  ====  ====  ====
FME  84    190   320   560
===  ====  ====  ====  ====
