alr_fetch
=========

alr_fetch is the S0 stage and the block's only AXI4 master. For the CTU in S0
it reads the source CTU with the line above it, the search window of the
reference picture, the co-located motion and the ROI offsets, and it serves
these to the later stages through its own ports. It also carries the memory
writes of alr_lf, alr_md and alr_cabac. How the window is placed and what the
ring ports return is described in the search window page. This page covers the
rest.

Work in S0
----------

On the slot pulse with a valid ``tokens[0]``, alr_fetch works through these
steps for that CTU:

1. It reads the stored IME vectors of the three CTUs above (three cycles),
   forms the predictor and places the window.
2. It allocates the window in both rings, keeping the previous window's groups
   and rows when it can (Search window, Window reuse).
3. It walks the list of reads: the ROI rows, the co-located motion rows, the
   source line above the CTU, and then the window rows and source rows
   interleaved, nine window rows to four source rows, so that the short source
   reads hide behind the long window reads.
4. It reports ``done`` once the last beat has been unpacked and every write
   into the rings and the source bank has been made.

In an IDR picture the list has no window rows and no co-located motion rows,
so nothing is read from the reference picture or from the motion field,
because no unit uses either. The window is still placed and allocated in both
rings (Search window, Ring organisation), and every co-located entry is
unavailable.

Every read is a job of one picture row. The sequencer turns a job into an
address (``base + row * stride + 16 * first_beat``) in a three-stage pipeline
and splits it into bursts of at most 16 beats that never cross a 4 KB page.
Returning beats are matched to jobs in order. The unpacker makes groups of 8
samples from them, one group per cycle, and creates the groups outside the
picture from the edge sample of the nearest fetched group. Chroma groups hold
four Cb and Cr pairs, and their padding repeats the edge pair.

A window row fetches only its groups inside the picture, so a window that
hangs over an edge costs fewer beats. Rows above or below the picture are
fetched again from the edge row.

Memory formats and alignment
----------------------------

All base addresses and strides that alr_fetch reads with (source, reference,
motion field and ROI map) are multiples of 16 bytes, because the registers
drop their bits 3:0 (Interface specification, Register map). A column group is
then always half of a beat (NV12) or one beat (P010), and the co-located
entries of a CTU start on a beat.

Source CTU
----------

Each of the four source banks holds 32 luma rows of 32 samples, 16 Cb and 16
Cr rows of 16 samples, and the 65 luma samples of the line above (x−1 to x+63,
read from row ``y−1``, or row 0 for the first CTU row). Every bank exists
twice, written together. One copy serves the S1 broadcast, alr_md and alr_lf,
the other serves alr_fme, so md and fme can both read every cycle.

Samples outside the picture are padded by repeating the edge sample, as in the
window. The broadcast marks them with ``avail`` clear. A luma sample is
available when its row is below ``H`` and its column below ``W``, a chroma
sample when its row is below ``H/2`` and its column below ``W/2``. Above-line
samples are unavailable in CTU row 0 and outside columns 0 to ``W−1``.

The broadcast record of index 0 (the above line) appears 3 cycles after the
slot pulse, and the other 64 records follow on consecutive cycles. The md, fme
and lf ports return a row two cycles after each request. A chroma row carries
its 16 samples in ``pix[15:0]``, and the upper samples are zero.

CTU facts
---------

alr_fetch fills ``ctu_info_t`` during S0 and keeps it in bank ``sres_bank`` of
the token, one of three banks. ``info_s1`` and ``info_s2`` show the banks of
``tokens[1]`` and ``tokens[2]``.

==================== =====================================================
Field                Value
==================== =====================================================
``win_x``, ``win_y`` window origin, from the search window page
``pmv``              clamped predictor in quarter samples
``col[0..5]``        co-located entries of 16×16 blocks (0,0), (1,0), (0,1),
                     (1,1), (2,0), (2,1) relative to the CTU
``roi_offset``       ROI byte of the CTU clamped to −51..51, or 0
``refresh_limited``, refresh band and limit, from the search window
``refresh_limit_x``, page (Intra refresh)
``in_refresh_band``,
``refresh_edge``
==================== =====================================================

A co-located entry is read from ``mv_rd_base + by * mv_stride + bx * 8`` with
``bx = 2*cx + i`` and ``by = 2*cy + j``. Its ``avail`` is set when all of these
hold: TMVP is enabled, the picture is not IDR, ``16*bx < W``, ``16*by < H``,
and bit 0 of byte 4 is set. The vector is then bytes 0 to 3 as stored
(x then y, little endian). An unavailable entry has a zero vector.

ROI bytes are read one CTU row ahead. The first CTU of a row reads the ROI
row below its own, and the first CTU of the frame also reads its own row.
Nothing is read when ROI is disabled, and ``roi_offset`` is then 0.

Search vectors for later predictors arrive with ``ime_res_valid`` while the CTU
is in S1. They are kept per column for two CTU rows, so a row never overwrites
the vectors that the next row still needs.

Memory interface
----------------

=========================== ============================================
Property                    Value
=========================== ============================================
IDs                         0 for every read and every write
Burst                       INCR, 16-byte beats, 1 to 16 beats, no 4 KB
                            crossing
ARCACHE and AWCACHE         0011 (normal, non-cacheable, bufferable)
ARPROT and AWPROT           000
Reads outstanding           16 bursts
Writes outstanding          8 bursts
Write data                  issued once the address is issued, without
                            waiting for AWREADY
=========================== ============================================

The write arbiter takes one request at a time from alr_lf, alr_md and
alr_cabac in round-robin order, starting after the last winner. It steers each
client's beats in request order and returns one response per request in order
per client. ``wr_idle`` is high when no client offers a request and no write
is accepted but unanswered.

Error responses
---------------

Read data that comes with an error response is used as it arrives, and each
such beat pulses ``rd_err``. Each error write response pulses ``wr_err`` and
returns with ``resp_err`` set to its client. Bursts always complete, so nothing
waits on an error. Beats absorbed during the soft-reset drain also pulse
``rd_err`` when they carry an error.

Reset and soft reset
--------------------

``rst_ni`` clears every control register of the unit. The AXI ready outputs
and the clients' ready outputs stay low until the first cycle after reset,
and no valid is raised before then.

``clear_i`` clears the sequencer, the job and beat queues, the rings'
pointers and queues, the broadcast and the arbiter's routing, but not the AXI
port stage. That stage keeps its address registers until the interconnect
accepts them, completes every write burst whose address it has issued with
WSTRB zero, and accepts and drops every read beat and write response still
owed. Until both counts are back to zero it accepts no new request, so the
first read of the next frame simply waits. Responses drained this way are not
passed to the clients.

The stage drains from the cycle in which ``clear_i`` is high, one cycle after
the edge at which the soft reset takes effect, and not only from the next cycle
when ``drain_o`` rises. A beat loaded at the edge at which the soft reset takes
effect keeps its payload, and every later beat of the burst carries WSTRB zero.
For example, with the soft reset taking effect at the end of cycle 100,
``clear_i`` is high in cycle 101 and a beat loaded at the end of cycle 101 is
sent with zero data and strobes. In that cycle the stage also takes no read or
write address and passes no write response to its client.

Budget
------

A full window reload in P010 is 72 luma and 36 chroma rows of 14 beats, 1,512
beats. The source CTU adds 48 rows of 4 beats and the above line 9 beats, and
the co-located motion and ROI at most 8 more, 1,721 beats in all. The read
channel delivers at most one beat per cycle and the unpacker takes one group
(or one raw beat) per cycle, so S0 needs about 1,721 cycles plus the 150-cycle
latency and a few cycles of address pipeline, about 1,900 cycles. NV12 has 865
beats, but the same 1,721 groups pass the unpacker, so its figure is about the
same.

Sixteen outstanding bursts are enough to cover the latency, because window
bursts are 14 beats long and 16 of them keep 224 beats in flight, more than the
150 that a 150-cycle latency needs.

The unit testbench measures S0 from the slot pulse to ``done`` on the CTUs of
rows 1 to 3 of a 320×192 picture with random predictors, counting only those
whose window was fetched whole. The read latency is fixed at 150 cycles with no
gaps on the read channel, and the ring readers are idle, busy half the time or
busy every cycle. In one more P010 case the ring A reader steps down the rows
of one column after another in every cycle, as alr_ime does.

================================ =========== ========== ==========
Case (``make test-unit-fetch``)  Readers     Mean       Worst
================================ =========== ========== ==========
P010                             idle        1,922      1,927
P010                             50%         1,920      1,932
P010                             every cycle 1,912      1,929
P010                             rows swept  1,921      1,935
NV12                             every cycle 1,909      1,920
================================ =========== ========== ==========

These figures come from the Verilator run with seed 1. The budget is 2,400
cycles, and the testbench fails when a worst case exceeds it.

With ``+fetch_cycles`` the simulation prints one line per CTU when S0 reports
done, which shows where its cycles went. The counts start at the slot pulse.

================ ==============================================================
Field            Meaning
================ ==============================================================
``cycles``       Slot pulse to ``done``
``alloc``        Cycle in which the window was allocated in both rings
``issued``       Cycle in which the last read request left the sequencer
``groups``       Column groups fetched whole for the window, ``reuse`` 1 when
                 the previous window's groups and rows were kept, and
                 ``move`` the luma rows it moved by then
``window_beats`` Read beats of window rows, and ``other_beats`` those of the
                 source CTU, the above line, the motion field and ROI
``wait_ringb``   Cycles in which the dispatcher holds a group that ring B's
                 queue cannot take, and ``wait_ringa`` the same for ring A
``wait_cr``      Cycles spent writing the Cr half of a source chroma row
``wait_beat``    Cycles in which the unpacker has a job but no read beat
``wait_job``     Cycles with no job in the queue before the last request
``wait_port``    Cycles in which a read request waits for the AXI port stage
``ringb_reads``  Reads of ring B (alr_fme) and ``ringa_reads`` of ring A
                 (alr_ime) during the slot
================ ==============================================================

A window that reuses the previous window's groups and rows reads few beats,
but each of its rows is a job and a burst of its own, so at read latency 150
the 16 outstanding bursts bound it to about 16 bursts every 150 cycles. Such
a CTU takes at most 1,750 cycles in ``make test-top-rows_down_nv12_256x96``,
where whole reloads at the start of each CTU row take up to 2,045 cycles at
read latency 150 without gaps. A read channel that delivers fewer beats per
cycle stretches whole reloads, and the Search window page (Read throughput)
gives the rate down to which a whole P010 reload still closes its slot.

Unit testbench
--------------

The testbench (``dv/unit/fetch``) runs alr_fetch alone against an AXI memory
model and emulates the slots, the S1 to S3 readers, alr_ime's vectors and the
three write clients. Expected values come from a model of the padded pictures
and of the predictor rules written from these pages, never from the RTL. It
runs under Verilator and the simulator with fixed seeds and checks:

* every ring A and ring B read, source port read and broadcast record, and
  ``info_s1`` and ``info_s2`` of every CTU;
* NV12 and P010, IDR and P pictures, ROI on and off, and that no read of an
  IDR picture falls in the reference picture or the motion field;
* CTU rows 31 to 33 of a 200×1080 picture (the partial last row and a width
  that is not a multiple of 32), pictures one and two CTUs wide, and a frame in
  which some IME vectors never arrive;
* random read latency up to 150 cycles, gaps on R, stalls on AR, AW and W,
  delayed B, 2% error responses, and the count of ``rd_err`` and ``wr_err``
  pulses;
* the written memory against the client beats, and the order and error flag of
  every write response;
* a soft reset with reads and write bursts in flight, checking that no new
  address is issued before the drain ends and that the next frame is correct;
* ring releases at random points of the slot, some in the cycle in which the
  next window is allocated;
* a hard reset in mid-traffic, and a write request in the first cycle after it;
* that some windows reuse groups, that some reusing windows move down and
  some up, and that some reads are split at a 4 KB page.
