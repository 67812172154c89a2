Altamura CABAC coder design specification
=========================================

The coder is a pipeline from syntax records to bytes. The syntax unit walks
the slice data syntax record by record and emits its own bins. It hands every
residual block to the residual unit, which binarizes the block's coefficient
groups into a second bin stream. A merge stage interleaves the two streams in
syntax order, the context unit attaches the state of every context-coded bin,
the arithmetic coder codes up to two context-coded bins or eight bypass bins a
cycle, and the packer forms bytes, output words and substream reports. The
rate estimator is separate from the coding path and shares only the package
and a snapshot of the context states. Ports, records and registers are in the
interface specification (``cabac_interface.rst``).

.. code-block:: none

   records --> alt_cabac_syntax --> syntax bin queue ----+
                    |                                    v
                    +--> alt_cabac_residual --> residual  alt_cabac_merge
                                                bin queue     |
                                                              v
        snapshot <-- alt_cabac_context <----------------------+
           |              |  ^ state updates
           v              v  |
   alt_cabac_estimate   alt_cabac_bac --> alt_cabac_pack --> bytes, reports

Bin packets
-----------

Units of the coding path exchange bin packets (``bin_packet_t``), one per
cycle on a valid/ready stream. A packet holds one or two context-coded bins
with their context indices, one to eight bypass bins, one terminate bin, up to
sixteen raw PCM bits, or a control token.

==========================  ========================================================
Packet                      Meaning
==========================  ========================================================
``PacketContext``           one or two context-coded bins, ``value[0]`` first
``PacketBypass``            one to eight bypass bins, ``value[count-1]`` first
``PacketTerminate``         one terminate bin
``PacketPcmFlush``          flush after ``pcm_flag``, then PCM alignment bits
``PacketRaw``               raw PCM sample bits, ``value[count-1]`` first
``PacketPcmEnd``            restart of the arithmetic coder after the samples
``PacketEnd``               flush, trailing bits and report of a substream
``PacketInit``              initialization of every context from SliceQpY and
                            initType
``PacketSync``              load of every state from the WPP store
``PacketRestore``           load of every state from the dependent-slice store
``PacketStoreWpp``          copy of every state to the WPP store
``PacketStoreDependent``    copy of every state to the dependent-slice store
``PacketSnapshot``          copy of every state to the estimator
``PacketResidual``          in the syntax queue, the place of a residual block
``PacketBlockEnd``          in the residual queue, the end of a residual block
==========================  ========================================================

Merge
-----

The merge stage drains the syntax queue until it meets a ``PacketResidual``
token, then the residual queue until it meets ``PacketBlockEnd``, and then the
syntax queue again. Tokens are consumed by the merge and never passed on. A
token and the packet behind it are taken in the same cycle, so a block switch
costs no cycle. Both producers run ahead of the merge as far as their queues
allow (16 syntax packets and 32 residual packets), and the syntax unit stalls
its records only when a queue is full.

Syntax unit
-----------

The syntax unit has a front end, a work queue and an emitter. The front end
registers every accepted record and checks it in the next cycle against the
slice parameters, the CTU's z-order position and the neighbour state (the
CtDepth and cu_skip_flag of every 8x8 block in the left column of the CTU and
in an above line of 1,024 entries, for pictures up to 8,192 wide). A CU record
takes one cycle more, in which its checks and the above-line read are
registered. The z-order check is one parallel test that every minimum block
between the expected position and the CU lies outside the picture, so the
quadtree nodes that the picture edge removes cost no cycles. Group records
pass at one a cycle, with the sign hiding parity checked from the group's
first and last significant scan positions. A checked record becomes a work
item in a four-entry queue, and a residual group becomes a command in a
two-entry queue to the residual unit.

The emitter binarizes one work item at a time into segments of context bins,
bypass runs, terminate bins and tokens, registers them and sends one packet a
cycle, picking the next segment with a one-hot select. A final stage joins
neighbouring context bins into pairs and bypass bins into runs of up to eight
across packet boundaries. The emitter also knows whether each store was
written since reset, and replaces a synchronize or restore from an unwritten
store by an initialization from the current slice.

Error order
-----------

The syntax unit checks every record, the sign hiding parity included, when
it accepts the record. On an error it closes an open residual block with an
abort command, so the residual unit ends the block after the groups it has
already taken, and then puts the terminate bin and the ``PacketEnd`` of the
erroneous substream into its own queue. The merge therefore cuts the bin
stream at the error's place in record order, whatever the backpressure.

The error of a record, and the end of a CTU that its record completes, are
reported to the register unit in the record's first cycle of checks, also
when the work queue or the residual queue is full. The record is then held
until both queues have room, and only its cut or its work item waits. A
CTU record loads its address into the record walk whether it passes its
checks, fails or is dropped, so every later error carries the address of
the last CTU record accepted.

The abort pulse from the register unit is captured one cycle after it
arrives, as an error with the address of the last CTU record accepted (the
held record, when it is a CTU record). No record is accepted from the cycle
of the pulse until the cut, which waits for the held record to be consumed
and for room in both queues and then closes the substream as an error does.
The one-cycle delay lets the error of a CU record accepted just before the
pulse be reported no later than the abort. When both fall in the same cycle
the record's error is reported and the abort adds nothing to it.

Context unit
------------

The context unit holds the 154 live states, the WPP store and the
dependent-slice store in flops. A packet passes a read register and an output
register. In the read stage the states of a ``PacketContext`` packet's two
contexts are selected from the live states, and the updates that the
arithmetic coder returns in the same cycle replace them where the index
matches, update 1 before update 0. The same updates are written into the live
states at that clock edge, so a packet that follows a packet on the same
context sees the new state without a stall.

Initialization, synchronization, restore, both stores and the snapshot act on
the whole table. Each waits while the output register holds a context packet,
because that packet's updates arrive only when the coder takes it, so only
one source writes the table in a cycle. Initialization computes 16 contexts a
cycle in three stages (table lookup, slope times the clipped QP, offset and
clip), which takes 12 cycles for the 154 contexts and overlaps the flush of the
previous substream in the arithmetic coder. A store that was never written
takes every initialization, so a load from it is well defined. The syntax unit
does not rely on that, because it replaces a load from a store that it has
never written by an initialization.

Arithmetic coder
----------------

The arithmetic coder has three stages: range, low and emission. The range
stage codes one packet a cycle: two context-coded bins, up to eight bypass
bins or one terminate bin. The two-bin update is the block's critical path.
Everything that depends only on the states is a table lookup done in parallel
with the first bin's range arithmetic: the LPS ranges of all four quarters,
already normalized with their shifts, for the first state and for the three
states that the second bin can see (its own, or the first bin's context after
an MPS or an LPS). The chain left in series is a quarter select, a 9-bit
subtraction and a one-bit normalization or the normalized LPS value, twice.
Bypass bins multiply the range by the bins' value. The state updates of the
packet are returned to the context unit in the same cycle.

The low stage adds the two offsets and applies the two shifts, and takes the
carry. The emission stage resolves carries and outstanding bits exactly, with
a 32-bit count of outstanding bits, and sends chunks of up to 32 bits to the
packer. A run of 16 or more outstanding bits leaves 16 bits a cycle while the
coder waits. A flush sends the bits of clause 9.3.4.3.5, whose last bit is the
stop or alignment bit, and the coder starts afresh.

Packer
------

The packer collects chunks into bytes and 32-bit words, pads a substream's
last byte with zero bits and marks its last word. The report of a substream
enters a four-entry queue once the substream's last word has left, so a
report never overtakes its bytes. While the report queue is full, the last
word of the next substream is held back. The packer takes no chunk while a
substream's last words drain, which costs one to three cycles a substream.

Residual unit
-------------

The residual unit takes one coefficient group a cycle through a two-entry
input queue and six pipeline stages:

=========  ===================================================================
Stage      Work
=========  ===================================================================
front      block state (header, coded sub-block flags, previous group), levels
           reordered into the block's scan
flags      last position, significance and its contexts computed in parallel for
           the 16 positions, greater1 with the context set carried across groups,
           greater2, sign hiding, base levels
rice       the Rice parameter across the group in two stages of eight levels, and
           the codes of the remaining levels
job        pairing of codes and the context-bin slots of the group
emit       one packet a cycle: two context bins, the coded sub-block flags of the
           groups left out at two a cycle, eight bypass bins, and the block end
=========  ===================================================================

On dense groups the unit emits 2.7 to 5.6 bins a cycle. Context bins are not
paired across the boundaries between the header, the left-out sub-block flags
and a group's own bins, so each of these can end with a one-bin packet.

Rate estimator
--------------

The estimator registers each request, checks it and sends it down one of two
datapaths of 11 stages, so results leave in request order. The residual
datapath costs the 16 significance flags of a group in parallel, counts the
coded sub-block flags of the groups left out by context and prices them with
one multiply, carries the greater1 context set from group to group in one
stage and runs the Rice chain over two stages. The syntax datapath costs up
to 58 context bins and the bypass counts of one CU-level request and is padded
to the same depth. A result queue of 16 entries keeps room for every request
in flight.

The table of states and its version are loaded only when the datapaths are
empty and no request is open. An initialization takes 22 contexts a cycle.
