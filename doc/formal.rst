Formal proofs
=============

Six properties of the encoder are proved with SymbiYosys on small
configurations of the blocks that own them: the slot scheduler of alr_ctl,
one search ring of alr_fetch, the arithmetic coder and NAL writer of
alr_cabac, and the motion field writer of alr_md. Each property lives in a checker module in ``formal/`` that is
bound into the RTL module it watches, so the same assertions run as
concurrent SVA in the unit testbenches of alr_ctl and alr_cabac. A proof
harness (``formal/*_fv.sv``) instantiates the block, drives its inputs
freely and constrains them only by the interface rules that the neighbouring
units guarantee. Every property is a clocked ``assert property`` of a single
expression, without implications or sequences, because the proof tool takes
nothing else. Auxiliary state (counters, shadow copies of the previous
cycle) is kept in ordinary registers of the checker.

The RTL is read with ``SYNTHESIS`` defined, which leaves out the modules' own
assertion macros (they use ``|->``). Those assertions still run in
simulation.

Running the proofs
------------------

``make formal`` runs every task of every ``formal/*.sby`` file in parallel
and prints one line per proof, ``PASS formal-NAME`` or ``FAIL formal-NAME``.
A proof passes only on the tool's own pass line, so a proof that fails,
stays undecided, runs out of time or stops on a tool error prints ``FAIL``.
Each proof is limited to 900 seconds of wall clock (the variable
``FORMAL_TIME_LIMIT`` of ``formal/run.sh``), because the proof of ring B's
eviction took 292 seconds on a loaded machine, close to the earlier limit of
300. The logs and counterexample traces are kept under
``$(BUILD)/formal/NAME``. The target exits non-zero when any proof failed.

``make ci`` runs each proof as a job of its own (``make formal-NAME``, the
names coming from ``formal/run.sh --list``), the ring proofs first, and puts
its line among the test results, so a failed proof fails the run. An empty
proof list fails it too (``formal-list``).

Proofs marked k-induction or PDR are unbounded. A bounded proof (BMC) covers
every input sequence up to the stated number of cycles after reset and says
nothing beyond it. The ``reach`` tasks are cover runs that show the
assumptions still allow the interesting behaviour (a whole picture, a
carry, an emulation prevention byte, a reused window), so the proofs are not
vacuous.

To see that the proofs catch faults, one-line faults were planted in copies
of four modules and the matching proof was run on each copy. Each proof
then failed:

=====================  ==================================================  ======================
Module                 Fault                                               Proof
=====================  ==================================================  ======================
``alr_ctl_sched``      syntax bank counted modulo 4 instead of 3           formal-sched-banks
``alr_fetch_ring``     one slot more reported free                         formal-ring-evict_a
``alr_fetch_ring``     ring B's luma circle one move short (12 rows)       formal-ring-evict_b
``alr_cabac_nal``      no emulation prevention before a 03 byte            formal-nal-startcode
``alr_cabac_arith``    MPS renormalization tested on bit 7 of the range    formal-arith-range
=====================  ==================================================  ======================

The first and third gave a counterexample trace from reset. The other two
failed the induction step without a trace from reset within the proof depth.
The ring fault was planted again in ring A with 5 slot banks and failed
formal-ring-evict_a the same way. The short luma circle, planted after the
rings became circular in rows, failed the induction step of
formal-ring-evict_b in 7 seconds, on the harness's check that a queued write
lies in the newest window's rows.

Results
-------

The results below are those of the last ``make formal`` run, in which every
proof passed, except formal-mvw-skip, which was added later and passed when
run alone. On an eight-core machine the fourteen proofs of that run took
about three minutes together, and the longest one (``formal-ctl-bounded``)
about 180 seconds. The ring proofs were then rewritten for rows and run by
themselves with the tasks of ``formal/ring.sby``, each as its own ``sby`` run,
on a machine with a load average of about 55 from other jobs, twice. evict_a
took 134 and 72 seconds, evict_b 205 and 201 seconds, reach_a 27 and 12
seconds and reach_b 69 and 23 seconds.
A first version at 10 and 16 slots in 5 and 8 slot banks did not finish
evict_b within 5 minutes on the same machine, so the proofs now use 6 slots
in 2 slot banks, which is enough for two and three windows of up to 2 slots.
The whole ``make formal`` was not run again after this change.

.. list-table::
   :header-rows: 1
   :widths: 18 40 16 12 8 6

   * - Proof
     - Property
     - Size
     - Engine
     - Depth
     - Result
   * - formal-sched-order
     - Every CTU token passes each stage exactly once, in coding order, and
       leaves a stage only after that stage reported done
     - pictures up to 3x2 CTUs
     - abc pdr
     - unbounded
     - PASS
   * - formal-sched-banks
     - Stages holding the same inter-stage buffer never hold the same bank
     - pictures up to 3x2 CTUs
     - abc pdr
     - unbounded
     - PASS
   * - formal-sched-reach
     - Cover: a picture of more than five CTUs completes
     - pictures up to 3x2 CTUs
     - smtbmc yices
     - 40
     - PASS
   * - formal-ctl-bounded
     - The scheduler properties above, with the register slave, doorbell,
       row credits and soft reset of the whole unit driven freely
     - whole alr_ctl
     - smtbmc yices
     - 24
     - PASS
   * - formal-ctl-reach
     - Cover: software programs a picture of more than five CTUs through the
       register slave and it completes
     - whole alr_ctl
     - smtbmc yices
     - 40 (reached at 31)
     - PASS
   * - formal-ring-evict_a
     - Every RAM write lands in a slot and ring row of the newest window, no
       older window holds its new slots, an older window that holds a shared
       slot in the same row is of its chain within the circle's spare rows,
       and no allocation reaches into a held slot
     - ring A logic, 6 slots of 12 rows in 2 slot banks
     - smtbmc bitwuzla
     - k-induction, 2
     - PASS
   * - formal-ring-evict_b
     - The same for ring B
     - ring B logic, 6 slots of 16 luma and 8 chroma rows in 2 slot banks
     - smtbmc bitwuzla
     - k-induction, 2
     - PASS
   * - formal-ring-reach_a
     - Cover: a reusing allocation while two windows are live, and a write
       while the newest window moved rows against the one before
     - ring A logic, 10 slots
     - smtbmc yices
     - 24 (reached at 5)
     - PASS
   * - formal-ring-reach_b
     - The same covers, the second with three windows of one chain
     - ring B logic, 16 slots
     - smtbmc yices
     - 24 (reached at 6)
     - PASS
   * - formal-arith-range
     - The range stays within 256 to 510 and at most 18 bits wait in low
     - full coder, 139 contexts
     - smtbmc yices
     - k-induction, 4
     - PASS
   * - formal-arith-low
     - Low never holds a bit above the next byte and its carry
     - full coder
     - smtbmc bitwuzla
     - k-induction, 4
     - PASS
   * - formal-arith-run
     - The held FF run never exceeds twice the segment's commands plus two,
       and the first byte of a segment never takes a carry
     - full coder
     - smtbmc bitwuzla
     - k-induction, 4
     - PASS
   * - formal-arith-reach
     - Cover: a carry reaches the held byte
     - full coder
     - smtbmc yices
     - 30
     - PASS
   * - formal-nal-startcode
     - No three-byte start code or other forbidden pattern appears after the
       start code prefix of a NAL unit
     - full NAL writer
     - abc pdr
     - unbounded
     - PASS
   * - formal-nal-reach
     - Cover: a NAL unit closes after an emulation prevention byte
     - full NAL writer
     - smtbmc yices
     - 30
     - PASS
   * - formal-mvw-skip
     - The motion field writer never skips the first of a CTU's two rows
     - full alr_md_mvw
     - abc pdr
     - unbounded
     - PASS (run alone, 14 s)

Assertions in simulation
------------------------

Every property that a proof states is also a concurrent assertion of a
checker module that is bound into the RTL in simulation. The supporting
assertions of two harnesses are the exception: they tie the harness's free
state to the design so that induction closes, and no testbench checks them.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Proofs
     - Checker bound in simulation
     - Tests that run it
   * - formal-sched-order, formal-sched-banks, formal-ctl-bounded
     - ``alr_ctl_sched_sva`` in ``alr_ctl_sched``
     - ``make test-unit-ctl`` (Verilator and the simulator)
   * - formal-ring-evict_a, formal-ring-evict_b
     - ``alr_fetch_ring_sva`` in both rings of ``alr_fetch_ring``, at full size
     - ``make test-unit-fetch``
   * - formal-arith-range, formal-arith-low, formal-arith-run
     - ``alr_cabac_arith_sva`` in ``alr_cabac_arith``
     - ``make test-unit-cabac``
   * - formal-nal-startcode
     - ``alr_cabac_nal_sva`` in ``alr_cabac_nal``
     - ``make test-unit-cabac``
   * - formal-mvw-skip
     - ``mvw_first_row_written`` of ``alr_tb_mvw_rules`` in ``alr_md_mvw``
       (``dv/tb/alr_tb_md_rules.sv``), with its assumption
       ``mvw_start_placed``
     - ``make test-unit-md``

The checkers are not part of the top-level testbench, so the top-level tests
do not run them. The supporting assertions that run in no test are the queue
invariants of the ring harness (count, pointers, and that every queued write
lies in its slot bank and in the fill run) and ``a_cmd_count`` and
``a_cmd_value`` of the coder harness (stage A holds a command within the
binarizer's limits). The cover tasks (``reach``) have no simulation
counterpart.

Slot scheduler
--------------

The harness drives ``alr_ctl_sched`` alone. Picture sizes of 1 to 3 CTU
columns and 1 to 2 rows are chosen freely at every ``frame_start``, so the
proofs cover the six sizes up to 3x2 at once. ``rows_ready``, the soft reset
and the reset after the first cycle are free. The done inputs follow the
slot rules of the internal interfaces: a unit reports done at most once per
slot, never in the cycle of the slot pulse and only while its stage holds a
valid token. A picture starts only when the previous one has drained and
stages 0 to 3 are empty, which is what alr_ctl guarantees.

A second harness wraps the whole ``alr_ctl`` with free register accesses,
source pulses and status inputs and the same done rules, so that the
picture-start rule is the real one. It runs as a bounded proof of 24 cycles,
because the unit's register state is too large for induction to close
quickly. The cover run shows that a picture programmed through the registers
completes within 31 cycles, so 24 cycles do not reach the start of a second
picture.

The checker keeps, for each stage, the coding index it expects next. Every
slot pulse that puts a valid token into a stage must bring exactly that
index, and when the last CTU of the picture completes in S4 every stage must
have seen all ``cols x rows`` of them. Together with the shift check (stage
s+1 receives what stage s held) and the done check, this states that each
token visits every stage once, in order, and that no stage is skipped. The
entry check also compares the position and the row and frame flags of each
new token with a raster walk of the picture.

The bank property reads the bank fields of the tokens. For each buffer, any
two stages within its span that both hold a valid token must hold different
banks:

=================  =======  ==========
Buffer             Banks    Stages
=================  =======  ==========
Source CTU         4        S0 to S3
Search result      3        S0 to S2
Reconstruction     2        S2 to S3
Syntax             3        S2 to S4
SAO parameters     2        S3 to S4
=================  =======  ==========

The units select their banks from these token fields. That each unit really
uses its own stage's field is checked by the unit and top-level tests, not by
this proof.

Search ring
-----------

The ring proofs take ``alr_fetch_ring`` at a small size: windows of 8 luma
and 4 chroma rows that move by at most 4 rows, so ring A has 12 luma rows per
slot and ring B 16 luma and 8 chroma rows, 6 slots in 2 slot banks (the
cover tasks keep 10 slots in 5 banks and 16 in 8), and write queues of 2
entries. The RAM model's read data
is free, because ownership does not depend on the stored samples. The harness
allocates as ``alr_fetch_seq`` does. An allocation comes only while the ring
is idle and no write is offered, asks for fewer slots than are free, and
keeps every window within 2 slots (4 in the cover tasks). It either starts fresh at the write
pointer, or reuses the tail of the newest window with a move of at most 4
luma and 2 chroma rows while the ring holds at most ``k`` windows (1 in ring A,
2 in ring B). Writes may go to any row of any slot of the newest window, which
covers the rows the sequencer really writes. Readers release windows in
order, and the newest window only once its writes have landed, because a
window is released in a later slot than its fill.

The checker follows the windows from the ring's allocation and release
ports and keeps its own copy of each window's slots and first ring rows, and
of its picture row counted from the first window of its chain of reusing
windows. A RAM write (a queue entry leaving for its bank) must land in a slot
and a ring row of the newest window. In the newest window's new slots no
older window may hold the slot, and an older window that holds one of its
shared slots in the same ring row must belong to its chain. For every older
window of that chain, the checker asserts that it lies at most ``k`` moves
away, that this distance in picture rows is at most the spare rows of the
circle (``k·D`` luma and ``k·D/2`` chroma rows), and that its first ring row
is the newest window's moved back by that distance around the circle. An
allocation must not reach into a held slot. Supporting assertions let
k-induction close. They tie the checker's copy to the ring's own
descriptors, write pointer, used count and fill rows, and the harness
asserts that every write waiting in a bank queue lies in the newest window.

From these the row rule follows in one step, which the proof leaves to the
reader: a write to window row ``i`` of the newest window and the window row
``j`` that an older window of the chain holds in the same ring row satisfy
``i + d ≡ j`` modulo the circle, for the distance ``d``. Both rows lie below
the window height and ``|d|`` is at most the spare rows, so ``|i + d − j|`` is
less than the circle and ``j = i + d``. The write therefore carries the same
picture row that the older window holds there and leaves its sample as it
was. A version of the checker that compared the picture rows at every write
did not finish within the time limit on the loaded machine and was dropped.

The checker is also bound into the alr_fetch unit testbench (its file list
names it), where its properties run as concurrent assertions on the full-size
rings. The RTL keeps its own assertions of the same rules:
``write_in_fill_run`` (a write lands in the newest window's new slots or in
the rows its move adds), ``alloc_rows_fit`` (a reusing allocation moves by at
most ``D`` rows while the ring holds at most ``k`` windows) and
``alloc_fits``.

The allocation rule is the one of the Search window document (Ring
organisation): a new run must be shorter than the number of free slots, so one
slot always stays free and the ring is never full. ``alr_fetch_seq`` allocates
only under that condition, ``alr_fetch_ring`` asserts it on every allocation
(``alloc_fits``) and checks that the used count stays below the ring size
(``never_full``), and the harness assumes exactly the same condition. The
exact-fill case is therefore excluded by design on both sides and is not
proved. At full size the rule never delays an allocation, because two windows
of at most 14 slots take 28 of ring A's 30 slots and three take 42 of ring B's
48. The proof covers slots and rows. That a reusing window's groups sit in the
same slots as the previous window's is the sequencer's base arithmetic
(``alr_fetch_alloc``), which the harness takes as given and the unit
testbench checks through the ring reads.

Arithmetic coder
----------------

The harness sends free bin commands with the binarizer's limits: a context
index below 139, at most four bypass bins right-aligned in
``bypass_value`` and only on bypass and regular commands, and ``row_end``
only on a terminating bin of value 1. The
event output has free backpressure, so the coder can stall at any point. The
range and low proofs need nothing else.

Low and range are related by the usual interval bound. Outside a flush,
``low + range <= 2^(pend + 10)`` once the operation waiting in stage C is
applied, and before the first byte of a segment the bound is
``2^(pend + 9)``, so the first byte cannot carry. Supporting assertions describe
the flush states (the pad leaves ``pend`` a multiple of 8 and the bits under
the stop bit clear, and the drain starts with ``low`` and ``pend`` at zero),
which k-induction needs because a stall can last longer than its depth.

The outstanding bits of this coder are the bits waiting in low (at most 18)
and the run of FF bytes held behind the last byte (``held_count_q``, 20
bits). The checker counts commands, coded bits and extracted bytes since the
segment start or the last drain, and proves that every bit is either in low
or has left as a byte, that a command codes at most eleven bits (a regular
bin and four bypass bins) and the flush nine, and that the held run never
exceeds twice the commands plus two. The run counter therefore cannot wrap
in a segment of fewer than 2^19 - 4 commands, which is the one assumption of
``formal-arith-run``. The coder takes at most one command a cycle, so a CTU
row of 60 CTUs brings at most 192,000 commands at the 3,200-cycle slot,
below that limit.

NAL writer
----------

The harness feeds header bytes as ``alr_cabac_hdr`` sends them: each NAL unit
starts with the four-byte start code 00 00 00 01 and the two NAL unit header
bytes, all flagged ``no_ep``, and the second header byte is never zero
because it carries ``nuh_temporal_id_plus1``. No other header byte is
flagged. The coder events are free (any first byte, any run value and any run
length the 20-bit field holds), both inputs hold while they wait, and the
output has free backpressure.

The checker reads only the output words. Because every NAL unit starts a new
word, it parses each unit from its first word: leading zero bytes and 01 form
the prefix, and in the rest of the unit the patterns 00 00 00, 00 00 01 and
00 00 02 must never occur, and 00 00 03 must be followed by a byte of at most
03 (or end the unit). It also checks that the prefix is well formed and that
no unit ends inside it.

Motion field writer
-------------------

The harness starts ``alr_md_mvw`` only with the position of a CTU whose
top-left sample lies inside the picture, which is how alr_md starts it
(``mvw_start_placed`` asserts this in alr_md's unit testbench). Every other
input is free. The proof shows that the writer then never skips its first
row without a request, so the address step of a skipped row runs only for
the second row, after which the writer is idle and the next start loads the
address again. This is the argument for mutant M16 (Verification document,
Mutants). With the start rule removed, the same proof fails.

Open points
-----------

These were found while writing the proofs and are not failures of a proof.

* The arithmetic coder takes commands until the terminating bin with
  ``row_end`` reaches stage C, and drops the low update of up to two
  commands that follow it into the pipeline before the flush starts. This is
  safe only because the binarizer sends ``CmdStart`` next, which waits for
  an empty pipeline. No assertion checks that order today.
* The bank proof covers the token fields. Whether each unit indexes its
  buffer with its own stage's field is left to simulation.
* The unbounded scheduler proofs assume the picture-start rule of
  ``alr_ctl``. The whole unit is checked for 24 cycles only, which does not
  reach a second picture, so that rule is covered beyond it by the unit test
  alone.
