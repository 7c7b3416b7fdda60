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
Each proof is limited to 300 seconds (the variable ``FORMAL_TIME_LIMIT`` of
``formal/run.sh``), and the logs and counterexample traces are kept under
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
``alr_cabac_nal``      no emulation prevention before a 03 byte            formal-nal-startcode
``alr_cabac_arith``    MPS renormalization tested on bit 7 of the range    formal-arith-range
=====================  ==================================================  ======================

The first and third gave a counterexample trace from reset. The other two
failed the induction step without a trace from reset within the proof depth.
The ring fault was planted again in ring A with 5 slot banks and failed
formal-ring-evict_a the same way.

Results
-------

The results below are those of the last ``make formal`` run, in which every
proof passed, except formal-mvw-skip, which was added later and passed when
run alone. ``make formal`` and the proofs of ``make ci`` were not run as a
whole again, because the shared machine was loaded far past its cores and
the ring proofs did not finish there in 25 minutes with any engine tried
(Known issues document). On an eight-core machine the fourteen proofs took about three
minutes together, and the longest one (``formal-ctl-bounded``) about 180
seconds. The three ring proofs were run again by themselves after ring A
moved to 5 slot banks, with the same tasks of ``formal/ring.sby``, and passed.
On a machine loaded by other jobs they took 325 seconds (evict_a) and 468
seconds (evict_b), above the 300-second limit of ``make formal``. The evict_b
proof of the earlier ring had not finished after 8 minutes on the same
machine at the same time, so the time comes from the load, but on a busy
machine ``FORMAL_TIME_LIMIT`` must be raised or those proofs fail on time.
When ring B's write queues grew from 4 to 16 entries, the induction support
of the ring harness was sized from the queue depth, and evict_a and evict_b
were run again by themselves with the same tasks. Both passed, evict_b in
about 230 seconds on a loaded machine.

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
     - No RAM write lands in a slot that a live window holds, outside the
       newest window's own fill run, and no allocation reaches into a held
       slot
     - ring A logic, 15 slots
     - smtbmc bitwuzla
     - k-induction, 2
     - PASS
   * - formal-ring-evict_b
     - The same for ring B
     - ring B logic, 24 slots
     - smtbmc bitwuzla
     - k-induction, 2
     - PASS
   * - formal-ring-reach
     - Cover: a reusing allocation while two windows are live
     - ring A logic, 15 slots
     - smtbmc yices
     - 24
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

The ring proofs take ``alr_fetch_ring`` with fewer slots (15 for ring A in
its 5 slot banks, 24 for ring B in its 8) and a RAM model whose read data is
free, because ownership does not depend on the stored samples. The harness
allocates and writes as
``alr_fetch_seq`` does. An allocation comes only while the ring is idle and
no write is offered, asks for fewer slots than are free, keeps every window
within 14 slots, and either starts fresh at the write pointer or reuses the
tail of the newest window. Writes go only to the slots of the latest
allocation. Readers release windows in order, and the newest window only
once its writes have landed, because a window is released in a later slot
than its fill.

The checker follows the windows from the ring's allocation and release
ports. It keeps a mask of the slots held by live windows and a mask of the
newest fill run. A RAM
write (a queue entry leaving for its bank) must land in the fill run and
outside every slot that an older window still holds, and an allocation must
not reach into either mask. Supporting assertions let k-induction close. They
tie the masks and the checker's copy of the windows to the ring's own
descriptors, write pointer and used count, and the harness asserts that
every write waiting in a bank queue belongs to the fill run. The checker is
also bound into the alr_fetch unit testbench (its file list names it), where
its properties run as concurrent assertions on the full-size rings, and
``make test-unit-fetch`` passed with it under Verilator and the simulator.

The allocation rule is the one of the Search window document (Ring
organisation): a new run must be shorter than the number of free slots, so one
slot always stays free and the ring is never full. ``alr_fetch_seq`` allocates
only under that condition, ``alr_fetch_ring`` asserts it on every allocation
(``alloc_fits``) and checks that the used count stays below the ring size
(``never_full``), and the harness assumes exactly the same condition. The
exact-fill case is therefore excluded by design on both sides and is not
proved. At full size the rule never delays an allocation, because two windows
of at most 14 slots take 28 of ring A's 30 slots and three take 42 of ring B's
48.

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
