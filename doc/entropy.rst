Entropy coding and output
=========================

alr_cabac is the S4 stage. For the CTU in S4 it reads the CU records and the
coefficient sub-blocks that alr_md left in the syntax bank and the SAO
parameters that alr_lf left in the SAO bank, turns them into bins, codes the
bins and packs the bytes into NAL units. The bytes leave on the AXI4-Stream
port, into the stream ring in memory, or both.

The unit is a chain of decoupled blocks:

=========================  =====================================================
Block                      Work
=========================  =====================================================
``alr_cabac``              Slot control, FIFOs, ``done_o``, CTU bits, row done
``alr_cabac_bin``          CU and SAO syntax sequence, bypass strings
``alr_cabac_bin_cmd``      Bin command of each binarizer state
``alr_cabac_bin_nbr``      Split depth and skip flag of the neighbour blocks
``alr_cabac_tu``           Transform tree of one CU (cbf flags, QP delta)
``alr_cabac_resid``        Residual coding of one transform block
``alr_cabac_resid_map``    First pass over the sub-blocks, prefetch of levels
``alr_cabac_resid_ctx``    Levels in scan order, last position, contexts
``alr_cabac_resid_rem``    Codewords of the remaining levels
``alr_cabac_arith``        Context store and arithmetic coder
``alr_cabac_hdr``          Parameter sets and slice segment headers
``alr_cabac_nal``          Byte runs, emulation prevention and 8-byte packing
``alr_cabac_axis``         AXI4-Stream writer
``alr_cabac_ring``         Stream ring writer
=========================  =====================================================

Between the binarizer and the coder sits a 32-entry bin FIFO, so the
binarizer can run ahead while the coder works through a long run of bins.

NAL units and their order
-------------------------

Every NAL unit starts with the 4-byte start code ``00 00 00 01`` followed by
the 2-byte NAL unit header (``forbidden_zero_bit`` 0, ``nal_unit_type``,
``nuh_layer_id`` 0, ``nuh_temporal_id_plus1`` 1). There is no access unit
delimiter, no SEI and no ``cabac_zero_words``.

=========  =====  ============  ================================================
NAL        Type   Header bytes  When
=========  =====  ============  ================================================
VPS        32     ``40 01``     Before row 0 of every IDR picture
SPS        33     ``42 01``     After the VPS
PPS        34     ``44 01``     After the SPS
IDR slice  19     ``26 01``     One per CTU row of an IDR picture
P slice    1      ``02 01``     One per CTU row of a P picture
=========  =====  ============  ================================================

A picture is therefore VPS, SPS, PPS (IDR only), then one slice segment NAL
unit per CTU row, top to bottom. Emulation prevention is applied to every byte
after the NAL unit header: when two zero bytes have been written and the next
payload byte is ``00``, ``01``, ``02`` or ``03``, a ``03`` byte is inserted
first. The count of zero bytes restarts at each NAL unit and after each
inserted ``03``.

Header bit layouts
------------------

All headers are written most significant bit first. ``u(n)`` is an n-bit
unsigned value, ``ue`` and ``se`` are the Exp-Golomb codes of HEVC. Each
parameter set ends with ``rbsp_trailing_bits`` (a one bit, then zero bits up
to the byte boundary). Configuration fields come from the active
configuration ``cfg`` of the picture.

``profile_tier_level`` is the same in the VPS and SPS:

====================================================  ========  =================================
Field                                                 Code      Value
====================================================  ========  =================================
``general_profile_space``                             u(2)      0
``general_tier_flag``                                 u(1)      0
``general_profile_idc``                               u(5)      1 for NV12, 2 for P010
``general_profile_compatibility_flag[0..31]``         u(32)     ``0x60000000`` for Main (flags 1
                                                                and 2), ``0x20000000`` for Main 10
``general_progressive_source_flag``                   u(1)      1
``general_interlaced_source_flag``                    u(1)      0
``general_non_packed_constraint_flag``                u(1)      0
``general_frame_only_constraint_flag``                u(1)      1
reserved zero bits                                    u(44)     0
``general_level_idc``                                 u(8)      123
====================================================  ========  =================================

VPS:

====================================================  ========  ==========================
Field                                                 Code      Value
====================================================  ========  ==========================
``vps_video_parameter_set_id``                        u(4)      0
``vps_base_layer_internal_flag``,                     u(2)      3
``vps_base_layer_available_flag``
``vps_max_layers_minus1``                             u(6)      0
``vps_max_sub_layers_minus1``                         u(3)      0
``vps_temporal_id_nesting_flag``                      u(1)      1
``vps_reserved_0xffff_16bits``                        u(16)     ``0xFFFF``
``profile_tier_level``                                          as above
``vps_sub_layer_ordering_info_present_flag``          u(1)      1
``vps_max_dec_pic_buffering_minus1[0]``               ue        1
``vps_max_num_reorder_pics[0]``                       ue        0
``vps_max_latency_increase_plus1[0]``                 ue        0
``vps_max_layer_id``                                  u(6)      0
``vps_num_layer_sets_minus1``                         ue        0
``vps_timing_info_present_flag``                      u(1)      0
``vps_extension_flag``                                u(1)      0
====================================================  ========  ==========================

SPS:

====================================================  ========  ======================================
Field                                                 Code      Value
====================================================  ========  ======================================
``sps_video_parameter_set_id``                        u(4)      0
``sps_max_sub_layers_minus1``                         u(3)      0
``sps_temporal_id_nesting_flag``                      u(1)      1
``profile_tier_level``                                          as above
``sps_seq_parameter_set_id``                          ue        0
``chroma_format_idc``                                 ue        1
``pic_width_in_luma_samples``                         ue        ``cfg.width``
``pic_height_in_luma_samples``                        ue        ``cfg.height``
``conformance_window_flag``                           u(1)      1 when ``conf_right`` or
                                                                ``conf_bottom`` is not zero
``conf_win_left_offset``                              ue        0 (only when the flag is 1)
``conf_win_right_offset``                             ue        ``cfg.conf_right / 2`` (flag 1)
``conf_win_top_offset``                               ue        0 (flag 1)
``conf_win_bottom_offset``                            ue        ``cfg.conf_bottom / 2`` (flag 1)
``bit_depth_luma_minus8``                             ue        0 for NV12, 2 for P010
``bit_depth_chroma_minus8``                           ue        0 for NV12, 2 for P010
``log2_max_pic_order_cnt_lsb_minus4``                 ue        12
``sps_sub_layer_ordering_info_present_flag``          u(1)      1
``sps_max_dec_pic_buffering_minus1[0]``               ue        1
``sps_max_num_reorder_pics[0]``                       ue        0
``sps_max_latency_increase_plus1[0]``                 ue        0
``log2_min_luma_coding_block_size_minus3``            ue        0
``log2_diff_max_min_luma_coding_block_size``          ue        2
``log2_min_luma_transform_block_size_minus2``         ue        0
``log2_diff_max_min_luma_transform_block_size``       ue        3
``max_transform_hierarchy_depth_inter``               ue        0
``max_transform_hierarchy_depth_intra``               ue        0
``scaling_list_enabled_flag``                         u(1)      0
``amp_enabled_flag``                                  u(1)      ``cfg.amp_en``
``sample_adaptive_offset_enabled_flag``               u(1)      ``cfg.sao_en``
``pcm_enabled_flag``                                  u(1)      0
``num_short_term_ref_pic_sets``                       ue        1
``num_negative_pics``                                 ue        1
``num_positive_pics``                                 ue        0
``delta_poc_s0_minus1[0]``                            ue        0
``used_by_curr_pic_s0_flag[0]``                       u(1)      1
``long_term_ref_pics_present_flag``                   u(1)      0
``sps_temporal_mvp_enabled_flag``                     u(1)      ``cfg.tmvp_en``
``strong_intra_smoothing_enabled_flag``               u(1)      1
``vui_parameters_present_flag``                       u(1)      0
``sps_extension_present_flag``                        u(1)      0
====================================================  ========  ======================================

PPS:

====================================================  ========  ==========================
Field                                                 Code      Value
====================================================  ========  ==========================
``pps_pic_parameter_set_id``                          ue        0
``pps_seq_parameter_set_id``                          ue        0
``dependent_slice_segments_enabled_flag``             u(1)      1
``output_flag_present_flag``                          u(1)      0
``num_extra_slice_header_bits``                       u(3)      0
``sign_data_hiding_enabled_flag``                     u(1)      0
``cabac_init_present_flag``                           u(1)      0
``num_ref_idx_l0_default_active_minus1``              ue        0
``num_ref_idx_l1_default_active_minus1``              ue        0
``init_qp_minus26``                                   se        0
``constrained_intra_pred_flag``                       u(1)      0
``transform_skip_enabled_flag``                       u(1)      0
``cu_qp_delta_enabled_flag``                          u(1)      1
``diff_cu_qp_delta_depth``                            ue        ``cfg.qg_depth``
``pps_cb_qp_offset``                                  se        0
``pps_cr_qp_offset``                                  se        0
``pps_slice_chroma_qp_offsets_present_flag``          u(1)      0
``weighted_pred_flag``                                u(1)      0
``weighted_bipred_flag``                              u(1)      0
``transquant_bypass_enabled_flag``                    u(1)      0
``tiles_enabled_flag``                                u(1)      0
``entropy_coding_sync_enabled_flag``                  u(1)      0
``pps_loop_filter_across_slices_enabled_flag``        u(1)      1
``deblocking_filter_control_present_flag``            u(1)      1
``deblocking_filter_override_enabled_flag``           u(1)      0
``pps_deblocking_filter_disabled_flag``               u(1)      ``!cfg.dbk_en``
``pps_beta_offset_div2``                              se        0 (only when ``dbk_en``)
``pps_tc_offset_div2``                                se        0 (only when ``dbk_en``)
``pps_scaling_list_data_present_flag``                u(1)      0
``lists_modification_present_flag``                   u(1)      0
``log2_parallel_merge_level_minus2``                  ue        0
``slice_segment_header_extension_present_flag``       u(1)      0
``pps_extension_present_flag``                        u(1)      0
====================================================  ========  ==========================

Slice segment header of CTU row r. Fields marked "independent" are written
only for row 0, and fields marked "P" only in P pictures:

====================================================  ========  =============================================
Field                                                 Code      Value
====================================================  ========  =============================================
``first_slice_segment_in_pic_flag``                   u(1)      1 for row 0, else 0
``no_output_of_prior_pics_flag``                      u(1)      0 (IDR pictures only)
``slice_pic_parameter_set_id``                        ue        0
``dependent_slice_segment_flag``                      u(1)      1 (rows above 0 only)
``slice_segment_address``                             u(v)      r × ``cfg.ctu_cols`` (rows above 0 only),
                                                                Ceil(Log2(``ctu_cols`` × ``ctu_rows``)) bits
``slice_type``                                        ue        2 (I) or 1 (P), independent
``slice_pic_order_cnt_lsb``                           u(16)     ``cfg.poc``, independent, P
``short_term_ref_pic_set_sps_flag``                   u(1)      1, independent, P
``slice_temporal_mvp_enabled_flag``                   u(1)      1, independent, P, only when ``tmvp_en``
``slice_sao_luma_flag``                               u(1)      1, independent, only when ``sao_en``
``slice_sao_chroma_flag``                             u(1)      1, independent, only when ``sao_en``
``num_ref_idx_active_override_flag``                  u(1)      0, independent, P
``five_minus_max_num_merge_cand``                     ue        0, independent, P
``slice_qp_delta``                                    se        ``cfg.init_qp`` − 26, independent
``slice_loop_filter_across_slices_enabled_flag``      u(1)      1, independent, only when ``sao_en`` or
                                                                ``dbk_en``
``alignment_bit_equal_to_one``                        u(1)      1
alignment zero bits                                             up to the byte boundary
====================================================  ========  =============================================

For example, row 2 of a 1920×1080 P picture (60×34 CTUs, 11 address bits)
has the header bits ``0 1 1 00001111000 1`` followed by one zero bit, which
are the bytes ``61 E2`` after the NAL unit header ``02 01``.

The slice data follows the header and ends with the arithmetic coder flush
after ``end_of_slice_segment_flag`` equal to 1, whose last written bit is the
``rbsp_stop_one_bit``, and zero bits to the byte boundary.

Slice data
----------

Initialization and carried contexts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the start of row 0 every context is initialized as HEVC specifies, with
SliceQpY = ``cfg.init_qp`` and initType 0 in I pictures and 1 in P pictures.
The rows after it are dependent slice segments of the same slice, so their
first CTU starts with the contexts left by the last CTU of the row above, after
its ``end_of_slice_segment_flag``. The arithmetic coder itself restarts at
every row (ivLow 0, ivRange 510, no outstanding bits).

Neighbour availability follows from one slice per picture: the left neighbour
is available when it lies inside the picture, and the above neighbour is
available in every row except the top one. alr_cabac keeps its own copy of the
split depth and skip flag of every 8×8 block of the bottom line of the row
above (240 entries for 1920 samples) and of the right column of the previous
CTU.

Coding tree
~~~~~~~~~~~

alr_cabac walks the CU records of the CTU in z-order. The split flags are not
taken from ``ctu_syn_t``. They follow from the CU sizes and the picture size:
before the first CU inside a 32×32 or 16×16 node, ``split_cu_flag`` of that
node is coded when the node lies wholly inside the picture, with the value 1
when the CU is smaller than the node. A node that crosses the right or bottom
picture edge is split with no flag coded, and nothing is coded for a CU whose
top-left sample lies outside the picture (alr_md writes no record for it).

Per CTU the order is: SAO syntax (when ``cfg.sao_en``), the CUs, then
``end_of_slice_segment_flag`` (1 for the last CTU of the row).

Transform tree
~~~~~~~~~~~~~~

An intra N×N CU and an inter CU other than 2N×2N split once into four
transform units, and every other CU has one. The inter split is inferred
(``max_transform_hierarchy_depth_inter`` is 0), so no ``split_transform_flag``
is coded anywhere.

A split 16×16 or 32×32 CU has one chroma block per child. At depth 0 it codes
``cbf_cb`` and ``cbf_cr`` as the OR of the four record entries. Each child b
then codes, in this order, ``cbf_cb[b]`` when the depth-0 ``cbf_cb`` is 1,
``cbf_cr[b]`` when the depth-0 ``cbf_cr`` is 1 (both with ctxInc 1),
``cbf_luma[b]``, the QP delta if it is due, and its residual blocks: luma,
then Cb and Cr of the child's chroma block (8×8 for a 32×32 CU, 4×4 for a
16×16 CU). For example, a 32×32 2N×N CU at (0,0) with ``cbf_cb`` = 0100b and
``cbf_cr`` = 0000b codes 1 and 0 at depth 0, then ``cbf_cb`` 0, 0, 1, 0 in its
children and no ``cbf_cr``, and its only chroma residual is the Cb block at
(0,8) of the CTU's chroma block, coded after the luma of child 2.

A split 8×8 CU has 4×4 luma units, and its chroma stays with the parent as in
HEVC. ``cbf_cb[0]`` and ``cbf_cr[0]`` are coded at depth 0 only, the four
children use them for the ``cbf_luma`` and QP delta conditions, and the two
4×4 chroma blocks follow the luma block of child 3.

Sources of the syntax element values
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every value comes from the records without change. Nothing is decided here
except the binarization and the context selection, which follow HEVC.

=================================================  ==========================================================
Syntax element                                     Source
=================================================  ==========================================================
SAO merge flags, types, offsets, band position,    ``sao_param_i[sao_bank]``. Component 0 is luma, 1 is Cb,
EO class                                           2 is Cr. Cr takes its type and EO class from Cb and its
                                                   offsets and band position from component 2. Offsets are
                                                   signed, and ``sao_offset_abs`` is their magnitude.
``split_cu_flag``                                  CU sizes (above)
``cu_skip_flag``                                   ``pred`` = ``PredSkip``, P pictures only
``pred_mode_flag``                                 ``pred`` = ``PredIntra``, P pictures only
``part_mode``                                      ``part`` (intra: only at 8×8, 2N×2N or N×N)
``prev_intra_luma_pred_flag``, ``mpm_idx``,        ``prev_intra_flag[j]``, ``mpm_idx[j]``, ``rem_mode[j]``,
``rem_intra_luma_pred_mode``                       j = 0 for 2N×2N, 0 to 3 for N×N
``intra_chroma_pred_mode``                         ``chroma_pred_mode`` (syntax value 0 to 4)
``merge_flag``, ``merge_idx``                      ``merge_flag[p]``, ``merge_idx[p]`` of PU p (skip: PU 0)
``mvd_coding``                                     ``mvd[p]``
``mvp_l0_flag``                                    ``mvp_flag[p]``
``rqt_root_cbf``                                   ``rqt_root_cbf``
``cbf_cb``, ``cbf_cr`` at transform depth 0        ``cbf_cb[0]``, ``cbf_cr[0]``, or the OR of entries 0 to 3
                                                   for a split 16×16 or 32×32 CU (Transform tree)
``cbf_cb``, ``cbf_cr`` at transform depth 1        ``cbf_cb[b]``, ``cbf_cr[b]``, b the child in z-order
``cbf_luma``                                       ``cbf_luma[b]``, b the TU index in z-order
``cu_qp_delta_abs``, ``cu_qp_delta_sign_flag``     ``qp_delta`` in the first TU of the CU with a coded
                                                   luma or chroma block, when ``qp_delta_coded``
residual coding                                    the coefficient levels read with ``coef_rd``
=================================================  ==========================================================

The scan of a 4×4 or 8×8 luma block and of a 4×4 chroma block of an intra CU
follows the intra mode (``luma_mode[b]`` for luma, ``chroma_mode`` for chroma):
modes 6 to 14 use the vertical scan, 22 to 30 the horizontal scan, and every
other block the diagonal scan. Sign hiding and transform skip are off. The
modes in the record must therefore be the ones a decoder derives from the coded
MPM syntax, and ``qp_delta_coded`` must be set exactly on the CU in which
HEVC's IsCuQpDeltaCoded is still 0 at the first transform unit with a coded
block, because alr_cabac follows both fields as they are.

Coefficients are read per 4×4 sub-block. ``coef_rd.sb_x`` and ``sb_y`` are
the sub-block coordinates inside the CTU (luma, 0 to 7) or inside the CTU's
chroma block (0 to 3), and element i of ``coef_sb_t`` is the level at
x = i mod 4, y = i / 4 inside the sub-block.

Binarization
~~~~~~~~~~~~

The binarizations and ``ctxInc`` rules are those of HEVC, and the context
initialization values are those of its tables for initType 0 (I) and 1 (P).
The grouping of bins into commands does not change the stream, only the cycle
count. A command holds one regular bin followed by up to four bypass bins, one
to four bypass bins, or one terminating bin. Bypass bins are sent in groups of
four from the strings below, and a string's last group may be shorter. Where
a regular bin comes right before a string, its command also carries the
string's first group:

=================================  ==========================================  ==================================
String                             Contents                                    First group carried by
=================================  ==========================================  ==================================
SAO type                           the bypass bin of ``sao_type_idx``          the regular bin of
                                                                               ``sao_type_idx``
SAO offset (one per offset)        ``sao_offset_abs`` in truncated unary       none
SAO band tail                      the signs of the non-zero offsets, then     none
                                   ``sao_band_position``
SAO EO class                       ``sao_eo_class`` (luma and Cb)              none
Part mode                          the AMP position bin of ``part_mode``       the third bin of ``part_mode``
Merge index                        the bypass bins of ``merge_idx``            the first bin of ``merge_idx``
Intra mode (one per PU)            ``mpm_idx`` or                              PU 0: the last
                                   ``rem_intra_luma_pred_mode``                ``prev_intra_luma_pred_flag``
Chroma mode                        the two bypass bins of                      the first bin of
                                   ``intra_chroma_pred_mode``                  ``intra_chroma_pred_mode``
MVD (one per component)            ``abs_mvd_minus2`` (EG1) and                the first non-zero component:
                                   ``mvd_sign_flag``                           the last
                                                                               ``abs_mvd_greater1_flag``
QP delta                           the EG0 suffix of ``cu_qp_delta_abs`` and   the last prefix bin of
                                   ``cu_qp_delta_sign_flag``                   ``cu_qp_delta_abs``
Last position                      the x suffix, then the y suffix             the last bin of the y prefix
Signs (one per sub-block)          ``coeff_sign_flag`` of every level          the last greater-1 or greater-2
                                                                               flag of the sub-block
Remaining level (one per level)    ``coeff_abs_level_remaining``               none
=================================  ==========================================  ==================================

For example, a sub-block with six levels, the first of them 5 and the others
1, sends its six greater-1 flags, then its greater-2 flag together with the
first four signs, then the last two signs in a command of their own, then the
remaining level of the 5.

``coeff_abs_level_remaining`` with Rice parameter k is written as the prefix
``min(4, v >> k)`` in unary (ones, then a zero when it is below 4), then k bits
of v when the prefix is below 4, or else the EGk+1 code of v − (4 << k).

Arithmetic coder
----------------

The coder takes one command per cycle. Range and low follow the HEVC encoding
process, with the bypass bins of a command coded after its regular bin at the
range that the regular bin left. A command moves low by at most eleven bits
(seven for a regular or terminating bin, four for the bypass bins), so the
coder takes out one byte when eight bits are pending and two when sixteen
are, and at most 18 bits ever wait in low. The outgoing bytes are collected,
and a byte equal to ``FF`` is held back together with every ``FF`` after it,
because a later carry turns that run into ``00`` bytes and increments the
byte before it. The run is counted, so its length is bounded only by the
20-bit counter (one mebibyte), more than a slice segment can hold.

The coder hands the bytes on as events of a byte, a run of equal bytes and,
when two bytes left low in one cycle, a tail byte, through a four-entry event
FIFO. It stalls only when that FIFO is full. The NAL path below takes one
event every cycle unless a long FF run was released, so the FIFO fills only
after such a run or when an output holds the NAL path back (Cycle costs).

CTU bits
--------

``ctu_bits_o.bits`` of a CTU is a count that the model can form at bin level:

* the number of renormalization shifts of ivRange made while the CTU was coded
  (one per bypass bin, seven for a terminate bin equal to 1), including its
  ``end_of_slice_segment_flag``,
* plus, for the first CTU of a row, eight times the bytes of every NAL unit
  started before its slice data (parameter sets with their start codes, and
  the slice segment's start code, NAL unit header and header up to the byte
  boundary),
* plus, for the last CTU of a row, two bits for the flush and the zero bits
  that pad the slice data to the byte boundary.

The sum over a picture is therefore eight times the stream bytes of that
picture, less the emulation prevention bytes.

Stream outputs
--------------

NAL path
~~~~~~~~

``alr_cabac_nal`` merges the header bytes and the coder's events in stream
order, applies emulation prevention and packs 8-byte words. It has three
steps, each with one register stage:

* Expansion. Header bytes pass one a cycle. Slice data passes up to three
  bytes a cycle: the rest of the event in the expansion register first, then
  the bytes of the event at the head of the event FIFO. The head is popped in
  the cycle in which the register runs empty, and what is left of it stays in
  the register. Nothing from the next event goes with the last byte of a
  slice segment in the same cycle.
* Emulation prevention. The zero count runs over the up to three bytes of
  the cycle in order, and a ``03`` byte is put in front of any byte that
  needs one, so three bytes become at most five (two inserted bytes need two
  zero bytes between them).
* Packing. The bytes are added behind the bytes already gathered for the
  current word. A word is written to the output FIFO when 8 bytes are
  gathered or the NAL unit ends, and up to four bytes carry over into the
  next word. When a NAL unit ends more than 8 bytes after the start of its
  word, its last bytes are written as a second word in the next cycle, and
  the packer takes nothing in that cycle.

Three bytes a cycle is what the coder can release in one cycle without a
cycle between its events: the byte it held, one FF byte behind it and a tail
byte.

Output FIFO
~~~~~~~~~~~

Packed bytes enter an 8-entry FIFO of 8-byte words. A word holds 1 to 8
bytes, and it is short only at the end of a NAL unit, because every NAL unit
starts a new word. The word carries ``tlast`` at the end of a NAL unit,
``tuser`` when it is the first word of a picture, and a row-end mark on the
last word of a slice segment. A word leaves the FIFO when every enabled writer
has taken all of it. With neither writer enabled the words are dropped as soon
as they are packed.

AXI4-Stream writer
~~~~~~~~~~~~~~~~~~

Enabled by ``cfg.stream_en``. Each word becomes one beat: byte k of the stream
on ``tdata[8k+7:8k]``, ``tkeep`` set from bit 0 for the bytes present,
``tlast`` on the last beat of every NAL unit and ``tuser`` on the first beat
of every picture. The beat is held until ``tready``. After a soft reset that
cut a NAL unit, one beat with the single byte ``00``, ``tkeep`` 1 and
``tlast`` closes it.

Ring writer
~~~~~~~~~~~

Enabled by ``cfg.ring_en``. The writer keeps an issue pointer and the write
pointer (both byte offsets below ``cfg.ring_size``). It gathers bytes into one
16-byte line at a time and writes the line with a single-beat request
(``len`` 0) at RING base + the line offset, with the strobes of the bytes it
holds. A line is written when it is full or at the end of a NAL unit, so a
line can be written twice with different strobes.

Bytes are placed only while, with them, (issue pointer − ``RING_RDPTR``) mod
``RING_SIZE`` stays at or below ``RING_SIZE`` − 16. The check uses registers,
so the writer places bytes at most every other cycle and sees a new
``RING_RDPTR`` value two cycles after it is written. The write pointer
(``ring_wrptr_o``) advances by the bytes of a line when its write response
returns, in request order. At most eight lines are outstanding. ``RING_BASE``
must be 16-byte aligned and ``RING_SIZE`` at least 32.

An error response pulses ``ring_err_o`` and leaves the write pointer where it
was. From then on the writer issues nothing: it drops the line it is
gathering, lets the outstanding responses return without moving the pointer,
and then takes each word as soon as it is offered, so the ring neither stalls
nor loses its place. Row-end words still count for row done when they are
dropped. The first word of the next picture (the word with ``tuser``) waits
until no response is outstanding, the issue pointer is then set back to the
write pointer, and writing starts again. The Interface specification gives
what software sees (Stream ring).

The writer works from its own copy of ``cfg.ring_base`` and ``cfg.ring_size``,
taken every cycle. In the first cycle of a picture with ``cfg.ring_restart``
set, the new values differ from the copy, and at the end of that cycle the
writer takes them and returns the issue pointer, the write pointer, its copy of
``RING_RDPTR`` and its free space to 0. A picture starts only when the unit is
idle, so no line is gathered or outstanding then. The free space is computed
from the new pointers one cycle later, which keeps the writer from placing
bytes by the old pointers or past the new end. Because the write pointer
reaches 0 one cycle after the start edge, alr_ctl reads ``RING_WRPTR`` as 0 in
that cycle.

Row done
~~~~~~~~

``row_done_o`` pulses when the last word of a slice segment has left on the
stream (beat accepted) and its line's write response has returned from the
ring, for the writers that are enabled. With no writer enabled it pulses when
the word is dropped.

Reset and soft reset
--------------------

``clear_i`` empties every buffer and FIFO, returns both ring pointers to 0 and
drops the CTU in progress. A beat already offered on the stream stays until it
is accepted, and if the NAL unit it belongs to was not finished, the closing
beat above follows it.

The channels inside the unit (bin commands, coder events, header bytes and NAL
words) are cleared at both ends, so an offer that waits at the pulse is
dropped with it, as the Internal interfaces document allows (Handshakes). The
ring writer's requests and beats go to alr_fetch, whose port stage completes
a burst that it accepted.

Cycle costs
-----------

The coder takes one cycle per command, so a CTU costs at least its regular
and terminate bins plus the bypass groups that no regular bin carries. The
binarizer sends at most one command a cycle too, so it would gain nothing if
the coder paired bins on its own. The binarizer feeds a 32-entry
FIFO and also has cycles in which it offers no command (idle cycles). The
FIFO hides them only while it holds commands, so the bin guard of alr_md must
count them. A CTU then takes at most its coder commands, plus its idle
cycles, plus a short tail from the last command to ``done_o``.

The idle cycles of a CTU are bounded by the sum of the terms below. A block
here is one ``residual_coding`` call, S is its number of 4×4 sub-blocks, and P
is the number of its sub-blocks that hold a non-zero level, plus one when
sub-block 0 holds none.

=======================================================  ==============================
Item                                                     Idle cycles at most
=======================================================  ==============================
CTU                                                      1, plus 19 when ``cfg.sao_en``
CU                                                       2
Intra PU, merge PU (a skip CU counts one)                1 each
PU with an MVD                                           4 each
2N×2N merge CU (no ``rqt_root_cbf``)                     1
Transform tree (intra CU, or inter CU with a tree)       2
Unsplit transform unit                                   2
Transform unit of a split 8×8 CU                         1
Transform unit of a split 16×16 or 32×32 CU              3
Coded block with one sub-block (4×4)                     6 + 2 × P
Coded block with S sub-blocks, S > 1                     9 + S + 2 × P
=======================================================  ==============================

For example, an 8×8 intra N×N CU with all four luma blocks and both chroma
blocks coded, each with levels in its single sub-block, has at most
2 + 4 + 2 + 4 × 1 + 6 × (6 + 2) = 60 idle cycles.

The table was written before a regular bin could carry bypass bins, and it
was not tightened since. Pairing only removed idle cycles: the cycle after a
last position without suffix, the bubble before the first remaining level of
a sub-block (its codewords now fill during the greater-1 flags), and the
cycles that loaded the first intra mode, the first MVD string and the SAO
type string.

The unit testbench counts the idle cycles of every CTU and fails when a CTU
exceeds this bound. With seed 1 (``make test-unit-cabac``), both outputs at
full rate and outside row 0, a CTU took at most 164 cycles beyond its coder
commands under Verilator (288 in the simulator, whose random draws differ),
and at most 10 cycles beyond its commands and idle cycles together (10 in
the simulator). The tightest CTU met the idle bound with no cycle to spare
under both simulators.

The bypass bins cost more than a quarter cycle each, because every bypass
string of the table under Binarization takes one command per group of up to
four, less the first group when a regular bin carries it. The bin guard of
alr_md charges all of this, per CU, per coded block and per CTU (Mode
decision document, Bin guard).

S4 cycle bound
~~~~~~~~~~~~~~

The bound below is derived from the cycle structure of the RTL. It holds
while both outputs keep up, that is while the AXI4-Stream takes a beat every
cycle and the ring writer's requests and beats are accepted when offered.

**Command rate.** The coder takes a command in every cycle in which the bin
FIFO offers one, unless its context initialization runs, a row-end flush
runs, or its event FIFO is full. The binarizer offers at most one command a
cycle and runs ahead into the 32-entry bin FIFO, so once the coder takes
commands freely, a CTU ends no later than its commands plus the binarizer's
idle cycles plus the tail. Each command costs one cycle whatever it carries,
which is why the guard counts commands and not bins: a regular bin with up
to four bypass bins behind it, a group of up to four bypass bins, or a
terminating bin.

**NAL path.** The coder's stage D pushes at most one event a cycle. An event
holds the held byte, the FF bytes counted behind it and at most one tail
byte, and right after an event at most two bytes are held. So an event that
follows another one in the next cycle has at most three bytes, and an event
that comes n cycles without an event after the previous one has at most
3 + 2n. The NAL path takes three bytes a cycle, and a register that starts a
cycle with at most two bytes left is emptied in that cycle, so the head of
the event FIFO is popped in every cycle in which there is one. Hence while every event has at most
three bytes, the event FIFO never holds more than the event of the previous
cycle. An event of s > 3 bytes keeps the head waiting for at most
ceil((s − 3) / 3) cycles, and at most 2n of its bytes came from its own n
quiet cycles, in which the FIFO was drained, so after any sequence of events
the FIFO holds at most one entry more than the largest of these waits. With
four entries, the coder never waits on the NAL path while every event has at
most nine bytes, that is unless it releases the held byte with eight or more
FF bytes behind it. Such a run then holds the coder for at most
ceil((R − 1) / 3) − 2 cycles, R being the FF bytes of the run. The bin guard
does not count this (Known issues).

The packer takes the emulation prevention register every cycle except the
one after a NAL unit that ended past a full word. That happens once per
slice segment, after the coder's flush. Three coder bytes a cycle become at
most five stream bytes, so the output FIFO takes at most one word a cycle,
which the AXI4-Stream writer passes on at once. Averaged over more than a few
cycles the coder takes out at most 11 bits a cycle (a command moves low by at
most 11 bits) and emulation prevention adds at most one byte for every two,
which is about one word every four cycles. The ring writer places bytes at
most every other cycle and needs two placements for a word that crosses the
end of its 16-byte line. Once a short word has moved the line offset off 0
and 8, every other word crosses, so the writer takes a word every three
cycles on average, 2.7 bytes a cycle against the 2.1 that can arrive, and the
8-entry output FIFO takes up the bursts.

**CTU reserve.** The reserve covers everything outside the CU and block
charges. Counted from the slot pulse, for the worst CTU of each kind:

.. list-table::
   :header-rows: 1

   * - Item
     - Cycles at most
   * - Start: slot pulse to binarizer state, bin FIFO
     - 2
   * - Context initialization, row 0 (139 contexts, two stages), behind the
       start command
     - 141, then the first command in cycle 144
   * - Headers before the slice data, IDR row 0: 1 + 129 steps + 77 bytes + 1
     - 208, so the coder runs freely from cycle 210 at the latest (one
       cycle for the last header byte to pass the merge)
   * - Headers, P picture row 0: 1 + 18 + 12 + 1
     - 32, hidden by the initialization
   * - Headers, rows above 0: 1 + 18 + 8 + 1
     - 28, so the coder runs freely from cycle 30 at the latest
   * - SAO syntax, Main 10, three band components with offsets of 31
     - 109 commands and 16 idle cycles
   * - SAO syntax, Main, same content
     - 37 commands and 16 idle cycles
   * - First record read (``BCuRead``)
     - 1 idle cycle
   * - Split flags (one 32×32 and four 16×16 nodes)
     - 5 commands
   * - ``end_of_slice_segment_flag``
     - 1 command
   * - Tail from the binarizer's last command to ``done_o``
     - 3, or 9 at a row end (flush)

The header cycles follow from alr_cabac_hdr, which spends one cycle per step
of its field list (129 steps with the parameter sets, 18 without) and one
per byte it hands out. The byte counts are those of the Header bit layouts
for a picture of up to 1920×1080 with the largest slice QP delta: VPS 24,
SPS 33, PPS 11 and slice segment 9 bytes in an IDR row 0, a 12-byte slice
segment in P row 0 and 8 bytes in the rows above, start codes and NAL unit
headers included. Emulation prevention bytes in the headers cost no cycle,
because the emulation prevention step writes them beside the byte they
precede. While the header bytes pass, the coder fills its event FIFO and
then waits, so the header time and the initialization overlap rather than
add. The SAO count takes both merge flags, one type command each for luma
and Cb, four offset strings of eight commands, and a band tail of three
commands (four signs and the band position) per component, with one idle
cycle per offset string, per tail and for the Cr type.

The worst CTU is therefore the first CTU of an IDR row 0 in Main 10 with SAO:
210 + 109 + 16 + 1 + 5 + 1 + 9 = 351 cycles beyond its CU and block charges,
with the flush tail of a one-CTU-wide picture. Every other CTU needs less
(for a CTU inside a row, 2 + 125 + 1 + 5 + 1 + 3 = 137). The guard's
Reserve takes these items by the CTU's place in its row, picture type and
format, with a margin of 16 (Mode decision, Bin guard).

**Idle table.** The rows of the idle table that the sequencers of
alr_cabac_bin and alr_cabac_tu decide were counted again from their states.
The rows for coded blocks and transform units follow alr_cabac_resid and
its map and were not recounted.

.. list-table::
   :header-rows: 1

   * - Item
     - Table
     - Derived from the states
   * - CTU, with ``cfg.sao_en``
     - 20
     - 17 (``BCuRead`` and 16 for SAO)
   * - CU (``BCuWait``, ``BCuDone``)
     - 2
     - 2
   * - Intra PU
     - 1 each
     - 0 for 2N×2N, 3 for N×N (``BIntraMode`` of PUs 1 to 3)
   * - Merge PU, skip CU
     - 1 each
     - 1 (``BMvp`` without a flag)
   * - PU with an MVD
     - 4 each
     - 2 with both components zero, otherwise 1 or 0
   * - 2N×2N merge CU
     - 1
     - 1 (``BRqt``)
   * - Transform tree
     - 2
     - 2 (``BTreeStart`` and the done cycle)

Where it was recounted, the table is a safe bound. It is too loose by 3
cycles per CTU with SAO, 1 per intra CU (2N×2N or N×N), and 2 per PU with an
MVD, so the guard's CuCycles of 93 for the largest P CU holds 4 cycles that
its two MVD PUs never spend, and the 38 of the I CU holds 1. The CU, PU and
block rows are kept as they are, because alr_md and the C model decide with
them. The guard's Reserve takes the CTU row from the recount (17 with SAO).

The unit testbench checks every CTU that it runs with both outputs at full
rate against the guard's bound (the CU charges, the charges of the kept
blocks and the CTU's Reserve) and fails when a CTU takes longer. It also
runs a worst case: intra CTUs of sixteen 8×8, four 16×16 or one 32×32 CU in
Main at QP 0 and Main 10 at QP −12, with and without SAO, in which every
block is filled with levels, cut in its scan to the room the guard has left,
and then kept or dropped by the guard's rule. The levels include every scan,
remaining levels coded with Rice parameter 4, sub-blocks of more than eight
levels and blocks whose sub-block 0 is empty, and the test fails when any of
these is missing. With seed 1 under Verilator (``make test-unit-cabac``) the
longest of those CTUs took 2,479 cycles (2,477 in the simulator). None of
the 358 full-rate CTUs took more than its bound, the least margin was 54
cycles (49 in the simulator), and no CTU took more than 146 cycles beyond
its CU and block charges (149 in the simulator), both a first CTU of row 0
of a P picture in Main 10 with SAO, whose Reserve is 295. The figures per
kind of CTU against its Reserve were printed by that run but are not given
here. The bound stays well above
the cycles on dense content, because an intra CU of a P picture is charged
the CuCycles of 93.

The longest S4 measured against the 2,850-cycle budget:

.. list-table::
   :header-rows: 1

   * - Run
     - Longest S4
     - Make target
   * - Noise at QP −12 in Main 10, 64×64, two pictures, guard acting
     - 1,628 (1,734 with the one-byte NAL path)
     - ``make test-top-bins_noise_p010_64x64``
   * - Unit test, every CTU, some with slowed outputs
     - 2,761 under Verilator, 2,477 in the simulator
     - ``make test-unit-cabac``
   * - Unit test, guard worst-case CTUs
     - 2,479 under Verilator, 2,477 in the simulator
     - ``make test-unit-cabac``

The top-level figure comes from ``alr_cabac``'s cycle log (``report_s4`` in
the test file).

Synthesis of the unit alone at the slow corner (``make synth SYN_TOP=alr_cabac``)
gives 30,343 cells, 5,795 of them registers, and meets the 2,500 ps clock with
38 ps of slack by the synthesis estimate. Synthesis spends spare time on area,
so this slack does not measure the margin (by its own guess a build for speed
would leave about 936 ps). The slowest path runs from the issue pointer of
the ring writer into its free-space register, not through the coder or the
NAL path.
