Altamura-ME interface specification
===================================

Altamura-ME is a single-clock block. Software programs it over an APB4 slave,
it reads the reference and current pictures over an AXI4 read master, and it
returns one result record stream per CTU. The algorithms behind the results
are in the design specification (``design.rst``).

Ports
-----

Every port is synchronous to ``clk``. ``rst_n`` is asserted asynchronously
and released through an internal synchronizer, two ``clk`` edges after it
rises.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

============  =====  =====  ====================================================
Port          Dir    Width  Meaning
============  =====  =====  ====================================================
clk           in     1      480 MHz clock
rst_n         in     1      asynchronous reset, active low
test_en       in     1      forces every internal clock gate open (scan), tie low
irq           out    1      ``|(IRQ_STATUS & IRQ_ENABLE)``, registered
============  =====  =====  ====================================================

APB4 slave
~~~~~~~~~~

===============  =====  =====  ===========================================
Port             Dir    Width  Meaning
===============  =====  =====  ===========================================
apb_psel         in     1      PSEL
apb_penable      in     1      PENABLE
apb_pwrite       in     1      PWRITE
apb_paddr        in     12     PADDR, byte address, bits 1:0 ignored
apb_pwdata       in     32     PWDATA
apb_pstrb        in     4      PSTRB, byte lanes written
apb_pprot        in     3      PPROT, ignored
apb_prdata       out    32     PRDATA
apb_pready       out    1      PREADY
apb_pslverr      out    1      PSLVERR
===============  =====  =====  ===========================================

Every access completes in its first access cycle. ``apb_pready`` comes from
a register that is cleared by reset and set by the first clock edge after the
internal reset is released, and it stays high from then on. A write with
some ``apb_pstrb`` bits low updates only the enabled bytes. A push is a write
of any value and any strobe to PUSH.

AXI4 read master
~~~~~~~~~~~~~~~~

=============  =====  =====  ===========================================
Port           Dir    Width  Meaning
=============  =====  =====  ===========================================
axi_arid       out    4      always 0
axi_araddr     out    40     burst start, a multiple of 32
axi_arlen      out    8      beats minus one, 0 to 15
axi_arsize     out    3      always 5 (32 bytes)
axi_arburst    out    2      always INCR
axi_arlock     out    1      always 0
axi_arcache    out    4      always 0011 (normal, non-cacheable, bufferable)
axi_arprot     out    3      always 000
axi_arqos      out    4      always 0
axi_arvalid    out    1      ARVALID
axi_arready    in     1      ARREADY
axi_rid        in     4      ignored, data must return in order
axi_rdata      in     256    RDATA
axi_rresp      in     2      OKAY or EXOKAY is good, SLVERR or DECERR is an error
axi_rlast      in     1      RLAST
axi_rvalid     in     1      RVALID
axi_rready     out    1      RREADY
=============  =====  =====  ===========================================

Bursts never cross a 4 KB boundary. At most eight bursts are outstanding
(address accepted, last beat not yet received). ``axi_rready`` may be low at
any time. Every burst is received to its last beat, whatever its responses.

Result stream
~~~~~~~~~~~~~

=============  =====  =====  ===========================================
Port           Dir    Width  Meaning
=============  =====  =====  ===========================================
res_valid      out    1      a beat is offered
res_ready      in     1      the beat is taken when both are high
res_data       out    128    header or PU record
res_last       out    1      last beat of a CTU
=============  =====  =====  ===========================================

Once ``res_valid`` is high, ``res_data`` and ``res_last`` hold and
``res_valid`` stays high until the beat is taken. Backpressure may last any
time. Each CTU produces a header beat and then one beat per PU of its
partition, in z-order. ``res_last`` marks the final beat, which is the
header itself for a CTU without PU records, and it is low while
``res_valid`` is low. CTUs leave in the order their descriptors were pushed.

Header beat (``res_data[127] = 1``):

=========  =====================================================
Bits       Field
=========  =====================================================
15:0       tag from the descriptor
23:16      ctu_x
31:24      ctu_y
32         bad descriptor, no PU records follow
33         read error, some data of the CTU came from a failed burst
39:34      zero
47:40      number of PU records that follow
63:48      candidates evaluated, summed over every searched PU
126:64     zero
=========  =====================================================

PU record beat (``res_data[127] = 0``):

=========  =====================================================
Bits       Field
=========  =====================================================
1:0        size, 0 for 8x8, 1 for 16x16, 2 for 32x32, 3 for 64x64
4:2        x position in the CTU, in units of 8 samples
7:5        y position in the CTU, in units of 8 samples
17:8       vector x, signed, quarter samples
27:18      vector y, signed, quarter samples
59:28      cost
67:60      candidates evaluated by the integer search
75:68      candidates charged against the cap
126:76     zero
=========  =====================================================

Memory format
-------------

The current and reference pictures are luma planes in the stripe format. The
plane is cut into stripes of 16 columns. Stripe ``s`` begins at
``base + s * PITCH`` and holds its rows one after another with no gap. A row
holds 16 samples in 16 bytes at 8 bits (sample ``i`` in byte ``i``) or 20
bytes at 10 bits (sample ``i`` in bits ``10i + 9`` to ``10i`` of the
little-endian 160-bit row). When the width is not a multiple of 16 the last
stripe still has 16-sample rows, and the samples beyond the picture are
never used. ``PITCH`` must be a multiple of 32 and at least the stripe size,
``height * 16`` or ``height * 20`` bytes.

Registers
---------

Registers are 32 bits wide. Reserved bits read as zero and ignore writes.
An access to an address not in the table, or a write to a read-only register,
completes with ``apb_pslverr`` high and has no effect. ``RW1C`` bits are
cleared by writing one.

========  ================  ======  ===========  =========================================
Offset    Name              Access  Reset        Fields
========  ================  ======  ===========  =========================================
0x000     ID                RO      0x414D4531   block identifier
0x004     VERSION           RO      0x00010001   major 31:16, minor 15:0
0x008     CTRL              RW      0            0 STOP, 1 PERF_CLEAR (reads 0)
0x00C     STATUS            RO      see below    see below
0x010     IRQ_STATUS        RW1C    0            0 CTU_DONE, 1 CTU_ERROR, 2 QUEUE_LOW, 3 OVERFLOW
0x014     IRQ_ENABLE        RW      0            3:0, as IRQ_STATUS
0x018     QUEUE_WATERMARK   RW      2            3:0
0x01C     DEBUG             RW      0            0 NOSTOP
0x020     OP_C0             RW      0xF          3:0 size mask
0x024     OP_C6             RW      0xF          3:0 size mask
0x028     OP_C10            RW      0xF          3:0 size mask
0x030     PERF_CTUS         RO      0            CTUs streamed out
0x034     PERF_BUSY         RO      0            cycles with STATUS.IDLE low
0x040     REF_BASE_LO       RW      0            reference base 31:0
0x044     REF_BASE_HI       RW      0            reference base 39:32 in 7:0
0x048     CUR_BASE_LO       RW      0            current base 31:0
0x04C     CUR_BASE_HI       RW      0            current base 39:32 in 7:0
0x050     PITCH             RW      0            stripe pitch in bytes
0x054     PIC_SIZE          RW      0            13:0 width, 29:16 height
0x060     CTU_POS           RW      0            6:0 ctu_x, 22:16 ctu_y
0x064     CTU_TAG           RW      0            15:0 tag
0x068     LAMBDA            RW      0            23:0 lambda, unsigned Q8.16
0x06C     MVP               RW      0            15:0 x, 31:16 y, signed quarter samples
0x070     MODE              RW      0            see below
0x074     PUSH              WO      -            a write pushes, reads return 0
========  ================  ======  ===========  =========================================

STATUS fields:

======  ===========  ==========================================================
Bits    Name         Meaning
======  ===========  ==========================================================
0       IDLE         no CTU in flight and no result beat pending
1       QUEUE_EMPTY  the descriptor queue is empty
2       QUEUE_FULL   the descriptor queue holds 8 descriptors
11:8    QUEUE_FREE   free descriptor entries, 0 to 8
======  ===========  ==========================================================

After reset STATUS reads 0x00000803.

MODE fields:

======  =================  ====================================================
Bits    Name               Meaning
======  =================  ====================================================
3:0     SIZES              size mask, bit 0 8x8, bit 1 16x16, bit 2 32x32, bit 3 64x64
5:4     SIZE_SEL           0 SIZES, 1 OP_C0, 2 OP_C6, 3 OP_C10
15:8    CAP                candidate cap, 1 to 240
16      BITDEPTH10         10-bit samples, else 8-bit
17      FME_SATD           refinement distortion is 8x8 SATD, else SAD
18      FME_HALF_QUARTER   half-then-quarter refinement, else all 48 positions
======  =================  ====================================================

The operating-point registers are named after the reference design's
operating points C0, C6 and C10. C10 enables all four sizes. The subsets of
C0 and C6 are not given in the available text of the reference, so both
reset to all four sizes and software loads them.

Descriptors
~~~~~~~~~~~

A push copies the picture registers (REF_BASE, CUR_BASE, PITCH, PIC_SIZE),
the staging registers (CTU_POS, CTU_TAG, LAMBDA, MVP), the MODE fields with
SIZE_SEL resolved into a size mask from the named register at that moment,
and DEBUG.NOSTOP into the descriptor queue, eight entries deep. No later
register write changes a pushed descriptor. A descriptor is invalid when

* the resolved size mask has fewer than two bits set,
* CAP is 0 or above 240,
* the width or height is 0, above 8192 or not a multiple of 8,
* REF_BASE, CUR_BASE or PITCH is not a multiple of 32, or PITCH is smaller
  than the stripe size,
* ``64 * ctu_x >= width`` or ``64 * ctu_y >= height``.

An invalid descriptor is queued like any other and produces a header with
the bad-descriptor flag. It takes no fetch and no search.

Interrupts and counters
~~~~~~~~~~~~~~~~~~~~~~~

IRQ_STATUS bits are set by events and stay set until cleared:

============  ===============================================================
Bit           Set when
============  ===============================================================
CTU_DONE      the last beat of any CTU is taken
CTU_ERROR     the last beat of a CTU with the bad-descriptor or read-error flag is taken
QUEUE_LOW     a descriptor leaves the queue and fewer than QUEUE_WATERMARK remain
OVERFLOW      a push finds the queue full
============  ===============================================================

An event in the same cycle as a write of one to its bit sets it. PERF_CTUS
counts CTUs whose last beat was taken, PERF_BUSY counts cycles in which
STATUS.IDLE is low. Both wrap and are cleared by writing CTRL.PERF_CLEAR.

Concurrent operations
---------------------

================================================  ==================================================
Case                                              Outcome
================================================  ==================================================
push with the queue full                          PSLVERR, nothing queued, OVERFLOW set
push in the cycle a descriptor leaves the queue   both take effect, QUEUE_FREE is exact afterwards
STATUS read after a push                          counts the pushed descriptor unless it has left
register write with CTUs queued or in flight      affects only descriptors pushed later
OP_Cx or DEBUG rewritten after a push             affects only descriptors pushed later
CTRL.STOP set                                     no further descriptor leaves the queue, CTUs that
                                                  left it finish and stream out
window fetch and engine reads                     a slot is written only when no CTU that uses it is
                                                  in search, so engines never see a partial write
current block fetch and engine reads              a half is written only when its previous CTU has
                                                  streamed out
engines finishing one CTU in any order            results are the same, the stream order is the
                                                  descriptor order
================================================  ==================================================

Quiescing
~~~~~~~~~

STATUS.IDLE is high when no descriptor has left the queue without its CTU's
last beat being taken. It ignores descriptors still in the queue. Software
that must not lose work before a reset stops pushing, leaves CTRL.STOP low,
and waits for STATUS.IDLE and STATUS.QUEUE_EMPTY both high. Setting STOP and
waiting for IDLE drains the CTUs in flight but keeps queued descriptors,
which a reset then discards.

Reset
-----

There is one reset domain. The APB master, the AXI interconnect and the
result consumer must be reset with the block, as AXI's global reset requires.
While the internal reset is asserted ``apb_pready``, ``axi_arvalid``,
``axi_rready``, ``res_valid`` and ``irq`` are low, and no transfer is
accepted or started. Reset discards queued descriptors, CTUs in flight,
results not yet taken and the window record, so the first CTU after reset
reloads its window. An APB access may start in the first cycle after
``rst_n`` rises. It waits with ``apb_pready`` low until the third clock edge
after ``rst_n`` rises, so an access whose setup phase is in that first cycle
completes with two wait cycles.
