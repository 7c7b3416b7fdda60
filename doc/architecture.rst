Architecture
============

Alrescha-VENC turns one 4:2:0 camera stream into an HEVC elementary stream of
low-delay P pictures. It codes 8-bit NV12 sources as Main and 10-bit P010
sources as Main 10, with 32×32 CTUs, one reference picture and one slice
segment per CTU row. Everything runs on one 400 MHz clock.

The encoder is a CTU pipeline of five stages. All stages move together: alr_ctl
starts a slot, every stage works on its own CTU, and the next slot starts when
every stage that holds a CTU has finished. A 1920×1080 picture has 60×34 CTUs,
so at 60 frames/s a slot may take at most 3,200 cycles. That single figure is
the throughput target, and each stage has a budget below it.

Stages
------

.. list-table::
   :header-rows: 1
   :widths: 8 22 50 12

   * - Stage
     - Units
     - Work on its CTU
     - Budget (cycles)
   * - S0
     - alr_fetch
     - Source CTU and the line above it, window strips into both search rings,
       co-located motion, ROI offsets
     - 2,400 at a read latency of 150
   * - S1
     - alr_ime, alr_intra (rough search), alr_rc
     - Integer motion search, CU split and PartMode, three intra candidates
       per PU, QP targets and lambdas
     - 2,300
   * - S2
     - alr_md with alr_mrg, alr_fme, alr_intra (prediction), alr_tq
     - Merge and skip check, inter and intra refinement, transform and
       quantization, RD choice, chroma, reconstruction
     - 2,850
   * - S3
     - alr_lf
     - Deblocking, SAO, reconstruction write-back
     - 2,000
   * - S4
     - alr_cabac
     - Binarization, arithmetic coding, NAL packing, stream output
     - 2,850

S2 and S4 are held to 2,850 rather than 3,200 because of the last CTU row of a
1080-line picture. That row's row-ready pulse arrives only 24 line times after
the previous row's, while the previous row still has a whole row of slots to
run, and the latency bound of (CTUs per row + 8) slots of 3,200 cycles only
holds for slots of about 2,920 cycles or less.

Tokens and banks
----------------

alr_ctl keeps one token per stage. A token names the CTU (its position, its
coding index in the frame, and whether it is first or last in its row and
frame) and carries one bank index for every buffer between stages. A buffer
that a CTU keeps for k slots has k banks, and its index counts modulo k. For
example the syntax buffer is written in S2 and read in S4, so it lives for
three slots and has three banks, with an index that runs 0, 1, 2, 0 rather than
taking the low bits of a binary counter (which would fold code 3 onto bank 0
and overwrite a CTU still waiting in S3).

When alr_fetch has no CTU it may start, because the camera has not yet
delivered the next row, the slot carries an empty token into S0. The CTUs
already in flight keep moving, so a row always drains without waiting for the
next one. Frames never overlap: a frame starts only after the previous one has
left S4 and all of its memory writes have been acknowledged.

Buffers between stages
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 12 12 16 30

   * - Buffer
     - Written
     - Read
     - Banks
     - Owner
   * - Source CTU and line above
     - S0
     - S1, S2, S3
     - 4
     - alr_fetch
   * - Search ring A (luma)
     - S0
     - S1
     - 30 column groups
     - alr_fetch
   * - Search ring B (luma and chroma)
     - S0
     - S2
     - 48 column groups
     - alr_fetch
   * - CTU facts (window, predictor, co-located motion, ROI)
     - S0
     - S1, S2
     - 3
     - alr_fetch
   * - Search result (split, PartMode, vectors, intra candidates, QP targets)
     - S1
     - S2
     - 3
     - alr_md
   * - Reconstruction before deblocking, edge data
     - S2
     - S3
     - 2
     - alr_md
   * - CU syntax and coefficients
     - S2
     - S4
     - 3
     - alr_md
   * - SAO parameters
     - S3
     - S4
     - 2
     - alr_lf
   * - Output bytes
     - S4
     - stream and ring writers
     - FIFO
     - alr_cabac

Each buffer lives in the unit that writes it, except the search result, which
alr_md keeps because three units of S1 write it. Samples are 10 bits wide in
every buffer, and Main streams leave the top two bits at zero. Line buffers
(the row above for intra, merge, deblocking, SAO and context selection) stay
inside the units that use them and are sized for 1920 luma samples.

Search window
-------------

Each CTU gets a window of 104×72 luma samples with its chroma, centred on the
predictor so that the 65×33 integer search points (±32 across, ±16 down) fit
with 4 samples of interpolation margin on every side. The predictor is the
median of the 32×32 vectors of the CTUs above-left, above and above-right,
which have all left S1 by the time S0 needs them. alr_fetch pads on the fly by
clamping every sample address into the picture, and slides the window across
the row, reusing the column groups that overlap. Two copies of the window
exist because alr_ime (S1) and alr_fme (S2) both read at full rate.

RAM macros
----------

RAMs sit behind two wrappers: alr_ram_sp (one port) and alr_ram_1r1w (one
read and one write port). Each wrapper tiles its array from the ASAP7 macros
of its kind, the single-port fakeram macros (none of them has a write mask)
or the fakeregfile register files. It takes the tiling with the fewest macros
and, among those, the one with the least macro area. The word may be split
into whole macros of one shape and a last part in a narrower shape, so a
source bank of 64 words of 320 bits is one fakeram7_64x256 and one
fakeram7_128x64 (the upper 64 bits, half its depth unused) instead of two
fakeram7_64x256.

A wrapper uses macros for every array of more than 4,096 bits. A smaller
array becomes macros when it holds at least 1,024 bits and fills at least
half of the bits of the macros its tiling takes. Anything else is built from
flops. The rule keeps the many small tables and queues of the design in
flops, where a macro would be mostly empty and would only add blockage to the
floorplan, and it moves dense small arrays into macros, whose area is a
fraction of the flops they replace. For example, a bank of alr_tq's transpose
buffers (32 words of 32 bits, 1,024 bits) fills 70% of one
fakeregfile_32x46 and becomes that macro, while alr_fetch's line of
predictor vectors (120 words of 34 bits, 4,080 bits) would fill 49.8% of one
fakeregfile_128x64 and stays in flops. Register-file macros leave a read of
the word being written in the same cycle undefined, which an assertion of
alr_ram_1r1w rules out, and their read data is only held for one cycle after
the read. The simulation models of all macros are listed in
``rtl/macros_sim.f``, and the unit testbenches run with the macros the
wrappers select.

A FIFO whose entries fill macros is built with alr_fifo_ram, which has the
ports, count and timing of the flop FIFO alr_fifo. Its two oldest entries sit
in a head stage of flops, and the rest in an alr_ram_1r1w. A push goes
straight to the head stage when nothing older waits in the RAM, and the RAM
is read whenever the head stage has room, so the head is always a register
and the RAM's read latency never shows at the ports.

Register-file write mask
~~~~~~~~~~~~~~~~~~~~~~~~

The ASAP7 fake macros are placeholders for layout and define no function,
and the PDK's own behavioural models ignore the write mask. The mask
polarity is therefore our convention, set by our simulation models in
``rtl/macros``: a data bit is written when its bit of ``wmask_in`` is one.
Every write through alr_ram_1r1w is a whole word, and alr_ram_rf_macro
drives every mask bit from its one constant ``MaskWrite``. No other module
sees the mask, so a macro with the other polarity needs a change of that
constant and of the models, and nothing else. The single-port fakeram
macros have no mask.

Combining banks
~~~~~~~~~~~~~~~

A wrapper sees one array at a time, so units arrange their banks to give it
deep words wherever the access pattern allows. Two banks can share one RAM
when no cycle ever needs both, and a write that loses to the reader simply
waits in its queue.

Ring A is read one row at a time, and a read always takes five consecutive
groups. We therefore give it exactly 5 slot banks (30 slots, six per bank) and
put row banks 0 and 2 of a slot bank in one RAM and row banks 1 and 3 in
another, 216 words each. A read uses the RAM of its row parity in all five
slot banks, and a write goes through to the RAM of the other parity. alr_ime
steps down or up one row per cycle, so it leaves every RAM free in every
other cycle, and the fill keeps its pace. ``make test-unit-fetch`` gives the
same S0 cycles with 5 slot banks as with the earlier 8, in every case of the
budget table of the alr_fetch page. One RAM for all four row banks of a slot
bank would need 432 words, two macros again, and would stall the fill for as
long as the reader stays in one column.

Ring B reads all four row banks at once, and a chroma read takes 7 slot
banks, so its 32 RAMs of 162 words stay apart. With 7 slot banks instead of 8
a chroma read would block every RAM of the ring, and the fill would stop for
as long as alr_fme reads chroma. The source bank copies cannot share RAMs
either: copy 1 of two banks is free of conflicts only while every slot carries
a CTU, and an empty token in S0 breaks that pattern.

Macros in use
~~~~~~~~~~~~~

The table lists every array that the wrappers build from macros. The fill is
the share of the macro bits that the array uses.

.. list-table::
   :header-rows: 1
   :widths: 14 36 28 10 12

   * - Unit
     - Array (words × bits, instances)
     - Macros per instance
     - Fill
     - Macros
   * - alr_fetch
     - Ring A row bank pairs (216 × 80, 10)
     - 1 fakeram_256x128
     - 53%
     - 10
   * - alr_fetch
     - Ring B banks (162 × 80, 32)
     - 1 fakeram_256x128
     - 40%
     - 32
   * - alr_fetch
     - Source bank copies (64 × 320, 8)
     - 1 fakeram7_64x256, 1 fakeram7_128x64
     - 83%
     - 16
   * - alr_rc
     - CTU activity by coding index (2,048 × 15, 1)
     - 1 fakeram7_2048x39
     - 38%
     - 1
   * - alr_tq
     - Transpose bank halves (32 × 32 with one read and one write port, 128)
     - 1 fakeregfile_32x46
     - 70%
     - 128
   * - alr_md
     - Source pairs of the working store (64 × 20, 16)
     - 1 fakeram_64x20
     - 100%
     - 16
   * - alr_md
     - Coefficient banks (48 × 256, 6)
     - 1 fakeram7_64x256
     - 75%
     - 6
   * - alr_md
     - Reconstruction banks (64 × 320, 2)
     - 1 fakeram7_64x256, 1 fakeram7_128x64
     - 83%
     - 4
   * - alr_md
     - Row above, per CTU column (60 × 912, 1)
     - 4 fakeram7_64x256
     - 84%
     - 4
   * - alr_md
     - CU syntax records of the three syntax banks (48 × 247 with one read
       and one write port, 1)
     - 4 fakeregfile_64x64
     - 72%
     - 4
   * - alr_md
     - Level FIFO of alr_md_tu (16 × 514 with one read and one write port, 1,
       behind a head stage of two entries)
     - 8 fakeregfile_64x64, 1 fakeregfile_32x46
     - 24%
     - 9
   * - alr_lf
     - Line buffer (241 × 915, 1)
     - 4 fakeram7_256x256
     - 84%
     - 4
   * - alr_lf
     - Work store (32 × 40 with one read and one write port, 24, of which
       words 0 to 24 are used)
     - 1 fakeregfile_32x46
     - 68%
     - 24
   * - alr_intra
     - Source CTU of the rough search (32 × 320 with one read and one write
       port, 1)
     - 5 fakeregfile_64x64
     - 50%
     - 5

Per unit this gives the counts below. No other unit uses the wrappers with
macros.

=========== ========
Unit        Macros
=========== ========
alr_fetch   58
alr_tq      128
alr_md      43
alr_lf      28
alr_rc      1
alr_intra   5
Total       263
=========== ========

The last complete whole-design ``make synth`` counted 226, before alr_md's
syntax banks and level FIFO moved into register files, and alr_md alone now
counts its 43 (``make synth SYN_TOP=alr_md``).

Registers
~~~~~~~~~

alr_ime and alr_fetch keep no array of more than 4,096 bits in flops except
the ones in the table below. In alr_ime (33,256 registers alone, ``make synth
SYN_TOP=alr_ime``) the reference array takes 10,560, about a third, followed by
the SAD tree's pipeline (7,809), the best cost and point of every PU with the
point costs (7,725), the decision (2,847), the sampled source (2,560 bits,
four samples of every 4×4 block) and the output record (1,272). In alr_fetch
(19,978 registers alone, ``make synth SYN_TOP=alr_fetch``, before ring B's write
queues went from 4 to 16 entries, which gives 28,666) the largest arrays
are the line of predictor vectors (4,080 bits, see above), the ring write
queues (up to 93 bits an entry, 4 entries per slot bank of ring A, 1,860
bits, and 16 per slot bank of ring B, 11,904 bits), the four above lines of the source banks (2,600 bits), the
job queue (1,056 bits) and the two ROI lines (1,024 bits). Each is below
4,096 bits and would fill less than half of the macros it needs, so it stays
in flops as the wrapper rule has it.

Arrays over 4,096 bits are kept in flops in these places, each for its
access pattern:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Array
     - Reason
   * - Reference array of alr_ime (33 × 32 samples, 10,560 bits)
     - It feeds 256 absolute differences in every cycle, one sample of every
       4×4 block for each of its four rows, and moves by a whole row or
       column per cycle as the search steps. No RAM port reads 256 samples
       at scattered positions or shifts its contents, so it stays in flops.
   * - Candidate lists of the 4×4 PUs in the rough intra search (64 PUs × 3
       × 26 bits)
     - Eight 4×4 PUs finish their SAD in the same cycle and each compares it
       with its own three entries, and the split decision and the result
       record read every list at once.
   * - Reconstruction of alr_md's working store (20,480 bits)
     - In one cycle a beat of up to 32 samples is written (a prediction, or a
       residual added to the stored prediction) while a transform pass reads
       a beat, the intra neighbours read a row and a column, and the top half
       may be copied out a row at a time. Single-port macros serve one of
       these per cycle. Register files would need a RAM per reader, and
       words of more than two samples for a macro of at least half use,
       which the beats of 2-sample chroma AMP blocks can only write with a
       write mask that the wrapper does not offer.
   * - Luma copy of alr_md's source for the intra candidates (10,240 bits)
     - The candidate SATD reads an 8×8 tile (640 bits) every cycle beside the
       transform passes. Sixteen 2-sample RAMs give a tile in two cycles, and
       RAMs that give it in one would be about a quarter used.
   * - Candidate strips of alr_md_icand (2 × 8 rows × 320 bits)
     - A prediction beat of up to four rows is written into one strip while
       an 8×8 tile of the other is read in every cycle. A RAM per row would
       hold two words.
   * - Search results of the last three CTUs in alr_md (3 × 3,186 bits)
     - The sequencer reads vectors, candidates and QPs of any CU of the CTU
       in the same cycle as it decides, from fields all over the record.
       Three units of S1 write their parts of a record at different times,
       so a RAM would need a word per part and bank, three words deep, and
       the bank that S2 reads would still need a copy in flops.
   * - SAO statistics of alr_lf_sao_stat (3 components × 48 categories ×
       33 bits, 4,752 bits)
     - Every cycle of the statistics pass adds a chunk's counts and sums
       into all 48 categories of one component, and the SAO decision reads
       all 48 of one component in every cycle of its offset walk. A RAM
       would hold three words of 1,584 bits, which is 35 register files
       filled to 9%.
   * - Strip queue of alr_md_coef (4 × 2,064 bits)
     - The head strip is read a column pair per cycle while it drains into
       the coefficient RAMs. With alr_fifo_ram its two head entries would
       stay in flops, so a queue of four would move only half its bits, into
       33 register files filled to 6%.

Memory
------

alr_fetch owns the AXI4 master. It reads source rows, window strips,
co-located motion and ROI bytes, and arbitrates the writes of alr_lf
(reconstruction), alr_md (motion field) and alr_cabac (stream ring). An error
response never stops the pipeline: the frame runs to its end with the data as
returned, a sticky error bit is raised, and the next frame is coded as IDR.

The detailed contracts between units are in the Internal interfaces document,
and everything visible at the ports and registers is in the Interface
specification.
