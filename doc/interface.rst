Interface specification
=======================

Alrescha-VENC is seen from outside through five port groups: a register slave,
a memory master, an elementary-stream output, two source pacing inputs and one
interrupt line. Software programs the shadow registers, rings the start
doorbell once per picture, and the block encodes the source frame that the
camera is writing while it is still arriving. Everything runs on ``clk_i``.

Ports
-----

==========================  ======  ==============================================
Port                        Dir     Use
==========================  ======  ==============================================
``clk_i``                   in      Core clock, 400 MHz
``rst_ni``                  in      Asynchronous active-low reset, released
                                    synchronously inside the block
``s_axil_*``                slave   AXI4-Lite, 12-bit address, 32-bit data
``m_axi_*``                 master  AXI4, 40-bit address, 128-bit data, 4-bit IDs
``m_axis_*``                master  AXI4-Stream, 64-bit ``tdata``
``src_frame_start_i``       in      One-cycle pulse before the first line of a
                                    source frame is written
``src_row_ready_i``         in      One-cycle pulse when a CTU row of source is
                                    complete in memory
``irq_o``                   out     Level interrupt
==========================  ======  ==============================================

Register slave
~~~~~~~~~~~~~~

The slave takes one write and one read at a time. A write address and its
write data may arrive in either order or together, and each channel holds at
most one beat until the write is done. The write takes effect at the clock edge
at which ``BVALID`` rises. ``RVALID`` rises at the first clock edge after the
one that takes the address, and the read returns the value held before that
edge. The two low address
bits and ``AxPROT`` are ignored. ``WSTRB`` is honoured byte by byte on every
register, including the command and write-one-to-clear bits.

An address that is not in the register map gives ``SLVERR`` on reads and
writes, and a read of it returns zero. Writes to read-only registers are
accepted with ``OKAY`` and have no effect, except ``MAX_SLOT``, which any write
clears. There is no read side effect anywhere in the map.

Memory master
~~~~~~~~~~~~~

The memory master carries source reads, reference reads, motion-field and
ROI reads, and the reconstruction, motion-field and stream-ring writes. Every
read uses the same ``ARID`` and every write the same ``AWID``, so responses
return in order. At most 16 reads are outstanding. Bursts are ``INCR`` with a
beat size of 16 bytes (``AxSIZE`` 4), at most 16 beats long, with 16-byte
aligned addresses, and never cross a 4 KB boundary. ``AxCACHE`` and ``AxPROT``
are constant. Partial writes use ``WSTRB``.

An error response (``SLVERR`` or ``DECERR``) never stops the block. Read data
that comes with an error is used as returned, and every value read from memory
that reaches the stream syntax is clamped to its legal range, so the stream
stays decodable. The error sets a sticky bit in ``ERR_STATUS`` (``AXI_READ`` or
``AXI_WRITE``, and also ``RING_WRITE`` for a stream ring line) and the
``ERROR`` interrupt, the picture runs to its end, and the next picture is
IDR. The picture in which the error happened is not expected to match a
decoder's output.

Stream output
~~~~~~~~~~~~~

``m_axis_tdata_o`` carries stream bytes in order from bits 7:0 upward.
``tkeep`` is contiguous from byte 0 and is short only on the last beat of a
NAL unit. ``tlast`` marks the last beat of every NAL unit, and ``tuser`` is set
on the first beat of every access unit (the first NAL unit of a picture). Each
NAL unit begins with the four-byte start code 00 00 00 01. The output honours
``tready`` without limit and never drops a byte, because backpressure stalls
the pipeline. The same bytes can also go to the stream ring in memory (see
Stream ring). ``CODING.STREAM_EN`` and ``CODING.RING_EN`` enable the two
outputs, and a byte leaves the block only when every enabled output has it.
With both clear the bytes are discarded.

Source pacing
~~~~~~~~~~~~~

The camera writes each source frame into the buffer at the ``SRC`` bases and
pulses ``src_frame_start_i`` before the first line. It pulses
``src_row_ready_i`` once for every CTU row (32 lines) that is complete in
memory, including the partial last row. A 1080-line picture therefore has 34
row pulses, the last one after line 1079. Both inputs are sampled on every
rising edge. The rules that turn these pulses into row credits are given under
Row credits.

Interrupt
~~~~~~~~~

``irq_o`` is high while any bit of ``IRQ_STATUS`` is set together with the same
bit of ``IRQ_ENABLE``. It is driven from a flop and follows the registers one
cycle later.

Register map
------------

All registers are 32 bits wide. Unlisted bits read as zero and ignore writes.
"Shadow" registers are copied into the active configuration at the start of
every picture (see Shadow registers), so a write to one of them affects the
next picture that starts after the write, never the picture in flight. "Live"
registers act at once.

=======  ====================  ======  ===========  ========================================
Offset   Name                  Access  Reset        Kind
=======  ====================  ======  ===========  ========================================
0x000    ``ID``                RO      0x414C5256   Constant
0x004    ``VERSION``           RO      0x00010000   Constant
0x008    ``CTRL``              RW      0x00000000   Live (``ROW_SYNC`` sampled at frame start)
0x00C    ``CMD``               WO      0x00000000   Command pulses, reads zero
0x010    ``STATUS``            RO      0x00000000   Status
0x014    ``IRQ_STATUS``        W1C     0x00000000   Status
0x018    ``IRQ_ENABLE``        RW      0x00000000   Live
0x01C    ``ERR_STATUS``        W1C     0x00000000   Status
0x020    ``FRAME_COUNT``       RO      0x00000000   Status
0x024    ``LAST_FRAME_BITS``   RO      0x00000000   Status
0x028    ``MAX_SLOT``          RO      0x00000000   Status, any write clears it
0x02C    ``POC``               RO      0x00000000   Status
0x030    ``ROW_STATUS``        RO      0x00000000   Status
0x040    ``PIC_SIZE``          RW      0x04380780   Shadow
0x044    ``CONF_WIN``          RW      0x00000000   Shadow
0x048    ``FORMAT``            RW      0x00000000   Shadow
0x04C    ``QP``                RW      0x00330020   Shadow
0x050    ``RC_MODE``           RW      0x00000000   Shadow
0x054    ``RC_FRAME_BITS``     RW      0x00000000   Shadow
0x058    ``RC_CTU_BITS``       RW      0x00000000   Shadow
0x05C    ``RC_PEAK_BITS``      RW      0x00000000   Shadow
0x060    ``GOP``               RW      0x00000000   Shadow
0x064    ``CODING``            RW      0x00000000   Shadow
0x080    ``SRC_Y_LO``          RW      0x00000000   Shadow, address bits 31:0
0x084    ``SRC_Y_HI``          RW      0x00000000   Shadow, address bits 39:32 in 7:0
0x088    ``SRC_C_LO``          RW      0x00000000   Shadow
0x08C    ``SRC_C_HI``          RW      0x00000000   Shadow
0x090    ``SRC_STRIDE``        RW      0x00000000   Shadow, bytes in 15:0, bits 3:0 read zero
0x0A0    ``REC0_Y_LO``         RW      0x00000000   Shadow
0x0A4    ``REC0_Y_HI``         RW      0x00000000   Shadow
0x0A8    ``REC0_C_LO``         RW      0x00000000   Shadow
0x0AC    ``REC0_C_HI``         RW      0x00000000   Shadow
0x0B0    ``REC1_Y_LO``         RW      0x00000000   Shadow
0x0B4    ``REC1_Y_HI``         RW      0x00000000   Shadow
0x0B8    ``REC1_C_LO``         RW      0x00000000   Shadow
0x0BC    ``REC1_C_HI``         RW      0x00000000   Shadow
0x0C0    ``REC_STRIDE``        RW      0x00000000   Shadow, bytes in 15:0, bits 3:0 read zero
0x0D0    ``MV0_LO``            RW      0x00000000   Shadow
0x0D4    ``MV0_HI``            RW      0x00000000   Shadow
0x0D8    ``MV1_LO``            RW      0x00000000   Shadow
0x0DC    ``MV1_HI``            RW      0x00000000   Shadow
0x0E0    ``MV_STRIDE``         RW      0x00000000   Shadow, bytes in 15:0, bits 3:0 read zero
0x0F0    ``ROI_LO``            RW      0x00000000   Shadow
0x0F4    ``ROI_HI``            RW      0x00000000   Shadow
0x0F8    ``ROI_STRIDE``        RW      0x00000000   Shadow, bytes in 15:0, bits 3:0 read zero
0x100    ``RING_LO``           RW      0x00000000   Shadow
0x104    ``RING_HI``           RW      0x00000000   Shadow
0x108    ``RING_SIZE``         RW      0x00000000   Shadow, bytes, bits 3:0 read zero
0x10C    ``RING_RDPTR``        RW      0x00000000   Live
0x110    ``RING_WRPTR``        RO      0x00000000   Status
=======  ====================  ======  ===========  ========================================

The ``*_HI`` registers hold address bits 39:32 in their bits 7:0. Base
addresses of the picture planes, the motion field, the ROI map and the ring
are 16-byte aligned, and so are the strides. Bits 3:0 of every ``*_LO`` and
``*_STRIDE`` register are not stored and read as zero, so a write of
0x12345678 to ``SRC_Y_LO`` reads back as 0x12345670 and the block uses that
address.

Control and command
~~~~~~~~~~~~~~~~~~~

======  ==============  =================================================================
Bits    Field           Meaning
======  ==============  =================================================================
CTRL
-----------------------------------------------------------------------------------------
0       ``ENABLE``      A picture can start only while this bit is set. Clearing it lets
                        the picture in flight finish and holds the next doorbell.
1       ``ROW_SYNC``    1: CTU rows wait for source row credits. 0: every row counts as
                        ready. Sampled when a picture starts.
CMD
-----------------------------------------------------------------------------------------
0       ``START``       Start doorbell for one picture
1       ``FORCE_IDR``   The next picture that starts is IDR
2       ``SOFT_RESET``  Soft reset of the encoding pipeline
======  ==============  =================================================================

Status
~~~~~~

======  =================  =================================================================
Bits    Field              Meaning
======  =================  =================================================================
STATUS
--------------------------------------------------------------------------------------------
0       ``BUSY``           A picture has started and has not yet drained. Cleared at the
                           edge at which a soft reset takes effect
1       ``PENDING``        A doorbell is waiting for its picture to start
3:2     ``SRC_OPEN``       Number of source frames tracked (0 to 2)
4       ``CLEARING``       A soft reset was given and the memory and output sides have
                           not yet gone idle
15:8    ``SRC_SEQ``        Sequence number of the newest source frame
23:16   ``BOUND_SEQ``      Sequence number of the source frame that the current or last
                           picture encodes, 0 when none was bound and after either reset
IRQ_STATUS and IRQ_ENABLE
--------------------------------------------------------------------------------------------
0       ``FRAME_DONE``     A picture has drained
1       ``ROW_DONE``       The slice segment of a CTU row has fully left every enabled
                           output
2       ``ERROR``          An error event occurred, whether or not its ``ERR_STATUS`` bit
                           was already set
ERR_STATUS
--------------------------------------------------------------------------------------------
0       ``AXI_READ``       A read response carried an error
1       ``AXI_WRITE``      A write response carried an error
2       ``SRC_OVERRUN``    A source frame was dropped because three were open
3       ``DOORBELL``       A doorbell was written while another was still pending
4       ``RING_WRITE``     A stream ring line's write response carried an error
POC
--------------------------------------------------------------------------------------------
15:0    ``POC``            Picture order count of the current or last picture
16      ``IDR``            That picture is IDR
17      ``REC_SEL``        That picture writes REC1 and MV1 (0: REC0 and MV0)
ROW_STATUS
--------------------------------------------------------------------------------------------
5:0     ``ROWS_DONE``      Rows of the current picture whose segment has left the block
13:8    ``NEXT_ROW``       CTU row of the next CTU to enter the pipeline
21:16   ``ROWS_READY``     Row credits of the bound source frame, saturating at 63, and 0
                           when no frame is bound. Reads the picture's CTU row count
                           when ``ROW_SYNC`` was 0 at the picture start.
======  =================  =================================================================

``FRAME_COUNT`` counts the pictures that have drained since ``rst_ni``.
``LAST_FRAME_BITS`` holds the sum of the coded bits of every CTU of the last
picture that drained, as reported by the entropy coder per CTU.
``MAX_SLOT`` holds the longest slot seen since it was last cleared (see Slots and
bubbles). ``RING_WRPTR`` is the byte offset of the next byte the ring writer
will place, and it moves only after the write responses of those bytes have
returned.

Coding parameters
~~~~~~~~~~~~~~~~~

======  ====================  ===========================================================
Bits    Field                 Meaning
======  ====================  ===========================================================
PIC_SIZE
-----------------------------------------------------------------------------------------
10:0    ``WIDTH``             Luma width in samples
26:16   ``HEIGHT``            Luma height in samples
CONF_WIN
-----------------------------------------------------------------------------------------
7:0     ``RIGHT``             Luma samples cropped at the right, even
23:16   ``BOTTOM``            Luma samples cropped at the bottom, even
FORMAT
-----------------------------------------------------------------------------------------
0       ``P010``              0: NV12 and Main profile. 1: P010 and Main 10 profile
QP
-----------------------------------------------------------------------------------------
6:0     ``INIT``              Frame QP (signed)
14:8    ``MIN``               Lowest QP rate control may use (signed)
22:16   ``MAX``               Highest QP rate control may use (signed); the bin
                              pressure offset of the Mode decision document can
                              raise QpY above it by up to 12, to at most 51
RC_MODE
-----------------------------------------------------------------------------------------
1:0     ``MODE``              0 fixed QP (QP.INIT, with ROI, AQ and the bin pressure
                              offset), 1 CBR, 2 capped VBR, 3 treated as 0
4       ``AQ_EN``             Adaptive quantization
5       ``ROI_EN``            Per-CTU ROI offsets from memory
9:8     ``QG_DEPTH``          ``diff_cu_qp_delta_depth`` (quantization groups of 32, 16,
                              8 samples for 0, 1, 2; 3 is treated as 2)
RC_FRAME_BITS, RC_CTU_BITS, RC_PEAK_BITS
-----------------------------------------------------------------------------------------
31:0    (value)               Frame bit target, per-CTU bit target (bits 23:0) and peak
                              frame bits for capped VBR
GOP
-----------------------------------------------------------------------------------------
15:0    ``IDR_PERIOD``        0: IDR only when forced. N: see Picture sequence
21:16   ``REFRESH_WIDTH``     Width of the intra refresh band in CTU columns, 0 for off
CODING
-----------------------------------------------------------------------------------------
0       ``SAO_EN``            SAO enabled
1       ``DBK_EN``            Deblocking enabled
2       ``AMP_EN``            Asymmetric partitions allowed
3       ``TMVP_EN``           Temporal motion vector prediction in P pictures
4       ``STREAM_EN``         AXI4-Stream output enabled
5       ``RING_EN``           Stream ring output enabled
======  ====================  ===========================================================

The active width is ``WIDTH`` with bits 2:0 cleared, limited to 8 to 1920, and
the active height is ``HEIGHT`` with bits 2:0 cleared, limited to 8 to 1088.
The QP fields are used as written. Software must keep them within
−6 × (bit depth − 8) to 51 with ``MIN`` ≤ ``INIT`` ≤ ``MAX``.

Memory formats
--------------

The source and the reconstruction use the same layout. In NV12 the luma sample
at (x, y) is the byte at Y base + y × stride + x, and the chroma plane holds
interleaved Cb and Cr bytes, the pair of chroma sample (x/2, y/2) at C base +
(y/2) × stride + 2 × (x/2). P010 has the same layout with two bytes per sample
(so x is doubled in the byte offsets above and the stride counts bytes), stored
little-endian with the 10-bit value in bits 15:6 and zeros in bits 5:0.

Each picture writes its reconstruction at the ``REC`` base it selects (see
Picture sequence) and reads the other one as its reference. Nothing outside
the picture (width × height) is written, so bytes past the width in each line
and lines past the height are left as they were.

The motion field written by a picture is read by the next picture for its
temporal candidates. It holds one 8-byte entry per 16×16 block at MV base +
(y/16) × MV stride + (x/16) × 8. Bytes 0 and 1 are the horizontal vector and
bytes 2 and 3 the vertical vector of the block's top-left 4×4 block, signed, in
quarter samples and little-endian. Bit 0 of byte 4 is set when that 4×4 block
is inter predicted. Every other bit is zero.

The ROI map has one signed byte per CTU at ROI base + ctu_y × ROI stride +
ctu_x. It is read only with ``RC_MODE.ROI_EN`` set, and each value is clamped to
−51 to 51.

Stream ring
~~~~~~~~~~~

The stream ring holds the elementary stream bytes in order, byte k of the ring
at RING base + (k mod ``RING_SIZE``). ``RING_SIZE`` is a multiple of 16.
``RING_WRPTR`` and ``RING_RDPTR`` are byte offsets from RING base in the range
0 to ``RING_SIZE`` − 1, each wrapping to 0 at ``RING_SIZE``. Software writes
``RING_RDPTR`` with the offset of the next byte it will consume. The ring holds
(``RING_WRPTR`` − ``RING_RDPTR``) mod ``RING_SIZE`` bytes, and it is full when
only one 16-byte slot is left free, so equal pointers mean empty. A full ring
stalls the pipeline until software moves ``RING_RDPTR``. Both pointers return to
0 on either reset.

``RING_LO``, ``RING_HI`` and ``RING_SIZE`` are shadow registers. A picture that
starts with a ring base or size other than the previous picture's sets
``ring_restart`` (Picture sequence), and at the edge at which it starts both
``RING_WRPTR`` and ``RING_RDPTR`` return to 0. The ring then begins with that
picture's first byte at the new RING base. Bytes that software had not taken
from the old ring are dropped, so software moves the ring when it has taken
every byte (``RING_RDPTR`` equal to ``RING_WRPTR``).

The ring is written in 16-byte lines, and ``RING_WRPTR`` moves past a line's
bytes only when the line's write response has returned without an error. An
error response on a ring line sets ``ERR_STATUS.AXI_WRITE`` as every write
error does, and ``ERR_STATUS.RING_WRITE`` as well, so software can tell that
the ring lost bytes. ``RING_WRPTR`` then stays at the first byte of the failed
line, and the rest of that picture is left out of the ring while the
AXI4-Stream output carries it in full, so a full ring cannot stall the
pipeline from then on. The next picture, which is IDR because of the error, is written from
``RING_WRPTR`` on. Software therefore finds in the ring a stream that ends
before the failed line and continues with a complete IDR access unit. Lines
that were already issued after the failed one may have been written to
memory beyond ``RING_WRPTR``, and they are overwritten by the following
picture.

Shadow registers
----------------

The active configuration is copied from the shadow registers in the cycle in
which a picture starts, and it stays constant until that picture has drained.
The copy takes the register values held before that clock edge, so a write
that takes effect at the same edge as the start goes to the next picture.
Software can therefore program picture N+1 at any time after picture N has
started. A change of a field that the parameter sets carry makes that picture
IDR (rule 5 of Picture sequence), and a change of the ring base or size
restarts the ring (Stream ring).

Picture sequence
----------------

A picture starts at the first clock edge at which all of these hold:

* a doorbell is pending,
* ``CTRL.ENABLE`` is set,
* the previous picture has drained and no soft reset is still clearing,
* with ``CTRL.ROW_SYNC`` set, a source frame is open that no picture has bound.

A picture has drained when its last CTU has finished the entropy stage and the
memory writes and the stream output have gone idle. Then ``FRAME_DONE`` is set,
``FRAME_COUNT`` counts up and ``LAST_FRAME_BITS`` is loaded. Pictures never
overlap in the pipeline.

Each picture gets these values at its start, in this order of priority for
the IDR decision. A picture is IDR when any of the following holds:

1. it is the first picture after ``rst_ni`` or after a soft reset,
2. ``CMD.FORCE_IDR`` was written since the last picture started,
3. an AXI error response was seen since the last picture started,
4. ``GOP.IDR_PERIOD`` is not 0 and the POC the picture would get as a P
   picture equals ``IDR_PERIOD``,
5. a field that the parameter sets carry differs from the one of the
   previous picture's active configuration: ``width``, ``height``,
   ``conf_right``, ``conf_bottom``, ``fmt``, ``sao_en``, ``dbk_en``,
   ``amp_en``, ``tmvp_en`` or ``qg_depth``.

Rule 5 compares the active values, after the clamps of the table below, so
writing ``PIC_SIZE`` with a width that clamps to the current one, or
``RC_MODE.QG_DEPTH`` 3 while it is 2, starts no IDR picture. A new
resolution, format or coding tool therefore takes effect in an IDR picture
with new parameter sets.

An IDR picture has POC 0 and slice type I. Any other picture is P with the POC
of the previous picture plus one (16 bits, wrapping). With ``IDR_PERIOD`` 30,
POCs run 0, 1, ..., 29, 0, 1 and so on, and with ``IDR_PERIOD`` 1 every picture
is IDR.

The reconstruction and motion-field buffers alternate. The first picture after
either reset writes REC0 and MV0 and reads REC1 and MV1, the next writes REC1
and MV1 and reads REC0 and MV0, and so on, whatever the picture type.

The intra refresh band of a P picture covers CTU columns ``refresh_col`` to
``refresh_col`` + ``REFRESH_WIDTH`` − 1 (columns past the picture do not
exist). A hidden position register holds the column for the next P picture. An
IDR picture sets it to 0. A P picture uses it as its ``refresh_col`` and then
sets it to ``refresh_col`` + ``REFRESH_WIDTH``, or to 0 when that reaches the
picture's CTU column count. For example, with 60 CTU columns and a width of 8,
P pictures after an IDR place the band at columns 0, 8, ..., 56, then 0 again.
In an IDR picture ``refresh_col`` is 0 and has no effect, and a width of 0
turns refresh off.

The active configuration (``alr_pkg::frame_cfg_t``) is derived as follows:

====================================================  ==============================================================
Field                                                 Value
====================================================  ==============================================================
``width``, ``height``                                 Active width and height as above
``ctu_cols``                                          ceil(width / 32), 60 for 1920
``ctu_rows``                                          ceil(height / 32), 34 for 1080
``conf_right``, ``conf_bottom``                       ``CONF_WIN`` fields as written (luma samples)
``fmt``, ``bit_depth``                                ``FORMAT.P010``, and 10 for P010 or 8 for NV12
``slice_type``, ``idr``                               I and 1 for an IDR picture, P and 0 otherwise
``poc``                                               As above
``frame_num``                                         Pictures started since the last reset of either kind, 0 first
``init_qp``, ``min_qp``, ``max_qp``                   ``QP`` fields
``rc_mode``, ``aq_en``, ``roi_en``, ``qg_depth``      ``RC_MODE`` fields, ``MODE`` 3 read as 0, ``QG_DEPTH`` 3 read
                                                      as 2
``rc_frame_bits``, ``rc_ctu_bits``, ``rc_peak_bits``  ``RC_FRAME_BITS``, ``RC_CTU_BITS``, ``RC_PEAK_BITS``
``refresh_width``, ``refresh_col``                    ``GOP.REFRESH_WIDTH`` and the band column above
``sao_en`` to ``ring_en``                             ``CODING`` bits 0 to 5
``src_y_base``, ``src_c_base``, ``src_stride``        ``SRC`` registers
``rec_y_base``, ``rec_c_base``                        The selected REC pair
``ref_y_base``, ``ref_c_base``                        The other REC pair
``rec_stride``                                        ``REC_STRIDE``
``mv_wr_base``, ``mv_rd_base``                        The selected MV base and the other one
``mv_stride``                                         ``MV_STRIDE``
``roi_base``, ``roi_stride``                          ``ROI`` registers
``ring_base``, ``ring_size``                          ``RING`` registers, ring size with bits 3:0 clear
``ring_restart``                                      1 when ``ring_base`` or ``ring_size`` differs from the previous
                                                      picture's, 0 in the first picture after either reset
====================================================  ==============================================================

Row credits
-----------

Row credits let a picture start while its source frame is still being written,
without ever reading a row before it is in memory. The block numbers every
source frame and keeps row credits per frame, for at most two frames at once.

* ``src_frame_start_i`` opens a new source frame. A sequence counter (8 bits,
  ``STATUS.SRC_SEQ``) counts up by one at each frame start, and the new frame
  gets the new count, so the first frame after a reset is number 1.
* ``src_row_ready_i`` adds one credit to the newest open frame. A pulse with no
  frame open is ignored, which covers every pulse before the first frame start
  after a reset.
* A picture binds a source frame when it starts. It takes the newest open
  frame that no picture has bound, and every older unbound frame is discarded
  without an error. ``STATUS.BOUND_SEQ`` shows the number it took.
* CTU row r of the picture may enter the pipeline only when its bound frame has
  more than r credits.
* The bound frame is released when its picture drains.
* When a frame start arrives while two frames are open, the oldest frame that
  no picture has bound is discarded, the new frame opens, and
  ``ERR_STATUS.SRC_OVERRUN`` is set.

With ``CTRL.ROW_SYNC`` clear when a picture starts, the picture binds no frame,
every open unbound frame is discarded without an error, and every row counts
as ready. Frame starts and row pulses are still tracked as above.

As an example, take a camera that runs while software boots. Frames 1 and 2
open and collect all their credits. Frame 3 then starts, so frame 1 is dropped
with ``SRC_OVERRUN``. If software now rings the doorbell, the picture binds
frame 3 (the newest), frame 2 is discarded, and rows of frame 3 are encoded as
their credits arrive. Had software rung after frame 2 was complete and before
frame 3 started, the picture would have bound frame 2 and encoded it at once.

When events meet in one cycle they are applied in this order: the picture
start (binding), the release of a drained picture's frame, the row pulse, and
then the frame start. So a row pulse in the same cycle as a frame start credits
the frame that was newest before it, and it is ignored when no frame was open.

Slots and bubbles
-----------------

The pipeline has five stages that advance together, one CTU per slot. CTUs of
a picture enter in raster order. When the next CTU's row has no credit, the
slot carries a bubble into the first stage so that the CTUs in flight keep
moving. No slot is started while the pipeline holds no CTU and no CTU can enter.

The slot length is counted from the cycle in which a slot starts (counted as
0) to the cycle in which the last stage holding a CTU reports done. The next
slot starts one cycle later. ``MAX_SLOT`` keeps the largest slot length over
the slots that hold at least one CTU, saturating at 2^24 − 1. The
requirement is a slot length of at most 3,200 cycles.

Reset
-----

``rst_ni`` resets the whole block. Every register returns to its reset value,
the pipeline and the credit tracking are emptied, and the block forgets every
source frame. The release of ``rst_ni`` is synchronized inside the block, and
the register slave raises ``AWREADY``, ``WREADY`` and ``ARREADY`` after the
third rising edge of ``clk_i`` that follows the release. Until then no port
accepts or offers a transfer: the slave's ready and valid outputs are low, the
memory master raises no valid, the stream raises no ``tvalid`` and ``irq_o`` is
low. Pulses on the source inputs sampled at the first two rising edges after
the release are ignored. A register access that is
presented in the first cycle after the release is held by the AXI4-Lite
handshake and completes normally. The memory system must be reset together
with the block, because outstanding bursts are forgotten.

Writing ``CMD.SOFT_RESET`` clears the encoding pipeline and leaves the
registers and the memory port running. It takes effect at the edge at which
``BVALID`` of that write rises:

* the picture in flight is abandoned without ``FRAME_DONE``,
* a pending doorbell, a pending ``FORCE_IDR``, the credit tracking and the
  sequence counter are cleared, and source pulses sampled at that edge and the
  next one are ignored,
* ``RING_RDPTR`` and ``RING_WRPTR`` return to 0, the POC and REC alternation
  restart, and the next picture is IDR,
* the stream output closes a NAL unit that was cut with one final beat carrying
  ``tlast``,
* the memory port finishes every write burst whose address was accepted, with
  ``WSTRB`` zero on the remaining beats, and absorbs every outstanding read beat
  and write response before it issues a new request. A request or beat
  presented from the edge at which the soft reset takes effect was issued
  before it and completes as usual.

Every other register keeps its value, including ``IRQ_STATUS``,
``ERR_STATUS``, ``FRAME_COUNT`` and ``MAX_SLOT``. ``STATUS.CLEARING`` is set
until the memory writes and the output are idle, and a picture cannot start
before then.

Simultaneous requests
---------------------

This table gives the outcome whenever two requests meet on one register or
resource in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Doorbell takes effect at the edge at which a picture starts
     - The starting picture takes the earlier doorbell. The new one stays pending for the next picture without ``DOORBELL`` error.
   * - Shadow register write at the edge at which a picture starts
     - The starting picture uses the old value. The new value applies to the next picture.
   * - ``FORCE_IDR`` at the edge at which a picture starts
     - It applies to the next picture.
   * - Second doorbell while one is pending
     - The two merge into one picture and ``ERR_STATUS.DOORBELL`` is set.
   * - ``START`` and ``SOFT_RESET`` in one write
     - The soft reset wins and the doorbell is dropped.
   * - Doorbell written while ``CLEARING``
     - It stays pending and the picture starts once the block is idle.
   * - Row pulse and frame start in one cycle
     - The pulse credits the frame that was newest before the start (see Row credits).
   * - Picture start and source frame start in one cycle
     - The picture binds from the frames open before the new one. The new frame opens after it, unbound.
   * - W1C write and a new event on the same bit
     - The bit stays set.
   * - W1C write of a bit that is not set
     - No effect.
   * - ``MAX_SLOT`` write at the edge at which a slot length is recorded
     - The register is cleared and that slot's length is lost.
   * - ``RING_RDPTR`` written at the edge at which a picture with ``ring_restart`` starts
     - The pointer returns to 0 and the written value is lost.
   * - ``RING_RDPTR`` written while the ring is full
     - The ring writer sees the new value two cycles after the write and resumes. No byte is lost or written twice.
   * - Error response at the edge at which a picture starts
     - The error forces the following picture to IDR, not the one that starts.
   * - Soft reset while a doorbell is pending
     - The doorbell is dropped.

The order of ``AW`` and ``W`` on the register slave is free. A read and a write
in flight at once are independent, and a read whose data is taken at the edge
at which a write to the same register takes effect returns the old value.
