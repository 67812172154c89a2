Altamura CABAC coder interface specification
============================================

The CABAC coder turns the syntax of HEVC slice segment data into the bytes of
the slice data RBSP, for the Main and Main 10 profiles in 4:2:0 at 8 and 10
bits (ITU-T H.265, clause 7.3.8 and clause 9.3). It also estimates the rate of
candidate syntax for mode decision. The block has one clock, one reset, an
APB4 slave and five valid/ready streams: syntax records in, slice data bytes
out, a report per substream, estimate requests in and estimate results out.
Everything in this document is seen at the ports of ``alt_cabac_top``.
Slice headers, parameter sets, NAL units and emulation prevention belong to
the packer that follows the block.

Ports
-----

Every port is synchronous to ``clk``. ``rst_n`` is asserted asynchronously
and released through an internal synchronizer, two ``clk`` edges after it
rises. A stream transfer takes place at a rising edge where both valid and
ready are high. A valid that is high stays high, with its payload unchanged,
until the transfer.

==================  =====  =====  ==============================================
Port                Dir    Width  Meaning
==================  =====  =====  ==============================================
clk                 in     1      480 MHz clock
rst_n               in     1      asynchronous reset, active low
irq                 out    1      ``|(IRQ_STATUS & IRQ_ENABLE)``, registered
apb_psel            in     1      PSEL
apb_penable         in     1      PENABLE
apb_pwrite          in     1      PWRITE
apb_paddr           in     12     PADDR, byte address, bits 1:0 ignored
apb_pwdata          in     32     PWDATA
apb_pstrb           in     4      PSTRB, byte lanes written
apb_pprot           in     3      PPROT, ignored
apb_prdata          out    32     PRDATA
apb_pready          out    1      PREADY
apb_pslverr         out    1      PSLVERR
rec_valid           in     1      syntax record valid
rec_ready           out    1      syntax record accepted
rec_data            in     320    syntax record
out_valid           out    1      output word valid
out_ready           in     1      output word accepted
out_data            out    32     slice data bytes, the first byte in bits 7:0
out_bytes           out    3      bytes of ``out_data`` in use, 1 to 4, from bits 7:0 up
out_end_substream   out    1      last word of a substream
out_end_slice       out    1      last word of a slice segment, with ``out_end_substream``
rep_valid           out    1      substream report valid
rep_ready           in     1      substream report accepted
rep_bytes           out    32     bytes of the substream
rep_error           out    1      the substream was cut by an error or an abort
rep_end_slice       out    1      the substream ends its slice segment
est_req_valid       in     1      estimate request record valid
est_req_ready       out    1      estimate request record accepted
est_req_data        in     320    estimate request record
est_res_valid       out    1      estimate result valid
est_res_ready       in     1      estimate result accepted
est_res_tag         out    8      tag of the request
est_res_bits        out    32     estimated rate in units of 2^-15 bit
est_res_version     out    8      version of the cost table used
est_res_error       out    1      the request was malformed, ``est_res_bits`` is 0
==================  =====  =====  ==============================================

Every APB access completes in its first access cycle. ``apb_pready`` is low in
reset and comes from a register set by the first clock edge after the internal
reset is released.

Output words are packed densely. Every word of a substream carries 4 bytes
but its last, which carries 1 to 4, with its unused bytes zero. The bytes of a substream are its
``slice_segment_data`` bytes from its first bin to its last alignment bit, and
a slice segment is the concatenation of its substreams in order. The report
of a substream is offered once its last word has been transferred, and
reports leave in substream order. ``out_valid`` never waits for
``rep_ready``, and a stalled report stream stalls the output stream only
through the block's internal queues.

Records
-------

A record is one 320-bit word. Its kind is in bits 3:0 and its fields follow
upward in the order of the tables below, each field in the bits above the
previous one. In an array field element 0 is in the lowest bits. Bits above
the last field are reserved. They must be written as zero and are ignored. The
package ``alt_cabac_pkg`` declares every record as a packed struct with the
same layout (the last struct member is the kind, in the least significant
bits). Signed fields are two's complement.

=====  ===================  ===========================================
Kind   Record               Stream
=====  ===================  ===========================================
0      none                 never valid, an error on either stream
1      slice                syntax
2      CTU                  syntax
3      CU                   syntax
4      TU                   syntax
5      coefficient group    syntax
6      PCM samples          syntax
7      PU                   syntax
8      estimate group       estimate request
9      estimate syntax      estimate request
=====  ===================  ===========================================

Record order
~~~~~~~~~~~~

A slice segment is one slice record, then for each CTU of the segment in
decoding order a CTU record, then the CU records of that CTU in z-order. A CU
record is followed by its PCM records (PCM CUs), or by one PU record when
it is an inter CU that is not skipped and has part mode NxN, and then by its
TU records in
z-order when it has a transform tree, that is when it is not skipped, not PCM
and its ``rqt_root_cbf`` is 1. Each TU record is followed by the coefficient
group records of its residual blocks, first luma, then Cb, then Cr, each block
present only when its coded block flag is 1. For a 4x4 luma leaf the chroma
blocks of its 8x8 parent follow the fourth leaf (``blkIdx`` 3), as
``transform_unit`` places them. The groups of one block are sent in coding
order: the group that holds the last significant coefficient first, then every
group with a nonzero level in decreasing subblock scan position, and last the
group at subblock (0, 0), which is always sent and ends the block.

CU records cover the part of the CTU inside the picture. A CU ends when its
last record has been accepted, and the CTU ends with the CU that completes its
area. The next record after a CTU is a CTU record, or a slice record when the
CTU ended its slice segment. Any other order is an error.

Slice record
~~~~~~~~~~~~

The slice record carries every parameter of the slice segment data syntax. The
values are those of the SPS, the PPS and the slice header, as named. Sizes are
log2 values.

=============================  =====  ==================================================
Field                          Width  Value
=============================  =====  ==================================================
kind                           4      1
slice_type                     2      0 B, 1 P, 2 I
slice_qp                       7      SliceQpY, -12 to 51 (signed)
cabac_init_flag                1      cabac_init_flag
bit_depth_luma                 4      BitDepthY, 8 to 10
bit_depth_chroma               4      BitDepthC, 8 to 10
log2_ctb_size                  3      CtbLog2SizeY, 4 to 6
log2_min_cb_size               3      MinCbLog2SizeY, 3 to CtbLog2SizeY
log2_min_tb_size               3      MinTbLog2SizeY, 2 to 5, below MinCbLog2SizeY
log2_max_tb_size               3      MaxTbLog2SizeY, MinTbLog2SizeY to Min(CtbLog2SizeY, 5)
max_transform_depth_inter      3      max_transform_hierarchy_depth_inter, 0 to 4
max_transform_depth_intra      3      max_transform_hierarchy_depth_intra, 0 to 4
amp_enabled                    1      amp_enabled_flag
sao_luma                       1      slice_sao_luma_flag
sao_chroma                     1      slice_sao_chroma_flag
cu_qp_delta_enabled            1      cu_qp_delta_enabled_flag
log2_min_cu_qp_delta_size      3      Log2MinCuQpDeltaSize, MinCbLog2SizeY to CtbLog2SizeY
transquant_bypass_enabled      1      transquant_bypass_enabled_flag
sign_data_hiding               1      sign_data_hiding_enabled_flag
transform_skip_enabled         1      transform_skip_enabled_flag
pcm_enabled                    1      pcm_enabled_flag
log2_min_pcm_cb_size           3      Log2MinIpcmCbSizeY, 3 to 5
log2_max_pcm_cb_size           3      Log2MaxIpcmCbSizeY, Log2MinIpcmCbSizeY to 5
pcm_bit_depth_luma             4      PcmBitDepthY, 1 to BitDepthY
pcm_bit_depth_chroma           4      PcmBitDepthC, 1 to BitDepthC
max_num_merge_cand             3      MaxNumMergeCand, 1 to 5
num_ref_idx_l0_active          4      num_ref_idx_l0_active_minus1 + 1, 1 to 15
num_ref_idx_l1_active          4      num_ref_idx_l1_active_minus1 + 1, 1 to 15
mvd_l1_zero                    1      mvd_l1_zero_flag
entropy_coding_sync            1      entropy_coding_sync_enabled_flag
tiles_enabled                  1      tiles_enabled_flag
pic_width                      14     pic_width_in_luma_samples, 16 to 8192, a multiple of MinCbSizeY
pic_height                     14     pic_height_in_luma_samples, 16 to 4320, a multiple of MinCbSizeY
=============================  =====  ==================================================

PCM fields are checked only when ``pcm_enabled`` is 1. Fields that the slice
type never uses (the inter fields of an I slice) are not checked.

CTU record
~~~~~~~~~~

The upstream knows the slice, tile and wavefront structure, so the CTU record
states what the coder does at the CTU's start and end.

=================  =====  ==================================================================
Field              Width  Value
=================  =====  ==================================================================
kind               4      2
ctb_x              9      CTB column
ctb_y              9      CTB row
left_available     1      the CTB to the left is in the same slice and tile
above_available    1      the CTB above is in the same slice and tile
action             2      at the start: 0 continue, 1 initialize the contexts, 2 synchronize
                          them from the WPP store, 3 restore them from the dependent-slice
                          store
store_wpp          1      after the CTU, copy the context states to the WPP store
store_dependent    1      after the CTU, copy the context states to the dependent-slice store
end_kind           2      0 none, 1 the CTU ends a substream (end_of_subset_one_bit),
                          2 the CTU ends the slice segment (end_of_slice_segment_flag 1)
snapshot           1      after the CTU, copy the context states to the estimator's table
sao_merge_left     1      sao_merge_left_flag
sao_merge_up       1      sao_merge_up_flag
sao[0..2]          3x33   SAO parameters of Y, Cb and Cr, below
=================  =====  ==================================================================

Each ``sao`` entry holds, from its least significant bit: ``type_idx`` (2,
SaoTypeIdx: 0 off, 1 band, 2 edge), ``offset_abs`` (4x5, sao_offset_abs of
offsets 0 to 3, offset 0 lowest), ``offset_sign`` (4, sao_offset_sign, bit i
for offset i), ``band_position`` (5) and ``eo_class`` (2). Cr takes its type
and its edge class from Cb, so the Cr entry's ``type_idx``, and for edge
offset its ``eo_class``, must equal those of Cb. The SAO syntax is coded as
clause 7.3.8.3 gives it: ``sao_merge_left_flag`` only when ``ctb_x`` > 0 and
``left_available``, ``sao_merge_up_flag`` only when ``ctb_y`` > 0,
``above_available`` and the left merge is 0, and the parameters only when
neither merge is 1. When a merge flag is not coded its field must be 0. Fields
that the syntax does not code are ignored.

The action of the first CTU after a slice record must be initialize,
synchronize or restore, and after a CTU that ended a substream it must be
initialize or synchronize. A dependent slice segment that starts a CTB row
under WPP synchronizes, or initializes when the CTB above and to the right is
unavailable, because the WPP rule of clause 9.3.1 comes before the
dependent-slice rule. A CTU that does not start a substream must continue. Every coded context element uses the states that the action left.
The arithmetic coder starts afresh at the first CTU of every substream.

CU record
~~~~~~~~~

=========================  =====  ========================================================
Field                      Width  Value
=========================  =====  ========================================================
kind                       4      3
x                          10     x0 / 8, luma position in the picture
y                          10     y0 / 8
log2_cb_size               3      log2CbSize
transquant_bypass          1      cu_transquant_bypass_flag
cu_skip                    1      cu_skip_flag
pred_mode_intra            1      pred_mode_flag (1 intra), ignored when skipped
part_mode                  3      PartMode: 0 2Nx2N, 1 2NxN, 2 Nx2N, 3 NxN, 4 2NxnU,
                                  5 2NxnD, 6 nLx2N, 7 nRx2N
pcm_flag                   1      pcm_flag
prev_intra_luma_pred_flag  4      bit i for PU i
mpm_idx                    4x2    mpm_idx of PU i
rem_intra_luma_pred_mode   4x5    rem_intra_luma_pred_mode of PU i
intra_luma_mode            4x6    IntraPredModeY of PU i
intra_chroma_pred_mode     3      intra_chroma_pred_mode, 0 to 4
intra_chroma_mode          6      IntraPredModeC
pu[0..1]                   2x80   inter PU syntax, below
rqt_root_cbf               1      rqt_root_cbf
=========================  =====  ========================================================

PUs are numbered in the order of ``coding_unit``. An intra CU has one PU, or
four for NxN. Each ``pu`` entry holds, from its least significant bit:
``merge_flag`` (1), ``merge_idx`` (3), ``inter_pred_idc`` (2: 0 PRED_L0, 1
PRED_L1, 2 PRED_BI), ``ref_idx_l0`` (4), ``ref_idx_l1`` (4), ``mvd_l0_x``,
``mvd_l0_y``, ``mvd_l1_x``, ``mvd_l1_y`` (16 each, signed, the mvd_coding
values MvdLX) and ``mvp_l0_flag`` and ``mvp_l1_flag`` (1 each). A skipped CU
uses ``merge_idx`` of PU 0. ``rqt_root_cbf`` is coded when the syntax codes it
and must be 1 where the syntax infers it (an intra CU, or a 2Nx2N CU with
``merge_flag``). The intra modes IntraPredModeY and IntraPredModeC choose the
scan of 4x4 and 8x8 blocks (clause 7.4.9.11) and are not coded. The MPM list,
the merge and AMVP candidates and the mvd values are the upstream's. A field
that the syntax does not code is ignored, except that, even where the syntax
infers them, the ``merge_idx`` of a merged PU must be below MaxNumMergeCand,
the ``ref_idx_lX`` of a PU that is not merged below ``num_ref_idx_lX_active``
for each list that it uses, and ``pcm_flag`` 0 in a CU that is not skipped and
cannot be PCM. Of the fields after ``cu_skip``, a skipped CU uses only
``merge_idx`` of PU 0. The third bin of an AMP ``part_mode`` uses ctxInc 3.

PU record
~~~~~~~~~

An inter CU with part mode NxN has four PUs. Its CU record carries PUs 0 and
1, and the PU record that follows it carries PUs 2 and 3.

========  =====  ==========================================================
Field     Width  Value
========  =====  ==========================================================
kind      4      7
pu[0..1]  2x80   PUs 2 and 3, each in the layout of the CU record's ``pu``
========  =====  ==========================================================

TU record
~~~~~~~~~

One TU record is sent for each leaf of the transform tree. The split flags
follow from the leaf sizes. A node's chroma coded block flags are coded before
its children, so the first leaf of every node carries that node's flags.

================  =====  ===========================================================
Field             Width  Value
================  =====  ===========================================================
kind              4      4
x                 4      luma x of the leaf in the CTU / 4
y                 4      luma y of the leaf in the CTU / 4
log2_trafo_size   3      log2TrafoSize of the leaf, 2 to 5
trafo_depth       3      trafoDepth of the leaf, 0 to 4
cbf_luma          1      cbf_luma of the leaf
cbf_cb            1      cbf_cb of the leaf, when its log2TrafoSize is above 2
cbf_cr            1      cbf_cr of the leaf, when its log2TrafoSize is above 2
node_cbf_cb       4      bit d: cbf_cb of the node at depth d above the leaf
node_cbf_cr       4      bit d: cbf_cr of the node at depth d above the leaf
transform_skip    3      transform_skip_flag of Y, Cb and Cr (bits 0, 1, 2)
cu_qp_delta       7      CuQpDeltaVal, signed
================  =====  ===========================================================

Bit d of ``node_cbf_cb`` and ``node_cbf_cr`` is used for each depth d below
``trafo_depth`` at which the leaf is the first leaf of its node, that is where
the leaf's position is a multiple of the node's size, and ignored elsewhere.
Later leaves of a node must agree with the node's flags: a node whose cbf_cb is
0 has no leaf or child with cbf_cb 1. The flags of the 8x8 parent of 4x4 luma
leaves are the parent's ``node_cbf_cb`` and ``node_cbf_cr`` bits in the first
of the four leaves, and its chroma blocks follow the fourth. ``cu_qp_delta`` is
used at the leaf where ``cu_qp_delta_abs`` is coded, that is at the first leaf
of a quantization group with a coded block flag (luma, or the chroma flags that
``transform_unit`` tests), and ignored at every other leaf. ``transform_skip``
of a component is used where ``residual_coding`` codes ``transform_skip_flag``
for that component's block. The coder infers and checks every split and flag
that the syntax infers:

* ``split_transform_flag`` is 1 where log2TrafoSize is above MaxTbLog2SizeY,
  at depth 0 of an intra NxN CU, or at depth 0 of an inter CU with
  ``max_transform_depth_inter`` 0 and a part mode other than 2Nx2N. It is 0
  where log2TrafoSize equals MinTbLog2SizeY or the depth reaches
  MaxTrafoDepth. A leaf that disagrees is an error.
* ``cbf_luma`` is 1 at depth 0 of an inter CU whose root chroma flags are both
  0. A leaf with 0 there is an error.
* The chroma flags of a node below the root are 0 where the parent's are 0.

Coefficient group record
~~~~~~~~~~~~~~~~~~~~~~~~

=======  ======  ==============================================================
Field    Width   Value
=======  ======  ==============================================================
kind     4       5
xs       3       subblock column in the block
ys       3       subblock row in the block
level    16x16   TransCoeffLevel of the 16 coefficients, signed, level i at
                 (4 xs + i mod 4, 4 ys + i / 4) of the block
=======  ======  ==============================================================

Every 16-bit value is a valid level. The group that holds the last significant
coefficient must have a nonzero level, and so must every group before the
group at (0, 0). The block's scan, the last significant position, the coded
sub-block flags of the groups left out, the sign data hiding decision and the
Rice parameters are the coder's. Where a sign is hidden, the sign of the level
at the group's first significant scan position must agree with the parity of
the sum of the group's absolute levels (odd for negative), as
``residual_coding`` infers it.

PCM record
~~~~~~~~~~

======  ======  ==============================================================
Field   Width   Value
======  ======  ==============================================================
kind    4       6
sample  16x16   the next 16 PCM sample values, in ``pcm_sample`` order
======  ======  ==============================================================

A PCM CU of size S is followed by 3 S^2 / 32 PCM records: its luma samples in
raster order, then Cb and then Cr in raster order. Each value is written with
PcmBitDepthY or PcmBitDepthC bits and must be below 2 to that power.

Estimate group record
~~~~~~~~~~~~~~~~~~~~~

A residual request is the coefficient groups of one block, in the order of
the coding path and with the same group rules. Every record carries the
request's header, which the estimator takes from the first record.

======================  ======  ======================================================
Field                   Width   Value
======================  ======  ======================================================
kind                    4       8
tag                     8       request tag, returned with the result
first                   1       first record of a request
transform_skip_flag     1       transform_skip_flag of the block
transform_skip_enabled  1       transform_skip_enabled_flag
sign_data_hiding        1       sign_data_hiding_enabled_flag
transquant_bypass       1       cu_transquant_bypass_flag
scan_idx                2       scanIdx, 0 diagonal, 1 horizontal, 2 vertical
c_idx                   2       component, 0 Y, 1 Cb, 2 Cr
log2_trafo_size         3       block size, 2 to 5
table_init              1       initialize the table before this request
init_type               2       initType of that initialization
qp                      7       SliceQpY of that initialization, signed
xs, ys                  3, 3    subblock position
level                   16x16   levels as in the coefficient group record
======================  ======  ======================================================

The header fields sit between ``first`` and ``table_init`` in the order
listed, from the least significant bit. The result is the cost of every bin
of that ``residual_coding`` (``transform_skip_flag`` where coded, the last
position, the coded sub-block flags, significance, greater1, greater2, signs
and remaining levels).

Estimate syntax record
~~~~~~~~~~~~~~~~~~~~~~

A syntax request is one record. Each element has a presence bit (``has_*``),
and the result is the cost of the bins of every present element, binarized and
given contexts as ``coding_quadtree``, ``coding_unit``, ``prediction_unit``,
``mvd_coding``, ``transform_tree`` and ``transform_unit`` would code them from
the context inputs in the record.

=========================  =====  ===========================================================
Field                      Width  Value
=========================  =====  ===========================================================
kind                       4      9
tag                        8      request tag, returned with the result
table_init                 1      initialize the table before this request
init_type                  2      initType of that initialization
qp                         7      SliceQpY of that initialization, signed
cqt_depth                  2      CtDepth of the CU
left_available             1      the left neighbour is available
above_available            1      the above neighbour is available
left_depth                 2      CtDepth of the left neighbour
above_depth                2      CtDepth of the above neighbour
left_skip                  1      cu_skip_flag of the left neighbour
above_skip                 1      cu_skip_flag of the above neighbour
log2_cb_size               3      log2CbSize
log2_min_cb_size           3      MinCbLog2SizeY
amp_enabled                1      amp_enabled_flag
max_num_merge_cand         3      MaxNumMergeCand
num_ref_idx_l0_active      4      num_ref_idx_l0_active_minus1 + 1
num_ref_idx_l1_active      4      num_ref_idx_l1_active_minus1 + 1
has_split_cu               1      presence of split_cu_flag
split_cu_flag              1      split_cu_flag
has_transquant_bypass      1      presence of cu_transquant_bypass_flag
transquant_bypass          1      cu_transquant_bypass_flag
has_cu_skip                1      presence of cu_skip_flag
cu_skip                    1      cu_skip_flag
has_pred_mode              1      presence of pred_mode_flag
pred_mode_intra            1      pred_mode_flag (1 intra)
has_part_mode              1      presence of part_mode
part_mode                  3      PartMode as in the CU record, binarized for
                                  ``pred_mode_intra``
has_pcm_flag               1      presence of pcm_flag
pcm_flag                   1      pcm_flag
intra_pus                  3      intra PUs costed, 0, 1 or 4
prev_intra_luma_pred_flag  4      bit i for PU i
mpm_idx                    4x2    mpm_idx of PU i
rem_intra_luma_pred_mode   4x5    rem_intra_luma_pred_mode of PU i
has_intra_chroma           1      presence of intra_chroma_pred_mode
intra_chroma_pred_mode     3      intra_chroma_pred_mode
pu[0..1]                   2x90   PU entries, below
has_rqt_root_cbf           1      presence of rqt_root_cbf
rqt_root_cbf               1      rqt_root_cbf
has_split_transform        1      presence of split_transform_flag
split_transform_flag       1      split_transform_flag
log2_trafo_size            3      log2TrafoSize of that flag
has_cbf_luma               1      presence of cbf_luma
cbf_luma                   1      cbf_luma
has_cbf_cb                 1      presence of cbf_cb
cbf_cb                     1      cbf_cb
has_cbf_cr                 1      presence of cbf_cr
cbf_cr                     1      cbf_cr
trafo_depth                3      trafoDepth of the chroma flags and cbf_luma
has_cu_qp_delta            1      presence of cu_qp_delta_abs and its sign
cu_qp_delta                7      CuQpDeltaVal, signed
=========================  =====  ===========================================================

Each ``pu`` entry holds, from its least significant bit:

===================  ======  =====================================================
Field                Width   Value
===================  ======  =====================================================
has_merge_flag       1       presence of merge_flag
merge_flag           1       merge_flag
has_merge_idx        1       presence of merge_idx
merge_idx            3       merge_idx
has_inter_pred_idc   1       presence of inter_pred_idc
inter_pred_idc       2       0 PRED_L0, 1 PRED_L1, 2 PRED_BI
small_pu             1       nPbW + nPbH is 12, so only the one-list bin is coded
has_ref_idx_l0       1       presence of ref_idx_l0
ref_idx_l0           4       ref_idx_l0
has_ref_idx_l1       1       presence of ref_idx_l1
ref_idx_l1           4       ref_idx_l1
has_mvd_l0           1       presence of mvd_coding for list 0
mvd_l0_x, mvd_l0_y   16, 16  MvdL0, signed
has_mvd_l1           1       presence of mvd_coding for list 1
mvd_l1_x, mvd_l1_y   16, 16  MvdL1, signed
has_mvp_l0           1       presence of mvp_l0_flag
mvp_l0_flag          1       mvp_l0_flag
has_mvp_l1           1       presence of mvp_l1_flag
mvp_l1_flag          1       mvp_l1_flag
===================  ======  =====================================================

``inter_pred_idc`` takes ``cqt_depth`` as CtDepth. An element whose syntax
would not code it (a ``merge_idx`` with MaxNumMergeCand 1, a ``ref_idx`` with
one reference) costs nothing.

Substreams
----------

A substream starts with the first CTU after a slice record or after a CTU
whose ``end_kind`` is not 0. After the last CU of each CTU the coder codes
``end_of_slice_segment_flag``, 1 when ``end_kind`` is 2 and 0 otherwise, and
then ``end_of_subset_one_bit`` when ``end_kind`` is 1. A substream ends with
the flush of clause 9.3.4.3.5, whose last written bit is the
``rbsp_stop_one_bit`` or ``alignment_bit_equal_to_one``, and zero bits up to
the next byte boundary. After a ``pcm_flag`` the coder flushes the same way,
writes ``pcm_alignment_zero_bit`` up to the byte boundary and the samples,
and starts the arithmetic coder afresh with the contexts kept.

The stores are copied after the CTU's last bin and before its end flags are
coded, as clause 9.3.2.3 places them, so a store that a CTU requests holds
the states with which the next CTU would start. The WPP store and the
dependent-slice store hold their contents until they are overwritten or the
block is reset, across slice segments. A synchronize or restore from a store
that was never written since reset initializes the contexts from the current
slice record instead.

Rate estimation
---------------

The estimator keeps one table of context states and a version number. The
version is 0 after reset and counts up by one, modulo 256, at every load of
the table. The table is loaded by a snapshot of the coder's states, which a
CTU record requests, or by a request whose ``table_init`` is 1, which loads
the initialization of its ``init_type`` and ``qp`` before it is costed. A
request is costed with the table that holds when its first record is taken,
never with a mix, and its result carries that table's version. A snapshot
that arrives while a request is being taken is applied before the next
request. Results leave in request order.

The cost of a context-coded bin is ``CostMps[pStateIdx]`` when the bin equals
valMps and ``CostLps[pStateIdx]`` otherwise, with the table's state of that
context. The two arrays are generated into the package from the probability
model of clause 9.3.4.3 (``rtl/gen/alt_cabac_cost_table.py``): the less
probable symbol of state s has probability 0.5 a^s with a = (0.01875 / 0.5)^(1
/ 63), and a bin costs -log2 of its probability times 2^15, rounded to nearest.
A bypass bin costs 2^15, and a terminate bin 0 when it is 0 and 7 x 2^15 when
it is 1. States are not updated within a request. A context that the initType
has no initValue for takes initValue 154.

A malformed request gets a result with ``est_res_error`` set and
``est_res_bits`` 0, and its remaining records up to the next record with
``first`` are dropped. A request is malformed when:

* its first record is of a kind other than 8 and 9, or is of kind 8 without
  ``first``,
* a residual request's groups break the group rules, or a first record or a
  syntax record arrives while a residual request is open, which ends the open
  request as malformed and starts the new one,
* ``log2_trafo_size`` is outside 2 to 5, ``c_idx`` or ``scan_idx`` is 3, or a
  table initialization has ``init_type`` 3 or ``qp`` outside -12 to 51,
* a syntax request has ``intra_pus`` other than 0, 1 and 4, an ``mpm_idx`` of
  3, an ``intra_chroma_pred_mode`` above 4, a ``merge_idx`` or ``ref_idx`` at
  or above its maximum, an ``inter_pred_idc`` of 3 or PRED_BI with
  ``small_pu``, a part mode that the CU cannot code, a split transform size
  outside 3 to 5, a chroma flag with ``trafo_depth`` above 3, or, in a request
  with a part mode, a ``log2_min_cb_size`` below 3 or a ``log2_cb_size`` above 6
  or below ``log2_min_cb_size``. The part mode of an intra CU above the minimum
  size is not coded, so it costs nothing and is not checked.

The result of a record of a kind other than 8 and 9 carries bits 11:4 of the
record as its tag. While a residual request is open, such a record ends that
request as malformed and is dropped without a result of its own.

A request whose first record asks for a table initialization with an
``init_type`` and ``qp`` in range loads that table even when the request is
malformed otherwise. Dropping ends at a record with ``first`` or of kind 9.
The estimator does not check the hidden-sign parity, because a hidden sign
costs nothing either way, and ``mpm_idx`` is checked only for the PUs that
``intra_pus`` counts. An error result carries the version of the table that
held when its first record was taken. A snapshot that arrives before an earlier one was applied
replaces it and counts as one load, and a snapshot and a table initialization
due before the same request are two loads.

Registers
---------

===============  ===============  ======  ===========  ================================================
Offset           Name             Access  Reset        Meaning
===============  ===============  ======  ===========  ================================================
0x000            ID               RO      0x43414241   block identifier
0x004            VERSION          RO      0x00010000   major 31:16, minor 15:0
0x008            CONTROL          RW      0x00000003   bit 0 CODER_ENABLE, bit 1 ESTIMATOR_ENABLE,
                                                       bit 2 ABORT (writes 1 to abort, reads 0)
0x00C            STATUS           RO      0x00000001   bit 0 IDLE, bit 1 DROPPING
0x010            ERROR_INFO       RO      0x00000000   bits 3:0 kind, 12:4 ctb_x, 24:16 ctb_y
0x014            IRQ_STATUS       RW1C    0x00000000   bit 0 ERROR, bit 1 SLICE_DONE,
                                                       bit 2 ESTIMATE_ERROR
0x018            IRQ_ENABLE       RW      0x00000000   same bits as IRQ_STATUS
0x020            CTU_COUNT        RO      0            CTUs whose last record was accepted
0x024            BIN_COUNT        RO      0            bins coded by the arithmetic coder
0x028            BYTE_COUNT       RO      0            bytes transferred on the output stream
0x02C            SUBSTREAM_COUNT  RO      0            substream reports transferred
0x030            ESTIMATE_COUNT   RO      0            estimate results transferred
0x034            COUNTER_CLEAR    WO      n/a          a write clears the five counters
===============  ===============  ======  ===========  ================================================

An access to an unmapped offset, a write to a read-only register or a read of
COUNTER_CLEAR ends with ``apb_pslverr`` high and changes nothing. Reserved bits
read as zero and ignore writes. Counters are 32 bits and wrap. A write of any
value and any strobe to COUNTER_CLEAR clears the five counters. A counter event
in the cycle of a clear is lost.

While CODER_ENABLE is 0 the syntax stream is not accepted (``rec_ready`` low)
and the coder finishes what it has accepted. While ESTIMATOR_ENABLE is 0 the
estimate request stream is not accepted. IDLE is 1 when no record, bin, byte
or report of the coding path and no request or result of the estimator is
inside the block. IDLE is 0 while a substream is open, because the arithmetic
coder holds its state until the substream's end flags are coded, so software
that clears CODER_ENABLE in mid-slice must abort to see IDLE. DROPPING is 1
from an error or an abort until the next slice record is accepted.

A CTU is counted two cycles after its last record is accepted, or three when
that record is a CU record, and an error is captured two cycles after its
record is accepted, or three for an error found in a CU record, whatever the
backpressure, so a clear that completes in that window does not see it. An
abort is captured within four cycles of the write that sets ABORT, whatever the
backpressure, and whether a clear in that window sees it is free. The errors of
the records accepted up to that write are captured before the abort, except
that of a CU record accepted at the edge of the write, which is captured in the
same cycle as the abort and is the one that ERROR_INFO takes. An IRQ_STATUS bit whose event falls in the cycle of its clear
stays set, and an error in the cycle of a clear of IRQ_STATUS.ERROR is
captured in ERROR_INFO as the first error after that clear.

ERROR_INFO captures the kind and the CTB address of the first error after it
was last cleared, and is cleared when IRQ_STATUS.ERROR is written with 1. Its
CTB address is that of the erroneous record when it is a CTU record, and that
of the last CTU record accepted otherwise, a dropped one included.
IRQ_STATUS.ERROR is set by every error and abort, SLICE_DONE by every
transferred report with ``rep_end_slice``, and ESTIMATE_ERROR by every result
with ``est_res_error``.

Errors
------

A syntax record is checked when it is accepted. An error makes the coder
drop that record and every record after it up to the next slice record, which
is accepted and starts a new slice segment. If a substream is open, it is
closed at once: the coder codes a terminate bin of value 1, flushes, writes
the trailing bits and reports the substream with ``rep_error`` and
``rep_end_slice``, with the bytes marked as the end of a slice segment. Every
bin of the records accepted before the error is coded first, and no bin of the
erroneous record. A substream is open from the acceptance of its first CTU
record until its end flags are coded.

The bins of a record are those that the syntax places from the record's first
element up to the first element of the next record:

=========  ======================================================================
Record     Bins
=========  ======================================================================
slice      none
CTU        the SAO syntax
CU         the ``split_cu_flag`` of every quadtree node that starts at the CU, from
           the largest, then ``coding_unit`` up to and including ``rqt_root_cbf``,
           or the whole CU when it has neither PCM samples nor a transform tree.
           For an inter NxN CU only up to the end of PU 1
PU         PUs 2 and 3 and, where coded, ``rqt_root_cbf``
PCM        the record's samples
TU         the split and chroma flags of every transform node that starts at the leaf,
           from the largest, then ``cbf_luma``, ``cu_qp_delta_abs`` and its sign
group      the group's share of ``residual_coding``: for the first group of a block
           ``transform_skip_flag`` and the last position, then for every subblock from
           the previous group's down to this one the coded sub-block flag and, for
           this group, its significance, greater1, greater2, sign and remaining bins
=========  ======================================================================

The record that completes a CTU also carries its end flags and the flush of its
substream.

==========  ===========================================================================
Kind        Case
==========  ===========================================================================
1 record    a record that the order above does not expect, or of kind 0 or above 7
2 slice     a slice record field outside its range
3 CTU       a CTU record outside the picture or, within a substream, at an address no higher
            than the previous CTU's in raster order, an ``end_kind`` of 3, an
            action that the rules above forbid, an SAO offset above
            (1 << (Min(bitDepth, 10) - 5)) - 1, a Cr type, or edge class, that differs
            from Cb
4 CU        a CU outside the CTU or the picture, not at the next z-order position, of a
            size that the quadtree or MinCbLog2SizeY does not allow, a part mode or PCM
            flag that the syntax cannot code for a CU that is not skipped, an inferred
            rqt_root_cbf of 0, a PU, in a CU or PU record, with a value that the syntax
            cannot code or an index above its range as the CU record section gives it
5 TU        a leaf outside its CU or not at the next z-order position, against an inferred
            split or flag, against a node's chroma flags
6 group     a group at a subblock position outside its block, out of coding order, or all
            zero where a nonzero level is required
7 PCM       a PCM record that no PCM CU expects, a sample at or above its bit depth's limit
8 parity    a hidden sign that disagrees with the parity of its group
9 abort     the ABORT bit was written
==========  ===========================================================================

An error in a PCM CU's samples ends the PCM samples, starts the arithmetic
coder afresh and then codes the terminate bin and the flush, so the
substream ends as after any other error.

An abort cuts the substream as an error does, once the records accepted up to
the write that sets ABORT have been checked and coded. Its CTB address is that
of the last CTU record accepted up to the write. No record is accepted from
the cycle after that write until the cut, and the records after the cut are
dropped up to the next slice record. The bytes of a substream that was cut by
an error or an abort are not a valid slice segment. The bytes coded for the
records before a record error follow from this specification and are compared
with the model, but those before an abort depend on when it was written and
are not.

Once a segment has been cut, the upstream sends no further segment of that
slice, so the next slice record that it sends starts an independent slice. A
dependent slice segment after a cut segment would restore contexts and claim
neighbours of CTUs that were never coded.

Reset
-----

There is one clock domain and one reset. While the block is in reset no
stream accepts or offers a transfer and ``apb_pready`` is low: ``rec_ready``,
``est_req_ready``, ``out_valid``, ``rep_valid`` and ``est_res_valid`` are low.
A reset loses every record, bin, byte, report, request, result and store in
the block, and clears the estimator's table version to 0 and its table to the
initialization of initType 0 at QP 26. The first record after a reset must be
a slice record. The stream partners must be reset with the block, because a
transfer that was offered before the reset is not completed after it.
