Verification
============

The encoder is checked end to end by one SystemVerilog testbench around
``alr_venc`` and one C reference model written from the specification. A
top-level test is a small text file that names the picture size, format,
coding options, source content and the behaviour of the memory and stream
models. The runner makes the source, runs the model and the RTL on it, and
compares the two streams byte for byte and the decision traces line by line.
ffmpeg then decodes the RTL stream, and its output must equal the
reconstructed frames that the encoder wrote to memory, bit for bit.

Testbench
---------

The testbench (``dv/tb``, top module ``tb_top``) plays software, memory,
camera and stream receiver around the block. It runs under Verilator, which
also measures coverage, and under the event simulator of the tool include.
Every component checks the protocol it sees and reports through one error
counter, and the run ends with ``TEST PASSED`` only when that counter is zero
and no assertion fired.

=======================  ====================================================
Module                   Role
=======================  ====================================================
``alr_tb_axil_master``   Register driver: ``write``, ``read`` and
                         ``wait_irq`` tasks, shared by the main sequence and
                         the ring reader
``alr_tb_axi_mem``       Sparse byte-addressed AXI4 slave memory with random
                         read latency, random ready and response delays,
                         write data accepted before or after its address, and
                         ``SLVERR`` on chosen ranges
``alr_tb_source``        Camera: writes each source frame into memory, one
                         CTU row at a time, with ``src_frame_start_i`` before
                         and one ``src_row_ready_i`` per row
``alr_tb_axis_sink``     Stream receiver with random ``tready``, collecting
                         the bytes and the NAL units
``alr_tb_trace``         Decision trace, read where alr_cabac reads the
                         syntax records
``tb_top``               Picture sequence, reconstruction dump, ring reader,
                         watchdog and the status file
=======================  ====================================================

Observation points
~~~~~~~~~~~~~~~~~~

The testbench sees the design at its ports and, beyond them, at these nets of
``alr_venc`` only, which the Internal interfaces page defines:

============================  ===============================================
Net                           Used for
============================  ===============================================
``slot_start``                Slot lengths and the trace's slot boundaries
``tokens[1..4].valid``        Whether a slot holds a CTU past S0, and whether
                              S4 holds one
``tokens[4].syn_bank``,       The banks that alr_cabac reads
``tokens[4].sao_bank``
``syn_rd_valid``,             The CU records as alr_cabac reads them
``syn_rd_idx``,
``syn_rd_cu``
``ctu_syn``, ``sao_param``    The CTU record and the SAO parameters
============================  ===============================================

Every other field of a token is left alone. The position and index of a CTU
in the trace are counted by the testbench, because CTUs reach S4 in raster
order, one per slot that holds a valid S4 token, and the count restarts at
every doorbell.

Right after each block reset the main sequence reads the identification,
control, status, ``PIC_SIZE``, ``QP``, ``CODING`` and ring pointer registers
and compares their reset values, then programs the static registers, and then runs one picture at a
time. For each picture the camera opens a source frame in the buffer that is
not being encoded, software writes the source bases and rings the doorbell
(with ``FORCE_IDR`` where the test asks), and waits for ``FRAME_DONE``. Error
interrupts on the way are cleared and their ``ERR_STATUS`` kept. After each
picture the testbench reads the reconstruction from the REC buffer, appends
the trace, and checks the picture's registers and slice segments.

The testbench checks these rules by itself:

* Memory requests: bursts are ``INCR`` of 16-byte beats, at most 16 beats,
  inside one 4 KB page, one read ID and one write ID, at most 16 reads
  outstanding, ``WLAST`` on exactly the last beat, valid and payload held
  until ready, and no request during reset.
* Memory writes: a picture writes no byte outside the picture area of the
  reconstruction buffers and the motion field that it selects (``REC_SEL``),
  or outside the ring.
* Row credits: with ``ROW_SYNC`` set, no read request reaches a source line
  whose row-ready pulse has not yet been given.
* Stream: ``tkeep`` contiguous from byte 0 and short only with ``tlast``,
  ``tuser`` exactly on the first beat of each access unit, payload held until
  ready, every NAL unit opening with ``00 00 00 01`` and free of start code
  emulation, no NAL unit ending in a zero byte, and nothing offered during
  reset.
* Picture sequence: IDR or P as the specification's rules give them (first
  picture after a reset, ``FORCE_IDR``, an error response in the previous
  picture, ``IDR_PERIOD``, a changed parameter-set field), the ``POC`` register with its ``IDR`` and
  ``REC_SEL`` bits, ``FRAME_COUNT``, ``ROW_STATUS.ROWS_DONE``, and one slice
  segment per CTU row on the stream before ``FRAME_DONE`` is handled.
* Reconstruction: every byte of the picture in the REC buffer was written by
  the picture itself (the buffer is forgotten before the doorbell).
* Motion field: every 8-byte entry of the picture is written whole, bits 7:1
  of byte 4 and bytes 5 to 7 are zero, and no entry of an IDR picture is
  marked inter.
* Errors: every picture that received an error response has the matching
  ``ERR_STATUS`` bit.
* Ring: the write pointer stays below ``RING_SIZE``, and the ring bytes equal
  the stream bytes when both outputs are on, with the cut that a ring write
  error makes (see Random tests).
* Registers: with ``aligned = 0``, every base and stride register reads back
  with bits 3:0 clear after a write that set them.
* Slots: ``MAX_SLOT`` is at least the longest slot seen at the slot pulses.
* Row latency, with row pacing: from a row's ready pulse to the ``tlast`` of
  its slice segment, measured for every row and counted against (CTU
  columns + 8) × 3,200 cycles in the status file, which the ``latency`` check
  reads. A row over the bound is a missed target there, not a testbench
  error.
* Time: a cycle watchdog (``max_cycles``) fails the run and names what it was
  waiting for, with the slot count, the last CTU in the entropy stage, the
  memory bursts and the stream bytes so far.

Running a test
--------------

A test is run with::

    bash dv/run_top.sh NAME OUTDIR

where ``NAME`` is a file ``dv/tests/NAME.test``. ``make test`` runs every
test of the suite through the same script, with ``OUTDIR`` under
``build/top/``. The runner needs ffmpeg and NumPy (``apt-get install
ffmpeg``). It prints one verdict line per check and exits non-zero when any
check fails. A check that cannot run (no model binary, no stream, a crash, a
time-out) is reported as ``FAILED`` with its reason, never as skipped.

The runner does the following:

#. It makes ``OUTDIR/source.yuv`` with ``dv/tests/cases/make_source.py``.
#. It builds the model (``make model``) and runs ``build/model/alr_model
   OUTDIR/model.test OUTDIR/source.yuv OUTDIR/model``, which writes
   ``model.hevc``, ``model.trace`` and ``model.yuv``.
#. It builds the testbench under Verilator, once for all tests of a build
   folder and again only when a source has changed, and runs it. With ``sim =
   simulator`` or ``both`` it also runs the testbench in the event simulator,
   whose command comes from the tool include. The testbench writes
   ``rtl.hevc``, ``rtl.trace``, ``rtl.yuv``, ``rtl.status`` and ``rtl.log``.
#. It runs ``dv/tests/cases/check.py``, which prints the checks below.

Two environment variables adjust a run. ``TB_VERILATOR_FLAGS`` adds Verilator
options (``--trace``, for example) and builds into a folder of its own,
and ``TOP_WALL_LIMIT`` sets the wall-clock limit of each simulation in
seconds, which backs up the testbench's cycle watchdog. By default the limit
is one second per 1,000 cycles of ``max_cycles``, and never below an hour.

========================  ===================================================
Check                     Passes when
========================  ===================================================
``model_decode``          ffmpeg decodes ``model.hevc`` without error and its
                          output equals ``model.yuv`` (the model alone)
``tb``                    the testbench exited with 0, printed
                          ``TEST PASSED`` and logged no error or failed
                          assertion
``stream``                ``rtl.hevc`` equals ``model.hevc``
``trace``                 ``rtl.trace`` equals ``model.trace``
``model_vectors``,        every inter PU of ``model.trace`` (``rtl.trace``)
``rtl_vectors``           keeps its reads inside the picture padding and,
                          in refreshed CTUs, left of the refresh limit
                          (Search window, Bounds of coded vectors)
``rtl_decode``            ffmpeg decodes ``rtl.hevc`` without error and its
                          output equals ``rtl.yuv``, both cropped by the
                          conformance window
``max_slot``              the ``MAX_SLOT`` register read at the end is at
                          most 3,200 cycles
``latency``               every row met the latency bound (only with
                          ``row_sync = 1`` and ``row_pacing`` above 0)
``error_reported``        ``ERR_STATUS`` was set in every frame of
                          ``error_ranges`` (only with ``error_ranges``)
``simulator_*``           the event simulator's run passed and its outputs
                          equal Verilator's outside the frames of
                          ``error_ranges``, whose reads get random data
                          drawn by each simulator (only with ``sim = both``)
``true_vector``           at least ``true_vector`` percent of the inter PUs
                          in ``rtl.trace`` carry the pan's true vector (only
                          with ``true_vector`` above 0)
``edge_vectors``          at least ``edge_vectors`` inter PUs of
                          ``rtl.trace`` carry the pan's true vector and
                          have a reference block (without taps) that lies
                          partly outside the picture
``refresh_motion``        some CU of a refreshed CTU in ``rtl.trace`` would
                          read past the refresh limit with the pan's true
                          vector (only with ``refresh_motion = 1``)
``carry_run``             the model's arithmetic coder resolved a run of at
                          least ``carry_run`` outstanding bits with a carry
``sao_used``              at least one CTU of ``rtl.trace`` turns SAO on
                          (only with ``sao_used = 1``)
``trace_points``          ``rtl.trace`` hits every cover point of the
                          decision trace named in ``trace_points`` (see
                          Cover points)
``cover_properties``      the Verilator run's ``coverage.dat`` hits every
                          cover property named in ``cover_properties``
                          (fails when the file is missing or older than
                          the run's source)
``s2_reported``           the longest S2 of the run was printed (only with
                          ``report_s2 = 1``), reported with ``MAX_SLOT``
``s4_reported``           the longest S4 of the run was printed (only with
                          ``report_s4 = 1``)
``s0_reported``           the longest S0 of the run was printed and is at
                          most ``s0_budget`` when that is above 0 (only with
                          ``report_s0 = 1``)
``rate``                  no picture after the first is over 1.25 times
                          ``rc_frame_bits`` and the virtual buffer never
                          exceeds ``rc_frame_bits`` (only in CBR)
``guard_reserve``         in some picture after the first the model's
                          frame-bit guard forced a CTU as a whole, so it was
                          coded in the forced form held in reserve for it
                          (only with ``guard_reserve = 1``)
``forced_refresh``        ``rtl.trace`` holds CUs forced by the frame-bit
                          guard in refresh band CTUs and in the refreshed
                          column next to the band (only with
                          ``forced_refresh = 1``)
``bin_drops``             the bin guard dropped a block in the model's
                          stream (only with ``bin_drops = 1``)
``nxn_cus``               some CTU's CU list holds at least ``nxn_cus``
                          8×8 CUs with N×N chosen by the rough intra
                          search, whatever the cycle guard then drops
``s2_charge``             every CTU's S2 cycles, as alr_md prints them, are
                          at most its final cycle guard charge in the
                          model, one CTU against the next in coding order
                          (only with ``s2_charge = 1`` and ``report_s2 = 1``)
========================  ===================================================

For the ``rate`` check a picture's size is its bytes on the stream, and the
virtual buffer is followed as the Rate control document gives it, from the
``LAST_FRAME_BITS`` of each picture. The ``true_vector`` check takes the PUs
of every inter and skip CU with their shapes from the PartMode and their
vectors from the ``mv`` field, and counts a PU only when its block at the true
vector, widened by the three samples before and four after that the luma
filter reads along a fractional component, lies inside the picture.

The vector checks take the PUs of every inter and skip CU from its size,
position and PartMode, in every picture of the trace, including pictures
with an error response. Which pictures are IDR and where the refresh band
lies come from the test file through the picture sequence rules of the
Interface specification, not from the trace. The result line gives the
number of inter PUs, how many of them reach past a picture edge (and of
those, for a pan, how many carry the true vector), how many
lie in refreshed CTUs and the fewest columns that any of those leaves before
the refresh limit, for example ``61 in refreshed CTUs inside the limit, the
closest 0 columns from it`` in ``refresh_pan_p010_200x96``. The model ends
its log with the longest run of outstanding bits it released and the longest
that a carry resolved, which ``carry_run`` reads. The RTL's stream equals
the model's byte for byte, so the RTL coded the same carry.

The model's log also gives, for every CTU, its final cycle guard charge and
the number of N×N CUs in its CU list (``ctu 3 charge 2832 nxn 16``), and for
every picture the CTUs that the frame-bit guard ended forced, the CTUs that
its start check forced as a whole (``reserve``) and the blocks that the bin
guard dropped, for example ``picture 1 p bits 336 stream_bytes 42 buffer 0
forced 1 reserve 0 bin_drops 0``. The checks
``guard_reserve``, ``bin_drops``, ``nxn_cus`` and ``s2_charge`` read these
lines. Like ``carry_run``, they rest on the stream and trace checks to show
that the RTL made the same decisions.

``make test`` writes one result line per top-level test. The line names the
checks that failed in the run log (``failed none`` when every check passed)
and carries the number of CUs of ``rtl.trace`` at each cycle guard level, 0
to 6, for example ``PASS top-s2_intra_nxn_ctu_32x32 failed none guard 18 6 8
0 0 0 0`` or ``FAIL top-ring_only_full_64x64 failed max_slot guard 65 4 13 1 2
1 22``. ``dv/summary.py`` judges the failed checks against the known failures
(Continuous integration), adds up the guard levels over the tests of the run
and prints the totals with their shares.

Under Verilator every flop and memory that the design does not reset starts
from a random value drawn from the test's seed, so nothing may depend on an
initial value. Both simulators log a failed assertion and go on, so a run
that fails early still writes its stream, trace and reconstruction, and the
later checks show what follows. The ``tb`` check then fails and quotes the
first error line.

A mismatch names its place: the first differing byte of the stream with the
frame and NAL unit type around it, the first differing trace line with both
versions, or the first differing byte of the reconstruction with its frame,
plane and position.

The suite and the long runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every ``dv/tests/*.test`` whose name does not start with ``long_`` belongs to
the suite that ``make test`` and CI run. Most hold a few small pictures and
run in a few minutes of Verilator time. On a busy machine,
``make test-top-main_nv12_64x64`` (four 64×64 pictures, 57,000 cycles)
simulated at about 1,000 cycles a second. The suite has not yet been timed on a quiet machine. Tests named
``long_*`` (the full-size runs and longer sequences) are left out of
CI and run with ``make test-long``.

The long runs can also take a Verilator build of their own (``make
test-top-long_throughput_1080p LONG_BUILD=1``, built by ``make
top-build-long`` into ``tb-verilator-long-tN`` beside the suite's build).
It carries the same testbench, checks and assertions, but no coverage, and
it is compiled at ``-O3`` on ``LONG_THREADS`` Verilator threads (one by
default). On the shared machine it was no faster than the suite's build.
Rows 0 to 1 of the full-size throughput run took 76 s of CPU time for
146,043 cycles in it (1,920 cycles per CPU second), against 71 and 76 s for
rows 0 to 1 and 1 to 2 in the suite's build (2,063 and 1,931). Its
three-thread form spent nearly all its samples in Verilator's spinning waits
for the other threads, because with a load average of about 40 on 8 cores a
thread rarely finds its partners running, and it did not finish row 0 in 12
minutes. Tried again when the load had fallen to about 12, it reached row 1
in 4 minutes but not row 2, while the one-thread build sent a row every
minute or so. A profile of the suite's build on the same run put nearly all of
the time in the design's own clocked and combinational blocks and in
Verilator's helpers for wide-word inserts and signed divides, and only a few
percent in the testbench, so the testbench itself was left as it is. The
runner takes the separate build when ``TB_LONG=1`` is set, which
``LONG_BUILD=1`` does for every ``long_*`` test.

File formats
------------

``source.yuv`` holds the input frames one after another, each in the
encoder's memory format with the stride equal to the row size. An NV12 frame
is the luma plane of ``width × height`` bytes followed by the interleaved Cb,
Cr plane of ``width × height / 2`` bytes. A P010 frame has the same layout
with 16-bit little-endian samples holding the 10-bit value in bits 15 to 6.
``width`` and ``height`` are the coded size of the ``PIC_SIZE`` register, so
the conformance window is not yet applied.

``model.yuv`` and ``rtl.yuv`` hold the reconstructed frames in the same
format and size, in coding order. The testbench reads each frame from the REC
buffer in memory after its frame-done interrupt.

``model.hevc`` and ``rtl.hevc`` are the elementary streams in Annex B byte
format, exactly as they leave the block.

``model.trace`` and ``rtl.trace`` hold the decision trace of every CTU in
coding order, all frames in one file, one record a line:

* ``ctu IDX x X y Y split S32 S16 ncu N``, where ``X`` and ``Y`` are in CTU
  units and ``S16`` is four digits, one per 16×16 node in z-order.
* One line per CU in z-order, with the fields of ``alr_pkg::cu_syn_t`` in
  decimal (signed fields signed, fields that do not apply 0)::

    cu X8 Y8 LOG2 pred P part M merge F0 F1 I0 I1 mvp P0 P1
    mvd X0 Y0 X1 Y1 mv X0 Y0 X1 Y1 intra_flag F0 F1 F2 F3
    mpm M0 M1 M2 M3 rem R0 R1 R2 R3 luma L0 L1 L2 L3
    chroma_syntax C chroma_mode CM root_cbf R cbf_luma B0 B1 B2 B3
    cbf_cb CB cbf_cr CR qpd_coded Q qpd D qp Y guard L frame G

  (one line in the file). Index 0 of a pair or quadruple comes first.
* ``sao ML MU`` followed by three groups ``T BP EO O0 O1 O2 O3`` for Y, Cb
  and Cr, from ``alr_pkg::sao_param_t``.

The RTL side of the trace is taken where alr_cabac reads the records, so it
shows what is coded. The CTU record and the SAO parameters are sampled at the
first record read of the slot, and each CU at the first read of its index.
``IDX`` counts the CTU records of the picture from 0, and ``X`` and ``Y`` are
``IDX`` modulo and divided by the CTU columns. A
CU that alr_cabac never reads in its slot is written as ``cu missing``, which
makes the trace check fail at that line. The RTL prints the raw field values,
so a field that does not apply must be written as 0 by alr_md.

``rtl.status`` holds ``key = value`` lines written by the testbench at the
end of the run: frames done, cycles, ``MAX_SLOT``, the longest slot seen at
the slot pulses, the worst row latency, the stream and ring byte counts, the
``ERR_STATUS`` value of each frame that raised the error interrupt, and the
testbench error count.

Test files
----------

A test file has one ``key = value`` per line, and ``#`` starts a comment.
Lists are separated by commas. Keys that are left out take their default,
and an unknown key stops the runner.

Encoder keys
~~~~~~~~~~~~

The model reads these keys as well as the testbench.

=================  =========  ===============================================
Key                Default    Meaning
=================  =========  ===============================================
``width``          64         Coded width in luma samples (``PIC_SIZE``), a
                              multiple of 8
``height``         64         Coded height (``PIC_SIZE``), a multiple of 8
``conf_right``     0          Luma samples cropped at the right (``CONF_WIN``)
``conf_bottom``    0          Luma samples cropped at the bottom
                              (``CONF_WIN``)
``format``         nv12       ``nv12`` (Main) or ``p010`` (Main 10)
``frames``         2          Frames encoded, counted in coding order
``qp``             32         Frame QP (``QP.INIT``)
``min_qp``         0          ``QP.MIN``
``max_qp``         51         ``QP.MAX``
``qg_depth``       0          ``RC_MODE.QG_DEPTH``
``rc_mode``        fixed      ``fixed``, ``cbr`` or ``vbr``
``rc_frame_bits``  0          ``RC_FRAME_BITS``
``rc_ctu_bits``    0          ``RC_CTU_BITS``
``rc_peak_bits``   0          ``RC_PEAK_BITS``
``aq``             0          ``RC_MODE.AQ_EN``
``roi``            0          ``RC_MODE.ROI_EN`` (the ROI map is all zero)
``sao``            1          ``CODING.SAO_EN``
``dbk``            1          ``CODING.DBK_EN``
``amp``            1          ``CODING.AMP_EN``
``tmvp``           1          ``CODING.TMVP_EN``
``idr_period``     0          ``GOP.IDR_PERIOD``
``refresh_width``  0          ``GOP.REFRESH_WIDTH`` in CTU columns
``force_idr``      (none)     Frames whose doorbell also sets
                              ``CMD.FORCE_IDR``
``changes``        (none)     Shadow writes between pictures as
                              ``FRAME:KEY=VALUE;KEY=VALUE, ...`` with KEY one
                              of ``sao``, ``dbk``, ``amp``, ``tmvp``,
                              ``qg_depth`` and ``ring_size``. The testbench
                              writes them after picture FRAME − 1 has
                              started (a ring size only once it has taken
                              every ring byte), and the model applies the
                              encoder keys from picture FRAME on and makes
                              its own IDR decision from them
``roi_map``        zero       ROI map in memory: ``zero``, ``const:V`` or
                              ``random:LOW:HIGH`` (one value a CTU drawn from
                              ``seed``)
``source``         testsrc2   How the input is made, see Sources
``seed``           1          Seed of the source generator and the testbench
=================  =========  ===============================================

The runner passes the model a copy of the test file (``OUTDIR/model.test``)
in which ``force_idr`` also lists every frame that the hardware must make IDR
by itself: the frame encoded after a soft or hard reset and the frame after a
frame with an error response. In CBR and capped VBR, ``reset_frames`` lists
the frames encoded right after a reset, which the model treats like the first
frame (in fixed QP the two kinds of IDR picture are coded alike). The testbench
writes ``CMD.FORCE_IDR`` only for the frames of the original list, so those
rules are checked in the RTL.

With a ``roi_map`` other than ``zero`` the runner writes ``OUTDIR/roi.bin``,
one signed byte per CTU in raster order with no padding, and adds
``roi_file`` with its path to ``model.test``. The testbench copies the same
bytes into the ROI buffer. Values outside −51 to 51 are written as they are,
so the clamp of the Interface specification is exercised.

Testbench keys
~~~~~~~~~~~~~~

The model ignores these keys.

=====================  ==========  ============================================
Key                    Default     Meaning
=====================  ==========  ============================================
``read_latency_min``   1           Smallest read latency in cycles
``read_latency_max``   20          Largest read latency in cycles, from the
                                   read address handshake to the first beat
                                   (each burst draws from the smallest to this
                                   value)
``read_rate``          1/1         ``BEATS/CYCLES``, at most that many read
                                   beats in every that many cycles, with no
                                   credit saved beyond one beat
``resp_delay_max``     4           Largest random delay on the address and
                                   write data ready signals, between read beats
                                   and before a write response
``error_ranges``       (none)      Address ranges answered with ``SLVERR``,
                                   each ``REGION+OFFSET:LENGTH:KIND@FRAME``
``axis_backpressure``  0           Percent of cycles with ``tready`` low
``row_sync``           1           ``CTRL.ROW_SYNC``
``row_pacing``         0           Cycles between row-ready pulses, 0 for all
                                   rows at once
``camera_lead``        0           1 or 2 lets the camera open a source frame
                                   in the cycle of the last row pulse of the
                                   frame before (see below), 0 for never
``stream``             1           ``CODING.STREAM_EN``
``ring``               0           ``CODING.RING_EN``
``ring_size``          65536       ``RING_SIZE`` in bytes, a multiple of 16
``ring_poll``          1000        Cycles between two reads of ``RING_WRPTR``
``soft_reset``         (none)      ``FRAME:CYCLES``, a soft reset that many
                                   cycles after the frame's doorbell
``hard_reset``         (none)      ``FRAME:CYCLES``, the same with ``rst_ni``,
                                   which also resets the memory model (see
                                   also ``reset_when``)
``sim``                verilator   ``verilator``, ``simulator`` or ``both``
``max_cycles``         2000000     Watchdog for the whole run
``progress``           0           1 prints a note as each slice segment leaves,
                                   with its row latency and the longest slot so
                                   far
``report_s2``          0           1 passes ``+md_cycles``, so alr_md prints the
                                   S2 cycles of every CTU
``report_s4``          0           1 passes ``+alr_cycle_log``, so alr_cabac
                                   prints the S4 cycles of every CTU
``report_s0``          0           1 passes ``+fetch_cycles``, so alr_fetch
                                   prints the S0 cycles of every CTU
``s0_budget``          0           With ``report_s0``, the most S0 cycles any
                                   CTU may take, 0 for no check
``true_vector``        0           Percent of inter PUs that must carry the pan's
                                   true vector, 0 for no check
``sao_used``           0           1 requires SAO to be on in some CTU
``refresh_recovery``   0           1 decodes the stream again without the
                                   pictures before the refresh start and
                                   compares the refreshed area (see Intra
                                   refresh recovery)
``draw``               0           1 draws every key the file leaves out from
                                   ``seed`` (see Random tests)
``aligned``            1           0 writes every base and stride register with
                                   bits 3:0 nonzero and checks that they read
                                   back as zero
``edge_vectors``       0           Inter PUs with the pan's true vector that
                                   must reach past a picture edge, 0 for no
                                   check
``refresh_motion``     0           1 requires a CU of a refreshed CTU whose
                                   true pan vector reads past the refresh limit
``carry_run``          0           Outstanding bits that the longest run
                                   carried in the model's coder must reach,
                                   0 for no check
``reset_when``         (none)      Traffic that a reset waits for once its
                                   delay has passed, any of ``reads``,
                                   ``writes``, ``packet`` and ``rec_data``
                                   (a reconstruction burst with beats to go)
                                   joined by ``+``
``reset_repeat``       0           Further soft resets of the same frame, each
                                   up to 63 cycles after the frame restarts
``tready_hold``        (none)      ``FRAME:CYCLES``: ``tready`` low from the
                                   doorbell of FRAME (from the start for frame
                                   0) until CYCLES after the soft reset
``wready_percent``     100         Percent of cycles with ``WREADY`` high
``write_stalls``       (none)      ``START:LENGTH, ...``: cycle windows with
                                   ``AWREADY`` and ``WREADY`` low and no write
                                   response
``guard_reserve``      0           1 requires a CTU forced as a whole
``forced_refresh``     0           1 requires frame-bit guard forcing in and
                                   next to the refresh band
``bin_drops``          0           1 requires a block dropped by the bin guard
``nxn_cus``            0           N×N CUs that one CTU's CU list must hold,
                                   0 for no check
``s2_charge``          0           1 checks the S2 cycles of every CTU against
                                   its cycle guard charge
``trace_points``       (none)      Decision-trace cover points that the run
                                   must hit, named as in
                                   ``cover_points.txt``, where a last word
                                   ``29/30/31`` stands for three names
``cover_properties``   (none)      Cover properties, by name, that the
                                   Verilator run must hit, such as
                                   ``soft_reset_packet``
=====================  ==========  ============================================

In ``error_ranges``, ``REGION`` is one of the buffers of the memory map
below, ``OFFSET`` and ``LENGTH`` are bytes (decimal or ``0x`` hex), ``KIND``
is ``r``, ``w`` or ``rw`` for ``SLVERR`` (``dr``, ``dw`` or ``drw`` for
``DECERR``) and ``FRAME`` is the frame during whose encoding the errors are
given. A read with an error returns random data. A write with an error leaves
memory unchanged, so in that frame the testbench does not require every byte
of the reconstruction and motion field to be written. For example, ``src1_y+0x0:0x400:r@1``
answers reads of the first 1,024 bytes of the second luma source buffer with
``SLVERR`` while frame 1 is encoded.

A frame with an error response is left out of the stream, trace and
reconstruction comparisons, because the encoder works on the data it was
given. The rest of the stream must still match the model and decode without
error, and the next frame must be IDR.

With ``row_pacing`` above 0 the camera waits that many cycles before each row
pulse (scaled by its line count for a partial last row), so a 60 frame/s
1080-line camera is ``row_pacing = 197500``. With ``row_sync = 0`` the whole
frame is written before the doorbell. The camera writes its rows straight
into the memory model, so its traffic does not compete with the block's.

The camera normally starts a source frame only after the previous picture has
drained. ``camera_lead`` changes that, and needs row sync and a row pacing
long enough for the doorbell to come before the last row pulse of a frame.
With ``camera_lead = 1`` each even source frame is followed at once by the
next one, whose ``src_frame_start_i`` comes in the same cycle as the last
``src_row_ready_i`` of the even frame, while the even frame's picture runs.
That pulse must still credit the even frame (Interface specification, Row
credits), and the next picture binds the odd frame. With ``camera_lead = 2``
source frame 0 is written twice, into both buffers, before the first
doorbell, the second copy opening in the cycle of the first copy's last row
pulse. The first picture then binds the second copy and drops the first,
and software points the source bases at the second copy's buffer. Row
latency is counted from each copy's own pulses, so with ``camera_lead = 1``
the odd frames' latencies include the wait for the picture before.

A frame cut by a reset is re-encoded from the same source frame, and its
partial stream, NAL units and trace lines are dropped before the comparison.
A test with a reset uses the stream port only, because both resets return the
ring pointers to 0.

With ``reset_when`` the reset waits, once its delay has passed, for a falling
clock edge at which all of the named traffic is in flight at the ports: a
read burst whose last beat has not been taken, a write burst whose response
has not been taken, or a NAL unit on the stream port without its ``tlast``.
A hard reset then takes the register port, which the main sequence needs to
see the end of the frame, and falls at the next falling edge if the traffic
is still there, or goes back to waiting. A soft reset starts its ``CMD`` write
at that edge, so the traffic must still be in flight a few cycles later, when
the write takes effect. The test fails when the frame ends before the traffic
comes. For example, ``hard_reset = 1:3000`` with ``reset_when = reads+writes``
resets the block at the first falling edge from cycle 3,000 of frame 1 at
which reads and writes are both open.

At every soft reset the memory model checks the port against the Reset
section of the Interface specification. The testbench takes the edge at
which ``BVALID`` of the ``CMD`` write rises as the edge of the reset. Every
write beat first presented after that edge, in a burst whose address was
accepted before it, must carry ``WSTRB`` zero, and no new read or write
address may come until the read beats and write responses owed from before
the edge are back. A violation is a testbench error. With the ring on, every
ring burst must also lie inside the ring of the picture in flight, and a
picture that restarts the ring must read ``RING_RDPTR`` 0 and ``RING_WRPTR``
below the new size.

Sources
~~~~~~~

``source`` names a generator of ``dv/tests/cases/make_source.py`` and its
parameters as ``name:key=value:key=value``:

================  ===========================================================
Generator         Content
================  ===========================================================
``testsrc2``      ffmpeg's lavfi test pattern, moving
``mandelbrot``    ffmpeg's lavfi Mandelbrot zoom
``smptehdbars``   ffmpeg's lavfi colour bars, static
``pan``           A textured still picture moved by ``dx`` and ``dy``
                  quarter samples per frame (``pan:dx=8:dy=-3``)
``pan_hevc``      The first picture of ``pan`` with the same keys, then
                  each picture made from the one before with HEVC's luma
                  and chroma filters at (``dx``, ``dy``)
``noise``         Uniform random samples, new every frame, from frame
                  ``cut`` on (default 0), ``testsrc2`` before it
``mosaic``        Black and white squares of ``size`` samples from frame
                  ``cut`` on, ``testsrc2`` before it
``blocks``        Blocks of ``size`` samples, each cut into a top and a
                  bottom part that move with their own whole-sample vectors
                  (``split=half``, or ``split=quarter`` for a top part of a
                  quarter of the block), so ``blocks:size=8:split=half``
                  asks for 8×8 CUs with two inter PUs and
                  ``blocks:size=32:split=quarter`` for 2N×nU
``angular``       CTUs that are each the exact prediction of chosen intra
                  modes from the source samples around them (``layout``,
                  see below), the others a texture, new every frame, with
                  flat chroma
``bilevel``       Blobs of two flat levels ``high`` and ``low`` (on the 8-bit
                  scale, 244 and 10 by default) with detail down to
                  ``scale`` samples, new every frame and in every plane
                  (``scale=4.8`` takes 4 and 8 in turn)
``pan_cells``     A texture of random cells of 1, 2, 4 to 32 samples, each
                  scale weighted by its size, picture i being the texture
                  moved by i times (``dx``, ``dy``) quarter samples with
                  HEVC's luma and chroma filters
================  ===========================================================

The ``pan`` picture is made at four times the size and box-filtered down, so
the content of frame n is that of frame n − 1 moved by (``dx``, ``dy``)
quarter samples. The texture is constant over aligned cells of four by four
of the large samples, so the box filter turns a fractional move into
bilinear interpolation between the samples of frame 0. HEVC predicts with
its 8-tap filters instead, so even an uncoded reference at the true vector
leaves a residual, and the true point wins there only by a margin that the
coding noise of the reference can reverse (see Known issues, Targets and
budgets). ``pan_hevc`` has no such residual. Frame n is HEVC's
uni-prediction of frame n − 1 at (``dx``, ``dy``), made on a mirrored grid
wider than the picture, so every sample away from the picture edge equals
its prediction from the source at the true vector. Sources are made at test
time and never committed.

The ``layout`` of ``angular`` holds one map per picture, taken in turn,
maps separated by commas, CTU rows by slashes and CTUs by dots. A CTU is
``t`` for texture, one mode for a 32×32 PU, or four modes joined by dashes
for its four 16×16 PUs in z-order. Each predicted PU takes its neighbours
from the picture made so far, with the availability and substitution of the
rough intra search (Rough intra search, Neighbour samples), and the
unfiltered prediction of that page, so the rough search finds that mode at
SAD 0. For example, ``t.t/27.17-20-8-17`` in a 64×64 picture is a row of
texture above a 32×32 PU of mode 27 and a CTU of four 16×16 PUs. A CTU
passes its texture on to the CTUs right of and below it only where its
prediction spreads its neighbours there, which near-horizontal modes do to
the right and near-vertical ones downwards. The layouts of the tests are
chosen so that every predicted CTU sees textured neighbours.

Random tests
~~~~~~~~~~~~

A test file with ``draw = 1`` takes every key that it leaves out from
``dv/tests/cases/draw.py``, which draws them from ``seed``:

* a picture size in multiples of 8 up to 256×192, at most one CTU wide or
  tall a quarter of the time in each direction, and a conformance window in
  three draws of ten,
* NV12 or P010 and a QP anywhere in the legal range, down to −12 in Main 10,
* SAO, deblocking, AMP, TMVP, ROI, adaptive quantization and ``qg_depth`` 0
  to 2,
* with ROI, a map other than all zero in seven draws of ten: random offsets
  of −128 to 127 or of −8 to 8, or every CTU at −51 or at 51,
* intra refresh in two draws of five, with a band of 1 to half the CTU
  columns, and in one draw of four up to one column more than the picture
  has,
* CBR or capped VBR in two draws of five, at 4 to 20 Mbit/s of a 1080p60
  stream scaled to the picture, with ``min_qp``, ``max_qp`` and the initial
  QP drawn inside the legal range,
* an IDR period of 1 to 3 and a forced IDR, each in one draw of five,
* a read latency of up to 150 cycles, ready and response delays of up to 8,
  up to 30% backpressure, and row sync with or without pacing,
* one of these events, or none: an error response, a soft or hard reset at a
  random cycle of a random frame, a reset together with an error response,
  the stream ring with or without the stream port, or the ring with an error
  response on every ring line of one frame.

Every drawn configuration runs under both simulators (``sim = both``), so
each seed also starts once from Verilator's random state of every flop and
memory that the design does not reset.

An error response is ``SLVERR`` or ``DECERR`` on a source read, on the ROI
read (when ROI is drawn), or on a reconstruction or motion-field write, placed
where the frame is sure to touch it. Every drawn run is checked like any
other test, so it is compared with the model and decoded by ffmpeg.

``GOP.REFRESH_WIDTH`` is written with the static registers before the first
picture and again only after a block reset, so the band width changes only
together with an IDR picture, as the Search window page requires. The draw
adds ``refresh_recovery = 1`` when the check has a refresh cycle to judge,
that is when no reset, error response, ``idr_period`` or ``force_idr`` makes
a later picture IDR and the band of picture 1 or 2 reaches the last CTU
column. The ROI map and refresh draws come from a generator of their own, so
every other key of a seed is drawn as before they joined. The seeds of the
suite drawn before then keep ``refresh_width = 0`` and ``roi_map = zero`` in
their files.

Every reset is followed at once by a register access, which must complete
normally. After ``rst_ni``, at the start and in mid frame alike, the address
of the first reset-value read is driven on the falling clock edge that
releases the reset, so the block sees it at the first rising edge after the
release. After a soft reset the address of a ``CTRL`` read is driven at the
edge that takes the response of the ``CMD`` write, so the block sees it at
the next edge. The register port is held by the testbench through a block
reset, so no access of the main sequence is cut by it, and a read that cannot
start at once is an error.

After a ring write error in frame F the ring holds the stream up to the
failed line (at most 15 bytes before F begins, because a line can start in
the previous picture) and then continues with the access unit after F. The
testbench checks exactly that, and the stream port carries every byte.

The suite runs nine seeds, chosen for what they draw: ``random_6`` (a soft
reset in a 248×24 picture, QP 0, SAO and ROI), ``random_14`` (``DECERR`` on
motion-field writes in a 16×104 Main 10 picture at QP −3 with AQ),
``random_19`` (a hard reset with AQ, ROI and row pacing), ``random_33`` (CBR
in a 200×24 Main 10 picture, a hard reset in frame 0 and ``SLVERR`` on
source reads of frame 1), ``random_38`` (capped VBR, ``DECERR`` on the ROI
read of frame 0 and a soft reset in frame 1), ``random_69`` (a ``DECERR``
on every ring line of frame 0 in Main 10, with AQ and ROI), ``random_138``
(a refresh band of 2 columns in a 32×112 picture, wider than the picture,
with the recovery check), ``random_153`` (a random ROI map of −128 to 127
in a 56×32 Main 10 picture at QP 42, with ``SLVERR`` on reconstruction
writes of frame 0) and ``random_348`` (CBR in a 232×88 picture with every
ROI offset at 51, a soft reset in frame 2 and ``SLVERR`` on chroma
reconstruction writes of the same frame). ``random_348`` is kept as drawn
and fails ``rate`` today (Known issues, Failing tests). More seeds run
outside CI with ``make test-random SEEDS="101 102 103"`` (101 to 110 by
default), under both simulators as well, which writes the drawn files to
``build/random/``.
``python3 dv/tests/cases/testfile.py show FILE`` prints the keys of any test
file, drawn ones included.

Memory map
----------

The testbench places every buffer above 4 GB, so the upper address
registers are exercised. Buffer n starts at ``0x10_0000_0000 + n ×
0x100_0000`` in this order: src0_y, src0_c, src1_y, src1_c, rec0_y, rec0_c,
rec1_y, rec1_c, mv0, mv1, roi, ring. The source and reconstruction strides
are the row size rounded up to 64 bytes plus 64, so a stride error moves
every row. The motion-field stride is the row of 8-byte entries rounded up to
16 bytes, and the ROI stride the CTU columns rounded up to 16. Source frames
alternate between src0 and src1.

The memory model answers reads of bytes that were never written with a fixed
pattern of the address and counts them in the log per buffer, with the first
address, without failing. Reads of the stride padding of a picture whose
width is not a multiple of 16 bytes are counted there too.

Test plan
---------

The requirements name three invariants and five corner cases. Each is
checked in every test or has named tests in the suite. Where the content
decides whether a corner case occurs, a check of its test fails when it did
not occur in the run.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Invariant or corner case
     - Test
     - What shows it
   * - CTUs flow in order through every stage
     - every test
     - trace order, one slice segment per row, ``stream`` and ``trace``
   * - Vectors inside the picture padding and the refresh limit
     - every test
     - ``model_vectors`` and ``rtl_vectors`` (Search window, Bounds of coded
       vectors), the assertions ``md_vector_inside_pu0`` and
       ``md_vector_inside_pu1`` in alr_md, and ``refresh_recovery`` in the
       refresh tests
   * - Decoder output equals the encoder's reconstruction
     - every test
     - ``rtl_decode``
   * - 1080-line picture, last CTU row half outside the conformance window
     - ``tall_32x1088_p010``, ``tall_64x1080``, ``sao_nv12_40x1080``
     - ``tall_32x1088_p010`` codes 1088 lines and crops 8 with
       ``conf_bottom``, so 8 of the 16 lines of the lower half of the last
       CTU row (lines 1072 to 1087) lie outside the window. The other two
       code 1080 lines, where that half is cut by the picture edge instead.
   * - Vectors pointing past the picture edges
     - ``edge_72x40``, ``pan_96x64``
     - Pans that bring content in across two edges each (left and bottom,
       right and top), so the true vectors of the CTUs there point past the
       edge. ``edge_vectors`` counts the inter PUs that carry the true
       vector with a reference block partly outside the picture (13 in
       ``make test-top-edge_72x40``, 5 in ``make test-top-pan_96x64``), and
       the stream, trace and ffmpeg's decode show that the padding was read
       as the model reads it.
   * - Intra refresh while motion comes from the unrefreshed area
     - ``refresh_pan_nv12_256x64``, ``refresh_pan_p010_200x96``
     - Pans whose content enters the refreshed area from the right.
       ``refresh_motion`` counts the CUs of refreshed CTUs whose true
       vector would read past the refresh limit (24 and 60 in ``make
       test-top-NAME`` of the two tests), ``rtl_vectors`` gives the closest
       approach to the limit (4 and 0 columns), and ``refresh_recovery``
       decodes the refreshed area without the earlier pictures.
   * - CABAC carries through long outstanding-bit runs
     - ``carry_noise_136_p010_64x64``
     - ``carry_run = 16``: noise at QP −12 in Main 10 makes the model release
       a run of 19 outstanding bits with a carry (``make
       test-top-carry_noise_136_p010_64x64``), and the RTL's stream equals
       the model's. The run length depends on every decision before it, so a
       change of any decision rule can shorten it. The seed was chosen from
       a scan of seeds 100 to 139 in the model alone with the bin guard's
       charge from the levels, where a carried run of 16 or more came up
       four times. bins_noise_p010_64x64 and carry_noise_p010_64x64 ask for the
       same and reach 12 and 11 (Known issues).
   * - Reset in mid frame, encoding resuming on the next IDR
     - ``soft_reset``, ``soft_reset_stream``, ``soft_reset_packet_64x256``,
       ``hard_reset`` and the other ``soft_reset_*`` and ``hard_reset_*``
       tests of the suite table
     - The testbench fails the run when the chosen frame finished before
       its reset or raised ``FRAME_DONE`` after it, and requires the next
       picture to be IDR (Picture sequence check). The stream after the
       reset must equal the model's, which codes that picture as IDR.

For the carry case, the model alone was run at QP −12 in Main 10 on
``smptehdbars``, the 8×8 mosaic, ``testsrc2`` and ``mandelbrot``. Their
longest carried runs were 10 to 14 bits, so the flat sources do not reach 16
and noise is used. Of 65 noise seeds of the same test run with the model, 5
reached 16 bits or more (at most 21) and most gave 11 or 12. Longer runs that
end without a carry are common (157 bits in the same run). The same scan over seeds 100 to 139 under the present rules gave 19, 17,
16 and 16 bits for seeds 136, 139, 133 and 111, and 10 to 14 for the others.

Intra refresh recovery
~~~~~~~~~~~~~~~~~~~~~~

With ``refresh_recovery`` set, the checks also play a decoder that joins the
stream late. They remove every NAL unit of the pictures before the first P
picture after the first IDR picture, except the parameter sets, and let
ffmpeg decode the rest, which makes up the missing reference picture. In each
picture from there on, the columns left of ``32·refresh_col`` (the refreshed
area, Search window page) must equal the decode of the full stream, in luma
and chroma. From the picture whose band reaches the last CTU column, and from
any later IDR picture, the whole picture must be equal. The check fails when
no picture has a refreshed area to compare. ffmpeg reports the missing
reference as an error on the cut stream, so only its exit code counts there.

The four refresh tests are:

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``refresh_pan_nv12_256x64``
     - band of 2 columns, pan to the right, so the motion of the refreshed
       area comes from the unrefreshed area, recovery check
   * - ``refresh_pan_p010_200x96``
     - Main 10, band of 1 column, width 200, the band crossing the picture
       and wrapping to column 0, recovery check
   * - ``refresh_tmvp_nv12_192x64``
     - band of 1 column, pan to the left, so the co-located blocks right of
       the refreshed area hold the true vector and the blocked temporal
       entries of the Merge and AMVP page would win, recovery check
   * - ``refresh_clip_nv12_200x64``
     - band of 2 columns cut by the right picture edge, then an IDR picture
       from ``idr_period`` that restarts the band at column 0

The suite holds these tests:

====================================  ================================================
Test                                  What it covers
====================================  ================================================
``main_nv12_64x64``                   IDR and three P pictures, Main, fixed QP, also run
                                      in the event simulator
``main10_p010_64x64``                 The same in Main 10 from P010
``main_nv12_32x32``                   An IDR and a P picture of one CTU each, Main,
                                      fixed QP, also run in the event simulator and at
                                      gate level (``make gate-top``)
``pan_96x64``                         Quarter-sample pan over three CTU columns, slower
                                      memory
``edge_72x40``                        Width and height not multiples of 32, conformance
                                      window cropping both
``tall_64x1080``                      1080 lines, a 24-line last CTU row
``tall_32x1088_p010``                 1088 lines cropped to 1080, one CTU column, P010
``wide_noise_1024x64``                Noise at QP 4 over 32 CTU columns and two rows,
                                      an IDR and two P pictures, so columns from
                                      sample 512 on need ten bits, also run in the
                                      event simulator
``pan_rows_p010_1024x64``             Main 10 over 32 CTU columns, a pan across with
                                      columns moving two rows up and down in turn, so
                                      windows of the second CTU row step by a few rows
                                      and reuse groups and rows while the rings wrap,
                                      also run in the event simulator
``soft_reset``                        Soft reset from 3,000 cycles into frame 1, once
                                      reads and writes are both in flight, then an
                                      IDR from the next source frame
``soft_reset_stream``                 Soft reset from 30,000 cycles into frame 1 of a
                                      64×256 picture with 30% backpressure, once a
                                      NAL unit is on the stream, so it is cut
``hard_reset``                        Block reset with the memory model in frame 2,
                                      once writes and a NAL unit are in flight
                                      (30% backpressure), reset values,
                                      reprogramming and an IDR
``hard_reset_reads``                  The same in frame 1, once reads and writes
                                      are in flight
``soft_reset_doorbell_64x64``         Soft reset written right after the doorbell of
                                      frame 1, while the picture starts
``hard_reset_doorbell_64x64``         Block reset right after the first doorbell,
                                      before picture 0 has read anything back, Main 10
``soft_reset_rows_wait_64x160``       Soft reset 30,000 cycles into frame 1, while the
                                      picture waits for row credits between pulses
                                      20,000 cycles apart, then an IDR
``hard_reset_rows_wait_64x160``       The same with a block reset at 50,000 cycles
``soft_reset_writes_packet_64x128``   Soft reset once write bursts and a NAL unit are
                                      both in flight, with 50% backpressure and slow
                                      write responses
``soft_reset_slow_reads_p010_64x64``  Soft reset with read bursts open on a memory
                                      that gives one beat in four cycles, so many
                                      beats arrive after the reset, Main 10, failing
                                      ``max_slot`` today (Known issues)
``soft_reset_s1_done_p010_64x48``     Soft reset 6,795 cycles into frame 1, where the
                                      scheduler sees S1 report done just after the
                                      clear, Main 10, also run in the event simulator
``soft_reset_bin_cmd_p010_64x48``     The same at 9,826 cycles, while a slice segment
                                      is being coded
``soft_reset_sao_stat_p010_64x48``    The same at 4,961 cycles in CBR with SAO and
                                      ``FORCE_IDR``, for the latency check of the SAO
                                      statistics across the clear, failing ``rate``
                                      today (Known issues)
``read_error``                        ``SLVERR`` on luma source reads of frame 1, the
                                      stream stays decodable and frame 2 is IDR
``ring_wrap``                         Stream port and a 256-byte ring together, so the
                                      1,771 bytes of the stream wrap the ring and
                                      fill it between two polls, 20% backpressure
``ring_only_full_64x64``              A 32-byte ring as the only output, full after
                                      one line and read every 300 cycles, Main 10,
                                      failing ``max_slot`` today (Known issues)
``ring_full_backpressure_64x64``      Stream port at 60% backpressure beside a 48-byte
                                      ring read every 1,500 cycles, failing
                                      ``max_slot`` today (Known issues)
``latency_64x256``                    Row pacing, 150-cycle reads, 20% backpressure,
                                      latency bound
``latency_fast_rows_96x256``          Row pulses every 1,000 cycles, far faster than a
                                      row of three CTUs is coded, so the rows queue
                                      past the latency bound, failing ``latency``
                                      today (Known issues)
``latency_ring_only_32x64``           Row pacing with the ring as the only output, so
                                      no slice segment leaves on the stream port where
                                      row latency is measured, failing ``latency``
                                      today (Known issues)
``rows_late_p010_32x200``             One CTU column with row pulses 7,000 cycles
                                      apart, so bubbles fill the pipeline between
                                      rows, and a last CTU row of 8 lines, Main 10
``bottom_64x80``                      A last CTU row of 16 lines
``bottom_96x48``                      A last CTU row of 16 lines under flat bars, IDR
                                      every other picture (for mutant M18)
``sao_nv12_40x1080``                  SAO and deblocking, 1080 lines, a width that is
                                      not a multiple of 32, Main
``sao_p010_40x1080``                  The same in Main 10
``sao_no_dbk_64x64``                  SAO with deblocking disabled
``dbk_no_sao_64x64``                  Deblocking with SAO disabled, Main 10
``pan_whole_128x64``                  Whole-sample pan, 95% of inter PUs with the true
                                      vector
``pan_quarter_128x64``                Quarter-sample pan (5, −3), the same target
``pan_quarter_256x128``               The same pan over 256×128 and eight pictures,
                                      224 inter PUs
``pan_hevc_quarter_128x64``           The first picture of pan_quarter_128x64, then
                                      the same pan made with HEVC's filters, the
                                      same target, S2 cycles against the charge
``pan_hevc_quarter_256x128``          The same for pan_quarter_256x128
``pan_cells_whole_192x96``            ``pan_cells`` moved by (4, −8) over three pictures
                                      at QP 27, the same target
``pan_cells_quarter_192x96``          The same at (−19, −1)
``pan_cells_whole_qp22_192x96``       pan_cells_whole_192x96 at QP 22, where the S4
                                      slot cannot carry all the residual of the IDR picture
``pan_cells_whole_qp30_192x96``       The same at QP 30
``pan_cells_quarter_qp22_192x96``     pan_cells_quarter_192x96 at QP 22
``pan_cells_quarter_qp30_192x96``     The same at QP 30
``pan_edge_whole_qp22_192x96``        ``pan_cells`` cut from a texture 128 samples larger
                                      than the picture, so the pan brings new content in
                                      at the edges, moved by (4, −16) at QP 22, PUs
                                      beside the edges counted, the same target
``pan_edge_whole_qp26_192x96``        The same moved by (−16, −8) at QP 26
``pan_edge_whole_qp30_192x96``        The same moved by (12, −12) at QP 30
``pan_edge_quarter_qp22_192x96``      The same moved by the quarter-sample (15, 4) at
                                      QP 22
``pan_edge_quarter_qp26_192x96``      The same moved by (−19, −1) at QP 26
``pan_edge_quarter_qp30_192x96``      The same moved by (−9, 10) at QP 30
``param_change_tmvp_64x64``           ``TMVP_EN`` written from 0 to 1 while a P picture
                                      runs, without ``FORCE_IDR``, so the next picture
                                      is IDR with new parameter sets
``param_change_tools_64x64``          ``DBK_EN``, ``SAO_EN``, ``AMP_EN`` and
                                      ``QG_DEPTH`` written while P pictures run, each
                                      change followed by an IDR picture, and
                                      ``QG_DEPTH`` 3 while 2, which starts none
``ring_shrink_64x64``                 Both outputs into an 8,192-byte ring read empty
                                      after the IDR picture, then ``RING_SIZE`` 512
                                      for two pictures, which restart the ring at
                                      offset 0 and keep every ring line inside it
``s2_intra_nxn_64x64``                Two I pictures of noise at QP 12, where CUs are
                                      8×8 with N×N PUs, longest S2 reported
``s2_inter_8x8_64x64``                ``blocks`` source asking for 8×8 CUs with two
                                      inter PUs, longest S2 reported
``s2_amp_128x64``                     ``blocks`` source asking for 2N×nU, longest S2
                                      reported
``s2_intra_nxn_p010_qpmin_64x64``     Two I pictures of noise at QP −12 in Main 10,
                                      where the CU lists hold sixteen N×N CUs and the
                                      bin guard drops blocks (``bin_drops``,
                                      ``nxn_cus``), under a watchdog of 120,000
                                      cycles, four times the run
``s2_intra_nxn_ctu_32x32``            One I CTU of noise at QP 12 whose CU list holds
                                      sixteen 8×8 N×N CUs, in two pictures, with each
                                      CTU's S2 cycles against its cycle guard charge
                                      (``s2_charge``) and the guard levels in the
                                      result line
``tmvp_halves_96x64``                 ``blocks`` source whose 16-row halves of every
                                      32×32 block move apart, so the two motion-field
                                      rows of a CTU differ and the temporal
                                      candidates of the next picture read both, also
                                      run in the event simulator
``bins_noise_p010_64x64``             Noise at QP −12 in Main 10, the most bins per CTU
``rc_cbr_static_20m``                 CBR on a static picture at the per-CTU rate of
                                      20 Mbit/s at 1080p60 (163 bits a CTU)
``rc_cbr_pan_10m``                    CBR on a pan at the rate of 10 Mbit/s (82 bits)
``rc_cbr_noise_cut_4m``               CBR at the rate of 4 Mbit/s (33 bits), cut to
                                      noise at frame 3
``rc_cbr_mosaic_cut_4m``              CBR at 4 Mbit/s, cut to the 8×8 mosaic at frame 3
``rc_cbr_mosaic_cut_10m``             The same cut at 10 Mbit/s
``rc_cbr_error_idr_4m``               CBR at 4 Mbit/s with ``SLVERR`` on the luma
                                      source of frame 1, so frame 2 is an IDR
                                      picture that the frame-bit guard must hold to
                                      its cap
``rc_cbr_sao_p010_cut_256x72``        CBR at 4 Mbit/s in Main 10 with SAO on 72
                                      lines, so the last CTU row has 8, cut to the
                                      8×8 mosaic at frame 3, which drives the
                                      frame-bit guard onto its reserve
                                      (``guard_reserve``)
``rc_cbr_refresh_pan_4m``             Refresh band of two columns on a pan at CBR
                                      4 Mbit/s, with CUs forced in band CTUs and in
                                      the refreshed column next to the band
                                      (``forced_refresh``) and the recovery check
``rc_vbr_mosaic_cut_4m``              The cut of ``rc_cbr_mosaic_cut_4m`` in capped
                                      VBR with a peak of 1.5 pictures (792 bits)
``rc_cbr_reset_idr_64x32``            CBR with a soft reset in frame 1, so the picture
                                      coded again is the first after a reset, which
                                      the frame-bit guard leaves alone, failing
                                      ``rate`` today (Known issues)
``rc_cbr_forced_idr_32x16``           CBR at 149 bits a picture with ``FORCE_IDR`` on
                                      frame 1, whose parameter sets and slice segment
                                      header alone pass the cap of 186 bits, failing
                                      ``rate`` today (Known issues)
``guard_whole_edge_88x32``            CBR where picture 1 forces the partial CTU at
                                      the right edge as a whole, so its inferred split
                                      takes the cycle guard levels of the forced list,
                                      with ROI, also run in the event simulator
``guard_whole_edge_p010_24x32``       The same in a picture of one partial CTU, which
                                      splits into two 16×16 and four 8×8 CUs, Main 10
``aq_nv12_64x64``                     Adaptive quantization with 8×8 quantization
                                      groups at QP 50 (offsets clamped at 51), Main
``aq_p010_64x64``                     Adaptive quantization with 16×16 groups at
                                      QP −10 (offsets clamped at −12), Main 10
``roi_nv12_96x64``                    ROI offsets of −128 to 127 (clamped to ±51) with
                                      AQ, Main
``roi_p010_96x64``                    ROI offsets of −20 to 20 at QP 0 with AQ on 8×8
                                      groups, Main 10
``roi_read_error``                    ``DECERR`` on the ROI read of frame 1, frame 2
                                      IDR
``read_slverr_clients``               ``SLVERR`` on the reference luma and chroma, the
                                      co-located motion and the ROI reads of frame 1
                                      (both buffers of each, whichever is read)
``read_decerr_clients``               ``DECERR`` on the same reads and on the source
                                      luma and chroma of frame 1, Main 10
``read_slverr_src_c_64x64``           ``SLVERR`` on the chroma source reads of frame 1
                                      alone, which must set ``AXI_READ`` and make
                                      frame 2 IDR
``read_decerr_src_c_64x64``           The same with ``DECERR``
``read_decerr_src_y_p010_64x64``      ``DECERR`` on the luma source reads of frame 1
                                      alone, Main 10
``read_slverr_ref_y_64x64``           ``SLVERR`` on the reference luma reads of frame
                                      1 alone, under a pan
``read_decerr_ref_y_64x64``           The same with ``DECERR``, so the search rings
                                      fill with random data
``read_slverr_ref_c_p010_64x64``      ``SLVERR`` on the reference chroma reads of
                                      frame 1 alone, Main 10
``read_decerr_ref_c_64x64``           The same with ``DECERR`` in Main
``read_slverr_mv_64x64``              ``SLVERR`` on the co-located motion reads of
                                      frame 2 alone, whose reference picture is P, so
                                      the temporal candidates come from the returned
                                      data
``read_decerr_mv_64x64``              The same with ``DECERR``
``read_slverr_roi_64x64``             ``SLVERR`` on the ROI read of frame 1 alone,
                                      whose offsets are used as returned and clamped
``write_error_clients``               ``SLVERR`` on the reconstruction luma and the
                                      motion-field writes of frame 0, ``DECERR``
                                      on the reconstruction luma and chroma writes
                                      of frame 2 and ``SLVERR`` on the ring lines
                                      of frame 4, the first two followed by an IDR
                                      picture
``unaligned_64x64``                   Every base and stride register written with bits
                                      3:0 set, P010, ring and ROI read on
``rows_down_nv12_256x96``             Columns moving two rows more than the column to
                                      their left, so search windows step down from
                                      CTU to CTU and reuse rows, 150-cycle reads, S0
                                      within 2,400 cycles
``rows_up_p010_192x96``               The same one row up with a horizontal pan, Main
                                      10
``reload_jump_p010_192x96``           Columns 28 rows apart, so windows are fetched
                                      whole, with the read channel at 3 beats in 5
                                      cycles (the limit of the Search window page)
``slot_read_gaps_p010_152x96``        Noise at QP −4 in Main 10, where half of the
                                      CTUs load their whole search window, with gaps
                                      of up to 8 cycles after a quarter of the read
                                      beats (about 0.5 beats a cycle), failing
                                      ``max_slot`` today (Known issues)
``intra_angles_192x96``               Two I pictures of ``angular`` CTUs predicted by the
                                      20 modes that no other test codes in a 32×32 PU,
                                      and a CTU of 16×16 PUs of modes 17, 20, 8 and 17
``sao_bands_top_nv12_128x64``         ``bilevel`` blobs at levels 244 and 10 at QP 32,
                                      an I and two P pictures, where SAO chooses the
                                      band positions 29 to 31 in luma and chroma, Main
``sao_bands_top_p010_128x64``         The same at QP 26 in Main 10, band positions 29
                                      and 31 in luma, 29 and 30 in chroma
``sao_band29_nv12_128x64``            Three I pictures of blobs at levels 244 and 0,
                                      where SAO takes band position 29 in luma and
                                      chroma with every CU at cycle guard level 0, Main
``sao_band29_p010_128x64``            The same with levels 240 and 0 in Main 10
``intra_mode24_128x64``               Two I pictures of ``angular`` CTUs of mode 24 in
                                      32×32 PUs under a coarse texture, every CU at
                                      cycle guard level 0
``intra_mode5_64x64``                 An I picture whose bottom-right CTU is an
                                      ``angular`` CTU of mode 5 in one 32×32 PU
``soft_reset_held_vps_64x32``         The first beat of the first access unit held on
                                      ``tready`` through a soft reset, then two pictures
``soft_reset_held_forced_idr_64x32``  The same with the held access unit that of an IDR
                                      picture forced by ``FORCE_IDR`` after a complete
                                      picture
``soft_reset_wready_rec_64x64``       24 soft resets with a reconstruction burst open,
                                      on a memory with ``WREADY`` high on 40% of cycles
``soft_reset_wready_rec_30_64x64``    The same at 30%, another seed
``write_stalls_64x64``                An IDR and a P picture with four write-side stalls
                                      of 1,500 to 4,000 cycles
``soft_reset_packet_64x256``          The soft reset of ``soft_reset_stream`` under 90%
                                      backpressure, so the cut NAL unit is still open
                                      when the reset takes effect
``camera_lead_64x64``                 ``camera_lead = 1``: the start of source frame 1
                                      comes in the cycle of frame 0's last row pulse,
                                      while picture 0 runs
``camera_again_64x64``                ``camera_lead = 2``: source frame 0 twice before
                                      the first doorbell, the second copy opening in the
                                      cycle of the first copy's last row pulse, so
                                      picture 0 binds the newer frame and drops the older
``random_*``                          The nine drawn configurations of Random tests,
                                      also run in the event simulator, ``random_348``
                                      failing ``rate`` today (Known issues)
``long_latency_1080p``                Full-size latency run at camera pacing (outside
                                      CI)
``long_throughput_1080p``             Full-size run of two pictures of noise at QP 4
                                      with every row ready, for the longest slot
                                      (outside CI)
``long_pan_p010_256x128``             Eight Main 10 pictures of a pan (outside CI)
====================================  ================================================

The rate tests whose names end in a bit rate (``_4m``, for example) code
256×64 pictures (16 CTUs), six of them, and give each CTU the bits that a
1920×1080 picture gets per CTU at the named rate and 60 frames/s. The slice
segment header of each row therefore weighs more than at full size.
``rc_cbr_refresh_pan_4m`` codes nine such pictures, and
``rc_cbr_sao_p010_cut_256x72`` five pictures of 256×72 with the targets of the
Register settings for CBR (Rate control document), ``F`` = 833 and ``C`` = 34.
Under the frame-bit guard as first specified, the cut picture gave 8 of its 24
CTUs no more than their reserve and took 1,040 bits against a cap of 1,041, in
the model and the RTL alike (``make test-top-rc_cbr_sao_p010_cut_256x72``).
With the guard as a bound, the forced forms of a 4 Mbit/s picture add up to
more than its cap, and the model forces all 24 CTUs of every P picture as a
whole (Known issues). The RTL of the bound gives the model's stream and trace
in every CBR and capped VBR test, and all but ``rc_cbr_error_idr_4m`` meet the
rate target (``make test-rate``). ``rc_cbr_reset_idr_64x32`` and
``rc_cbr_forced_idr_32x16`` came later and miss it too (Known issues, Failing
tests).

Every test whose name starts with ``rc_`` is run by ``make test-rate``, which
prints, per test, the largest picture after the first against 1.25 times
``rc_frame_bits`` and the fullest virtual buffer against ``rc_frame_bits``.
``make test-motion`` runs the five pans and prints the share of inter PUs that
carry the true vector, in the RTL and in the model. Both fail when a figure
misses its target.

The SAO tests require SAO to be on in some CTU, and the CBR tests check the
rate target, so each fails if its feature stops working. ``rc_cbr_static_20m``
is the exception, because its P pictures stay far inside the budget at the
fixed QP of 32 as well (208 bits against a cap of 3,260 in the model's
stream). The model's own decisions cap the residual of noise at low QP
through the S4 bin guard, so no test reaches a residual in every CU. In the
model's trace of ``bins_noise_p010_64x64`` 8 of its 128 CUs carry a residual.

The two directed I-picture tests of N×N CUs passed every check
(``make test-top-NAME``). With the raised cycle guard charges,
``s2_intra_nxn_ctu_32x32`` measured up to 2,437 S2 cycles in its two CTUs
against a final charge of 2,836. Each CTU codes its first nine CUs at cycle
guard level 0 and the last seven at levels 1 and 2, so N×N is still dropped
from them (Design review, RR-3). ``s2_intra_nxn_p010_qpmin_64x64`` ended in
30,551 cycles, with 520 blocks dropped by the bin guard in the model's
stream, CU lists of up to sixteen N×N CUs and a longest slot of 2,438
cycles.

These tests are still to be written, each when its feature exists:

* A dropped frame with ``SRC_OVERRUN``, a third frame start while two are
  open. ``camera_lead`` runs the camera at most one frame ahead.
* A reset while a register access is in flight, and a soft reset with the
  ring enabled.
* A stream-ring write error with the ring as the only output.

Array indexes
-------------

Verilator does not check the index of a write into a packed array. A write
whose index lies past the array lands on the variable that follows it in the
model, as a write past alr_mrg's merge list once did to the testbench.
Synthesis is no safer, because a read past the end of an array gives any
value in the netlist. We therefore searched ``rtl/`` for every assignment
whose left side selects with an index that is not a constant, in
``always_ff``, ``always_comb`` and generate code, and gave each such index a
range.

A script listed the statements that start a line with a name followed by
selects, one of which holds an identifier (595 lines outside the simulation
models of the RAM macros). A second pattern looked for such writes after a
case label and found only loop variables. An index that is a loop variable or
genvar with constant bounds becomes a constant when the loop is unrolled, and
Verilator's lint (``make lint``) checks those against the array, so the 117
lines with any other index were read one by one with the declarations of
the array and the index. In most of them the range holds by construction:

* The index has exactly the width of an array of 2^n entries, as in the fme
  reorder buffer by ``seq``, the SAO and reconstruction banks, the 16 flags
  of the CABAC residual coder and the PU lists of the rough search.
* The write enable keeps the index in range. alr_fetch_pmv writes its
  neighbour flags only while ``nb_index_q`` is not 3, alr_mrg writes its
  merge list only below five entries, the pointers of alr_fifo wrap at the
  depth, and the SAO bit string of alr_cabac_bin takes at most four bits.
* The index is a loop variable plus a constant, unrolled as above.

Where the range rests on a value from elsewhere, an assertion now states it
next to the write:

==========================  ==================================================
Assertion                   Write it covers
==========================  ==================================================
``info_bank_range``         alr_fetch_seq, ``info_q`` by ``sres_bank``
                            (three banks, two-bit index)
``above_group_range``       alr_fetch_src, the line above by group (nine
                            groups, four-bit index)
``out_point_range``         alr_fme_out, the nine refinement points by
                            ``point`` (four-bit index)
``arith_init_index``        alr_cabac_arith, the 139 contexts during
                            initialization (``arith_ctx_index`` already
                            covered the coder's writes)
``decide_comp_range``       alr_lf_sao_decide, the three components
==========================  ==================================================

The RAM wrappers and the coder's writes in alr_cabac_arith already had
assertions on their indexes.

The design read of the synthesis tool (``make elab``) warns on reads that
can pass the end of their array. In alr_md those were changed as follows.
alr_md_refine reads the nine points by a rank that is now a constant
function, and alr_md_cguard maps the CU size to its charge row with a
compare, so neither read can pass its array. alr_md_cmd and alr_md_record
read the merge list through ``merge_entry``, which gives entry 0 for an index
past the five entries, and alr_md_seq asserts the index where it is used
(``seq_skip_index``, ``seq_merge_index``). The level of alr_md_cguard
(``cguard_level_range``), the CU node of alr_md_pu (``pu_node_range``) and the
bank of alr_md_sres (``sres_rd_bank_range``) are covered by assertions. The
read of the line above in alr_md_store stays as it is, because the sample is
used only where ``nb_x_i + i`` is below 64, so the index is at most 64. The
same warning remains on reads in alr_intra, alr_mrg, alr_lf and the flop
RAM, outside this search. alr_fme reads its point tables through a compare
per entry, and its synthesis gives no such warning.

Coverage
--------

Every Verilator testbench, unit and top-level, is built with line coverage
(``--coverage-line``, whose points include both arms of every ``if`` and
every ``case`` item) and with the cover properties (``--coverage-user``). Each
run writes its ``coverage.dat`` beside its log, so the runs of ``make test``
and ``make ci`` are the coverage runs and no testbench is built twice.
Instrumentation made alr_ctl's unit build take 227 s of CPU time against 190 s
without it (19% more), built without the compiler cache, and the top-level
build with it took 944 s of CPU time from an empty cache. What it costs the
run time of the top-level tests was not measured against an uninstrumented
build. The event simulator writes no coverage.

``make coverage`` runs the Verilator tests of every unit and every top-level
test of the suite and then ``dv/coverage.py``, which ``make ci`` also runs
after its tests. The script merges the runs with ``verilator_coverage`` and
reads the figures per file from the tool's own report (its lcov output). A
line counts once it ran in any test, and a branch once it was taken. The
figures cover every file of ``rtl/`` except the exclusions of
``dv/coverage_exclusions.txt``, and the same file reached through the unit
and the top-level file lists counts once. The target is 90% of lines and 90% of branches of the design, and
a figure under it is a failed result (``coverage-line``,
``coverage-branch``). The unreached lines and branches are listed in
``build/coverage/missed.txt``, and the annotated sources are written to
``build/coverage/annotated``.

=================================  ==========================================
Exclusion                          Reason
=================================  ==========================================
``rtl/macros``                     Simulation models of the ASAP7 RAM
                                   macros, which layout replaces with the
                                   macros
``rtl/common/alr_ram_tiling.svh``  Constant functions that choose the RAM
                                   macro tiling, which run at elaboration
                                   only, so no simulation reaches their lines
``alr_ram_sp.sv`` lines 29 to 78,  The macro shape tables of the RAM
``alr_ram_1r1w.sv`` lines 27 to    wrappers, constant functions as above
48 (``rtl/common``)
``bin_amp`` of                     Cover point that cannot be hit (see Cover
``alr_cabac_bin.sv``               points below)
=================================  ==========================================

An entry ``FILE:POINT`` of the exclusion list leaves a cover point out of
the cover point figure instead of lines. It must carry a reason, the report
lists it as ``EXCL`` with that reason and its hits, and an entry that names
no point of the runs fails ``coverage-cover-points``, so a renamed point
cannot drop out unnoticed.

Files that hold no line point at all are listed by the report
(``build/coverage/no_points.txt``) and not counted: the packages, and the
modules made only of instances and continuous assignments (``alr_venc``,
``alr_intra``, ``alr_intra_pred`` and the RAM macro wrappers), which
Verilator does not instrument.

Results
~~~~~~~

The figures below come from ``dv/coverage.py`` over the Verilator runs of 18
of the 51 top-level tests and of the unit tests of alr_ime, alr_ctl, alr_md
and alr_rc, run with ``make test-top-NAME`` and
``make test-unit-NAME-verilator`` on a shared,
heavily loaded machine. The whole suite did not finish in the time
available, so these are not the figures of ``make coverage``, and the other
unit tests, which reach their units' corner cases, are not in them. All 22
runs passed. The
top-level tests were ``main_nv12_64x64``, ``main10_p010_64x64``,
``edge_72x40``, ``bottom_64x80``, ``s2_intra_nxn_64x64``,
``tmvp_halves_96x64``, ``dbk_no_sao_64x64``, ``roi_p010_96x64``,
``unaligned_64x64``, ``refresh_clip_nv12_200x64``, ``read_error``,
``roi_read_error``, ``read_slverr_clients``, ``read_decerr_clients``,
``random_14``, ``random_38``, ``random_69`` and ``random_153``.

===========  ======================  ======================
Unit         Lines                   Branches
===========  ======================  ======================
alr_cabac    1,841 of 1,905 (96.6%)  682 of 724 (94.2%)
common       40 of 40 (100%)         43 of 43 (100%)
alr_ctl      515 of 520 (99.0%)      149 of 153 (97.4%)
alr_fetch    973 of 1,006 (96.7%)    421 of 432 (97.5%)
alr_fme      547 of 547 (100%)       306 of 307 (99.7%)
alr_ime      424 of 441 (96.1%)      177 of 178 (99.4%)
alr_intra    861 of 876 (98.3%)      493 of 497 (99.2%)
alr_lf       1,201 of 1,247 (96.3%)  528 of 544 (97.1%)
alr_md       2,213 of 2,273 (97.4%)  1,001 of 1,034 (96.8%)
alr_mrg      126 of 126 (100%)       55 of 55 (100%)
alr_rc       371 of 371 (100%)       191 of 197 (97.0%)
alr_tq       516 of 517 (99.8%)      334 of 339 (98.5%)
Design       9,628 of 9,869 (97.6%)  4,380 of 4,503 (97.3%)
===========  ======================  ======================

Every unit is above the 90% targets in these runs. The 241 unreached lines
are listed by the report and were not analysed one by one, and no test was
written for them.

Cover points
~~~~~~~~~~~~

The cover points of the test plan that concern coded decisions are counted
from the decision traces of the top-level runs, one bin each, by
``dv/coverage.py``. The others are cover properties, which Verilator counts
like the lines: ``dv/tb/alr_tb_cover.sv`` binds them into ``alr_venc``
(memory and stream ports), ``alr_md_guard`` (bin guard) and
``alr_cabac_ring`` (ring pointer), and the design's own ``ALR_COVER`` points
count in every testbench that holds their module. Verilator merges the
points of a generate loop into one, so every bound point is written out
once. ``build/coverage/cover_points.txt`` lists every point with its hits
over all runs, and a point that no run hit fails the result
``coverage-cover-points``.

==============================  ===============================================
Points                          Hit when
==============================  ===============================================
PartMode per CU size (trace)    a coded CU is skipped, intra 2N×2N, intra N×N
                                (8×8), or inter with each PartMode that HEVC
                                allows at its size (no N×N, AMP only above 8×8)
Luma intra mode per PU size     each of the 35 modes is coded in a PU of 4×4,
(trace)                         8×8, 16×16 and 32×32
Chroma (trace)                  ``intra_chroma_pred_mode`` 4, the only value
                                that the Mode decision document lets alr_md
                                choose
Merge index (trace)             merge index 0 to 4 is coded, in a skipped CU or
                                an inter PU
Cycle guard level (trace)       a CU is coded at each level 0 to 6
Frame-bit guard (trace)         a CU is forced to skip, or to intra without
                                residual
SAO (trace)                     for luma and for chroma each type, each edge
                                class and the band positions 0 and 28 to 31,
                                where the four bands reach or wrap past band
                                31, and both SAO merges
``read_slverr_*``,              an ``SLVERR`` or ``DECERR`` response on a read
``read_decerr_*``               of each client (source luma and chroma,
                                reference luma and chroma, co-located motion,
                                ROI)
``write_slverr_*``,             the same on the writes of the reconstruction
``write_decerr_*``              luma and chroma, the motion field and the ring
``hard_reset_*``,               ``rst_ni`` or a soft reset arriving with reads
``soft_reset_*``                or writes outstanding, or inside a stream
                                packet
``keep_i``, ``keep_p``,         a block that the bin guard keeps or drops, in I
``drop_i``, ``drop_p``,         and P pictures, and one that the frame-bit
``frame_bits_drop``             guard drops
``ring_wrap``,                  the ring write pointer wrapping to 0, and a
``ring_full_stall``             full ring (the design's own point in
                                alr_cabac_ring)
==============================  ===============================================

The latest ``make ci`` run of the whole suite in a fresh clone hit 312 of
the 315 points, with 97.9% of lines (10,554 of 10,777) and 97.8% of
branches (4,877 of 4,985), every unit at 96.1% of lines and 96.0% of
branches or more. Not hit in it:

* Luma mode 24 in 32×32 PUs. ``intra_angles_192x96`` aims at the 32×32
  modes that the model's traces of the suite did not code when it was
  written, and mode 24 was coded then. With the raised cycle guard charges
  no test codes it, and ``intra_mode24_128x64`` was added for it (below).
* ``soft_reset_packet``. The point needs the NAL unit still open in a cycle
  in which ``clear`` is high. ``reset_when = packet`` finds the unit open at
  the falling edge where the testbench starts the ``CMD`` write, but the
  reset takes effect only when that write completes, a few cycles later.
  In ``soft_reset_stream`` as it codes today, the one-byte final beat of the
  unit is taken before the point sees ``clear``, so ``make
  test-top-soft_reset_stream`` misses the point when run alone as well, and
  the same test without backpressure misses it too. The single run that hit
  it was made before the cycle guard charges were raised, which changed the
  test's stream (picture 0 took 1,118 bytes in the model before and takes
  1,103 now), and the whole-suite run came after. ``soft_reset_packet_64x256``
  was added for it (below).
* ``bin_amp`` of alr_cabac, which cannot be hit and is now an exclusion
  (below).

With the four tests added for these points (below), ``make coverage`` on the
design as it stands hit all 314 points that count, with ``bin_amp``
excluded, and gave 97.9% of lines (10,554 of 10,777) and 97.9% of branches
(4,878 of 4,985). The run took two jobs on a shared machine, and all its
tests passed but the seven listed in ``dv/known_failures.txt``. Luma mode 24
in 32×32 PUs (7 PUs) and ``soft_reset_packet`` (once) were hit only by the
new tests, band position 29 in 14 CTUs in luma and 8 in chroma, 13 and 7 of
them in the new tests.

The run before hit 274 of the 314 points, with 97.9% of lines (9,910 of
10,119) and 97.8% of branches (4,561 of 4,662). Not hit in that run:

* Luma modes 8, 17 and 20 in 16×16 PUs and 18 modes in 32×32 PUs, and the
  SAO band positions 29 to 31 (luma 30 was hit). No test aimed at them, and
  the rough intra search rarely keeps a large PU on the test sources.
  ``intra_angles_192x96`` and the ``sao_bands_top`` tests now do (below).
* The write error responses on the reconstruction, motion field and ring
  writes. Of the eight, the random seeds give three (``DECERR`` on the
  motion field in ``random_14``, ``SLVERR`` on chroma reconstruction in
  ``random_153`` and ``DECERR`` on the ring in ``random_69``), and no test
  gave the other five, which ``write_error_clients`` now gives.
* The port points for a packet, reads and writes in flight at a hard or
  soft reset, and ``ring_wrap`` and ``ring_full_stall``, although
  ``hard_reset``, ``soft_reset``, ``soft_reset_stream`` and ``ring_wrap``
  are meant to reach them. There were three causes. The ``hard_reset_*``
  properties read counters that ``rst_ni`` clears asynchronously, so at the
  first clock edge of the reset nothing was ever in flight. They now read
  what was in flight after the last edge before it, kept in flops without
  reset. The reset tests reset at a fixed cycle, so what was in flight was
  chance, and in ``hard_reset`` the reset fell between two pictures' NAL
  units (0 bytes of the cut frame dropped). The resets now wait for their
  traffic (``reset_when``). ``ring_wrap`` made 1,771 bytes in three
  pictures, which never filled or wrapped its 2 KB ring, and now uses 256
  bytes.

After these changes, single runs (``make test-top-NAME``) hit every one of
these points, each test passing all its checks: ``ring_wrap`` (``ring_wrap``
6 times, ``ring_full_stall`` in 1,308 cycles), ``write_error_clients`` (the
five write points it aims at), ``hard_reset`` (``hard_reset_writes`` and
``hard_reset_packet``), ``hard_reset_reads`` (``hard_reset_reads`` and
``hard_reset_writes``), ``soft_reset`` (``soft_reset_reads`` and
``soft_reset_writes``) and ``soft_reset_stream`` (``soft_reset_reads`` and
``soft_reset_packet``). The random seeds' three write points and the rest of
the suite were not run again.

* ``bin_amp`` of alr_cabac and ``credit_row_and_start`` of alr_ctl (for the
  tests aimed at them since, see below).

The latest whole-suite run hit all of these but ``soft_reset_packet`` and
``bin_amp``.

The tests below aim at the remaining points. Each new one was run alone
with ``make test-top-NAME`` under both simulators, which took 34 to 107
seconds of wall clock per test on the shared machine, depending on its load,
and ``s2_amp_128x64`` under Verilator, its only simulator. ``dv/coverage.py``
was run on the coverage data of each run alone. The list of the 18 modes from the
``make ci`` run was not kept, so ``intra_angles_192x96`` aims at the 20 modes
that no 32×32 PU codes in the model's own traces of the suite's test files.

=============================  ===============================  ==============================
Test                           Points it aims at                Hit in its own run
=============================  ===============================  ==============================
``intra_angles_192x96``        32×32 modes 3, 4, 6 to 9, 12 to  all 23
                               18, 21, 23, 27, 29 to 31 and
                               33, 16×16 modes 8, 17 and 20
``sao_bands_top_nv12_128x64``  band positions 29 to 31, luma    all six, luma 30 as well
                               and chroma
``sao_bands_top_p010_128x64``  the same in Main 10              luma 29 and 31, chroma 29
                                                                and 30
``camera_lead_64x64``          ``credit_row_and_start``         not hit (the open frame is
                                                                bound there)
``camera_again_64x64``         ``credit_row_and_start``,        both
                               ``credit_bind_drops_older``
``s2_amp_128x64`` (existing)   ``bin_amp``                      not hit, with 14 AMP CUs
                                                                coded
=============================  ===============================  ==============================

After the charges were raised, four more tests were added for the points
that the whole-suite run missed. Each was run alone with ``make
test-top-NAME`` and ``TOP_SIM=both`` and passed every check, with the event
simulator's stream, trace and reconstruction equal to Verilator's.

==============================  ============================  ====================================
Test                            Points it aims at             Hit in its own run
==============================  ============================  ====================================
``intra_mode24_128x64``         32×32 mode 24                 7 PUs in 8 CTUs of mode 24
``sao_band29_nv12_128x64``      band position 29, luma and    luma in 9 CTUs, chroma in 2
                                chroma
``sao_band29_p010_128x64``      the same in Main 10           luma in 4 CTUs, chroma in 5
``soft_reset_packet_64x256``    ``soft_reset_packet``         hit
==============================  ============================  ====================================

Once the bin guard counted each block's charge from its levels, no test of
the suite coded luma mode 5 in a 32×32 PU, and ``intra_mode5_64x64`` was
added for it. Run alone with ``dv/run_top.sh`` under Verilator it passed
every check and hit the point.

The three trace tests code I pictures only and keep every CU at cycle guard
level 0 (their result lines read ``guard 130 0 0 0 0 0 0``, ``guard 225 0 0
0 0 0 0`` and ``guard 153 0 0 0 0 0 0``). Lower charges can only keep a CU at
level 0, so the decisions before the intra mode and SAO do not depend on
the charges. A copy of the model with every charge but the refinement's cut
by 30% gave the same traces for all three, while the traces of both
``sao_bands_top`` tests changed. In an I picture the guard can only drop
N×N (level 1) and intra candidates 2 and 3 (level 2), and a CTU stays at
level 0 while its whole charge fits. The three tests hold at most 4, 6 and 7
N×N CUs in a CTU, and their largest final charges are 2,360, 2,608 and
2,732 of the 2,850 cycles (model log). The texture of
``intra_mode24_128x64`` has no detail below 16 samples for this reason,
because the default texture gave its texture CTUs levels 1 and 2.

In the SAO tests the brightness decides the band. One level lies in band
30 (240 to 247 in Main, 960 to 991 in Main 10) and the other in band 0, so a band offset that corrects
both needs the four bands from 29, which wrap past band 31 to band 0, or
the four from 30. Both cover the two levels, and on equal cost the Loop
filter document takes the smaller position. Ringing into band 29 favours
29 further, and only ringing into band 1 favours 30. The settings were
found with the model alone over levels, scales, QPs and seeds, and they hit
the points in several CTUs each, so one changed CTU does not lose them.

``soft_reset_packet_64x256`` is ``soft_reset_stream`` with 90% output
backpressure. The final beat of the cut unit then waits for ``tready``
after the reset has taken effect. Run under Verilator alone with the reset
delay at 10,000, 20,000, 30,000 and 35,000 cycles, it hit the point every
time. Without backpressure it missed at 30,000 cycles. The test names the
point in ``cover_properties``, so it fails when a later change lets the
unit close first.

The content decides whether these points occur, so the intra and SAO tests
name their points in ``trace_points`` and fail when a change of the mode
decision or of SAO makes them miss. The points were found by running the
model alone on candidate sources and seeds, and the tests' seeds and QPs
were chosen for them. Chroma band position 31 occurs in the Main test only.

In both camera tests the port pulses meet in one cycle, and the testbench
checks after each picture that ``STATUS.BOUND_SEQ`` names the source frame
that the picture should have bound (the second copy for picture 0 of
``camera_again_64x64``). ``credit_row_and_start`` is hit in
``camera_again_64x64``, where the frame that the pulse credits is still
unbound, and not in ``camera_lead_64x64``, where picture 0 has bound frame 0
by then. That run still checks the same ordering rule, because picture 0
would wait for its last row without the credit.

``bin_amp`` waits for the fourth ``part_mode`` bin in a command of its own.
That bin exists only for the four AMP PartModes, where it is the bypass bin
that gives the position (2N×nU against 2N×nD, nL×2N against nR×2N) and
follows the regular third bin. The Entropy coding document (Binarization)
makes the third bin carry it in the same command, as it does for every
bypass string that follows a regular bin, so no CU sends the fourth bin
alone and the point cannot be hit while the design follows the document.
``s2_amp_128x64`` codes 14 AMP CUs of three of the four kinds and misses
it. The point is therefore excluded with this reason. The reason rests on
the document and on that test, not on reading the RTL.

Mutants
-------

``dv/mutants/mutants.tsv`` lists one-line RTL mutants, which are deliberate
test bugs drawn by ``dv/mutants/draw.py``. The table is never redrawn. Each
row keeps the test it was drawn against and gains a catching test after a
comma once one is found. ``dv/mutants/run.py`` copies the tree, applies one
mutant to the copy and runs the last test of the row under Verilator alone,
either a unit test (``unit-NAME``) or a top-level test (``top-NAME``).

The runner finds a row's line by its old text, because other changes move the
lines, and the line number of the row is only a hint. The text must occur
exactly once in its file. Where it occurs more than once, the row gives the
nearest unique line above it as an anchor (``ANCHOR @@ OLD``), and the line
is the first one after the anchor with that text. A row whose text is gone,
or not unique, fails, and a row leaves the table only when its line is gone
from the design. Such a row is replaced by a new draw, which continues the
ids after the highest one used and draws as many control rows as keep the
table half control. M17 and M34 left it when alr_md's working store was
rebuilt, and M35 and M36 were drawn in their place, each a datapath row as
they were. M35 stops alr_fme's answers, and alr_fme's unit test, which had no
watchdog and ran on until the wall-clock limit, now fails a run after ten
times the cycles of a whole run, so the mutant is killed.
``make mutants MUTANT_IDS="M24 M10 M23"`` checked the runner after this
change: M24 was killed by alr_ime's unit test in 41 s (19 s of CPU time,
against 9 minutes 38 seconds before alr_ime's stimulus went into tables),
M10, found through its anchor, was killed by alr_md's unit test in 60 s,
and M23 was reported as equivalent without a run.

A unit mutant is killed when its test fails, and the test must pass on the
unchanged tree in the same run. A top-level mutant is killed when a check of
the runner that passed on the unchanged tree fails on the mutant. A
top-level test that misses a target (``max_slot``, for example) can therefore
still catch a fault in the checks it passes, and the runner names the checks
that the mutant broke. The unchanged run must at least pass ``tb``, or the
mutant has no verdict and fails. A build error or the wall-clock limit (30
minutes, ``MUTANT_WALL_LIMIT`` in seconds) is no kill, while the testbench's
own cycle watchdog is one.

Only rows whose test is listed in ``dv/mutants/enabled.txt`` run, and rows
shown equivalent (their verdict line at the end of the table starts with
``equivalent``) are not run at all, because no test can kill them. Their
verdict step still checks that the line is in the design. ``make
mutants`` runs them with the clean builds and runs they need, and ``make ci``
runs them beside the tests. ``MUTANT_IDS="M13 M16"`` limits a run to those
rows. Each mutant is two make jobs. ``mutant-run-ID`` copies the tree,
applies the line and runs the test once the clean build of that testbench is
done, and ``mutant-ID`` writes the verdict once the clean run of the test is
done too.

The catching tests of the mutants that their unit tests miss were chosen from
what the changed line does at the ports:

=======  ===========================  =========================================
Mutant   Test                         What shows it
=======  ===========================  =========================================
M10      ``main_nv12_64x64``          The intra final pass can leave its
                                      transform state at the wrong time, and
                                      a CU of a P picture is then coded intra
                                      where the model codes merge (stream,
                                      trace). ``tb_md`` missed it once its
                                      transform model took the latencies of
                                      the Transform document
M13      ``aq_nv12_64x64``            The QP predictor is reset at the wrong
                                      time, so with AQ the coded QP deltas and
                                      the decoded picture change (stream and
                                      ``rtl_decode``)
M31      ``main_nv12_64x64``          ``skip_last_q`` set where it is cleared
                                      turns a skipped CU of a P picture into
                                      an intra CU (stream, trace)
=======  ===========================  =========================================

The rows that no test catches yet are listed in the Known issues document
with what was run against them, and the comment lines at the end of the
table give each its verdict. A row is taken as equivalent when the
equivalence checker proves the mutated module equal to the unchanged RTL
from reset, or, where that proof does not finish, when the mutated and the
unchanged module synthesize to byte-identical netlists and no bit that the
mutant reads past the end of a vector or array reaches a register (M06 and
M20 read such bits and cut them off on assignment, M30 reads none). Both are
run by the equivalence
script of the tool include (its README), once for every parameter set that
the design uses:

=======  ====================  ==============================================
Mutant   Module                Result
=======  ====================  ==============================================
M06      alr_fme_filter        identical netlists (the widened select is cut
                               back on assignment)
M20      alr_tq_stage          identical netlists for each of its four
                               parameter sets
M30      alr_fme_satd          identical netlists for ``TagW`` 2 and 10, no
                               read past an array end; the proof ran out of
                               its hour with 208 points undecided
M33      alr_rc_activity       proved equal from reset
M16      alr_md_mvw            different at the ports with free inputs,
                               also through the harness
                               ``formal/equiv/alr_md_mvw_seen.sv``;
                               through ``alr_md_mvw_placed.sv`` (starts
                               only for a CTU inside the picture, payloads
                               only while valid) undecided after its hour;
                               shown unreachable by formal-mvw-skip (below)
M23      alr_md_decide         proved equal from reset inside the harness
                               ``formal/equiv/alr_md_decide_started.sv``
                               (below); earlier, with free inputs at
                               alr_md_seq, different netlists and no verdict
                               in an hour
=======  ====================  ==============================================

``tmvp_halves_96x64`` was written for M16: every CTU has two motion-field
rows that differ, so a row written to the wrong place changes the temporal
candidates of the next picture, and a picture may write only the buffers it
selects. M16 survives it (run under the event simulator), as it survives
``main_nv12_64x64``.

M16 steps the address back instead of forward when the writer skips a row
that lies wholly outside the picture. The difference that the equivalence
checker found with free inputs needs a start for a CTU whose first row is
outside the picture, which alr_md never gives (the 11-bit position plus 16
wraps, so the second row looks inside). The proof ``formal-mvw-skip``
(Formal proofs document) shows that under alr_md's start rule the writer
never skips its first row. The mutated line therefore runs only when the
second row is skipped, the writer then goes idle, and the next start loads
the address again, so the stepped address is seen only on ``req_o`` while
``req_valid_o`` is low. That last step is by reading the module, because
the equivalence checker did not decide the whole claim within its hour (no
relation between the two address registers found). The start rule and the
proved property are assertions in alr_md's unit testbench
(``dv/tb/alr_tb_md_rules.sv``). Because the last step is not proved, M16 is
waived rather than counted as equivalent, and with M27 it is one of the two
waivers the requirements allow.

M23 sets the reset value of ``merge_zero_q`` in alr_md_decide to 1. The flag
is read only through ``early_skip_o``, and every CU start (``SCuStart``)
clears it. With free inputs the checker finds the difference by driving a
CU state straight after reset, which the sequencer never does: from reset,
and after a soft reset, alr_md_fsm passes ``SCuStart`` before any state of a
CU. The harness holds the state input at ``SIdle`` until the first
``SCuStart`` outside a soft reset and passes every other input through, and
the equivalence checker proves the mutated module equal to the unchanged
RTL inside it from reset (2,954 s, 1,360 s of CPU time). The first harness
counted an ``SCuStart`` in the cycle of a soft reset, and the checker found
the difference through it, which alr_md_fsm rules out too. The rule is the
assertion ``decide_cu_started`` of ``dv/tb/alr_tb_md_rules.sv``, bound into
alr_md's unit testbench. M23 is counted as shown equivalent.

M18 is killed by the rough intra unit test since that test gained its
band-edge rows (run alone against it with ``dv/mutants/run.py``), and again
with the test's steps in a table (``make mutant-M18``).

Continuous integration
----------------------

``make ci`` runs lint, the elaboration check, the model's self-checks, every
unit and top-level test, the formal proofs, the coverage report and the
mutants in one ``make -j`` with one job per core, and prints one summary.
Lint, the elaboration check, each proof and each coverage figure write a
result line like the tests, so a failure there fails the run. No phase waits
for another, and a job starts as soon as what it needs is built.

Whenever a job slot frees up, make starts the first runnable job in this
order:

1. The top-level testbench build, with one compile job per core. Every
   top-level test and top-level mutant runs on this one build.
2. The unit testbench builds, longest first (alr_ime's, then alr_lf's and
   alr_cabac's), with two compile jobs each. They run at a lower priority
   (``nice``), so they take the cores that the top-level build leaves idle
   without slowing it.
3. The top-level mutants and then the unit mutants, each as soon as the clean
   build of its testbench is done.
4. The formal proofs, one job each, the ring proofs first (Formal proofs
   document).
5. The top-level tests, longest expected run first. ``dv/test_order.py``
   sorts the test files by ``max_cycles`` and then by the CTUs they code, so
   a new test file finds its place without a Makefile edit.
6. The model's self-checks, lint, the elaboration check and the unit test
   runs.
7. The coverage report, once every Verilator test run has ended.

A unit test is two jobs, the Verilator run after its build and the simulator
run, which needs no Verilator build and starts at once. The two write the
stream of the CABAC unit test to folders of their own. The simulator runs
every unit testbench and the top-level tests with ``sim = both``, among them
``main_nv12_64x64``, ``tmvp_halves_96x64`` and the nine random seeds. Its
run follows the Verilator run in the same job. In the ``make ci`` run of 50 minutes described in the Known
issues document, its simulator run took 29 seconds with its own compile,
against 44 seconds for the Verilator run of the same test, and the unit
testbenches took 1 to 31 seconds each in the simulator, so the simulator adds
little to the run.

Every job prints a line such as ``time unit-build-lf 517 s cpu 439 s`` when
it ends, with its wall-clock time and the CPU time of the processes it ran. The summary lists the ten longest jobs and the CPU time of all of them,
which divided by the number of cores is the shortest the run can be.

Known failures
~~~~~~~~~~~~~~

A test that fails today stays in the suite with a line in
``dv/known_failures.txt``, and the same reason is given in the Known issues
document. A top-level test's line gives the test, the checks that are
expected to fail (comma-separated) and the reason, for example::

    top-ring_only_full_64x64 max_slot MAX_SLOT 4613 against 3200: ...

The summary counts such a test as skipped only when it fails exactly the
checks of its line. Every other outcome fails the run:

==========================================  ==================================
Outcome of a listed top-level test          Summary
==========================================  ==================================
Fails exactly the named checks              skipped
Fails a check that the line does not name   failed, naming that check
Passes a named check                        failed, the line must change
Passes every check                          failed, the line must go
``FAIL`` with no failed check named         failed
==========================================  ==================================

The checks are read from the verdict lines of ``run.log``. A line can never
name ``tb`` or ``simulator_tb``, so an assertion, an error line or a
watchdog in either simulator fails the run whatever the test's line says.
When the check script stops before its closing count, or the count differs
from its ``FAILED`` lines, the result names ``checks_incomplete``, and an
unreadable log gives ``log_unread``. Neither can be listed.

A mutant has one verdict and no checks, so its line gives only the mutant and
the reason. It covers the ``FAIL`` that a row of the mutant table marked
equivalent or waived always writes, and only while the mutated line is still
found in its file. A listed mutant without such a verdict in the table fails
the run, and so does one that is killed. A line that the summary cannot
understand, or a name listed twice, fails the run too.

Compiler cache
~~~~~~~~~~~~~~

Every Verilator build goes through ccache when it is installed (``.ci/run``
installs it). The cache lives in ``build/ccache`` and is keyed without the
folder, so the copy of the tree that a mutant runs in recompiles only the C++
that its changed line touches. Builds run from the top of the tree with
relative names for the same reason.

Both the top-level and the unit testbenches are verilated with
``--output-groups 0`` and ``--output-split 4000`` (functions split alike). By
default Verilator concatenates its C++ files into as many groups as there are
compile jobs, so any changed line changed a whole group. The top-level model
is about 260 files of at most 1.3 MB, and a mutant changes one or two of
them. ``make mutants MUTANT_IDS=M31`` recompiled 2 of the 268 files of the
top-level model, and ``make mutants MUTANT_IDS=M24`` 1 of the 73 files of
alr_ime's unit testbench, whose mutant took 79 seconds with two jobs on the
shared machine against 9 minutes 38 seconds in the 50-minute run.

A mutant that adds or removes a variable of the model, such as a changed loop
bound or width, changes the header that every C++ file includes and so
recompiles the whole testbench. M19 did so in alr_lf's unit testbench (7
minutes of CPU time), and by their build times M22, M30 and M33 did so at
the top level in the 50-minute run. This is why the mutants start ahead of
the top-level tests.

ccache also keys on the locale variables. Python sets ``LC_CTYPE`` for the
programs it starts when no locale is set, as under CI, so the builds that the
mutant runner started missed every object of the main build. In the
50-minute run the first four top-level mutants recompiled the whole model
for this reason, about 5 minutes each. The Makefile sets ``LC_CTYPE`` for every job to
avoid this.

Unit testbenches are compiled at ``-O1`` (``UNIT_OPT``) instead of
Verilator's ``-Os``. Their stimulus becomes a few very large functions (a
dozen files of 3.8 MB in alr_ime's testbench), and one of them took 56
seconds of CPU time at ``-Os`` against 22 at ``-O1``. The top-level
testbench stays at ``-Os``, because its run time outweighs its build.

Verilator inlines every call of a task or function, and it unrolls a loop
with constant bounds, so a model task called once per case, or a model whose
outer loop runs over the four block sizes, is copied into the C++ once per
call and per iteration. The unit testbenches of alr_ime, alr_intra_rough and
alr_lf therefore run their cases from a table through one call of each task.
alr_ime's table is in the testbench, and alr_intra_rough's steps
(``steps.hex``, read with ``$readmemh``) and alr_lf's pictures
(``pictures.txt``) are files in the unit's folder that the testbench reads at
run time. The expected values still come from the testbenches' own models
at run time, as before. The outer loops of the rough intra model and of the
CABAC testbench's cycle bounds carry ``/* verilator unroll_disable */``. The
tables hold the same cases in the same order, so each test draws the same
random values as before. The rough intra and loop filter testbenches print
the number of their comparisons at the end of the run. Built and run before
and after the change with the same seed, alr_lf's testbench made 1,070,346
comparisons in both simulators both times and printed the same log, the rough
intra testbench printed the same log and 82,424 comparisons in the event
simulator (the Verilator build of the old testbench was not finished), and
the CABAC testbench printed the same log and wrote the same stream under
Verilator and the same log in the event simulator. The mutants that these
tests catch (M11 and M12 by the CABAC test, M18 by the rough intra test, M19
and M32 by the loop filter test) were run again against the changed tests
(``make mutant-ID``) and were all killed.

The model is built once, under a lock, however many top-level tests ask for
it.
