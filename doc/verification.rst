Verification notes
==================

Runs of the current RTL
-----------------------

The current RTL is release 1.2 with two corrections of the side-effecting read record. The
record ends at the first commit of a checkpoint whose ``snap_ack`` followed the read's
acceptance (6fe9742), and a change to fail-silent or split waits after a rollback until the
main has taken the answer of the re-run read (9713294). We ran the following on it, on an
8-core machine:

- ``.ci/run`` in a clean clone of ed31dee with an empty HOME passed in 1,419 s wall time
  (``make ci`` 1,414 s on 8 job slots) and 118 minutes of CPU, while the last 19 minutes of
  a layout on four threads ran beside it. Lint took 11 s and elab 37 s. The
  test stage passed 169 runs (the 7 unit testbenches at seed 1, the comparator's again at
  seeds 2 and 7, and 160 top-level tests at seed 1) with the 3 known failures
  ``top/can_ack_125k``, ``_500k`` and ``_1m``, in 738 s. The mutant stage ran all 87 rows
  in 620 s and 4,276 s of CPU: 83 killed, M076, M095 and M106 proved equivalent by eqy, and
  M052 waived. The five proofs passed in 347 s beside the other stages. The coverage report
  gave line 98.3 % and branch 99.4 %, with 102 cover points hit and the 8 listed in `Cover
  points`_ missed.
- After that run the port-watch code of two new test files was folded into one header
  (c9e86c8), a change of test code only. The seven tests of those files ran at seeds 1 to 3
  before and after the fold, and their logs were the same byte for byte. A second
  ``.ci/run`` in a clean clone of c381013, which holds the fold and the documents, passed
  with the same test, mutant, proof and coverage counts in 1,019 s and 124 minutes of CPU on
  the unloaded machine.
- ``make synth`` on bac479b: 69,806 cells and 8 macros, 2.08 mm2, setup +0.222 ns at the
  slow corner, hold +0.021 ns at the fast corner after 1,350 delay buffers (-0.905 ns
  before), and no port-path violation in 1,290 output bits and 3,455 paths. ``make gl-sim``
  and ``make gl-reset`` passed on that netlist. ``top/lockstep`` gave 5,784 retired, 260
  commits and 458 device writes, the counts of the RTL run, and 80 control bits were known
  from reset cycle 3.
- ``make pnr PNR_SIZE=unit PNR_UNIT=commit_buf`` on b077d50, whose commit buffer, package
  and RAM wrappers are those of the current RTL: passed, a whole run from synthesis in
  1 h 35 min on four threads (see the README). No ECO was made, and the tree has no ECO or
  metal-change script.
- The new and changed top-level tests of the read record (`The read record's life`_) at
  seeds 1 to 3, and on the RTL before the mode controller's wait (b077d50), where the tests
  of a change to fail-silent or split failed. ``make model`` passed (interval model
  25,607,795 states in 180 s on two threads, tap model 519,384 states).
- Not run on the current RTL: ``make top-seeds``, the layout of the reduced top, ``make
  pnr-gl`` and the unit layouts other than the commit buffer.

The runs below are of the release 1.2 RTL before those corrections (cf48b9c), which adds the
voting mode with a third core half and the guardian's own-frame resynchronization at the ACK
slot, on an 8-core machine that held a detailed route and a synthesis beside it:

- ``.ci/run`` in a clean clone: lint, elab, 159 tests with 3 known failures
  (``top/can_ack_125k``, ``_500k``, ``_1m``), 72 mutant rows (69 killed, M076 and M095
  proved, M052 waived) and the five proofs passed, in 2,101 s and 122 minutes of CPU. The
  coverage report failed on nine cover points that no test reaches. They are listed in
  `Cover points`_ now, and the coverage report of that run's data then passed (line 98.1 %,
  branch 99.4 %). The whole run was not repeated.
- ``make synth``: 70,171 cells and 8 macros, setup +0.222 ns at the slow corner, hold
  +0.021 ns at the fast corner after 1,345 delay buffers, and no port-path violation in
  1,290 output bits. ``make gl-sim`` and ``make gl-reset`` did not run on this netlist.
- The voting tests at seeds 1 to 3, and the CAN ACK tests at seeds 1 to 3 on RTL of this
  release before its last guardian change.

The runs below are of release 1.1, which adds the CAN FD data phase to the guardians and
drops the mode controller's comparator clear. We ran the following on it, on an 8-core
machine that held two detailed routes of four threads each for most of the time:

- ``make ci`` in a clean clone through ``.ci/run``: lint (20 s) and elab (50 s) passed, the
  test stage passed 138 tests with no known failure in 1,381 s, the four proofs passed in
  767 s beside it, and the coverage report on that run's data passed (line 98.9 %, branch
  99.2 %, all 72 cover points hit). The mutant stage ran all 76 rows in 1,725 s: 73
  killed, and M052, M076 and M095 survived. M095 was not yet waived in that clone, so the
  run ended in FAIL on it alone, and it is now proved equivalent (see `Mutants`_). The
  whole run took 3,186 s and 179 minutes of CPU. An earlier clean-clone run of the same
  RTL without the comparator testbench's port fix failed that testbench's build, which
  the fix corrects.
- ``make mutants JOBS=2``, after ``make unit-<name>`` of the seven unit testbenches, on the
  RTL before the voting mode types (d36569e), on a machine that held two layout runs: 73 of
  76 rows killed, M076 and M095 proved equivalent by eqy, and M052 waived, in 1,614 s and
  2,367 s of CPU. See `Mutants`_ for the figures before and after the changes to that
  stage. On the current RTL, where four rows have left the table with their lines, only
  the two proofs ran again (``scripts/mutants.py prove M076 M095``), and both passed.
- ``make synth``: 64,116 cells and 8 macros, 2.00 mm2. Setup is met at the slow corner with
  ideal clocks (+0.222 ns, the guardians +1.818 ns). Hold is met at the fast corner
  (+0.020 ns) after the repair of the unplaced netlist inserted 1,347 delay buffers. The
  port-path check found no violation in 1,289 output bits and 3,446 paths.
- ``make gl-sim gl-reset`` on that synthesized netlist: both passed. ``top/lockstep`` gave
  5,784 retired, 260 commits and 458 device writes, the same counts as the RTL run, and 80
  control bits were known from reset cycle 3.
- The six mutant rows M091 to M096 were drawn over the new lines of the bit timing and the
  frame tracker with ``scripts/mutants.py draw --since``, against ``unit/can_fd``, and
  committed before any run.
- ``unit/can_fd`` and ``unit/can_guardian`` passed at seeds 1 to 3 on the current RTL. The
  ten CAN FD case tests (Cases with scripted copies) passed at seeds 1 to 3 on earlier RTL
  of this release, and the three rate-pair tests at seed 1 only. The tests that the
  stronger checks of this release changed ran at seeds 1 to 4 on earlier RTL of this
  release (see Trigger cycles, stream gaps and injection cycles, and Runs at further
  seeds). On the current RTL every top-level test ran at seed 1 only, in ``make ci``.
- ``make pnr PNR_SIZE=unit PNR_UNIT=can_guardians`` on the RTL of this release before the
  entry fix of the guardian (two files changed after it): passed, see the README.
- ``make pnr PNR_SIZE=reduced`` and ``make pnr PNR_SIZE=unit PNR_UNIT=commit_buf`` ran on the
  release 1.0 RTL, see the README for their results.

Runs of the release 1.0 RTL
---------------------------

We ran the following on the release 1.0 RTL, which adds to the release before it the fixes of
the mode controller, the guardian's repeat window, fault collection and the rollback release
that the top-level tests of this release found, on an 8-core machine that held six cores in
a detailed route for most of the time:

- ``make ci`` in a clean clone, without the package installs: passed in 4,002 s on 8 job
  slots at a lower priority than the route. The stages took lint 19 s, elab 35 s, test
  1,530 s (115 passed, 0 failed, no known failure), mutants 2,388 s (70 rows, 68 killed, 2
  waived), the coverage report 29 s (line 99.0 %, branch 99.3 %, all 33 cover points hit),
  and formal 1,149 s beside them (4 proofs passed, the write-side BMC at depth 21).
- The new mutant rows M086 to M090 were drawn over the changed lines of the mode
  controller, fault collection and guardian with ``scripts/mutants.py draw --since``,
  committed, and then run. All five were killed, M086 and M087 by a new comparator unit
  case of a MODE write during a change.
- ``make synth``: 61,480 cells and 8 macros, 1.97 mm2. Setup is met at the slow corner with
  ideal clocks (+0.222 ns). Hold is met at the fast corner (+0.021 ns) after the repair of
  the unplaced netlist inserted 1,349 delay buffers. The port-path check found no violation
  in 1,289 output bits and 3,446 paths.
- ``make gl-sim gl-reset`` on that synthesized netlist: both passed. ``top/lockstep`` gave
  5,784 retired, 260 commits and 458 device writes, the same counts as the RTL run, and 80
  control bits were known from reset cycle 3. Both also passed on the synthesized netlist
  of the reduced top from the layout run.
- ``make pnr PNR_SIZE=reduced`` on the RTL before those fixes: global route without
  overflow, detailed route at 0 router violations after four iterations, antenna repair and
  the final stage unfinished (see the README). No routed netlist of the block exists, so
  the gate-level checks have not run on one.
- ``make pnr PNR_SIZE=unit``: ``synchronizers``, ``selftest``, ``mode_ctrl``, ``fault`` and
  ``tcm_tap`` passed, besides ``undo_log`` earlier. ``regs`` was stopped in its detailed
  route. The other units were not laid out.

On the RTL before those fixes we ran every top-level test that draws from the seed at
seeds 2 to 15 with ``make top-seeds``, and the unit testbenches of the rollback engine, the
undo log, the registers, the CAN guardian and the comparator at seeds 2 to 20 (see `Runs at
further seeds`_). ``top/ports_registers`` failed at seeds 5 and 12 through its own
stimulus, and ``top/cmd_ue_in_rollback`` failed at seed 7 through the design and passes
since the fix of the rollback release. On the current RTL the top-level tests ran at seed
2. On the RTL of the release before, every top-level test that draws from the seed had run
at seeds 2 to 13, the commit buffer's unit testbench at seeds 1 to 200 and the other unit
testbenches at further seeds.

Synthesis checks
----------------

``make synth`` repairs hold before timing. OpenROAD reads the mapped netlist without
placement and inserts delay buffers until every path meets hold at the fast corner, and it
keeps setup at the slow corner. The SRAM macro inputs and the TCM ports need more hold than
a flop or an input delay gives. Wires are not counted, so the layout repairs hold again on
its own clock tree.

The port-path check reads OpenSTA's reports on the repaired netlist. For every output bit
it lists every startpoint of its fan-in and checks the worst path from the inputs and the
worst path from the registers apart. Buffers, inverters and delay cells do not count. An
output outside the specification's table may carry one 2:1 mux, which synthesis may map as
two cells while the output depends on at most three signals. An output in the table may
carry the cells the table gives, from the inputs it names. A report line that the check
cannot parse fails it. We ran it on the 1.0 netlist, where it found 1,676 violations, every
known offender among them.

Runs at further seeds
---------------------

CI runs every test at seed 1. The seed also sets the random initial state of the design.
In the top-level harness it sets the device's readiness and response delays, the bit that a
planned fault flips and the draws of the tests that have a generator of their own. In a
unit testbench it sets every random choice of the stimulus and of the bus models.

``make top-seeds`` runs every top-level test whose stimulus draws from the seed at seeds 2
to 5, outside CI, on ``JOBS`` slots. These are the tests of ``TOP_TESTS`` except
``top/stall`` and ``top/ports_stall``, whose programs make no bus access and plan no fault,
the tests that set their own seed, and the tests of ``TOP_SEED_FIXED`` in the table below.
A unit testbench runs at another seed with ``make unit-<name> SEED=n``.

A test with draws of its own takes them from ``SeedDraw`` (``dv/top/draw.h``). At seed 1
every draw gives the value the test used before it drew, so the CI run and the figures of
the measured results keep their stimulus.

.. list-table:: Top-level tests that keep their stimulus at every seed
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Reason
   * - ``top/apb``
     - Register reads and writes at fixed cycles after ``rst_ni``. What it checks (the
       register map, the key and lock, and the wait states around R0) does not depend on
       the program's bus traffic, and its pins were the same at seeds 2 and 3.
   * - ``top/can_fields``, ``top/can_failsilent_others``, ``top/can_other_flags``,
       ``top/can_in_rollback``, ``top/can_repeat_window``, ``top/can_split``,
       ``top/can_masked``, ``top/can_entry_timings``, ``top/can_selftest_meet``
     - Tables of scripted frames, flags of other nodes and disagreements, each placed on
       the bit or cycle whose outcome the case checks (a field of the frame, a gap against
       FTTI, the cycle before the re-arm, a self-test injection cycle). The program is
       ``idle``, so the seed would move nothing but the initial state.
   * - ``top/beat_ue_take_stop``, ``top/cmd_take_cycle``, ``top/cmd_ue_with_mismatch``,
       ``top/corrected_together``, ``top/window_beat_ue``, ``top/window_read_meets_write``,
       ``top/window_write_behind_read``
     - The test drives the main's AXI4 port itself on the ``idle`` program and places each
       upset or request on a cycle counted from a take, a release or a window access, and
       several sweep every offset of a range. The outcome they check is defined for those
       cycles.
   * - ``top/clear_meets_event``, ``top/corrected_log_and_beats``,
       ``top/mismatch_before_rearm``, ``top/mode_write_in_mode_change``,
       ``top/mode_write_in_rollback``, ``top/replay_corrected``, ``top/reset_in_rollback``,
       ``top/selftest_failsilent_write``
     - Each case makes two events meet in one cycle or a set number of cycles apart (a
       counter clear and its event, a MODE write and a running change or rollback, a
       second mismatch and the re-arm, ``rst_ni`` in a restore, a self-test miss and the
       last handshake of a write) and checks the order that the specification gives for
       that meeting. Their programs make no bus access that the cases depend on, and their
       pins were the same at seeds 2 and 3.
   * - ``top/canfd_models``, ``top/canfd_500k_2m``, ``top/canfd_1m_5m``,
       ``top/canfd_1m_8m``, ``top/canfd_1m_8m_arbitration_loss``,
       ``top/canfd_1m_8m_other_flag``, ``top/canfd_1m_8m_third_intermission``
     - Tables of FD and classical frames, each disagreement on the field, bit or error
       frame bit whose flag timing the case checks, on the ``idle`` program.
       ``top/canfd_models`` runs the controller models without the block.

RTL with the shared slot RAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These runs used the RTL with both checkpoint slots in one RAM, before the later changes to
the guardian's repeat window, fault collection, the mode controller and the rollback
release. We built the harness once and ran ``make top-seeds`` on that build for seeds 2 to
5, 6 to 9 and 10 to 13, with two tests at a time. The run of seeds 10 to 13 was made with
``-o top-build``, so that the test changes described below did not rebuild the harness in
between. Seeds 14 and 15 ran on a rebuild with the changed test. The unit testbenches ran
one or two at a time with ``make unit-<name> SEED=n``.

On the RTL with the later changes we ran the 99 tests of ``make top-seeds`` at seed 2,
``top/cmd_ue_in_rollback`` at seeds 1 to 7, ``top/cmd_ue_in_rollback_seed7``, and
``top/ports_registers`` at seeds 1 and 12 with its seed 3 and seed 5 entries. All passed.
The unit testbenches and the other seeds did not run on it.

.. list-table:: Runs of the RTL with the shared slot RAM at further seeds
   :header-rows: 1
   :widths: 36 12 11 11 30

   * - Test
     - Seeds
     - Passed
     - Failed
     - Cause
   * - The 76 top-level tests of ``make top-seeds``
     - 2 to 5
     - 303
     - 1
     - ``top/ports_registers`` at seed 5, the test's stimulus, described below
   * - The 76 top-level tests of ``make top-seeds``
     - 6 to 9
     - 303
     - 1
     - ``top/cmd_ue_in_rollback`` at seed 7, the design, described below
   * - The 76 top-level tests of ``make top-seeds``
     - 10 to 13
     - 303
     - 1
     - ``top/ports_registers`` at seed 12, the same stimulus
   * - ``top/ports_registers`` after the change to its stimulus, and
       ``top/ports_registers_seed5``
     - 1 to 13
     - 14
     - 0
     -
   * - The 76 top-level tests of ``make top-seeds``, after that change
     - 14 and 15
     - 152
     - 0
     -
   * - ``unit/rollback``, ``unit/tcm_log``, ``unit/regs``, ``unit/can_guardian`` and
       ``unit/comparator``
     - 2 to 20
     - 95
     - 0
     -

The seeds 2 to 5 took 36 minutes and the seeds 6 to 9 took 47 minutes, next to the unit
runs and other builds at a load average of about 20. The seeds 10 to 13 took 17 minutes
without the unit runs, and the seeds 14 and 15 took 16 minutes beside a build. A unit run
took under 5 s, except ``unit/can_guardian`` (20 to 50 s) and ``unit/tcm_log`` (90 to
310 s).

``top/ports_registers`` failed at seeds 5 and 12 in its corrected slot word case, with
CNT_CORRECTED at 0 and IRQ_CORRECTED clear. At seed 5 the test flipped a bit of word 5 in
the slot of the last commit (slot 1, sequence 7) in cycle 3327 and planned a checker retire
fault in the same cycle. A checkpoint was still open, and its commit (slot 0, sequence 8)
fell in cycle 3329, which was the rollback's S. A mismatch with D at L+6 or later leaves
the commit standing (Checkpoints, Sequence), so the rollback restored slot 0, which held no
flipped bit, and the design counted nothing, as the specification requires. The test now
flips the bit only while no checkpoint is open, and a commit between the flip and the
rollback fails it as a stimulus error. The changed test ran on a second build of the
harness, made from the same RTL, and passed at seeds 1 to 13. We did not trace seed 12,
which failed the same two checks and passes after the change. ``top/ports_registers_seed5``
keeps the seed. The corrected case of ``top/slot_upset_single`` has the same exposure and
did not fail at these seeds.

``top/cmd_ue_in_rollback`` failed at seed 7 in its case with an uncorrectable command behind
four writes of 12 beats. The rollback started in cycle 15034, and the committed writes
drained during it. The uncorrectable command reached fault collection in E = 15147, the
cycle in which the main took its last restore word. ``rst_req_o`` rose in 15148, the half
resets followed in 15149 and ``halt`` never fell, as the specification requires (Held
command check). In 15149 the rollback engine's assertion ``a_release_after_reset`` failed,
and IRQ_STATUS read after the case had IRQ_RB_DONE set, which only a rollback release may
set (Reset request and interrupt). Every other check of the case passed, so the fault was
in the design. The test passed at seeds 1 to 6 and 8 to 13 on that RTL, and
``top/cmd_ue_in_rollback_seed7`` keeps the seed. After the rollback was changed to report
no release when a fatal fault stops it in its release cycle, the case meets the same
cycles (rollback start in 15034, ``rst_req_o`` in 15148) and the test passes at seeds 1 to
7. The test now reads IRQ_STATUS in the tail of every case, which is shortened by the two
cycles of the read, so every later case keeps its cycles. IRQ_RB_DONE must be set exactly
when the main's ``halt`` fell after the rollback start and before ``rst_req_o`` rose. The
cases printed the same cycles at seeds 1 and 7 as before the read was added, and the seed 7
case (``rst_req_o`` in 15148) reads the bit clear.

39 of the 76 tests printed the same output at all twelve seeds from 2 to 13. Among them are
the CAN flag tests, ``top/rollback_full``, ``top/log_ue`` and ``top/ports_tcm_rollback``,
whose printed cycles did not move with the seed. For these the further seeds change the
initial state and the bus delays, not the events they measure.

On the current RTL 62 of the 99 tests of ``make top-seeds`` printed the same output at
seeds 2 and 3. For the 47 of them that we did not change we also compared the pins that
``TOP_TRACE`` prints in every cycle from the end of the first reset. They differed in 21
tests, where the seed moves the bus delays or the bits of planned faults, and those stay
in ``make top-seeds``. The 25 whose pins were the same are in the table above. These tests
now draw from the seed:

- ``top/can_1m``, ``top/can_500k``, ``top/can_125k``, ``top/can_eof_last_bit`` and
  ``top/can_failsilent``: the channel, the frame's ID, length and data, the copy that flips
  and, except in ``top/can_eof_last_bit``, the flipped bit from the ID to the last CRC bit.
- ``top/can_checker_only``: the channel, the frame and its start within one bit time, which
  moves the checker copy's SOF against the guardian's free-running timing.
- ``top/can_after_entry``: the channel, the frame and the flipped main bit (1 to 12).
- ``top/split_to_lockstep``: the channel, the frame, and the bit and cycle of the frame in
  which MODE is written.
- ``top/rollback_full``: up to 64 cycles with the log full before the fault, its slice
  (READY, RETIRE or TCM) and, for READY and RETIRE, its half. The test now fails as a
  stimulus error unless the main stalls in every one of those cycles and nothing commits,
  because with up to 400 cycles the open checkpoint committed first at seed 4 and the
  rollback replayed far fewer than 1,024 entries.
- ``top/log_ue``: 400 to 2,400 cycles before the flips and the slice of the mismatch.
- ``top/mismatch_in_rollback``: the cycle and slice of the first mismatch, and the second
  one from 4 to 34 cycles after ``main_rst_no`` rises.
- ``top/reset_mid_ckpt``: the streamed word (16 to 94) after which ``rst_ni`` comes, and its
  length (3 to 10 cycles).
- ``top/ports_tcm_rollback``: up to 3,000 cycles skipped before the search for the
  handshake pair, in each of its two cases.
- ``top/entry_timeout``: the stuck channel and ENTRY_TIMEOUT (2,000 to 8,000 cycles).
  ``top/entry_timeout_seed2`` keeps the stimulus of seed 1 with the bus delays of seed 2.
- ``top/ar_held_rollback`` and ``top/rb_repeat``: the run before the held read or the stuck
  retire bit (1,500 to 6,000 and 2,000 to 5,000 cycles).
- ``top/slot_upset_single`` and ``top/slot_upset_double``: the word and the bits flipped in
  the committed slot.
- ``top/rollback_one_entry``: up to 3,000 cycles before the software checkpoint, and the
  slice of the mismatch.
- ``top/can_after_reset`` is new and draws the reset length, the frames and their start
  bits.

On the current RTL with these changes we ran all 108 tests of ``TOP_TESTS`` at seed 1
(``top/selftest_stuck_bit`` on its stuck-net build) and the 21 changed tests at seeds 1 to
4, one or two at a time. All passed. At seed 1 every changed test other than the new one
printed what it printed before, apart from the new detail of ``top/rollback_full`` and
``top/can_after_entry`` and the line that names the drawn channel and bit in the CAN flag
tests. At seeds 2 to 4 the drawn values showed in the output of the CAN flag tests,
``top/can_checker_only``, ``top/can_after_entry``, ``top/entry_timeout``,
``top/ports_tcm_rollback`` and ``top/rollback_full``. The other changed tests print no
drawn value, and their printed lines stayed the same. A first version of the harness's Held rule, which failed a
disagreement inside the range as a stimulus error, failed ``top/detect_fields_failsilent``,
``top/fatal_causes_together`` and ``top/can_selftest_meet`` at seed 1, because these tests
flip a copy's TX once STATUS shows the channel Armed. We did not run ``make top-seeds``
whole, or the unit testbenches, on this change.

Other runs
~~~~~~~~~~

The top-level rows and the unit rows down to ``unit/tcm_log`` of this table used the RTL
before the shared slot RAM. The row after them names its own RTL, and the last two rows
are runs of the commit buffer's unit testbench on later RTL, described below.

.. list-table:: Other runs at further seeds
   :header-rows: 1
   :widths: 36 12 11 11 30

   * - Test
     - Seeds
     - Passed
     - Failed
     - Cause
   * - The 62 top-level tests of ``make top-seeds``
     - 2 to 5
     - 248
     - 0
     -
   * - The 62 top-level tests of ``make top-seeds``
     - 6 to 9
     - 246
     - 2
     - ``top/cnt_corrected_clear`` at seeds 6 and 7, the test's stimulus, described below
   * - ``top/cnt_corrected_clear`` after the change to its stimulus
     - 1 to 9
     - 9
     - 0
     -
   * - The 62 top-level tests of ``make top-seeds``, after that change
     - 10 to 13
     - 248
     - 0
     -
   * - ``unit/commit_buf``
     - 1 to 200
     - 200
     - 0
     -
   * - ``unit/commit_buf`` after the change to its data check
     - 1 to 200
     - 200
     - 0
     -
   * - ``unit/rollback``, ``unit/regs`` and ``unit/can_guardian``
     - 2 to 21
     - 60
     - 0
     -
   * - ``unit/comparator``
     - 2 to 21
     - 12
     - 8
     - random upsets in rollback mode, the testbench's self-test model at seeds 7, 11, 14
       and 17, described below
   * - ``unit/comparator`` after the change to its self-test model
     - 2 to 21
     - 16
     - 4
     - random upsets in rollback mode at seeds 2, 13, 18 and 20, the testbench's self-test
       model, described below
   * - ``unit/comparator`` after the second change to its self-test model
     - 1 to 30
     - 30
     - 0
     -
   * - ``unit/tcm_log``
     - 2 to 7
     - 6
     - 0
     -
   * - ``unit/commit_buf`` on the RTL and testbench of the held command check, before the
       page parity
     - 3
     - 0
     - 1
     - the testbench's data check, described below
   * - ``unit/commit_buf`` with the held check results expected in their own E, described
       below
     - 1 to 60
     - 49
     - 11
     - an uncorrectable beat's place among the 20 checked beats, described below
   * - ``unit/commit_buf`` after that rule was settled
     - 1 to 60
     - 60
     - 0
     -

A top-level run of four seeds took about 38 minutes with two tests at a time and 19
minutes with three, on a machine that was running other builds at a load average of about
20. One run of the unit
testbench takes 2 to 7 s.

``top/cnt_corrected_clear`` flips the command and the beat of every held write and clears
CNT_CORRECTED while corrections still wait to be added. At seeds 6 and 7 it found no
correction waiting at the clear and failed its stimulus check. At seed 6, writes 36 to 66
had been accepted before a ``snap_ack`` and write 67 after it, so the first 31 left after
the commit in cycle 563, back to back from 569 to 599, and write 67 only after the next
commit, in 679. The test waited for write 67 before it read the counter, and by then the
corrections of the others had all been added. The design released each write after the commit of its own
interval and counted every correction once, at one per cycle, as the specification gives
it (Writes in rollback mode, Registers). The test now flips only the held writes of the
oldest interval, and ``top/cnt_corrected_clear_seed6`` keeps the seed.

Before the page parity, the unit testbench failed at seed 3 with wrong R data in random
rollback traffic with corrected beats and commands, and the fix of the R register did not
change that. We ran that RTL and its testbench at seed 3 again, with and without the fix,
and both runs failed in cycle 58,323 in the same way. A committed write of four beats to
0x1000_0030 left on ``axi_req_o`` in cycle 58,302 and had its bus B in 58,314. A read of
0x1000_0048, the word of the write's last beat, was accepted at the main's port in 58,306
and issued in 58,308, before that B, and it returned the data from before the write. The
testbench's page check skips only a write with a flipped stored page bit, and it raised no
error, so that write had one. On that RTL such a flip let a read pass. The testbench
allowed the read in its page check but still expected the write's data, so the cause was
the testbench.

On the current RTL one flipped page bit holds every page, but two flipped page bits of one
write still pass the parity check and can let a read pass it (see the limits under Held
command check in the interface specification), and the testbench had the same gap for them.
A read that passes a write whose page flips cancel in the parity is now not checked for
data. The unit case "read of the word of a write with two flipped page bits" failed with
wrong R data on the current RTL before that change, and it passes with it.

The commit buffer's unit testbench used to count the corrections of a held write when it
left, and at an uncorrectable beat it dropped the corrections of later writes whose
commands had been taken before the beat's E. It now works out the take cycle of every held
command and the read cycle of every held beat from the Held command check and Held beat
check sections, the room for 20 checked beats included, and expects each correction and
uncorrectable result in its own E. We added these cases, ahead of the random command cases,
which therefore draw other numbers than before at every seed:

- "command behind an uncorrectable beat", in both lockstep modes, puts the uncorrectable
  beat 0 to 4 beats before the end of a 5-beat write, with one or two flipped bits in the
  command of a one-beat write behind it. In rollback mode that command is taken in E-4 to
  E-1 of the beat, so its result comes two cycles before E, one before, in E and one
  after, and in E it is not taken. Two uncorrectable results in one cycle show as one.
- "commands of a run of writes behind an uncorrectable beat" has the commands of an error
  burst, a window write and two bus writes taken in E-4 to E-1 behind a bad single beat,
  each with one corrected bit, and the command of the fifth write not taken in E.
- "command behind an uncorrectable beat with 20 beats waiting" holds the bus AW, so 20
  read beats wait from the read of a bad first beat in c. The bad beat's write has one more
  beat, read in E = c+3, and the command of the one-beat write behind it is taken in E-1
  and its correction counts.
- "random traffic up to an uncorrectable beat", in both lockstep modes, runs eight times
  from reset with corrected beats and commands to the bus and the window until a write
  with an uncorrectable beat stops the release.

Our first version counted a window beat against the 20 checked beats until the end of its
access cycle, and the cases "uncorrectable last beat of a CAN write, rollback" and
"uncorrectable last beat behind waiting writes, fail-silent" then expected the result one
cycle late at seeds 1 to 3. The Held beat check section now states that a window beat
counts as carried at the end of the cycle before its access is presented, as a bus beat
enters the W register, and with that rule every case passes.

For the runs at seeds 2 to 60 we built the testbench once with ``make unit-commit_buf
SEED=1`` and ran its binary with ``+seed=n``, which is the run step of that target. The
first run of seeds 1 to 60 failed at seeds 6, 14, 16, 23, 29, 44, 45, 51, 52, 57
and 60, each time in the random case with one correction of a command that the testbench
did not expect, right after an uncorrectable beat. At seed 6 a window write's bad first beat
was read in cycle 56489 (E = 56492) while 20 read beats waited. The testbench kept the bad
beat in that count, as it never leaves, so the write's second beat could be read only in
56493 and the command of the next write, which had one flipped bit, was never taken. The
RTL took that command in 56491 and counted it. The Held beat check section now states the
RTL's rule: an uncorrectable beat stops counting at the end of the cycle before its E. The
testbench follows it, and the 20-beat case above holds it at seed 1.

The comparator's unit testbench failed at seeds 2, 7, 11, 13, 14, 17, 18 and 20, always in
its random upsets in rollback mode, where self-test runs start at random beside upsets,
rollbacks and fatal faults. At seeds 7, 11, 14 and 17 the testbench expected the injection
to walk across the slices and guardians while the design injected nothing. Its model took a
start in the cycle of a rollback start, which ends the self-test before its first injection
(Self-test, Misses in the interface specification). The model now takes no start in that
cycle, and ``unit/comparator_seed7`` keeps the seed.

At seeds 2, 13, 18 and 20 the testbench reached the last check of a run and then waited for
a self-test done that the design never gave. At seed 2 the run started in cycle 60956 and
made its last check (guardian channel 3) in cycle 60971. An upset compared in cycle 60969
on another slice started a rollback in cycle 60971 as well. The design makes that check and
cancels the run a cycle later, so no done follows, but the model had counted the run as
finished at its last check and did not let the rollback start end it. The interface
specification now states the design's behaviour (Self-test, Misses): a rollback start or
fatal fault in any cycle from the one after ``snap_ack`` up to and including the last check
ends the self-test without a pass. The model now drops its wait for the done when the
rollback start or fatal fault is in the cycle of the last check. A rollback start one cycle
later still lets the done through, which is harmless because the checkpoint has been
abandoned by then. An earlier attempt that dropped the wait for every rollback start after
the last check made five other seeds fail for that reason.

Two directed cases now hold both cycles: a self-test start in the cycle of a rollback start,
and a rollback start in the cycle of the last check. They run ahead of the random cases, so
those now draw different numbers at every seed. At seed 2 the case "guardian self-test in
every channel state" had also found no injection in the restart state within its 16
recoveries. This is a gap of the stimulus, since a channel stays in restart for only four
cycles. The case now allows up to 48 recoveries and stops at the first that completes the
sweep. At seeds 1 to 30 it needed at most nine, and it put 1 to 4 injections into the
restart state at each seed. We did not check whether 48 recoveries would have completed the
sweep on the old random stream of seed 2. ``unit/comparator_seed2`` and
``unit/comparator_seed7`` keep their seeds and pass.

Earlier RTL
~~~~~~~~~~~

We ran every test of ``TOP_TESTS`` once at seeds 2, 3, 4 and 5 with the command line that
``make top-seeds`` had then and two tests at a time, on four earlier versions of the RTL.

.. list-table:: Runs at seeds 2 to 5
   :header-rows: 1
   :widths: 46 14 40

   * - RTL
     - Runs
     - Failed
   * - Release 1.0
     - 160 (40 tests)
     - none
   * - Release 1.0 with the commit buffer's readies, responses and system master, the APB
       response and ``irq_o`` taken from registers
     - 160 (40 tests)
     - 26, of which 2 only at seed 2
   * - The above with the TCM write tap from registers, and the tests of the port timing
       and of the held writes
     - 220 (55 tests)
     - 23, of which 1 only at seed 2
   * - The above with the held command check and the commit buffer fixes
     - 228 (57 tests)
     - 1, ``top/ports_registers`` at seed 3

Of the 26 failures on the second RTL, 24 come from six tests that fail at seed 1 as well:
``top/faults_rollback``, ``top/faults_failsilent``, ``top/held_beat_upset``,
``top/selftest_miss_rollback``, ``top/selftest_stuck_bit`` and
``top/selftest_failsilent_write``. Each expects ``irq_o`` one cycle earlier than the
specification now gives it. Two failed only at seed 2:

- ``top/entry_timeout``. In split mode the main presented a write in the cycle in which
  ``snap_req`` of the mode-change checkpoint rose. The write waited at the port through the
  ``snap_ack``, so it belongs to the next interval, and it was accepted in the cycle after
  and passed to the bus. The lockstep entry then restored the main to the snapshot, the
  main presented the write again, and the device saw it twice. ``top/entry_timeout_seed2``
  runs the test at seed 2 and fails until this is resolved.
- ``top/selftest_checkpoints``. The test read CNT_COMMIT while a commit fell in the read's
  setup cycle and counted that commit, which the specification returns only with the next
  read. The test now counts the commits before the setup cycle. It passes at seeds 1 and 2,
  and ``top/selftest_checkpoints_seed2`` keeps the seed.

On the third RTL the tests that expected ``irq_o`` one cycle early had been corrected. Of
the 23 failures, 22 come from tests that fail at seed 1 as well:
``top/ports_same_doubleword``, ``top/ports_mode_change_write``, ``top/held_cmd_upset``,
``top/release_bound`` and ``top/entry_timeout_seed2`` at every seed,
``top/ports_rollback_sweep`` at seed 4 and ``top/ports_registers`` at seed 3. The one
failure that is seen only at a seed other than 1 is ``top/entry_timeout`` at seed 2, the
duplicated write above.

On the RTL before the side-effecting read compare ``top/ports_registers`` failed at seed 3
alone. CNT_TORN read 0 where the test predicted one torn slot at a rollback start. The cause
was the test's model, as described under `Side-effecting reads, held responses, pages and
window bursts`_, and ``top/ports_registers_seed3`` keeps the seed and now passes.
``top/selftest_stuck_bit`` ran with the build folder of its stuck copy.

Protocol models
---------------

The two Rumur models run with ``make model``, outside CI. Each is translated with
``rumur``, compiled with ``-O2 -mcx16`` and run to completion. Both finish inside five
minutes with two threads.

.. list-table:: Model runs
   :header-rows: 1
   :widths: 16 46 14 14 10

   * - Model
     - Size
     - States
     - Rules fired
     - Time
   * - ``interval.m``
     - 2 doublewords, data values 0 to 2, 2 log entries (high water 1), 1 held write,
       2 stream words, 7 program operations with 2 side-effecting reads, up to 2 reads of
       one ID on the bus, up to 3 mismatches, RB_LIMIT 2, up to 2 voluntary checkpoints,
       up to 2 uncorrectable upsets of held commands or beats with at most 3 mismatches
       and upsets together, each side-effecting read's AR fields as programmed or upset
       (an upset counts among the 3 mismatches), one MODE write to fail-silent at any
       point in runs without such upsets, one reset per run
     - 25,607,795
     - 68,694,068
     - 180 s
   * - ``tap.m``
     - 2 doublewords of two one-bit byte lanes, every strobe pattern, 2 log entries,
       sequence numbers modulo 4, up to 4 stores and one rollback per run
     - 519,384
     - 10,582,960
     - 30 s

Both figures are from one ``make model`` run with two threads (``RUMUR="rumur --threads
2"``), next to other builds on an 8-core machine. It took 219 s in all and found no error,
and every liveness constraint held. The tap model has not changed since release 1.0. The
weakened copies named below ran with one thread, so their state counts repeat. All but the
copy with the earlier mode-change rule were run before the interval model had the mode
change, and their counts are those of that version.

The first version of the interval model with the MODE write, which kept the upsets of
held writes in every run and the log and checkpoints in fail-silent mode, was stopped
after 15 minutes and 175 million states. We therefore took the upsets of held writes out
of the runs that write MODE, because they do not touch the record. The model also drops
the log at the mode-change commit and takes no checkpoint after it, because nothing is
rolled back in fail-silent mode.

The interval model issues a side-effecting read only once the comparator has cleared it,
and a mismatch in the wait drops it with no record. The record keeps the AR, and a re-run
read with an upset AR escalates to fail-silent, before or after the record is filled. A
response shown at the rollback start or at a fatal fault stays shown until the main's
handshake or the half reset, and a handshake in that window answers nothing. Its
invariants say that a waiting read has no record and is not on the bus, that the record
keeps the AR as programmed, that nothing is shown to a main in reset and that no read with
an upset AR reaches the device. Two weakened copies, not in the repository, show that these
checks bite. A copy that issues the read at its acceptance fails the record invariant
after 311,266 states. A copy that takes a handshake after the rollback start as the answer
from the record ends the interrupt mask before the re-executed read, after 1,455,126
states.

The main of the interval model can take its snapshot after its side-effecting read has
been accepted and before it takes the answer, in the compare wait or while the read is on
the bus. That shadow follows the read and holds the value the read returns, so a restore
of it does not present the read again. The program has a second side-effecting read with
the same AR fields after the two stores, which is the next read of a path re-executed from
such a checkpoint. The record lives until the first commit of a checkpoint whose snapshot
came after the read's acceptance, and after a rollback until the first such commit after
the re-run read's acceptance. No AR is accepted while ``snap_req`` is 1. The bus keeps up
to two reads in AXI order, so a read issued after a rollback can find the response of the
earlier read still due. A read whose record has gone is answered as an ordinary one, and
its response is discarded after a rollback.

For the record the model also checks the following:

- A read is taken as the re-run of a record only when it re-executes the record's own
  read, whether its AR fields match or not.
- The main receives the data of its own read.
- The k-th read to reach the device is the program's k-th side-effecting read. Each read
  therefore reaches the device at most once in a run, and exactly once in a run that ends
  without a fatal fault or reset. A read re-executed after a rollback to a checkpoint whose
  snapshot came before it is answered from the record. A read after the snapshot of the
  restored checkpoint is a new read and must reach the device, even with the AR fields of
  an earlier one.
- A record never outlives the first commit of a checkpoint whose snapshot came after its
  read's acceptance.
- ``main_irq_o`` stays masked until the main takes the answer from the record, also when a
  commit has freed the record before that.

A copy with the earlier rule, which freed the record only at a commit whose snapshot
followed the main's answer, fails the invariant on the record's life after 1,043,595
states. Its trace runs the program up to the first side-effecting read, which is accepted
and issued. A voluntary checkpoint takes its snapshot while the read is on the bus and
commits, and the record lives on. With that invariant taken out, the copy goes on to the
failure that the stale record causes. A mismatch restores the checkpoint, which follows
the read, yet the record is pending. The main runs the two stores and presents the second
read, and the buffer takes it for the re-run of the first. The shortest trace presents it
with differing AR fields, which is fatal (2,829,549 states). With the re-run check taken
out as well, the bus answers the first read before the snapshot, and the second read is
answered from the record with the first read's data (3,669,275 states).

Two more copies show that the new checks bite. A copy that ends the interrupt mask at the
commit that frees the record fails the mask invariant after 2,828,417 states. There the
re-run read has been answered from the record, and a checkpoint snapped after it commits
before the main takes the answer. A copy that frees the record at the first commit after
its issue fails after 3,960,517 states. A checkpoint snapped before the read commits after
the issue, and a rollback to it lets the re-executed read be accepted as a new one while
the first is still on the bus.

The mode change of the interval model is one MODE write to fail-silent per run. It comes
at any point, before or after a read's acceptance, during a rollback that finds a record,
between the release and the re-run read, or after the main has taken the answer. The
change waits while a rollback runs and while the main's interrupt mask of a read record is
on, and then requests its checkpoint with the main halted from ``snap_ack`` to the commit.
A rollback abandons that checkpoint, and the change waits again. After the commit the
buffer has no record, a mismatch is fatal, and a side-effecting read waits only for its
compare, so it may reach the device ahead of a committed write still in the release
stages. The liveness property requires the change to be done at the end of a run that is
not cut short by a fatal fault or reset. Cover statements show a rollback while the change
waits for the re-run read, a rollback that abandons the mode-change checkpoint, a MODE
write during a rollback that found a record, and a mode-change commit that frees a living
record.

A copy with the earlier rule, under which the change waited only for a rollback, fails
after 4,052,286 states and 43 rules. The first side-effecting read is accepted and issued,
and a mismatch rolls back to the checkpoint before it, so the record is pending. MODE is
written after the release, and the change starts at once. The main acknowledges the
mode-change snapshot before the read, the commit clears the record, and the restarted main
presents the read in fail-silent mode, where it is accepted as a new read. It fails the
invariant that a read waiting for its compare is not on the bus, because the first issue
of the same read is still there. With that invariant taken out, the copy fails the check
that each side-effecting read reaches the device once (5,371,131 states, 46 rules). There
the device answers the first read before the mismatch and the re-run read a second time.
A third copy, which also allows the MODE write only during a rollback, fails the same
check (5,436,254 states, 47 rules) with the write in the rollback's drain. This is the
case of ``top/se_record_mode_change``. The model with the current rule passes, as the
table above shows.

The interval model fires its rules one at a time, so two requests in one cycle appear in
both orders. The cycle-level collisions of the store path are left to the tap model.

The release of a held write runs in three steps, as the specification describes it. The
command is taken once the write may leave, it is decoded in a stage of its own, and then
the beats are read and checked before the AW is presented. A later command can be taken
and decoded while the beats of the write before it are checked. An upset makes a stored
command or beat uncorrectable at any time while the write is held, and a beat also while
its command waits in the stage. The model checks that a write with an uncorrectable word
never reaches the bus, that nothing after the first uncorrectable word in release order
leaves, that every write taken before it leaves, and that the release stops only in a
fatal state with a cause. Cover statements show that each of these meets a rollback, an earlier
fatal fault and an older write whose beats are still checked, and that a rollback drops
writes with an uncorrectable word before they are read.

We had to decide these things the model needs and the specification leaves open:

- A re-run read with a differing AR escalates whether or not the record has been filled.
  Both orders are safe, and the model allows either.

- The shadow of a snapshot taken while the read is outstanding holds the value that the
  read returns, and its stream does not wait for the answer. The specification leaves the
  shadow to the core. This lets the commit that frees the record come before the bus or
  the main has answered the read.
- A fatal fault drops every write not yet released. The model drops uncommitted writes at
  once, and it lets the committed writes whose command has not been taken either be
  dropped or leave, so both readings of "released" are checked.
- The model frees a held write's place when its command is taken, earlier than the
  specification's entry rule, so a younger write can be accepted while an older one is
  still in the release stages.

The models leave out the following, which the tests cover instead:

- split mode and voting, every mode change other than one from rollback mode to
  fail-silent, a second MODE write, and the pending bit,
- the log, the checkpoints and the page rule of fail-silent mode,
- uncorrectable upsets of held writes in a run with a MODE write,
- the cycle timing of the mode controller, such as the request of the change's checkpoint
  two cycles after the main takes the answer from the record,
- ordinary reads, reads of more than one ID, the per-ID discard of late responses and the
  page rule for reads that are not side-effecting,
- a second side-effecting read presented before the first one is answered, because the
  model's main waits for a read's data before its next instruction (though not before its
  next snapshot), which ``top/se_second_read`` covers,
- the commit of a checkpoint that snapped in a read's compare wait before that wait ends,
  which cannot happen because the wait is four cycles and a checkpoint takes longer,
- bursts, the beat space of the buffer, the entry rule of the command store, the
  20-beat read limit and the SLVERR cases,
- the CAN guardians, the CAN window and the self-test,
- slot and log upsets, CRC and SECDED (a slot is modelled as valid or torn),
- single upsets of held commands and beats, which change only a count,
- the replay's SECDED stage, which lengthens the replay pipeline without adding a
  forwarding path,
- the timing of the error pin, the interrupt, the registers and the release stages,
- the cycle timing of the compare wait of a side-effecting read (an upset AR is taken to be
  flagged before the clear, and the tests check that the wait covers the pin latency),
- upsets of AR fields inside the buffer after acceptance, and a re-run read to another
  address that is not an upset, which a one-bit AR cannot tell apart from an upset,
- the B register form of the response hold, because the model answers writes at
  acceptance, and the checker's delayed copy of responses.

Directed tests from the models
------------------------------

Each counterexample that a model produced, on the design or on a weakened copy of it, is
listed below with the test that covers it. Where only random traffic reaches the case, the
table says so, and "none yet" marks a case that no test covers.

.. list-table:: Directed tests
   :header-rows: 1
   :widths: 48 22 30

   * - Case
     - Model
     - Test
   * - Full buffer whose writes are all committed and draining against a slow bus. No
       further checkpoint may start until an uncommitted write waits.
     - interval
     - ``dv/unit/commit_buf`` (full buffer of committed writes requests no checkpoint)
   * - Side-effecting read accepted while a checkpoint snapped before it is in progress.
       That checkpoint commits after the answer, then a mismatch. The device sees one read.
     - interval
     - ``dv/unit/commit_buf`` (record outlives a commit whose snapshot came before the
       answer)
   * - Side-effecting read after two held writes. The device sees the read after both
       writes have completed.
     - interval
     - ``top/se_read_after_writes``, ``top/se_read_after_writes_rollback`` (mismatch while
       the read is held, held behind released writes, and outstanding)
   * - Rollback while a record waits for its re-executed read, with an interrupt raised.
       The halves see no interrupt until the read is answered.
     - interval
     - ``dv/unit/commit_buf`` (interrupt mask from the cycle after the rollback start),
       ``top/irq_rollback``
   * - Rollback with uncommitted writes held. None of them reaches the bus.
     - interval
     - ``dv/unit/commit_buf`` (commit and rollback at every offset, rollback at every
       cycle around a commit)
   * - Snapshot acknowledged one cycle after a store whose log append is still in flight,
       then a rollback to it.
     - interval, tap
     - ``dv/unit/tcm_log`` (snapshot offsets), ``top/high_water``
   * - Log at 1,023 live entries with stores in flight.
     - tap
     - ``dv/unit/tcm_log`` (full log)
   * - Two partial stores to one doubleword in back-to-back cycles, then a load.
     - tap
     - ``dv/unit/tcm_log`` random traffic on a few hot doublewords with partial strobes
   * - Rollback one cycle after a store was accepted, so its append is still in the tap
       when the rollback starts.
     - tap
     - ``dv/unit/tcm_log`` random rollbacks under traffic
   * - Uncorrectable beat of a write while the command of the next write waits in the
       stage, on a copy that lets that command go on. The next write leaves after the stop.
     - interval
     - ``top/held_cmd_upset`` (command of write 5 and last beat of write 4)
   * - Uncorrectable command, on a copy that keeps taking later commands. A later write
       leaves after the stop.
     - interval
     - ``top/held_cmd_upset`` (double upsets in the youngest write, fail-silent oldest of
       round 1)
   * - Side-effecting read accepted while a committed write is still in the release stages,
       on a copy whose read rule looks only at the bus. The read reaches the device before
       that write.
     - interval
     - ``top/se_read_after_writes``, ``top/se_read_after_writes_rollback``
   * - Side-effecting read issued before its compare, on a copy. A read with an upset AR
       reaches the device and its record keeps the upset AR.
     - interval
     - ``top/se_read_upset``
   * - A handshake of the main after the rollback start taken as the answer from the
       record, on a copy. The interrupt mask ends before the re-executed read.
     - interval
     - ``top/ports_response_hold`` (a handshake in each cycle from S to the half reset),
       ``top/irq_rollback`` (mask up to the answer from the record)
   * - Snapshot while an accepted side-effecting read is on the bus, on a copy that frees
       the record only at a commit whose snapshot followed the answer. After a rollback to
       that checkpoint the next side-effecting read is taken for the re-run of the first.
       It is answered with the first read's data, or it is fatal when its AR fields
       differ.
     - interval
     - ``top/se_record_after_snapshot_same``, ``top/se_record_after_snapshot_other``,
       ``top/se_second_read``, ``dv/unit/commit_buf``
   * - Commit that frees the record after the re-run read was answered from it and before
       the main takes that answer, on a copy that ends the interrupt mask at the commit.
     - interval
     - none yet
   * - MODE write to fail-silent during or after a rollback that left a record pending, on
       a copy whose change waits only for the rollback. The change commits before the
       re-run read and clears the record, and the re-run read reaches the device a second
       time.
     - interval
     - ``top/se_record_mode_change``

Formal proofs
-------------

``make formal`` runs the four SymbiYosys proofs in ``formal/``, two at a time, with every
task under a 2,700 s time-out. A proof passes only if each of its tasks passes. A failed
induction, an undecided result or a time-out fails it. Each harness states its properties
twice, as immediate assertions for the solver and as concurrent SVA, which Verilator
elaborates in the same run. Run times below are from one ``make formal`` on a loaded
8-core machine, which took 3 min 55 s. The longest task is the write side BMC at 229 s.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 13 32 43 12

   * - Proof
     - Design and size
     - Result
     - Run time
   * - ``tcm_log``
     - Write tap and undo log, 2 log entries (high water 1), 4 TCM doublewords with one
       free bit per byte
     - Proved by induction of depth 2 (smtbmc with bitwuzla), with the replay decoder cut.
       The SECDED round trip is proved on its own. A BMC of depth 14 keeps the real
       decoder in the loop.
     - 78 s
   * - ``cb_write``
     - Commit buffer write side with the held command store in rollback mode, 2 writes,
       4 beats, bursts of up to 2 beats
     - Bounded at depth 21 (abc bmc3), with the beat and command decoders cut and one
       flipped page check bit per held write. The SECDED round trip is proved on its own.
     - 429 s for the BMC and 556 s for the cover, on a loaded machine
   * - ``can_guardian``
     - One guardian channel with its frame tracker in a lockstep mode, both parameter sets
       with a time quantum of up to 2 clocks and segments of up to 2 quanta
     - Proved (abc pdr). The cover reaches a whole flag in step 72 of 76.
     - 22 s for the proof and 233 s for the cover, run alone
   * - ``detect``
     - Comparator and fault collection in either lockstep mode, self-test injections in
       any cycle
     - Proved (abc pdr)
     - 9 s

Undo log
~~~~~~~~

The induction needs the state of the tap and the log tied to the reference. We state that
as invariants, which are asserted and proved with the properties:

- the sequence, base and mark registers equal the reference,
- the tap stages hold the accepted request with its old doubleword, and the TCM equals the
  reference except at the address of a store still in the tap,
- every live entry that has left the tap is in the log RAM, written by an append since
  reset,
- the replay pipeline holds the entries below the next sequence number in order, without
  holes once it has started, and its remaining cycles fit the replay bound.

The solver cannot carry the SECDED check bits through the RAM within the time-out. The
``prove`` task therefore cuts the outputs of the replay decoder and assumes that it returns
the payload of its word without a flag. The ``codec`` task proves that round trip for the
zero payload and every payload with one bit set. Both the check bits and the syndrome are
XORs of constant columns, so the syndrome of an encoded word is linear in the payload and
the round trip holds for every payload. The invariants show that the replay reads only
words that an append wrote. The ``bmc`` task runs the real decoder to depth 14, which
reaches a replay of a full log (the cover hits it in step 13).

Commit buffer write side
~~~~~~~~~~~~~~~~~~~~~~~~

This proof stays bounded. We did not write the invariants for an induction, which would
have to cover every beat in the check pipeline and the 6-place stage FIFO and the seven
queue pointers. The depth must cover a full buffer filled and drained. With two writes of
two beats, both accepted before the first is answered, the cover reaches the second B
response in step 15. With the registered ports and the command decode stage the cover
reaches the full fill and drain in step 20, so depth 21 covers it with no cycle to spare.
Depth 22 passed once but took 476 s of engine time.

The page rule is proved under one upset per held write. The ``bmc`` task cuts the stored
pages, page parity bits, error-burst flags and both copies of the split flags where the
page lookup reads them, and both copies of the finished flags, which also free the head
entry. For every write from its acceptance to its bus B it assumes that at most one of
these bits differs from the value written, in any cycle, and that the finished copies of
every other entry agree. The split flag restored from its copies drives the fill side and
the release, so the other properties also show that one flipped split copy leaves the
release unchanged. On the current RTL the BMC passed depth 21 in 1,800 s of wall-clock time
(847 s of process time) on a machine with a load average of 15 to 22, and the cover and
the codec proof passed. Run beside it on the same machine, the proof before this change
took 1,031 s to reach depth 18, the same as the extended one (1,056 s), so the extension
costs no run time of its own. Under that load, though, the BMC exceeds the 1,200 s task
time-out of ``make formal``. A run through that script on the RTL before the split copy
timed out at depth 18, and the passing run was started with ``sby`` directly.

The size was reduced from 4 writes, 8 beats and bursts of 4, where the same fill and drain
takes 20 cycles. There each BMC frame took about twice as long as the one before, and
frame 16 did not finish within the time-out. The beat decoder is cut and assumed ideal as
in the undo log, with the round trip proved for the 72-bit beat. The environment keeps the
core's W beats behind their AW, bursts within the limit, no write to the CAN window and
OKAY responses from the bus.

Properties in simulation
~~~~~~~~~~~~~~~~~~~~~~~~

Every asserted property of a proof, invariants included, also runs as concurrent SVA in
the unit test of its unit. The property module is bound into the testbench or into the
RTL module, is listed in the unit's ``files.f`` and runs in ``make test``. It states each
property on the unit's own signals at the testbench's configuration (1,024 log entries,
32 writes and 128 beats, the testbench's bit timings), and keeps its own reference. The
SECDED round trip runs on every word written to the log RAM and the beat RAM.

The bound copy checks only while the testbench stays inside the proof's environment. The
window opens at reset and closes in the first cycle outside it, for instance at an injected
RAM upset, a mode change, a lower replay mark during a replay or a W beat ahead of its AW.
The log and commit buffer copies reopen it at a quiet point (a commit that empties the log,
or an empty buffer in rollback mode) and restart their reference there. Each copy prints
how much of the run it checked, and fails the test if its properties were never triggered.

.. list-table:: Bound copies, seed 1
   :header-rows: 1
   :widths: 16 30 54

   * - Unit test
     - Property module, bound into
     - Checked
   * - ``tcm_log``
     - ``flm_sva_tcm_log``, the testbench
     - 157,916 of 167,414 cycles, 91,671 stores, 13,178 replay writes, 37 cycles with a
       full log
   * - ``comparator``
     - ``flm_sva_detect``, the testbench
     - 9,950 of 41,150 cycles, 87 first divergences, in fail-silent mode only
   * - ``can_guardian``
     - ``flm_sva_can_guardian``, each ``flm_can_guardian``
     - 746,528 of 1,180,876 cycles on each channel, 11 error flags
   * - ``commit_buf``
     - ``flm_sva_cb_write``, ``flm_cb_write``
     - 4,159 of 37,640 cycles, 181 released writes, 32 rollbacks

The comparator testbench reaches rollback mode only through a mode change after reset,
which is outside the proof's environment, so the detection latency in rollback mode is
proved but not checked by the bound copy. The decoder assumptions and the cover statements
have no simulation copy.

Each bound copy was shown to fire on a fault applied to a copy of the RTL, with the unit
test built against that copy (seed 1). The unit tests pass on the real RTL with the copies
bound in. The ``prove`` task of the undo log also fails on the forwarding, mark and replay
done faults below.

.. list-table:: Faults that the bound copies catch
   :header-rows: 1
   :widths: 24 38 38

   * - Property
     - Fault
     - Result
   * - ``a_full_flag`` (log)
     - Full flag set above 1,024 live entries instead of at 1,024
     - ``a_full_flag`` fails first, then ``a_live_bound``, ``a_no_take_full`` and
       ``a_inv_entry_stored``
   * - ``a_append_once``, ``a_load_data``, ``a_tcm_match`` (log)
     - Tap forwarding of the doubleword written in the previous cycle removed
     - ``a_inv_tap_old`` fails first, then ``a_append_once``, ``a_load_data``,
       ``a_tcm_match`` and four more invariants
   * - ``a_mark`` (log)
     - Snapshot mark taken from the current sequence instead of the next one
     - ``a_inv_marks`` fails first, then ``a_mark``
   * - ``a_replay_stops`` (log)
     - Replay done raised while the last pipeline stage is still valid
     - ``a_replay_stops`` fails, after the design's own ``a_done_at_mark``
   * - ``a_edge_at_latency`` (detect)
     - Checkpoint slice left out of the mismatch event
     - ``a_edge_at_latency`` fails
   * - ``a_quiet_before`` (detect)
     - Injected bit no longer masked out of the masked flags
     - ``a_quiet_before`` and ``a_edge_at_latency`` fail, after the design's own
       ``a_flag_two_cycles``
   * - ``a_flag_length`` (guardian)
     - Error flag ends after five bits
     - ``a_flag_length`` fails on every channel
   * - ``a_armed_gate``, ``a_no_disagreeing_bit`` (guardian)
     - TXD gate without the checker TX term
     - Both fail, together with the design's own ``a_no_disagreeing_bit``
   * - ``a_aw_committed`` (write side)
     - Beats of uncommitted writes read for checking
     - ``a_aw_committed`` and ``a_aw_order`` fail, after the design's own
       ``a_check_committed``
   * - ``a_w_order`` (write side)
     - Stage FIFO read by the write index instead of the read index
     - ``a_w_order`` and ``a_w_stable`` fail, after the design's own
       ``a_staged_before_w``

Mutants
-------

``make mutants`` applies each row of ``dv/mutants.tsv`` to its own copy of the tree and runs
the row's test on that copy, ``JOBS`` rows at a time. The test is a unit testbench or one
top-level test. The rows are deliberate
test bugs and never reach the tree itself. Three measures keep the stage small:

- Every copy starts from the objects of the test stage's build of its testbench, and only
  the generated files that its change alters are compiled again. A copy builds in the same
  folder below its root as the tree does, so that its generated makefile matches the one
  of the test build.
- The commit buffer's testbench is verilated without Verilator's gate pass and compiled
  at ``-O0``. The gate pass took about nine tenths of its verilation (about 50 s of CPU on
  a loaded machine, 5 s without it). Without the pass, 24 of the 33 commit buffer rows
  change one to four generated files, and 9 change the model's class header, which
  compiles every file again. That whole compile takes about 120 s of CPU at ``-O0`` and
  290 s at ``-O1``, and a run at ``-O0`` about 10 s instead of 2 s.
- A mutant's run stops at the first FAIL line of its testbench. A survivor runs to the
  end. A base whose binary is that of the test build takes that build's result and is not
  run again (``UNIT_SAME_RUN`` in ``scripts/unit_test.sh``), and so does a mutant whose
  binary comes out the same as its base's.

A survivor counts as equivalent only where eqy proves it. The proof of row M<n> is
``formal/mutant_m<n>.eqy``. ``scripts/mutants.py`` copies the RTL twice and applies the row of
the table to the gate copy, so the proof follows its line when the line moves, and the
row leaves the table only when its line is gone. Both copies start from the same register
values and take reset in any cycle. The SAT strategy takes the partitions it can prove,
and PDR the rest. A partition left unproved, an eqy error or a time-out
(``MUTANT_PROOF_TIMEOUT``, 1,800 s) fails the stage like a survivor without a waiver.
``scripts/mutants.py prove M095`` runs one proof on its own. At most two survivors may be
waived with a written reason and no proof, and the stage fails on a third.

.. list-table:: Mutant proofs
   :header-rows: 1
   :widths: 8 30 32 18 12

   * - Row
     - Fault
     - Match points
     - Result
     - Run time
   * - M076
     - Slot store, the header-ready flag cleared on every tag but the first header tag
     - Ports and registers, except ``hdr_ready_q``, the issue state and the read pipeline
       tags
     - Proved, 629 partitions by SAT and 46 by PDR
     - 208 s, 139 s of CPU
   * - M095
     - Frame tracker, ``previous_q`` reset to 0
     - Ports and registers, except ``previous_q`` and ``in_frame_q``, with ``in_frame_o``
       sticky
     - Proved, 8 partitions, the merged one by PDR
     - 5 s
   * - M106
     - Read record, ``rec_accepted_q`` reset to 1
     - Ports and registers, except ``rec_accepted_q``, ``rec_snap_after_q``,
       ``rec_valid_q``, ``replay_q`` and ``mask_q``
     - Proved, 360 partitions by SAT and 5 by PDR
     - 126 s

``in_frame_o`` is the same net as ``in_frame_q``. Without the sticky rule the partitions
that read it took it as a free input, and eqy reported a false difference of the previous
bit outside a frame. As a check of the setup, we applied a change that is not equivalent
(the previous bit stored inverted) to the same tracker, and eqy failed on it. The proof
reads ``flm_pkg.sv`` and ``flm_can_tracker.sv`` only, so a tracker that instantiates another
module will fail it until that file is added.

The flag of M106 differs only from reset up to its first write, and ``rec_snap_after_q`` is
set from it at a snapshot. With only the flag unmatched, the
partitions that read it took the record's valid, pending and mask registers as free
inputs, and eqy reported false differences, so those registers stay unmatched too. As a
check of the setup, we ran the same proof on the fault of M105 (the flag set at a
rollback start, which the testbench kills), and eqy failed on it.

M052 stays waived by its written reason. The mutant changes ``fatal_seen_o`` of fault
collection after a fatal fault, so a proof over that unit alone must fail, and its reader
is the commit buffer. We did not attempt a proof over the two together.

Rows on the read record wait
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rows M109 to M112 were drawn with ``scripts/mutants.py draw comparator 4 --files
rtl/flm_mode_ctrl.sv --since b077d50``, which took every candidate line of the mode
controller's read record wait, against ``top/se_record_mode_change``. They were committed
before any run. The earlier rows on the mode controller (M027, M086 and M087) only moved
with that change and are found again by their text.

A top-level row builds the whole harness in its copy, because the test stage keeps no
objects for it. Make ends with status 2 on a failed test as well as on a build error, so
the script takes the outcome of a top-level row from the test's result line. The first run
of these rows counted the three killed rows as build errors, and the four were run again
after that fix. In that run ``top/se_record_mode_change`` was still the first form of the
test, which planted its fault at a random cycle and counted device reads, and it passed on
the unmutated RTL (5 device reads for 5 reads of the program). We ran ``scripts/mutants.py run --id M109 M110
M111 M112 --jobs 3`` with ``JOBS=1`` and ``MUTANT_TIMEOUT=2400`` on the current RTL, on the
8-core machine beside a layout run and a synthesis. It took 661 s and 1,168 s of CPU, and
each row 282 to 382 s. No other row ran.

.. list-table:: Rows on the read record wait
   :header-rows: 1
   :widths: 8 44 48

   * - Row
     - Fault
     - Result
   * - M109
     - The wait ends with the rollback, whatever the record
     - Killed, ``the device answered 5 side-effecting reads, the program reached 4``
   * - M110
     - A change with no rollback under way starts in the wait for any target but rollback
       and voting, and for those while the record waits
     - Survived the first form of the test, killed by its final form
   * - M111
     - The record wait holds only during an outvote
     - Killed, as M109
   * - M112
     - A change to fail-silent or split waits until an outvote, with or without a record
     - Killed, ``mode changed to fail-silent`` not reached within 20,000 cycles

M110 is not equivalent. Its changes pass through the wait state for one cycle and then go
on as before, so the mode-change checkpoint is requested one cycle later. A MODE write to
fail-silent in rollback mode with no rollback and no record shows it. The first form of the
test did not check that cycle. Its final form checks the ``snap_req`` of every change it
makes against the cycles of the specification (Changes after a rollback), and for the MODE
write after the re-run answer it expects ``snap_req`` in A+3. We ran M110 again against it
with ``scripts/mutants.py run --id M110 --jobs 1`` (295 s), and the test failed on the
mutant, so M110 is killed. The whole stage then ran in the clean-clone run of the current
RTL (see `Runs of the current RTL`_), where all four rows were killed by the final form.

Stage cost
~~~~~~~~~~

We measured the stage on the 8-core machine while it held two layout runs, on two job
slots, with ``/usr/bin/time`` for a whole run and the shell's ``times`` for each row (which
``scripts/mutants.py`` prints). Processor time grows with the load of this machine. The
same ``can_fd`` run took 209 s of CPU at a load near 23 and 147 s near 17, so two runs at
different times differ by about that much.

.. list-table:: Mutant stage before and after its changes
   :header-rows: 1
   :widths: 46 27 27

   * - Work
     - Before
     - After
   * - The 33 commit buffer rows, the sum of each row's own time (before in a run of those
       rows alone, after in the whole stage)
     - 4,196 s of CPU
     - 1,067 s of CPU
   * - Ten rows (eight of the commit buffer, two of the CAN FD testbench) and their two
       bases, one run each
     - 1,480 s of CPU, 1,213 s
     - 615 s of CPU, 434 s
   * - The whole stage, 76 rows and the two proofs
     - not run
     - 2,367 s of CPU, 1,614 s
   * - Build and run of the commit buffer testbench in the test stage
     - 234 s of CPU, 177 s
     - 96 s of CPU, 56 s

In the run of ten rows after the changes the CAN FD base still ran (154 s), because its
test build came from the earlier script and had no result to share. Before the changes
the three of those rows that compile the whole commit buffer model took 288 to 332 s of
CPU each, and after them 80 to 115 s. Over all 33 commit buffer rows, the nine that
compile the whole model took 282 to 364 s of CPU each before and 62 to 108 s after.

Cover points
------------

The test plan's cover points are the ``cover property`` statements at the end of the RTL
modules, in the assertion section that synthesis leaves out. They mark the corner cases of
the requirements and those meetings of the interface specification (Requests that meet)
for which a module has a clear condition in one cycle. Each point sits in the module that
sees its condition. Where a corner case cannot be seen whole in one place, the point takes
what the module observes. The guardian, for example, sees a mismatch on the last bit of an
end-of-frame as an error flag that starts in the recessive run before bus idle, and a reset
in mid-checkpoint is seen as the slot check after reset finding one slot torn and the other
valid.

The table gives the tests that hit each point at seed 1, read from the coverage data of
``make test``. A unit testbench name stands for its own random traffic. The data are from
one run of the six unit testbenches and 79 top-level tests on the present RTL, before
``top/cmd_take_cycle``, ``top/beat_ue_take_stop`` and ``top/cnt_corrected_clear_seed6``
were added. In that run ``top/corrected_together`` failed (CNT_CORRECTED one too high) on a
stimulus that was corrected afterwards. The ``make ci`` run of the current RTL (see `Runs of
the current RTL`_) hit every point as well, with no failed test. The top-level tests named
for ``c_replay_corrected``, ``c_request_in_rollback``, ``c_clear_meets_event``,
``c_w1c_meets_event`` and the later point ``c_request_in_change`` were added afterwards. We
read their hits from the coverage data of single runs at seed 1 on the current RTL, and
``make coverage`` has not run since. No unit testbench run was read for
``c_request_in_change``.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 30 42 28

   * - Module and point
     - Case
     - Hit by
   * - ``flm_ckpt_ctrl`` ``c_reset_torn_slot``
     - Reset during a checkpoint, seen at the slot check after reset
     - ``top/reset_mid_ckpt``, ``top/reset_ckpt_phases``
   * - ``flm_fault`` ``c_mismatch_after_rearm``
     - Second mismatch during a rollback, after the re-arm (fatal)
     - ``top/mismatch_in_rollback``
   * - ``flm_fault`` ``c_mismatch_before_rearm``
     - Second mismatch before the re-arm (part of the first event)
     - ``top/faults_rollback`` and most rollback tests
   * - ``flm_top`` ``c_high_water_store``
     - Snapshot requested at the high-water mark with a store presented
     - ``top/high_water``, ``top/ports_same_doubleword``
   * - ``flm_undo_log`` ``c_high_water_append``
     - Log at the high-water mark with a store's append in flight
     - ``top/high_water``, ``top/rollback_full``
   * - ``flm_can_bittiming`` ``c_flag_at_frame_end``
     - Error flag starting in the recessive run at the end of a frame
     - ``top/can_eof_last_bit``
   * - ``flm_mode_ctrl`` ``c_entry_waits_for_bus``
     - Lockstep entry waiting for bus idle with a frame on the bus
     - ``top/split_to_lockstep``
   * - ``flm_mode_ctrl`` ``c_entry_timeout``
     - Lockstep entry at ENTRY_TIMEOUT with a channel still busy
     - ``top/entry_timeout``
   * - ``flm_can_guardian`` ``c_entry_held``
     - Busy channel placed in Held at the entry
     - ``top/entry_timeout``
   * - ``flm_top`` ``c_commit_with_mismatch``
     - Commit and mismatch detected in one cycle
     - ``top/faults_rollback``, ``top/se_read_upset``
   * - ``flm_top`` ``c_rollback_before_snap_ack``
     - Rollback of a checkpoint that waits for its ``snap_ack``
     - ``top/ports_snap_ack_write``, ``top/rollback_ckpt_phases``
   * - ``flm_top`` ``c_rollback_after_snap_ack``
     - Rollback while the state words stream, after the ``snap_ack``
     - ``top/mismatch_in_rollback``, ``top/rollback_full``
   * - ``flm_ckpt_ctrl`` ``c_snap_ack_at_rollback_start``
     - ``snap_ack`` in the rollback start cycle
     - ``top/rollback_ckpt_phases``
   * - ``flm_ckpt_ctrl`` ``c_trigger_before_snap_ack``
     - Timer or software trigger during a checkpoint, before its ``snap_ack``
     - ``top/reset_ckpt_phases``, ``top/rollback_ckpt_phases``
   * - ``flm_ckpt_ctrl`` ``c_trigger_after_snap_ack``
     - Trigger during a checkpoint, after its ``snap_ack``
     - ``top/selftest_checkpoints``, ``top/ports_snap_ack_write``
   * - ``flm_cb_write`` ``c_full_snapshot``
     - Snapshot of a checkpoint forced by a full buffer
     - ``top/buffer_full``
   * - ``flm_tcm_tap`` ``c_store_at_full_log``
     - Store presented while the log holds 1,024 live entries
     - ``top/rollback_full``, ``dv/unit/tcm_log``
   * - ``flm_tcm_tap`` ``c_store_after_store``
     - Stores to one doubleword in back-to-back cycles
     - ``top/ports_same_doubleword``
   * - ``flm_tcm_tap`` ``c_load_forwarded``
     - Load in the cycle after a store to its doubleword
     - ``top/ports_same_doubleword``
   * - ``flm_tcm_tap`` ``c_discard_at_rollback``
     - TCM handshake in the rollback start cycle
     - ``top/ports_same_doubleword``, ``top/irq_rollback``
   * - ``flm_undo_log`` ``c_replay_corrected``
     - Corrected log entry in the replay
     - ``top/replay_corrected``, ``top/corrected_log_and_beats``, ``dv/unit/tcm_log``
   * - ``flm_fault`` ``c_log_ue``
     - Uncorrectable log entry in the replay (fatal)
     - ``top/log_ue``
   * - ``flm_cb_read`` ``c_rollback_se_in_flight``
     - Rollback with the recorded side-effecting read on the bus
     - ``top/se_read_rollback``
   * - ``flm_lockstep_shell`` ``c_irq_masked``
     - Interrupt held back while a record waits for its re-executed read
     - ``top/irq_rollback``
   * - ``flm_fault`` ``c_cb_ue``
     - Uncorrectable held beat or command
     - ``top/held_beat_upset``, ``top/held_cmd_upset``
   * - ``flm_fault`` ``c_can_failsilent``
     - Guardian disagreement in fail-silent mode
     - ``top/can_failsilent``
   * - ``flm_fault`` ``c_guardian_with_can_slice``
     - Guardian disagreement and CAN slice mismatch of one cycle
     - ``top/can_1m`` and the other CAN tests
   * - ``flm_fault`` ``c_clear_with_backlog``
     - Write to CNT_CORRECTED while corrections wait
     - ``top/cnt_corrected_clear``, ``dv/unit/comparator``
   * - ``flm_mode_ctrl`` ``c_request_in_rollback``
     - MODE write during a rollback
     - ``top/mode_write_in_rollback``, ``top/selftest_meets_fault``, ``dv/unit/comparator``
   * - ``flm_mode_ctrl`` ``c_request_in_change``
     - MODE write while a mode change runs
     - ``top/mode_write_in_mode_change``
   * - ``flm_mode_ctrl`` ``c_change_waits_for_record``
     - Change to fail-silent or split waits after the release for the re-run read's answer
     - ``top/se_record_mode_change``, ``top/se_record_mode_change_split``,
       ``top/se_record_change_abandoned``, ``top/se_record_vote_exit``,
       ``top/se_record_outvote_wait``, ``top/selftest_meets_fault``
   * - ``flm_mode_ctrl`` ``c_resync_in_record_wait``
     - Outvote while a change waits for the re-run read's answer
     - ``top/se_record_outvote_wait``
   * - ``flm_mode_ctrl`` ``c_mode_change_gives_way``
     - Change turned into a resynchronization before its checkpoint
     - ``top/se_record_outvote_wait``
   * - ``flm_regs`` ``c_clear_meets_event``
     - Counter write and the increment of its event
     - ``top/clear_meets_event``, ``dv/unit/regs``
   * - ``flm_regs`` ``c_w1c_meets_event``
     - W1C write to IRQ_STATUS and the event of that bit
     - ``top/clear_meets_event``, ``dv/unit/regs``
   * - ``flm_regs`` ``c_key_refused``
     - KEY write after KEY_LOCK
     - ``top/apb``

``make coverage`` fails on a missed cover point unless the list below names it with its
reason. It also fails on a listed point that gives no reason or that the RTL does not have.
An item gives the file and the label, each as a literal, then a comma and the reason.

The list is empty, because every point is hit.

A read and a write of one beat RAM word in one cycle is not a cover point but an assertion
of the RAM wrapper (``a_no_same_address``), because no user of the beat RAM can make that
access (see `Held beat check` in the interface specification).

The points below came with the voting mode and the ACK-slot rules of the guardian, and no
test reaches them yet (read from the coverage data of the clean-clone run of ed31dee), so ``make coverage`` allows them as missed. Each is a gap of the
tests, not of the RTL, and the README lists them among the known issues.

- ``rtl/flm_can_guardian.sv`` ``c_flag_at_edge_in_data_phase``, no test puts an agreed edge
  of the copies before the counted boundary inside a data phase, because the FD ACK cases
  place it in the nominal phase.
- ``rtl/flm_can_guardian.sv`` ``c_voting_flag_at_edge``, the voting CAN tests upset one copy
  per case and never follow it with an agreed edge before the counted boundary.
- ``rtl/flm_can_guardian.sv`` ``c_voting_entry_armed``, an entry into voting waits for bus
  idle, and no test starts a frame in the first cycle of voting.
- ``rtl/flm_can_guardian.sv`` ``c_voting_exit_third_differs``, no test leaves voting while
  the third copy differs from the main copy.
- ``rtl/flm_mode_ctrl.sv`` ``c_mode_checkpoint_ordinary``, no test places an outvote inside a
  running mode-change checkpoint.
- ``rtl/flm_mode_ctrl.sv`` ``c_mode_write_in_resync``, no test writes MODE during a
  resynchronization.
- ``rtl/flm_mode_ctrl.sv`` ``c_restore_waits_for_read``, no test has a read of the main open
  when the halves of an entry or a resynchronization are reset.
- ``rtl/flm_rollback.sv`` ``c_restore_after_rollback``, no test starts a rollback in the cycle
  of a restore request.

Self-test against stuck nets
----------------------------

The self-test exists to find latent faults in the compare paths, so we checked that it does.
Each net below was tied to 0 in a copy of the RTL, and the comparator unit testbench ran a
self-test-only case on the copy, with copies that always agree and an injection into every
guardian state. The same was done on a copy of the design as it was before the self-test
went through the guardian's disagreement register and the comparator's XOR gates. The copies
and the runs are not part of ``make test``. The top-level test ``top/selftest_stuck_bit``
builds its own copy with one comparator XOR tied to 0 and runs in ``make test``.

.. list-table:: Stuck nets, self-test misses
   :header-rows: 1
   :widths: 46 27 27

   * - Net tied to 0
     - Earlier design
     - Current design
   * - none
     - 0 misses
     - 0 misses
   * - guardian compare (``differ``)
     - 0 misses
     - 2 misses (recoverable, then fatal)
   * - guardian disagreement register
     - 0 misses
     - 2 misses
   * - guardian arm gate
     - 0 misses
     - 1 miss
   * - comparator CAN difference
     - 0 misses
     - 2 misses
   * - comparator XOR (AW slice, bit 0)
     - 0 misses
     - 2 misses

A stuck guardian compare also raises a false disagreement, which puts every channel into
recovery. That is why the arm gate shows a single miss: the later checks of that channel
use the compare register of a channel that is not Armed.

Port timing tests
-----------------

The tests named ``top/ports_*`` check the cycle rules of the main's ports and the system
master from the ports alone. Two scoreboards follow every cycle of these tests:

- The AXI4 board checks the main's port against the handshake table of the specification:
  no ready while the port is closed (R0, S+1 to H+1, after a fatal fault), ``w_ready``
  exactly while an AW of an earlier cycle owes beats, no AW or AR taken while
  ``snap_req`` is 1, B and R held with their payload until their ready or the main's
  reset, nothing newly shown from S+1, and no response shown while ``main_rst_no`` is 0.
  The harness checks the same hold rule toward the main in every top-level test. Each AR on
  ``axi_req_o`` is matched to the main's AR in acceptance order, and each R beat to the
  main to a bus beat of a read accepted since the last rollback start, one cycle later at
  the earliest. Without a rollback, bus AW and W are matched to the main's as well, and a
  read of a page is accepted no earlier than three cycles after the last bus B of that page.
- The TCM board checks the macro port table: the read port carries exactly the accepted
  request, a store accepted in t writes its own data and strobes in t+1, a load returns the
  doubleword as every earlier store left it, and any other write is a replay write with
  every strobe set. A handshake in the rollback start S is read on the macro and then
  discarded, so S+1 must show neither its write nor ``rvalid``. The TCM model of these tests returns a wrong value for a read of the
  doubleword written in the same cycle, which the specification leaves undefined.

The halves can hold ``b_ready`` and ``r_ready`` low from a pattern drawn from their own
cycle count, so the checker repeats the main's pattern STAGGER cycles later. A half whose
load gets no ``rvalid`` stalls until its reset, and the harness fails the test unless the
load was taken in a fault's S (S+1+STAGGER for the checker). The released
writes, the load data and the TCM after each rollback are checked against the reference
model as in every other top-level test.

.. list-table:: Port timing tests, seed 1
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - ``ports_backpressure_rollback``, ``_failsilent``, ``_split``
     - Bus readies low in 65 % of cycles, B and R up to 12 cycles late, the halves'
       ``b_ready`` and ``r_ready`` low in 40 %, four-beat bursts and four reads in flight
   * - ``ports_rollback_sweep``
     - The rollback start placed from 4 cycles before to 4 cycles after the first cycle
       of an AR, an AW and a lone W beat on offer, 27 runs, reads outstanding on the bus
       in 5 of the 9 AR runs and 16 handshakes in S
   * - ``ports_snap_ack_write``
     - A write waiting at a full-buffer boundary, accepted after its ``snap_ack``, then a
       mismatch after that checkpoint's commit and before the next one, four times
   * - ``ports_mode_change_write``
     - A write waiting at the boundary of the change from fail-silent to rollback mode,
       then a mismatch before the next commit
   * - ``ports_held_reads``
     - Page-hit and side-effecting reads with no checkpoint timer, so only the held reads,
       the buffer and the log request checkpoints
   * - ``ports_reset``
     - ``rst_ni`` with a write waiting on the bus, with reads outstanding, with a store
       being written, in an APB access phase and in a rollback's replay, then a TCM store
       in R0+1, APB reads set up before R0 and in R0, and the program's first requests
   * - ``ports_same_doubleword``
     - Every store strobe pattern followed by a store or a load of the same doubleword,
       back to back and one apart, stores to neighbouring doublewords, checkpoints every
       240 cycles and eight rollbacks
   * - ``ports_tcm_rollback``
     - A load, then a store, accepted in S right after a store to the same doubleword,
       found by a dry run of the same stimulus. S+1 has no write and no ``rvalid``, the
       replay writes back exactly the stores after the restored ``snap_ack`` and before
       S, so the discarded store was not logged, and a store presented in H (the main's
       ``halt`` falls) and to the checker in H+STAGGER is accepted at once
   * - ``ports_stall``
     - The logging stall on a stream of 30 % TCM stores with loads and stores right after
       stores to the same doubleword
   * - ``ports_registers``
     - Every register after reset, after writes of four patterns and of each byte lane,
       closed and locked, and IRQ_STATUS, ``irq_o`` and the counters around mismatches,
       rollbacks, commits, a corrected slot word and a fatal fault

We ran these at seed 1 on the RTL with every port from flops and SECDED on the held
commands. ``ports_rollback_sweep`` and ``ports_same_doubleword`` had failed there because
the TCM board and the core half model did not know that a TCM handshake in S is
discarded. They pass since the board applies the rule. ``ports_mode_change_write`` is
listed in ``dv/known_failures.txt``: the write that waited at the mode-change boundary is
accepted after the ``snap_ack`` and released in fail-silent mode, and the rollback to that
checkpoint issues it again, so the device sees its four beats twice.

On the 1.0 RTL the tests fail on the old timing (W taken in its AW's cycle, the merged
doubleword written under every strobe, a TCM request taken in S, ``irq_o`` one cycle
early), which shows that the scoreboards see it.

Detection tests
---------------

The tests named ``top/detect_*`` flip bits of the halves' outputs on their way to the
block, through the harness's port hook, and judge each mismatch from the ports and the
registers. A flip lasts one cycle unless the case says otherwise. A flip of the checker
diverges in its own cycle, which is D, and a flip of the main diverges STAGGER cycles
later. For every fault event the tests check:

- the ``err_o`` edge in D+3 and every later edge up to the end of the case, with the
  recoverable pattern ending after the release or the fatal pattern running on,
- for a rollback, the half resets in S+8 = D+10, and for a fatal fault, ``halt`` from D+3
  and the half resets from D+4,
- ``rst_req_o`` from D+3 of the first fatal fault, and ``irq_o`` from D+4 where the case
  enables IRQ_RECOVERABLE and IRQ_FATAL,
- FAULT_CAUSE, one CNT_MISMATCH count per event, the CNT_ROLLBACK count and IRQ_STATUS.

In the two sweeps an AXI4 field is flipped only while its channel is idle in the flipped
half, so no waiting request changes. The cases of a stalled main flip a waiting request on
purpose. The interrupt lines are inputs of the halves and are not compared, so no case
flips them.

A half must drive 0 on every output from the first cycle of its reset (Half resets). The
replay model of a half sees its reset one edge late, so the harness hands the block zeros
for a half in every cycle in which that half's reset pin is low.

.. list-table:: Detection tests, seed 1
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus
   * - ``detect_every_bit``
     - Every compared bit of the checker (497 bits in the eight slices), and the low and
       high bit of every retire field of the main and of every AXI4 and TCM request
       field of the main other than a valid, one after another in one run in rollback
       mode with RB_LIMIT at 0, so 551 rollbacks
   * - ``detect_fields_failsilent``
     - The low and high bit of every compared field of the checker and each CAN channel,
       71 runs in fail-silent mode. A CAN flip waits until every guardian is Armed, which
       after reset takes the first bus idle, and expects CAUSE_CAN_FAILSILENT and IRQ_CAN
   * - ``detect_cycles``
     - 66 cases, each its own run: flips of 2, 3, 4 and 10 cycles; a second flip in D, D+1,
       D+2, S+3 and S+7 of a rollback and in D+1 and D+3 of a fatal fault; flips from the
       rise of ``chk_rst_no`` after a rollback's half reset and in its restore; flips whose
       E falls ten cycles before, one cycle before, in and after the cycle of the release,
       placed by a recorded run; the first cycles after a block reset, and a CAN TX flip
       while the guardians are still Held after it; the ``snap_ack``, a stream word of
       either half, the last word and the commit cycle of a checkpoint in both lockstep
       modes; a self-test injection cycle with a flip on another slice; a lockstep entry
       from split mode into either lockstep mode; the commit of the changes between the two
       lockstep modes, with both halves halted, and a second flip after the re-arm and
       after the release of the rollback begun in such a commit; the changes into and out
       of split mode before their commit and after the release; the main holding an AW
       (program ``writes33`` on a slow bus), a W, an AR or a TCM request (program ``fill``
       on a full log) or holding back a B or an R two cycles before D; and split mode

On the RTL before the fixes of the lockstep entry and of a rollback begun in a commit,
``detect_every_bit`` and ``detect_fields_failsilent`` passed at seeds 1 and 2, with each of
their 622 faults on the pin in exactly D+3, and ``detect_cycles`` failed in four cases at
both seeds:

- A rollback that started in the commit cycle of a change from rollback to fail-silent mode
  turned fatal with CAUSE_MISMATCH in its own half reset. The first difference was in S+8,
  where the checker in reset drives 0 and the main drove ``halt_ack`` = 1 two cycles
  earlier.
- No flip from the rise of ``chk_rst_no`` at a lockstep entry up to the cycle before the
  release was detected, in three cases. Further runs that moved D found the first detected
  D in the release cycle.

A mismatch seen in the release cycle of a rollback was already fatal there, and the case now
requires it (Second fault and repeats). On the current RTL ``detect_cycles`` and
``detect_every_bit`` pass at seeds 1 to 5 and ``detect_fields_failsilent`` at seeds 1 to
4, with 697 faults on the pin in exactly D+3 at each seed. With the harness change for
a half in reset, every top-level test ran at seed 1 with ``make top-test`` on two job
slots, before the fixes (84 passed and ``top/detect_cycles`` failed as above) and after
them (all 85 passed, with the 57 cases ``detect_cycles`` had then). The unit testbenches
were not run by us.

The main's checkpoint stream never waited in our runs, because ``ckpt_ready`` stayed 1
under every presented word in 30,000 cycles of program ``ports``. A mismatch while a
checkpoint word waits is therefore not tested. The tests leave out these flips as well:

- a valid, a ready or a checkpoint handshake bit of the main, which would act on the
  system (``faults_rollback`` and ``faults_failsilent`` flip the main's readies at random),
- any flip of a half while its reset pin is low, because a half in reset must drive 0,
- every bit in fail-silent mode, where each run ends in a fatal fault and only the low and
  high bit of each field are taken.

Side-effecting reads, held responses, pages and window bursts
-------------------------------------------------------------

These top-level tests were written from the specification, and each of them failed on the
RTL before the change it covers.

- ``top/se_read_upset`` flips each AR field group of a waiting side-effecting read in the
  main (address, ID, size and burst, and the other AR fields), in each cycle from its
  presentation to its issue, one run per case, in both lockstep modes. From eight cycles
  before the acceptance every group is flipped in every cycle, and before that one group
  per cycle in turn. It checks that the device never sees an upset read and sees the read
  exactly once, that the read is dropped exactly when the fault is seen by t+4, that
  ``ar_ready`` is 0 from t+1 to t+4, and that the re-run read is answered from the record
  or issued again. Four more cases upset the re-run read while the record is pending and
  expect CAUSE_SE_REPLAY. Before the change 165 of 182 cases failed, and the upset read
  reached the device from t-3 to t.
- ``top/ports_response_hold`` holds RREADY or BREADY low across a rollback start or a fatal
  fault and takes the response in each cycle from S to the half reset (S+8 after a
  rollback start, S+2 after a fatal fault), 24 cases, with no escalation in rollback mode.
- ``top/page_upset`` flips each of the 20 stored page bits of the oldest, a middle and the
  youngest of five held writes in both lockstep modes, and checks that a read of that page
  is accepted no earlier than three cycles after the write's bus B, that the command check
  corrects the flip once and that the write leaves unchanged. A second sweep shows that a
  failed page check holds reads of other pages too, and a third flips the parity bit.
- ``top/page_flag_upset`` flips, one run per bit and lockstep mode, the error-burst flag,
  both copies of the split flag and both copies of the finished flag of the oldest, a
  middle and the youngest of five held writes, with a read of that write's page and then
  of another page behind it. It checks that no read is accepted before three cycles after
  the bus B of a write it must wait for, that nothing is counted or reported, and that the
  device sees what the model expects. Both split flag copies are flipped in split mode as
  well, in the cycle after the acceptance and with the bus not held. The release's
  error-burst flag is flipped after the write has left, with its bus B held back. The
  program's writes finish in order, so a write that has finished but keeps its entry is
  left to the next test. On the first RTL with the flags under the page check, a flipped
  split flag stopped the release after the write's AW, so its W beat never came and the
  read waited forever. The split flag is now kept twice, and the test passes.
- ``top/page_finished_upset`` covers the finished flag of a write that has finished but
  keeps its entry. The bus answers the older of two writes 150 cycles late, one copy of
  the younger write's finished flag is flipped after its bus B, and a read of a page that
  no write holds is offered. In both lockstep modes and for both copies the read is held
  until five cycles after the older write's bus B, which frees the entry.
- ``top/page_hold_bus`` holds bus B back under page-hit reads, and reads a page right after
  a change into split mode while committed writes to it are stuck at a stalled bus.
- ``top/can_window_bursts`` checks every window access, R beat and controller copy
  register for FIXED, INCR and WRAP bursts of several sizes, unaligned INCR starts and the
  bursts that AXI4 forbids, in all three modes, against the model's beat addresses.
- ``top/b_out_of_order`` lets the bus answer ID 0 150 cycles late and other IDs out of
  order, in both lockstep modes. It checks every beat once and in order, B to the main in
  acceptance order, ``aw_ready`` in every cycle against the writes from the oldest
  unfinished one, ``ar_ready`` against the page holds, and the release bound.
- ``top/release_bound_errors`` mixes error bursts of AWLEN 16 to 255 into the released
  stream in both lockstep modes, with a ready bus and with backpressure. The bound holds,
  every error burst gets SLVERR in its B order and none reaches the bus, and the
  specification's example of 31 error bursts and a one-beat write presents that write in
  C+38.
- ``top/window_write_behind_read`` releases a window write while a 16-beat window read
  holds ``main_can_reg_o``, with the main slow and with it ready. The write's accesses
  follow the read's last access in consecutive cycles, and the bound with the wait
  included holds.
- ``top/cmd_ue_with_mismatch`` puts an uncorrectable command at the head of the release
  against a checker mismatch seen one cycle before, in and one cycle after its E, and
  checks the ``err_o`` edges, ``rst_req_o``, the half resets, FAULT_CAUSE and the counters.

- ``top/cmd_ue_in_rollback`` puts an uncorrectable command, and then an uncorrectable
  first beat, in a write behind four committed writes of 1 to 16 beats each, on a bus that
  takes a third of the beats, and starts a rollback three cycles after the commit. The
  bad word is reached from 5 to 98 cycles into the rollback, and once after the release.
  In every case the older writes leave in full and within the release bound, the bad
  write and the one after it are never presented, FAULT_CAUSE is CAUSE_CB_UE after one
  counted rollback, and the halves stay in reset. It passed on its first run.
- ``top/cmd_ue_after_fatal`` runs the same writes of eight beats in fail-silent mode and
  sees a checker mismatch while the released older writes still drain, with an
  uncorrectable command and then an uncorrectable first beat in the fifth write. The older
  writes leave in full and within the release bound, nothing after them leaves, ``err_o`` shows the fatal pattern of the
  mismatch alone, and FAULT_CAUSE keeps CAUSE_MISMATCH. Its first run flipped the command
  word in its acceptance cycle, where the stored word overwrote the flip, and the test was
  corrected. The RTL passed unchanged.
- ``top/window_beat_ue`` commits a window write, a bus write, a window write with an
  uncorrectable third beat, and a window and a bus write after it, in rollback mode. Both
  CAN register ports carry the four beats of the first window write alone, the bus takes
  the bus write before the bad one, nothing later is presented, and FAULT_CAUSE is
  CAUSE_CB_UE. It passed on its first run.
- ``top/cmd_take_cycle`` runs the example of the Held command check section. A 16-beat
  write and a one-beat write commit in C, and one bit of the second command is flipped
  before the commit. A second bit flipped in C+4 or in its take cycle T = C+17 makes the
  command uncorrectable, with ``err_o`` and ``rst_req_o`` from C+20 and the first write
  alone on the bus. A second bit flipped in T+1 is not seen, so the write leaves with the
  AW the main sent and one correction is counted. It passed on its first run.
- ``top/beat_ue_take_stop`` commits a 16-beat write with an uncorrectable last beat and
  five one-beat writes, one run for each later write with one flipped command bit. By the
  take rule the commands of the second to fifth writes are taken in C+17 to C+20, before
  the beat's E in C+21, and each correction counts. The sixth is not taken. The fatal
  pattern starts in C+22 as stated. On its first run the fifth write was not counted,
  because the release waited for the next beat read before taking a command, and the
  decoder's uncorrectable result had already stopped that read. The take now looks only
  at the room for checked beats, and the test passes.
- ``top/corrected_together`` flips one bit in each of the 96 beats of six committed writes
  and one word of the committed slot, and starts a rollback three cycles after the commit.
  The bus takes no AW for 60 cycles, so the beats are read and corrected one per cycle
  from then until after the halves are released, across the end of the rollback's slot
  check. CNT_CORRECTED rises by exactly 97. The ports do not show the cycle of the slot
  check's correction. The check reads at most one word per cycle from the rollback start
  and ends before the release, so its correction falls inside the stream of beat
  corrections, but the test does not prove that the two met in one cycle.

Two of these tests first failed on a difference between the RTL and the specification that
we settled in the specification, because the RTL's extra register stages were intended. A
bus B frees its command entry two cycles later, so ``aw_ready`` rises in b+3, the cycle in
which a page-held read is accepted too. The half resets follow a fatal fault one cycle
after ``halt``, which the held response rule already assumed.

The read record's life
----------------------

These tests cover the rule that a read record ends at the first commit of a checkpoint
whose ``snap_ack`` followed the read's acceptance. The top-level tests were written from the
specification and the ports, and each failed on the RTL before the rule was corrected.

- ``top/se_record_after_snapshot_same`` and ``top/se_record_after_snapshot_other`` use a
  data register window where every read returns a new value, with the bus R latency at 300
  cycles. Read A (0x5000_0010, ID 1) is accepted in 8232, CKPT_REQ is written, and the
  main's ``snap_ack`` comes in 8238 while A is on the bus. That checkpoint commits in 8645,
  and a flipped bit of the checker's retire trace rolls back to it. The restarted main
  presents read C in 9781, with A's AR fields or at 0x5000_0018. The tests check that C
  waits for its own checkpoint, is issued once from t+6 and returns the device's second
  value, that no fatal fault is raised, and that ``main_irq_o`` is never masked. Before the
  correction C with A's fields was answered from A's record with A's value and never
  reached the device, and C at 0x5000_0018 was fatal with CAUSE_SE_REPLAY in the cycle
  after its presentation, with ``main_irq_o`` masked to the end of the run.
- ``top/se_second_read`` presents read B (0x5000_0020, ID 2) in the cycle after read A's
  acceptance, with the bus R latency at 40. B's ``snap_ack`` comes before A's answer. The
  test checks that both reads reach the device once with their own values, and that a
  rollback while B's record lives answers the re-run B from the record with
  ``main_irq_o`` masked from S+1 up to the main's handshake of that answer. Before the
  correction the assertion ``a_one_record`` of the read side fired four cycles after B's
  acceptance.
- ``top/se_record_mode_change`` and ``top/se_record_mode_change_split`` change the mode
  to fail-silent and to split while a record is pending. The program ``semode`` makes a
  blocking read A (0x5000_0010, ID 1) and read B (0x5000_0018, ID 2) about 3,000 cycles
  later, with the bus R latency at 20 cycles. At seed 1 A is accepted in 8232 and answered
  in 8260, and a flipped bit of the checker's retire trace four cycles later rolls back to
  A's own checkpoint. The main's ``halt`` falls in 8382, and the re-run read is accepted in
  8384 and answered in 8386 (h). One run has no MODE write, and four runs write MODE with
  the access phase in S+12, in the cycle after the release, in the cycle after the re-run
  read's acceptance and in h+1.
- Each run checks that the device sees A once, that the re-run read never reaches
  ``axi_req_o`` and returns A's data, that ``main_irq_o`` is forced to 0 exactly from S+1
  to h, and that no ``snap_req`` rises from S to h. MODE is read back to back and must show
  rollback mode with the change pending from two cycles after the write up to the commit,
  and the new mode at the end. The mode-change checkpoint raises ``halt`` with its
  ``snap_req`` in h+3 after the first three writes and in P+3 after the write in h+1, where
  P is that write's access phase, and its ``snap_ack`` follows the re-run read's
  acceptance. There is no fatal fault, and IRQ_RB_DONE and IRQ_MODE_DONE are set.
- After the change read B reaches the device once with the device's second value and
  requests no checkpoint. In fail-silent mode it is presented on ``axi_req_o`` six or more
  cycles after its acceptance, and a later checker upset is fatal with CAUSE_MISMATCH. In
  split mode it is presented earlier, the checker makes its own read B on its own master,
  and a checker upset changes neither ``err_o`` nor ``rst_req_o``.
- On the RTL before the change to the mode controller the write in S+12 gave the
  mode-change checkpoint its ``snap_req`` in 8384 while the re-run read waited. The mode
  changed before that read, which was then accepted as an ordinary read, left on
  ``axi_req_o`` in 8499 and returned the device's second value. The writes after the
  release started the change at once, so its ``snap_req`` rose in h and in h+2. The write
  in h+1 behaved the same on both versions.

For these tests the core-half model can post a single-beat peripheral load: the load leaves
the pipeline at its AR handshake and retires at its R beat, and a snapshot taken meanwhile
streams once the load has its value. In the harness the checkpoint stream therefore waits
for A's data, so the first two tests commit after A's answer, where the defect could also
commit before it. The interval model covers that order (see `Protocol models`_). The
snapshot and second-read tests passed at seeds 1 to 5, and the two mode-change tests at
seeds 1 to 3. Like the other tests of the read record, the mode-change tests draw the
device's readiness from the seed and are not in ``TOP_SEED_FIXED``.

The commit buffer's unit testbench models the record by the same rule. Its cases take a
snapshot in each cycle of the compare wait and with the read on the bus, then commit and
roll back (nothing pending, the read presented again reaches the device), roll back before
that commit (pending, answered from the record), take a snapshot between the re-run read's
acceptance and the main's handshake of its answer, present a second read while the first
is on the bus, and take a snapshot before the acceptance whose commit must leave the
record. They passed at seeds 1 to 6. On the RTL before the correction every case with a
snapshot after the read failed, and the second-read case stopped on ``a_one_record``.

Three more tests take a record across the changes into and out of voting. They run the
program ``seonce``, which makes one waited-for read A (0x5000_0010, ID 0) of the data
register behind window 1. The checkpoint timer and RB_LIMIT are off, so the last commit
before the fault is A's own checkpoint, and the rollback leaves A's record pending.

- ``top/se_record_vote_entry`` answers A in rollback mode with the bus R latency at 20,
  rolls back on a flipped bit of the checker's retire trace and writes MODE = 3 while the
  halves are in reset. It checks that the entry's ``snap_req`` and ``halt`` rise in H+2
  without waiting for the record, that the re-run read comes after the entry's release and
  is answered from the record with A's data without reaching ``axi_req_o``, that the device
  sees A once, that ``main_irq_o`` is masked from S+1 up to that answer, and that the entry
  completes with IRQ_MODE_DONE, the third half running and no fatal fault.
- ``top/se_record_vote_exit`` answers A in voting and rolls back on a flipped bit of the
  main's retire trace, with MODE = 0 written during the rollback in one run and MODE = 2 in
  another. The main holds ``r_ready`` low for the re-run answer, and the checker does the
  same STAGGER cycles later, so the change waits long enough to read MODE and STATUS and to
  tell h from a fixed delay after the release. Besides the record, device and mask checks of
  the entry test, it checks that MODE and STATUS show the change pending during the wait,
  that ``snap_req`` and ``halt`` rise in h+3, that MODE shows the new mode from C+1, and that
  ``thd_rst_no`` falls in C+1.
- ``top/se_record_outvote_wait`` makes the fault of the main while A is still on the bus (R
  latency 400), so the re-run read waits at the port for the record to fill, and writes
  MODE = 0 during the rollback. The checker or the third half is then outvoted 20 to 80
  cycles before the bus answer is due. The answer therefore arrives before the
  resynchronization commits, and its half resets have no open read to wait for. The test
  checks that the resynchronization's ``snap_req`` and ``halt`` rise in E+4, that it
  releases the main within 400 cycles of E, that the re-run read is answered from the
  record after that release, and that the change then completes as in the exit test.

The three tests draw from the seed, so none is in ``TOP_SEED_FIXED``. The seed moves the
device's readiness in all three, the length of the ``r_ready`` hold (20 to 120 cycles) in
the exit test, and the outvoted half and its distance from the bus answer in the outvote
test. Seed 1 holds ``r_ready`` for 40 cycles and outvotes the checker 40 cycles before the
answer.

On the RTL before the mode controller waited for the record (b077d50) the entry test
passed, because a change into voting keeps the record. The exit test failed in both of its
runs. The change's ``snap_req`` rose two cycles after the release, long before h, and the
change committed before the re-run read, which then reached the device a second time and
returned the device's second value. MODE no longer showed the change pending, and the mask
ended at the exit. The outvote test failed in the same way before its outvote, with the
device reading A twice. On the RTL with the wait (9713294) the three tests passed at seeds
1 to 3, and the outvote test also at seeds 4 and 6, where the third half is outvoted. The
cycles of the waits are those of the specification (Changes after a rollback).

Two further tests take the changes to fail-silent and split across a checkpoint that
follows A. They run ``seonce`` in rollback mode with the bus R latency at 20, so A is
answered before the case starts and its own checkpoint is the last commit.

- ``top/se_record_change_abandoned`` writes MODE = 0 in one run and MODE = 2 in another
  after A's answer. No mask is on, so the change's ``snap_req`` and ``halt`` must rise in
  A+3 of the MODE write, and its ``snap_ack`` follows A. A flipped bit of the checker's
  retire trace 1 to 60 cycles after that ``snap_ack`` rolls back before the commit, and the
  rollback finds A's record living. The main holds ``r_ready`` low for 20 to 120 cycles on
  the re-run answer. The test checks that MODE and STATUS show the change pending in the
  rollback and during that hold, with IRQ_MODE_DONE clear, that the change's ``snap_req``
  and ``halt`` rise again in h+3, and that the new mode reads from C+1 of that checkpoint
  with IRQ_MODE_DONE set. It also checks that the abandoned slot counts once in CNT_TORN,
  that the re-run read is answered once with A's ID and data, that A reaches the device and
  ``axi_req_o`` once in the run, that ``main_irq_o`` is masked from S+1 up to h, and that no
  fatal fault is raised.
- ``top/se_record_commit_in_start`` writes CKPT_REQ 1 to 200 cycles after A's answer and
  flips the checker's retire bit in D = L+6 of that checkpoint, so the rollback starts in
  its commit cycle L+8. MODE = 0 is written while the halves are in reset. The test checks
  that the commit stands (CNT_COMMIT counts it, CNT_TORN does not, and the restore is past
  A), that ``main_irq_o`` is not masked from S+1, that the main does not present A again
  and the device sees it once, that the change's ``snap_req`` and ``halt`` rise in H+2, and
  that fail-silent becomes effective with IRQ_MODE_DONE and no fatal fault. With the flip
  moved one cycle earlier (S = C-1) the same checks fail as they should, because the
  checkpoint is abandoned, the record turns pending and the change waits for h.

Both tests draw from the seed, so neither is in ``TOP_SEED_FIXED``. The seed moves the
device's readiness in both, the distance of the flip from ``snap_ack`` and the length of
the ``r_ready`` hold in the first, and the cycle of the CKPT_REQ write in the second. Seed
1 flips 12 cycles after ``snap_ack``, holds ``r_ready`` for 40 cycles and writes CKPT_REQ
20 cycles after the answer.

On the current RTL both tests passed at seeds 1 to 3. On the RTL before the wait (b077d50)
the first test failed in both runs at seeds 1 to 3. The change's ``snap_req`` rose in H+2,
its checkpoint committed before the re-run read, and that read reached the device a second
time and returned the device's second value. MODE and IRQ_MODE_DONE showed the new mode
during the hold, and the mask ended in the cycle after that commit. The second test passed
there at seeds 1 to 3, because a rollback that finds no living record leaves nothing to wait
for.

Page check over the flags
-------------------------

The page rule reads, besides the stored page, the error-burst flag, the split flag and the
finished flag of each entry, and the decoded error-burst flag frees an entry. One upset of
any of these could take a write out of the page rule, and ``top/page_flag_upset`` showed
that one flipped split flag stalled the release. The commit buffer's unit testbench now
flips each of them through its hierarchical path, in 43 cases:

- with the oldest write committed and its AW stalled at the bus and the other two
  uncommitted, the error-burst flag and both copies of the split and finished flags of
  the oldest, the middle and the youngest write,
- with all three on the bus and waiting for their B, the same flags and the decoded
  error-burst flag,
- both copies of the finished flag of a middle write whose B has come back while the
  oldest still waits,
- both copies of the split flag of a split write whose AW waits at the bus in split mode.

Each case checks that a read of the write's page or of a free page waits, that it is
accepted 3 to 5 cycles after that write's bus B (5 to 6 cycles after the oldest write's B
for the finished write, 3 to 6 cycles in split mode), that the write leaves unchanged with
its B to the main, and that nothing is counted. A
flipped decoded flag must hold no other page and must keep the write's own page held until
its B.

We ran the testbench at seeds 1 to 4 on the current RTL, and all 165 cases passed. Every
case before these gives the same log at seed 1 as before the set-up tasks were introduced.
Against a copy of the RTL with the earlier hit set and freeing rule, 20 of the first 32 flag
cases failed (the split flag copy and split-mode cases came later and were not run
against it). The ones that passed are the cases that the earlier rule did not need to
catch, such as a free-page read with a flipped decoded flag, and the split flag cases,
which that copy already checked. ``top/page_flag_upset`` flips each of the six flags of
held writes in both lockstep modes. On the RTL before the split copy every flag but the
split flag passed, and on the current RTL all six pass. We also ran ``page_upset``,
``page_hold_bus``, ``held_cmd_upset``, ``lockstep``, ``buffer_full``,
``ports_backpressure_rollback``, ``ports_held_reads``, ``b_out_of_order``,
``release_bound_errors``, ``split_long_burst`` and ``ports_backpressure_split`` at seed 1
on the current RTL, and all passed. ``top/lockstep`` gave the same counts as before (5,784
retired, 260 commits, 458 device writes). The whole top-level suite of 75 tests then ran at
seed 1 with ``make top-test`` on this RTL: 74 passed, and ``top/beat_ue_take_stop`` failed
until the take rule of the release was fixed.

``top/ports_registers_seed3`` once failed because its model took the slot in progress as
torn once any stream word was written into it, while the rollback's slot check found the
slot valid when its written words matched the old ones. Since both slots share one RAM, a
rollback checks only the committed slot, and the target of a checkpoint abandoned after
its ``snap_ack`` counts once as torn whatever it holds. The test now counts by that rule.

Checkpoint slots
----------------

These top-level tests were written from the Checkpoints and Rollback sections of the
specification for the slots in one single-port RAM. The harness reaches each slot as a
128-word region of ``u_slots.u_ram.mem``. A first run records the cycles of one software
checkpoint (``snap_req``, ``snap_ack``, the middle and last stream words, header word 0
and the commit in L+8). The cases then repeat that run cycle for cycle up to their own
fault or reset, and each case checks that it reached the same checkpoint in the same cycle.

- ``top/ckpt_after_reset_check`` writes CKPT_REQ, KEY and MODE in the first cycles after
  reset with no valid slot (headers uncorrectable, and headers intact with a bad state
  word), with two valid slots and with the newest slot valid alone. The first
  ``snap_req`` must come one cycle after STATUS first shows the check, by R0+242, as a
  mode-change checkpoint to the slot and sequence that the check chose, and a mismatch in
  the stream of the next checkpoint must restore the checkpoint taken after the reset.
- ``top/slot_ue_header`` and ``top/slot_ue_word`` put two flipped bits in header word 0 or
  in state word 20 of the committed slot, with the other slot valid and one number older,
  in each slot in turn, on a program whose last interval released writes. The rollback
  must end in CAUSE_NO_SLOT with one torn count and the fatal pattern, the main must never
  be released, and no write may reach the device after the rollback start.
- ``top/rollback_ckpt_phases`` starts a rollback in the ``snap_req`` cycle, in the
  ``snap_ack`` cycle, in mid-stream, in the cycle of header word 0, in L+7 and in the commit
  cycle, on program ``basic`` with the side-effecting windows and on ``sparse`` with
  software requests alone. It checks the slot registers and CNT_TORN during the rollback,
  the restored state and TCM against the model, that the next checkpoint takes the number
  after the abandoned one, and on ``sparse`` that no checkpoint starts after the release.
- ``top/reset_ckpt_phases`` asserts ``rst_ni`` in the ``snap_ack`` cycle, in mid-stream, in
  the cycle of header word 0, in L+7, L+8, L+9 and L+10, and a second time during the slot
  check after a reset in mid-stream. The slot model, fed from the stream and the RAM,
  gives the slot check's result, which must find the last commit and count the spoiled
  slot, and the next checkpoint must continue the sequence.
- ``top/rollback_one_entry`` measures the rollback with one live log entry and 96 words
  (program ``sparse``), where the read pass of the committed slot is not hidden by the
  replay: 114 cycles from the ``err_o`` edge to the restarted fetch, limit 1,300.

Three differences came out of these tests. A rollback that abandoned a checkpoint before its
``snap_ack`` left the software request pending, so the same request started a new
checkpoint after the release, and the RTL was fixed. The pending checkpoint after the slot
check started one cycle after STATUS showed the result, and the specification now states
that cycle. The check of a slot with an uncorrectable header word ends without reading its
state words, which the specification now states too. All six tests pass at seeds 1 to 4.

Counter clear with corrections waiting
--------------------------------------

``top/cnt_corrected_clear`` writes CNT_CORRECTED while corrections wait to be added. The
program ``writes33`` posts single-beat writes against a bus that is always ready. A bit is
flipped in the command word and in the beat of every write held in a full buffer, about
30 writes, so two corrections come in most cycles of the release while the counter rises
by one per cycle. Only writes of one interval are flipped, because a write accepted after
the snapshot leaves at the next commit and the counter catches up while it waits. With a
slower slot check after reset the flipped set once reached into the next interval at
seed 1, and no correction was left waiting at the clear. Every correction of a write is
seen before the write is presented, so once the last flipped write is on ``axi_req_o``
all of them lie before the clear. The test
reads the counter, writes it in the following cycles, and requires that at least one
correction was still waiting at the write. The counter must then read 0, and 3 after
three more beats are flipped and released.

The Registers section discards the corrections of earlier cycles at a clear, and the
test follows it. The table of requests that meet says instead that the waiting
corrections are added after the clear, so the two disagree. Log replay corrections come
one per cycle and cannot build a backlog alone, and the specification does not give their
cycle at the ports, so the write falls in the release of held writes and not in a replay.

Requests that meet at the top level
-----------------------------------

We went through the table of requests that meet in the interface specification and looked
in ``dv/top`` for a test that shows each outcome at the ports. The table gives the tests
that aim at each case, without the ``top/`` prefix. A case marked none has no top-level
test, and the rows where a test sees only part of the outcome say so.

.. list-table:: Requests that meet, top-level tests
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Tests
   * - Store, then a load of the same doubleword
     - ``ports_same_doubleword``
   * - Load, then a store to the same doubleword
     - ``ports_same_doubleword``, ``ports_tcm_rollback``
   * - Stores to one doubleword back to back
     - ``ports_same_doubleword``
   * - Store accepted in the ``snap_ack`` cycle
     - none. The core model withdraws a waiting TCM request when it acknowledges, so no store is accepted in that cycle
   * - Store waiting unaccepted at ``snap_ack``
     - ``rollback_full``
   * - Store at 1,024 live entries
     - ``rollback_full``, ``high_water``
   * - Stores in the tap at the rollback start
     - ``ports_tcm_rollback``, ``ports_rollback_sweep``
   * - AW or AR in the ``snap_ack`` cycle
     - ``ports_backpressure_*``
   * - AW waiting at ``snap_ack`` (full buffer)
     - ``ports_snap_ack_write``, ``buffer_full``
   * - Commit and mismatch in one cycle
     - ``faults_rollback``, ``rollback_ckpt_phases``, ``se_read_upset``
   * - Mismatch before the commit cycle
     - ``rollback_ckpt_phases``, ``mismatch_in_rollback``
   * - Rollback and a slot write in flight
     - ``rollback_ckpt_phases``
   * - Trigger during a checkpoint, before its ``snap_ack``
     - ``trigger_meets_checkpoint``, ``rollback_ckpt_phases``
   * - Trigger after the ``snap_ack``
     - ``trigger_meets_checkpoint``, ``high_water`` and ``buffer_full`` (level triggers held through the commit)
   * - Software request of an abandoned checkpoint
     - ``rollback_ckpt_phases``
   * - Trigger during a rollback
     - ``trigger_meets_checkpoint``
   * - Two triggers in one cycle
     - ``trigger_meets_checkpoint`` (see below)
   * - Read to a page held by a write
     - ``ports_held_reads``, ``page_upset``, ``page_hold_bus``
   * - Side-effecting read and page hold together
     - ``ports_held_reads``, ``se_read_after_writes``
   * - Rollback while a side-effecting read waits
     - ``se_read_rollback``, ``se_read_upset``
   * - Rollback or fatal fault in t+1 to t+4 of a side-effecting read
     - ``se_read_upset``
   * - Rollback with the side-effecting read on the bus
     - ``se_read_rollback``
   * - Rollback after the side-effecting read was answered
     - ``irq_rollback``
   * - Rollback with AR, AW or W on ``axi_req_o``
     - ``ar_held_rollback``, ``ports_rollback_sweep``
   * - Bus response and rollback start in one cycle
     - ``ports_rollback_sweep``
   * - B or R to the main at a rollback start or fatal fault
     - ``ports_response_hold``
   * - AW, W or AR handshake in S
     - ``ports_rollback_sweep``
   * - Re-run read with a different AR field
     - ``se_read_upset``
   * - Two writes to one address in one interval
     - ``lockstep``, ``buffer_full`` (device write order)
   * - Write and CAN window write
     - ``can_window``, ``window_beat_ue``, ``release_bound``
   * - Uncorrectable held beat behind older writes
     - ``held_beat_upset``
   * - Uncorrectable held beat in a window write
     - ``window_beat_ue``
   * - Upset held beat of a dropped write
     - ``held_beat_upset``
   * - Beat RAM read and write in one cycle
     - none, not visible at the ports (assertion ``a_no_same_address``)
   * - Uncorrectable held beat or command in a rollback
     - ``cmd_ue_in_rollback``
   * - Uncorrectable held word and recoverable mismatch in one cycle
     - ``cmd_ue_with_mismatch``
   * - Uncorrectable held word after an earlier fatal fault
     - ``cmd_ue_after_fatal``
   * - Corrected held beat and corrected log entry or slot check in one cycle
     - ``corrected_together``, ``corrected_log_and_beats`` (the cycle is not shown)
   * - Uncorrectable held command behind older writes
     - ``held_cmd_upset``, ``cmd_ue_in_rollback``
   * - Uncorrectable command and beat of one write
     - ``held_cmd_upset``
   * - Uncorrectable later command while an older last beat is read
     - ``held_cmd_upset``
   * - Uncorrectable beat and a later command taken before its E
     - ``beat_ue_take_stop``
   * - Command upset in or before its take cycle, and after it
     - ``cmd_take_cycle``
   * - Upset held command of a dropped write
     - ``held_cmd_upset``
   * - Bus B of a younger write first
     - ``b_out_of_order``, ``page_finished_upset``
   * - Window read and released window write
     - ``window_write_behind_read``, ``window_read_meets_write`` (the order in a tie is not shown)
   * - Flipped error-burst flag
     - ``held_cmd_upset``, ``page_flag_upset``
   * - Corrected held command and beat in one cycle
     - ``cnt_corrected_clear`` (counts only, the cycle is not shown)
   * - APB write to a counter and its increment
     - ``clear_meets_event``
   * - W1C write and the event of that bit
     - ``clear_meets_event``
   * - MODE write during a mode change
     - ``mode_write_in_mode_change``
   * - MODE write during a rollback
     - ``mode_write_in_rollback``
   * - Lockstep entry and a frame on the bus
     - ``split_to_lockstep``, ``entry_timeout``
   * - Mismatch during an injection, on another bit
     - ``selftest_miss_rollback``
   * - Divergence on the injected bit in T
     - ``selftest_miss_rollback``
   * - Second mismatch before the re-arm
     - ``mismatch_before_rearm``
   * - Second mismatch after the re-arm
     - ``mismatch_in_rollback``
   * - Guardian disagreement and CAN slice mismatch
     - ``can_1m`` and the other CAN tests
   * - Several fatal causes in one cycle
     - ``fatal_causes_together``
   * - Injection into a masked CAN channel
     - ``selftest_checkpoints``
   * - CAN copies disagree in a guardian's injection cycle
     - ``can_injection_cycle``, ``can_after_injection`` (the pass of the check is not shown)
   * - First miss and a mismatch in one cycle
     - ``selftest_meets_fault``
   * - Second miss and a recoverable mismatch in one cycle
     - ``selftest_meets_fault``
   * - Miss and another fatal cause in one cycle
     - ``selftest_meets_fault`` (a mismatch in fail-silent mode)
   * - First miss at RB_LIMIT
     - ``selftest_meets_fault``
   * - Miss during a mode-change checkpoint
     - ``selftest_meets_fault``
   * - Rollback before the repeated bit is checked
     - ``selftest_meets_fault``
   * - Divergence on the injected AW or W bit at a write's last handshake
     - ``selftest_failsilent_write``
   * - Write to CNT_CORRECTED while corrections wait
     - ``cnt_corrected_clear``
   * - Reset during a checkpoint
     - ``reset_ckpt_phases``, ``reset_mid_ckpt``
   * - Trigger or mode request during the slot check
     - ``ckpt_after_reset_check``
   * - Reset during a rollback
     - ``reset_in_rollback``, ``ports_reset``
   * - KEY_LOCK and a later KEY_OPEN
     - ``apb``

Two cases have no top-level test. No user of the beat RAM can make its access, and the
core model never has a store accepted in the ``snap_ack`` cycle. A disagreement of the CAN
copies in a guardian channel's injection cycle is tested, but the ports show only part of
it (see `Trigger cycles, stream gaps and injection cycles`_). The tie of a window read and
write that would start in one cycle is inside ``top/window_read_meets_write``, but the
ports do not show which case it was.

The tests added for this table run at seed 1 in the top-level suite. Each of them passed
at seed 1 on the current RTL, and at seeds 2 and 3, run one by one outside ``make
top-seeds``:

- ``top/replay_corrected`` commits a software checkpoint on program ``fill``, lets 600
  stores follow it and starts a rollback. In the cycle of the half resets (S+8) one bit of
  every log RAM word is flipped, a different bit position in each word, so every replayed
  entry is corrected and the entries older than base are not read. CNT_CORRECTED must read
  the number of stores accepted after the ``snap_ack`` and before S, and the harness
  compares the TCM and both halves with the model at the restart. It read 602 at seed 1,
  and the rollback stayed within its bound.
- ``top/mode_write_in_rollback`` writes MODE to fail-silent 30 cycles into a rollback and,
  in a second round, in S. MODE must show rollback mode with the change pending from A+2,
  where A is the write's access phase (a read set up in A+1 in the first round returns the
  bit clear, one set up in A+2 in the second returns it set), and STATUS must show the
  rollback and the pending change. No ``snap_req`` may rise before the release, and the
  mode-change checkpoint must follow the release with ``halt``. MODE is read in every other
  cycle around its commit, in even cycles in one round and odd ones in the other, and must
  show the new mode from the cycle after the commit. A mismatch afterwards must be fatal
  with CAUSE_MISMATCH. It passes.
- ``top/clear_meets_event`` writes CNT_COMMIT, IRQ_STATUS (IRQ_COMMIT), CNT_ROLLBACK and
  IRQ_STATUS (IRQ_RECOVERABLE) with the access phase from three cycles before to two cycles
  after the commit or S, 24 cases. The read right after the write and one 40 cycles later
  must hold the events of the access cycle and later, with a counter event shown from t+2
  and an interrupt event from t+1. It passes.
- ``top/trigger_meets_checkpoint`` writes CKPT_REQ twice, the second time at every gap up
  to two cycles past the first one's commit, on program ``idle``, where the core
  acknowledges in the cycle after ``snap_req``, and on ``slowreads``, where bus reads of 50
  to 200 cycles delay the ``snap_ack``. A software trigger arrives in the cycle after its
  access phase (see Triggers in the interface specification). One arriving
  before the ``snap_ack`` must be served by the running checkpoint. One arriving later
  must start exactly one more checkpoint, after the commit. One arriving in the
  ``snap_ack`` cycle may do either, because the specification leaves that cycle open.
  Requests in S and in S+10 of a rollback must be served by one checkpoint after the
  release. Last, with CKPT_TIMER at 300, a software request is placed from two cycles
  before to two cycles after the timer's trigger, and the timer must count again from the
  last commit. The ports do not show the cycle in which either trigger reaches the
  controller, so the test can show two triggers in one cycle only as one checkpoint at one
  of the five offsets. All five gave one checkpoint, and the test passes.
- ``top/fatal_causes_together`` puts a checker retire flip from one cycle before to one
  cycle after a checker CAN TX flip in fail-silent mode, with every guardian channel Armed,
  and a mismatch after the re-arm from one cycle before to one cycle after the FTTI expiry
  in S+FTTI (FTTI 60, program ``idle``), one run from reset per case. FAULT_CAUSE must be
  CAUSE_CAN_FAILSILENT or CAUSE_RB_MISMATCH where the two meet, the cause of the earlier
  fault otherwise, and ``rst_req_o`` must rise in E+1 of the first. CNT_MISMATCH counts one
  event for the CAN and retire flips. It passes.
- ``top/selftest_meets_fault`` misses the injected bit of the TCM slice in rollback mode
  (program ``basic``), one run from reset per case. A first miss together with a retire
  mismatch in one cycle must give one recoverable event with its first ``err_o`` edge in
  S+1, one count in each of CNT_ROLLBACK and CNT_MISMATCH and a release. The repeated
  self-test then misses the same bit, again with a mismatch in that cycle, and must be fatal
  with CAUSE_SELFTEST in E+1, with no rollback and neither counter moving. In the second
  case a mismatch seen in A+5 ends the repeated self-test before the TCM check, and the miss
  in the self-test after that must still be fatal. In the third, RB_LIMIT is 1 and a
  mismatch has rolled back once to the last commit, so the first miss must start a rollback
  that escalates (``err_o`` edges in T+3 and T+4, CAUSE_RB_REPEAT). In fail-silent mode a
  miss and a mismatch in one cycle must give CAUSE_MISMATCH in T+3 with one mismatch
  event. A miss in the mode-change checkpoint of a change to fail-silent must roll back
  with the change still pending, and the checkpoint that serves the change must run with
  the same P. It passes. With the flips of the repeated misses left out of the first two
  cases, their fatal checks fail, so the checks see the repeat flag.
- ``top/mismatch_before_rearm`` flips the checker's retire output a second time 1, 5 and
  9 cycles after a first mismatch in rollback mode, so the second D is at most S+7. Each
  must join the first event, with no ``err_o`` edge of its own, no fatal fault and one
  count in each of CNT_MISMATCH and CNT_ROLLBACK. It passes.
- ``top/reset_in_rollback`` asserts ``rst_ni`` 20 cycles into the half resets of a
  rollback on program ``idle``, with the committed slot from before the reset left valid.
  MODE must read fail-silent after the reset and STATUS a valid slot and no rollback. The
  first rollback after the change into rollback mode must restore the mode-change
  checkpoint taken after the reset, which the harness checks against the model. It
  passes. Program ``idle`` has no stores, so the partly replayed TCM is not part of it.
- ``top/window_read_meets_write`` commits a 4-beat window write in rollback mode and posts
  a 16-beat window read of another page from L+1 to L+24, one run each. The accesses on
  ``main_can_reg_o`` must change from one burst to the other exactly once, and the release
  bound and every R beat are checked. The read went first in 13 runs and the write in 11,
  and the test passes.
- ``top/corrected_log_and_beats`` runs ``top/corrected_together`` on program ``stores30``
  and flips one bit of every log RAM word in S+8 as well, so the stores accepted after the
  committed ``snap_ack`` and before S are replayed corrected while the held beats are read.
  CNT_CORRECTED must rise by the 96 beats, the slot word and those entries (31 at seed 1),
  and the harness checks the TCM after the rollback. It passes. As in
  ``top/corrected_together``, the ports do not show the cycles in which two corrections met.
- ``top/mode_write_in_mode_change`` writes MODE to a second target 12 cycles after the
  ``snap_ack`` of a mode-change checkpoint, from rollback to fail-silent with split written
  second, and from split to rollback with fail-silent written second. The effective modes
  must run through the first target to the second, with one mode-change checkpoint each.
  On the RTL before the mode controller kept a request that arrives during a change, both
  first changes completed and the second request was lost (MODE bit 4 and STATUS bit 7
  read 0 from the cycle after the first commit). It passes on the current RTL.

Two cycles were not stated when these tests were written, and the specification now gives
both. The pending bit of MODE shows a write in A from A+2. A software trigger arrives in
the cycle after the access phase, so a second request whose access phase is in the
``snap_req`` cycle, with the ``snap_ack`` one cycle later, arrives in the ``snap_ack``
cycle. The RTL starts another checkpoint for it.

Trigger cycles, stream gaps and injection cycles
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four older tests now check what their names promise, and four new tests cover a waiting
checkpoint stream, a CAN disagreement at a guardian's injection and the cycle of a software
trigger. Each of them passes at seeds 1, 2 and 3, run one by one
outside ``make top-seeds``, and ``top/high_water``, ``top/buffer_full`` and the two CAN
tests also at seed 4.

- ``top/cmd_ue_in_rollback`` reads IRQ_STATUS at the end of every case (see `RTL with the
  shared slot RAM`_). IRQ_RB_DONE must be set in the cases whose rollback released the
  main before the uncorrectable word was seen (two of twelve at seeds 1 to 3), and clear in
  the others.
- ``top/high_water`` counts the main's accepted stores against base and mark, and takes
  live entries to 0 at the half resets of a rollback. It runs three high-water
  checkpoints, rolls back to the third and lets a fourth follow the release. Then a
  software checkpoint ten cycles after a commit, with the stream held 1,250 to 1,400
  cycles before word 0 in both halves, lets more than 768 stores follow its ``snap_ack``,
  so the log trigger holds through its commit. Every checkpoint but the software one must
  raise ``snap_req`` exactly in t768+2, or in C+5 when the live entries already reach 768
  at the commit C before it. No store may be accepted with 1,024 live entries, and none may
  be refused by a full log before a high-water commit. A store is accepted in the
  ``snap_req`` rise cycle or up to two cycles before, and it must still be in the TCM after
  the rollback. h0.mark must move from one committed slot to the next by the stores
  accepted between the two ``snap_ack`` cycles.
- ``top/buffer_full`` counts the held writes as the ``aw_ready`` rule does, from the AW
  acceptance to the end of b+2 of the bus B, and the held beats from the AW acceptance to
  their read for the held beat check. The beat reads are timed by the rules of Held command
  check and Held beat check, and the 20 read beats that may wait for the W register are
  counted from the beats presented on ``axi_req_o``. ``aw_ready`` must follow both counts in
  every cycle, which also checks the timing of the beat reads. A first run has single-beat
  writes, so 32 writes fill the buffer. A second run merges the stores into bursts of 4, 8
  or 16 beats, picked by the seed, so more than 112 beats fill it with 29, 15 or 9 writes.
  It starts with a software checkpoint whose stream waits 600 cycles, so that the buffer is
  full by its beats at that commit. Every forced checkpoint must raise ``snap_req`` exactly
  in the later of F+2 and C+5, where F is the first cycle since the last commit C that ends
  with the buffer full and a write of an open interval held. Where an AW is refused by the
  full buffer in the ``snap_req`` rise cycle, it must be accepted after the ``snap_ack`` and
  leave only after the commit of the next interval. Cases whose next commit falls in the
  last 500 cycles of a run are left out, because the write may not have left yet.
- ``top/reset_traffic`` now requires ``err_o`` and ``rst_req_o`` at 0 in every cycle,
  because no fault is planned. It used to accept any even number of edges.
- ``top/ckpt_stream_gaps`` runs program ``fill`` with the core model holding
  ``ckpt_valid`` at 0 for 20 cycles before word 0, 25 before word 48 and 13 before word
  95, in both halves. Every committed slot is checked with zlib's ``crc32()`` and against
  the streamed words, and each commit must come in L+8. A checker mismatch is then placed
  in each gap, with no word presented in D by the checker or in D-2 by the main, at an
  offset in the gap that the seed picks. The first
  ``err_o`` edge must come in D+3, the checkpoint must be abandoned with one count in
  CNT_TORN, CNT_ROLLBACK and CNT_MISMATCH, and the next commit must go to the same slot
  with the sequence number after the abandoned one. From the first edge to the fall of the
  main's ``halt`` the rollbacks took 789, 825 to 827 and 869 cycles at seeds 1 to 3, and at
  most 877 cycles at seeds 4, 5, 12, 13, 24 and 25, which reach the first and last offset
  of every gap. The limit is 1,300.
- ``top/can_injection_cycle`` and ``top/can_after_injection`` place the disagreement D of
  one channel at a time in its injection cycle T = A+11+c, or in T+1. They run on all four
  channels in rollback mode and, from reset, in fail-silent mode, with the timer off. The
  seed puts half of the eight cases on the SOF of an idle bus, where the checker copy keeps
  its SOF recessive. The others flip one bit of a frame already on the bus, in either copy,
  and the seed draws the frame (1 to 8 data bytes), the bit (from 1 to the last EOF bit) and
  the copy. The start of that bit reaches the guardian in D, so the frame is started before
  the CKPT_REQ write, and A is predicted from the delay from the access phase to the
  ``snap_ack``, measured on a checkpoint of its own just before the case. An A other than
  the predicted one fails the case as a stimulus error. TXD must pass the copies up to D,
  and the flag must start exactly one bit time after D. ``err_o`` must show one event from
  D+3 (the recoverable pattern, or the fatal pattern with ``rst_req_o`` in D+3),
  CNT_MISMATCH must count one, IRQ_CAN must be set, the checkpoint of A must not commit,
  and FAULT_CAUSE must be CAUSE_CAN_FAILSILENT in fail-silent mode. In rollback mode
  CNT_ROLLBACK and CNT_TORN count one, and the next self-tested checkpoint, with the channel
  Armed again, must commit without an event.
- ``top/ckpt_req_cycle`` writes CKPT_REQ four times in each lockstep mode on program
  ``idle``, with the timer off and at least 100 cycles after the last commit. ``snap_req``
  must rise in P+3, where P is the write's access phase, because the trigger arrives in P+1
  and is remembered before it starts the checkpoint (Triggers). The test first expected
  P+2, from a specification that did not say that a software trigger is remembered first.
  It saw P+3 in all eight requests at seeds 1 to 4, and the specification now states that
  rule.

A miss of the guardian check in T would be seen in T+2. For a disagreement in T+1 that is
one cycle ahead of the disagreement, so the ports tell the two apart by the ``err_o`` edge,
by CNT_MISMATCH (a mismatch that joins a rollback is not counted) and, in fail-silent
mode, by CAUSE_SELFTEST. For a disagreement in T they do not. The miss and the
disagreement are then seen in the same cycle, which gives the same edge, the same counts
and IRQ_CAN, and in fail-silent mode CAUSE_CAN_FAILSILENT outranks CAUSE_SELFTEST. The only
difference is the repeat flag of the channel, which changes an outcome only at a second
miss of that channel, and no stimulus at the ports makes a guardian check miss. That the
check passes in T is therefore shown only by the comparator's unit case "disagreement in a
guardian channel's injection cycle".

At seeds 1 to 4 every log checkpoint of ``top/high_water`` raised ``snap_req`` in t768+2
(five per run), and the one after the long stream in C+5. In ``top/buffer_full`` all 271 or
272 forced checkpoints of the single-beat run and all 99 to 102 of the burst run came in
the later of F+2 and C+5, and ``aw_ready`` followed the counts of writes and beats in every
cycle. The burst run had two checkpoints per run with an AW waiting behind more than 112
beats, and the single-beat run 235 to 262 behind 32 writes. The two CAN tests passed with
four cases in mid-frame each. Each of the four tests took under 4 s of CPU time.

CAN guardian from the ports
---------------------------

Before these tests the top level checked one disagreement per test, always a checker data
bit of a base frame at the reset quanta (PROP 6, PHASE1 3, PHASE2 3) at three prescalers,
plus the last EOF bit, a fail-silent flag, a frame started by the checker copy alone, a
flip in the first frame after a lockstep entry and a frame across a split-to-lockstep
switch. Other nodes only acknowledged base frames. The unit testbench adds SJW values,
glitches, frames of other nodes and the FTTI repeat at the same quanta.

The tests in ``dv/top/tests_can.cpp`` replace the harness's controller copies on a channel
by scripted copies, which send a bit list from a start cycle with one bit inverted in the
chosen copy, and stop at their restart pulse. Another node drives the bus through the
harness's stuck-dominant input. Every expected cycle is computed from the bit list and the
CAN_BTc value: the disagreement D is the inverted bit's start plus STAGGER, the flag starts
at D plus one bit time, and the restart comes in the second cycle of bus idle, two cycles
after the sample point of the eleventh recessive bit after the flag. Between the copies'
start and D every cycle of TXD must equal the main TX two cycles earlier OR the checker TX.

The harness's own guardian checks, which run in every top-level test, now take each
channel's bit time from the value a test sets with its CAN_BTc write, keep a channel
recessive until STAGGER+2 cycles after its restart pulse, and accept a recessive TXD on an
Armed channel after a fatal fault.

After ``rst_ni`` the harness holds every channel in Held and requires a recessive TXD and no
restart pulse. The ports do not show the phase of the bit timing that starts in R0, so the
harness takes the first bus idle to fall from 10 to 11 bit times into the recessive run on
the delayed RX (``can_rxd_i`` two cycles of synchronizer and STAGGER late), with 2 cycles of
margin on each side. The run starts in R0 or after the last dominant bit, and the shortest
and longest bit time in effect since the reset bound it, the 80 clocks of the reset value
included. Inside that range the channel becomes Armed in the first cycle in which TXD
follows a dominant main TX OR checker TX or the copies disagree, and at its end in any
case. A disagreement there is taken as one of an Armed channel, because the tests that
make one wait for the Armed bits of STATUS first. Were the channel still Held, it would
neither flag nor report the disagreement, and the test would fail on the outcome it
expects. In split mode the channel counts as Armed, because a lockstep entry arms it from
its release.

.. list-table:: Top-level CAN guardian tests
   :header-rows: 1
   :widths: 26 50 24

   * - Test
     - Stimulus
     - Result at seed 1
   * - ``top/can_fields``
     - 47 cases on four channels at twelve bit timings (80 to 1,280 clocks per bit, 4 to
       49 quanta, sample points from 53 % to 97 %, SJW 0 to 3, sync and propagation
       segments 2 to 4 clocks longer than the 12-clock loop): clean base, extended and
       remote frames, and a disagreement from either copy at SOF, ID, SRR, IDE, RTR, DLC,
       data, the first stuff bit, the last CRC bit, a dominant and a recessive stuff bit
       after the last CRC bit, the CRC delimiter, the ACK slot and delimiter, the first and
       last EOF bits, and in a frame sent right after the intermission of another
     - passes, flag at D plus one bit time in every case
   * - ``top/can_failsilent_others``
     - a disagreement on one channel while the other three carry frames, in rollback mode
       and in fail-silent mode, then ``rst_ni`` while both copies of every channel are
       dominant, and both copies dominant again for five bit times from the fall of
       their resets in R0+1, while the channels are Held
     - passes
   * - ``top/can_after_reset``
     - after ``rst_ni``, twice, both copies of every channel start a frame in one of the
       first three bits, see a bit error on their SOF, send an error flag and retry after
       the delimiter and intermission. TXD must be recessive from the assertion of
       ``rst_ni`` to R0 + 11 bit times and pass the copies from then, the retry must
       reach the bus whole, and no restart pulse, ``err_o`` edge, FAULT_CAUSE,
       CNT_MISMATCH or IRQ_CAN may follow. The seed draws the reset length, the frames
       and the start bits.
     - passes
   * - ``top/can_other_flags``
     - another node's error flag in a data bit and overload flag in the intermission,
       with the edge in the synchronization segment or late, answered by both copies or
       missed by the checker copy; another node's frame shifted by 0, 20, 60 and -60
       clocks from bit 5, acknowledged by the main copy only
     - passes
   * - ``top/can_in_rollback``
     - a CAN disagreement before and after the comparator's re-arm in a rollback started
       by a retire mismatch, and a fatal fault while the channel waits for its flag and
       while it waits in Held for bus idle
     - passes
   * - ``top/can_masked``
     - checker dominant while the channel is Blocked, in its flag, delimiter and Held, in
       the cycle before the re-arm, and in the re-arm cycle
     - passes
   * - ``top/can_repeat_window``
     - a second disagreement 5,999 to 10,000 cycles after the first with FTTI 6,000, on
       another channel, and after a reset
     - passes
   * - ``top/can_split``
     - copies that differ in split mode on four channels
     - passes
   * - ``top/can_selftest_meet``
     - checker dominant for one cycle in the CAN slice's self-test injection cycle on
       every channel, and in each guardian's own injection cycle, in rollback and
       fail-silent mode
     - passes, one event and one rollback, CAUSE_CAN_FAILSILENT in fail-silent mode
   * - ``top/can_entry_timings``
     - split to lockstep with frames on two of four channels at four bit timings, then a
       disagreement in the first frame of every channel, and a disagreement before and
       after a second entry within FTTI
     - passes

These tests found three faults in the repeat check, and all three are fixed:

- The repeat window of a channel ran FTTI cycles from its re-arm, not from the first
  disagreement's D as the interface specification (FTTI timer) states, so with FTTI 6,000
  at 80 clocks per bit a second disagreement 6,000 to 7,417 cycles after the first was
  fatal. The RTL now loads the window at the disagreement, and the gaps of 5,999 and 6,000
  cycles fall on either side of it.
- A CAUSE_CAN_REPEAT fault toggled ``err_o`` and raised ``rst_req_o`` in D+2. It now comes
  in D+3 like every other fault.
- A lockstep entry from split mode did not clear the repeat window, so a disagreement
  5,592 cycles after one before the entry was fatal with FTTI 60,000. The guardian now
  clears the window while it is in Split.

The following are still not checked at the top level: bit timings faster than 1 Mbit/s or
outside the loop delay rule, edges with a phase error of part of a quantum, a CAN_BTc write
while its channel is busy, and the decoding of these captures by sigrok-cli. All nine tests
pass at seeds 1, 2 and 3 on the RTL with the three fixes, at seed 1 through
``make top-test``.

CAN FD in the guardian's unit testbench
---------------------------------------

``dv/unit/can_fd`` drives ``flm_can_guardians`` with four channels at 500 kbit/s with
2 Mbit/s, 1 Mbit/s with 5 Mbit/s and twice 1 Mbit/s with 8 Mbit/s. Each channel has two
copies of a bit-level CAN FD node (the checker copy STAGGER cycles late), another node W,
a receiver that only acknowledges, and a loop of 14 clocks from TXD to the synchronizer.
The copies invert one chosen bit of their frame, of their error delimiter, of their
intermission or of bus idle. W can start its frame in the third intermission bit of the
main copy, and the testbench can drive another node's six-bit error flag from a chosen bit
of W's frame or of the copies' frame.

A reference model of one channel, written from the interface specification (CAN guardian,
sections Bit timing, Data phase and States) and the frame format of ISO 11898-1:2015, is
compared with every port of the channel in every cycle. Its frame tracker and the nodes
share one frame package. The model follows these rules:

- An own frame starts at the hard synchronization on the copies' start of frame, or at the
  first agreed edge of the copies in the arbitration field of a frame started on the
  delayed RX while the channel is Split or Armed. Stuff bits between bits of the
  arbitration field count as part of it.
- An own frame ends at the sample point at which the recessive count reaches 10, or at a
  lost arbitration. A falling edge of the delayed RX is then a start of frame again.
- Every lockstep entry ends the frame for the tracker, also one that leaves Split. In the
  data set the clock after the entry starts a nominal phase segment 2.

A node with a pending frame that sees a dominant third intermission bit takes it as a
start of frame and sends its identifier from the next bit, with no start of frame of its
own, as ISO 11898-1 requires. A node that sees a start of frame in bus idle still sends
its own.

.. list-table:: Cases of ``dv/unit/can_fd``
   :header-rows: 1
   :widths: 30 44 26

   * - Case
     - Stimulus
     - Expected
   * - Clean traffic
     - FD frames of 0 to 64 bytes with and without BRS, classical, extended and remote
       frames, both ways on four channels
     - frames received whole, 2 clocks of delay on every TXD edge
   * - Own frame
     - a flipped SOF, identifier, reserved, BRS, ESI, DLC, stuff, data, stuff count, fixed
       stuff, CRC, CRC delimiter, ACK slot or last EOF bit
     - flag at D plus one bit of the set in use, or at the switch points of Data phase
   * - Bus idle, error delimiter, intermission
     - a flipped bit after an own frame, also after another node's flag in the data phase
     - flag within one nominal bit
   * - Frame of W in the third intermission bit
     - W starts an FD frame with BRS in the third intermission bit after an own frame, and
       the checker copy disagrees in its data phase (channels 0 to 2)
     - a start of frame after ten recessive bits, flag within one data bit
   * - Joined frame
     - the copies join a frame that W starts in their third intermission bit, win
       arbitration and disagree in their data phase or at their CRC delimiter (channels 2
       and 3, 1M/8M)
     - the frame joined once, no loss, flag at D+10 or D+27
   * - Arbitration lost
     - the copies lose to W in FD and classical frames and disagree in W's data phase or
       at its CRC delimiter, and W retransmits in the third intermission bit
     - one loss up to the flag, flag within one bit of the set in use
   * - Tracker errors in W's frame
     - another node's flag on a recessive fixed stuff bit or on the CRC delimiter, and
       the same with the checker copy dominant on that delimiter
     - nominal set at the error, and no error while the channel is Blocked
   * - Injections, timing changes, modes
     - self-test injections in the data phase, CAN_DBTc written between frames and within
       a frame, split mode, a lockstep entry in the data phase of every channel
     - no effect of an injection, the new data bit after a change, Held after the entry
       and Armed at bus idle without a restart

The testbench hits every cover point of the bit timing, the guardian and the tracker
except those listed below, and ``c_disagree_in_field`` counts over all fields, so the
testbench counts its own cases by field. A run takes 28 to 36 s of CPU time in the build
with coverage, on a loaded machine.

Results
~~~~~~~

Every check of the testbench passes (401) at seeds 1, 2 and 3, the cycle compare with the
reference included, and ``c_nominal_on_entry`` is hit on all four channels.
``make unit-can_guardian`` passes at the same seeds. Each of the 92 flags falls in the
same cycle at every seed, because the seed moves only the self-test injections and the
split-mode noise.

The compare had failed in three places, which came down to two causes:

- The copies flag a disagreement, and node W retransmits in the third intermission bit
  while the channel is still Held. The copies, which have a frame pending, join W's frame
  with agreed edges in its arbitration field. The reference took this as an own frame, so
  it stopped resynchronizing on the bus, while the RTL went on timing W's frame from the
  delayed RX. ``gd_bus_idle_o`` and the restart pulse therefore came 3 to 12 cycles earlier
  in the RTL, after the joined frames on channels 2 and 3 and after the arbitration cases
  from cycle 538,221 on channels 1 and 2. In Held ``can_txd_o`` is recessive and the frame
  on the bus is W's, so the RTL was right. Bit timing now says that the copies join a frame
  only in Split or Armed, and the reference follows it.
- A lockstep entry while the main copy was in the data phase in Split. The RTL ignored an
  entry from Split for the tracker and the set in use, against Data phase, so it stayed in
  the data set until the bus idled. The RTL now ends the frame for the tracker at every
  entry, and Data phase now gives the position in the bit at which the nominal set takes
  back (the rest of the bit is a nominal phase segment 2, as at an error).

CAN FD from the ports
---------------------

The CAN FD tests in ``dv/top/tests_canfd.cpp`` replace both controller copies of channel 0
by bit-level CAN FD controllers of the harness (``dv/top/canfd.cpp``), and put one more
controller of the same kind on the bus as the other node. The models follow the frame
format, bit-rate switching and error signalling of ISO 11898-1:2015:

- base and extended frames, classical and FD, with CRC-15, CRC-17 and CRC-21, the stuff
  count and the fixed stuff bits, and the DLC to byte count of the specification (Data
  phase);
- the data set from the sample point of a recessive BRS to the sample point of the CRC
  delimiter, each set taken from the CAN_BTc and CAN_DBTc values the test writes;
- arbitration with loss, the ACK slot, the active error flag and the error delimiter at
  nominal bits, and a retransmission of every frame that failed;
- transmitter delay compensation, measured at the falling edge from FDF to the reserved bit,
  with the secondary sample point at that delay plus the data sample point, because the echo
  of a data bit comes back later than the bit;
- a start of frame seen after ten recessive bits, which a controller with a frame pending
  joins at its first identifier bit.

A transmitter does not resynchronize from BRS to the end of the CRC delimiter, nor on a late
edge while it drives dominant. Phase errors are taken in clocks. A nominal quantum of five
clocks left at BRS would be half a data bit at 8 Mbit/s, which no receiver could remove in
time with a data SJW of two clocks. The models keep no error counters, so every node stays
error active, and they send no overload frames.

The checker copy gets every frame STAGGER cycles after the main copy and reads
``chk_can_rx_o``, so it runs STAGGER cycles behind it. The bus is the wired AND of
``can_txd_o`` 7 clocks late and every other node, and ``can_rxd_i`` is the bus 7 clocks
later, a loop of 14 clocks (18 with the synchronizer and STAGGER). The other nodes sit on
the bus with no delay. A listen-only model on ``can_rxd_i`` is the harness decoder of the
channel, and ``FD_TRACE=1`` prints the events of every model.

The expected flag start comes from the rules of the interface specification (Data phase and
States). The count restarts at the last agreed edge E of the delayed main TX and the checker
TX before the disagreement D. From E the bits of the frame run with the lengths of the
specification's table (a nominal bit, the BRS bit, a data bit, the CRC delimiter), and
nominal bits outside a frame. Once the channel is between frames, a main copy that turns
dominant alone hard-synchronizes the timing, so its disagreement is flagged one nominal bit
after D. The flag must start at the first boundary after D and stay dominant for six nominal
bits. The next bit start, or flag start, of the copy that did not
invert its bit must fall on the same boundary, which checks the models against the rules,
except after the ACK slot, where the copies resynchronize on the ACK, and on a BRS inverted
to recessive in a frame with BRS clear, which switches the channel but not that copy. In a
frame received after a lost arbitration the flag must start within the bit in which D falls.

Every change of the main TX that the checker copy makes STAGGER cycles later, with no
disagreement in the four cycles after it, must reach ``can_txd_o`` exactly 2 clocks later.
The test counts these edges, and those in the data phase apart, and prints the result lines
below with the flag offsets.

sigrok-cli reads the RXD capture of the channel, cut into pieces at every run of ten
recessive nominal bits because the decoder does not find its way back after an error flag.
Every piece is decoded with ``nominal_bitrate``, ``fast_bitrate`` and a sample point of 75 %.
The decoder has one sample point for both rates, and it must fall inside the BRS bit, which
ends at 80 % of a nominal bit at 500 kbit/s with 2 Mbit/s. Every frame that the harness
decoder read must be read by sigrok with the same identifier and data, and every guardian
flag must fall in a piece that sigrok does not read as a clean frame.

The decoder cannot read some FD frames because of the way it is written. The harness
predicts these frames from their bits, checks that sigrok does not read them clean, and
checks them with its own decoder instead:

- A frame of 16 data bytes (DLC 10). The decoder takes CRC-17 only below 16 bytes, so it
  reads a CRC field of 32 bits instead of 27.
- A frame in which five equal bits, followed by a bit of the other value, fall within 17 bits
  after the data field. The decoder removes dynamic stuff bits up to there, so it takes the
  first fixed stuff bit after five equal data bits, or a fixed stuff bit after a run of five
  in the stuff count and CRC, for a stuff bit. With BRS set one such bit only moves its
  sample of the CRC delimiter one data bit later, which still falls in the delimiter, so the
  frame is read. Two such bits, or one in a frame with BRS clear, move its ACK slot, and the
  frame is not read.
- A frame with ESI recessive, a classical remote frame with a DLC above 0 and a classical
  frame with a DLC above 8. The decoder restarts its data-phase timing at the BRS sample
  point and finds the ESI only through the next falling edge, and it expects data bytes by
  the DLC in the last two. The tests send none of these.

Each run prints the frames it could not hand to sigrok, with the reason.

.. list-table:: Top-level CAN FD tests
   :header-rows: 1
   :widths: 22 54 24

   * - Test
     - Stimulus
     - Result at seed 1
   * - ``top/canfd_models``
     - the CRC polynomials, then the models alone at the three rate pairs: 19 FD and
       classical frames of 0 to 64 bytes with BRS set and clear, an arbitration loss and
       another node's error flag in a data phase, read by the receiver, the decoder and
       sigrok-cli
     - passes, 14 frames read by sigrok and 6 it cannot read at each pair
   * - ``top/canfd_500k_2m``, ``top/canfd_1m_5m``, ``top/canfd_1m_8m``
     - in rollback mode, 39 cases on channel 0: 8 clean frames (FD of 0 to 64 bytes, base
       and extended, BRS set and clear, and classical), a disagreement from either copy at
       an identifier bit, FDF, BRS (set and clear), ESI, DLC, data bits, dynamic stuff bits
       in the data field, the stuff count, fixed stuff bits, the last CRC bits, the CRC
       delimiter (BRS set and clear), the ACK delimiter and the last EOF bit; an
       arbitration loss to an FD frame with a disagreement in its data phase and at its
       CRC delimiter; another node's error flag at ESI, a data bit, a CRC bit and the stuff
       count, with a disagreement in the retry, in the copies' error delimiter and in
       intermission; a frame of another node in the third intermission bit after an error
       frame, joined by the copies, with a disagreement in its data phase
     - fail on one flag length, ``top/canfd_1m_5m`` also on two assertions, listed in the
       known failures (see below)
   * - ``top/canfd_1m_8m_arbitration_loss``, ``top/canfd_1m_8m_other_flag``,
       ``top/canfd_1m_8m_third_intermission``
     - the cases of the rate-pair tests with an arbitration loss, with another node's error
       flag, and with a frame in the third intermission bit, each alone at 1 Mbit/s with
       8 Mbit/s
     - pass

On the RTL with the data phase and the flag that agreed edges no longer stretch, at seed 1:

.. list-table:: CAN FD results
   :header-rows: 1
   :widths: 22 30 24 24

   * - Rate pair
     - Transmit delay
     - Flag start
     - Flag length (six nominal bits)
   * - 500 kbit/s with 2 Mbit/s
     - 2 clocks on all 5,029 edges, 3,785 in the data phase
     - on the first boundary after D for all 26 own-frame flags, and within the bit for the 3
       in received frames
     - 25 of 26, the last EOF bit 650 cycles against 960
   * - 1 Mbit/s with 5 Mbit/s
     - 2 clocks on all 5,023 edges, 3,785 in the data phase
     - the same
     - 25 of 26, the last EOF bit 325 cycles against 480
   * - 1 Mbit/s with 8 Mbit/s
     - 2 clocks on all 5,031 edges, 3,789 in the data phase
     - the same
     - 25 of 26, the last EOF bit 325 cycles against 480

Every flag starts on the boundary the rules give, in both phases, at the set switches, after
an arbitration loss, after another node's error flag and in a frame that starts in the third
intermission bit. sigrok-cli read all 36 readable frames of each rate-pair test and flagged
every guardian flag. The failures are these:

- A disagreement on the last EOF bit of an FD frame with BRS set flags from the first bit of
  intermission, as the specification (States) requires, but ``can_txd_o`` goes recessive
  after 325 cycles at 1 Mbit/s (650 at 500 kbit/s), about four nominal bits, instead of six
  nominal bit times. No agreed edge of the copies falls in the flag.
- At 1 Mbit/s with 5 Mbit/s the winner of a lost arbitration sends its frame again after the
  guardian's flag, and the restarted copies join it at its first identifier bit. At their
  first agreed edge the assertions ``a_bit_start_position`` and ``a_edge_restarts`` of
  ``flm_can_bittiming`` fail (cycle 385,197 of the run).

On the RTL before that flag fix, 15 or 16 flags of every rate-pair test stayed dominant up
to six nominal bits after the copies' own flags started. Before the data-phase RTL the same
tests gave the same transmit delay, and flags that started on the boundary only before BRS
and in frames without a data phase (offsets from -151 to +102 cycles).

The specification's list of cases gives a flag one nominal bit after D for a disagreement in
the ACK field and EOF. The copies resynchronize on the ACK by one nominal quantum with SJW 0,
and the channel keeps its count until the next agreed edge, as the specification notes, so
the tests take the general rule of the first boundary after D, which is 75 clocks after D at
1 Mbit/s.

Not checked by these tests: channels 1 to 3 in FD, error passive nodes, overload frames,
CAN_BTc and CAN_DBTc writes while a channel is busy, the self-test injection in a data phase,
fail-silent mode and split mode with FD frames, and the CRC of a whole FD frame against an
outside reference. ``top/canfd_models`` checks the three polynomials against the check values
of the CRC catalogue, but the initial value of CRC-17 and CRC-21 and the bits they cover
(dynamic stuff bits and the stuff count) are checked only by the models against each other.

Cases with scripted copies
~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests in ``dv/top/tests_canfd_cases.cpp`` drive the copies from bit lists, as the
classical guardian tests do, so that every expected cycle follows from the frame and the
CAN_BTc and CAN_DBTc values alone. The bench has its own encoder of the ISO 11898-1:2015
frame formats (dynamic stuffing up to the last data bit, the stuff count in Gray code with
its parity, the fixed stuff bits, CRC-17 or CRC-21) and gives each bit its length from the
specification's table: a nominal bit, the BRS bit, a data bit or the CRC delimiter. Both
copies send the list, the checker STAGGER cycles later, one of them with one bit inverted.
Both stop after that bit, so no agreed edge follows the disagreement, and the flag must
start exactly one bit of that kind after D. Other nodes are bit lists or flags on the bus
model of the rate-pair tests (the 14-clock loop), and every TXD check also checks that
``chk_can_rx_o`` is the bus 11 cycles earlier.

The expected cycles follow these rules of the interface specification:

- After another node's error flag in our data phase, the copies flag at the end of the
  nominal phase segment 2 that follows the sample point of their first recessive bit that
  sees it. The delimiter and intermission bits then run as nominal bits from the end of the
  copies' flag, their last agreed edge.
- A frame whose SOF reaches the delayed RX in cycle e after ten recessive bits, in the third
  intermission bit included, has its bit starts in e+1 plus the bit offsets of that frame.
- After a lost arbitration the bit starts of the received frame are the cycle after each
  of its bits reaches the delayed RX. The test writes a nominal SJW of 3 (20 clocks, more
  than the 18-clock loop), so that one edge after the lost bit takes up the loop. The flag
  must come within one bit after D, as the specification requires, and within one quantum
  of those bit starts.
- A CAN_DBTc write in the arbitration phase applies to the whole data phase. A write in a
  data bit with the same BRP applies from the next data bit, because the segments are taken
  at every bit start. The test finds the write's access phase at the port and checks that it
  falls inside that bit.

The seed draws the frames (identifier, base or extended format, DLC from 8 to 64 bytes and
the data), the inverted bit within its field, the copy that inverts it, and the offsets of
the other node's flag, of the third-intermission SOF and of the checker's dominant cycles.

.. list-table:: CAN FD cases with scripted copies
   :header-rows: 1
   :widths: 24 52 24

   * - Test
     - Stimulus
     - Result at seeds 1 to 3
   * - ``top/canfd_fields``
     - in rollback mode on four channels, a disagreement from either copy on BRS, ESI, a
       DLC bit, a dynamic stuff bit of the data phase, the last data bit, a stuff count
       bit, a fixed stuff bit, the last CRC bit, the CRC delimiter, the ACK slot and the
       last EOF bit at 1 Mbit/s with 8 Mbit/s, and on BRS, a fixed stuff bit and the CRC
       delimiter at the other two pairs
     - passes, 17 flags on their cycle, restart 2 cycles after the eleventh recessive
       sample point
   * - ``top/canfd_other_flag``
     - another node's error flag from ESI, a data bit, a stuff count bit or a fixed stuff
       bit, then the checker dominant for 4 cycles in delimiter bits 1 to 8 or
       intermission bits 1 and 2, at all three pairs
     - passes, 7 flags at the end of that nominal bit
   * - ``top/canfd_arbitration_loss``
     - arbitration lost at an identifier bit to an FD frame with BRS, then the checker
       dominant in the middle of a data bit in the second half of the data field or just
       after the start of the CRC delimiter, at 1 Mbit/s with 8 Mbit/s and at 500 kbit/s
       with 2 Mbit/s, and the same with classical frames at 1 Mbit/s
     - passes, every flag on the delayed RX bit start (offset 0)
   * - ``top/canfd_third_intermission``
     - an error frame as above, then another node's FD frame (two rate pairs) or classical
       frame (1 Mbit/s) from 1 to 56 cycles into the third intermission bit, with the
       checker dominant in one of its data bits, and the copies' own FD frame started in
       that bit with one data bit inverted
     - passes, 4 flags on their cycle
   * - ``top/canfd_split``
     - in split mode, a frame of 64 bytes of 0xff from the main copy alone on channel 0,
       frames of the checker copy alone on channel 1 and of both copies on channel 3, MODE
       written for lockstep in channel 0's data phase; then a data-bit disagreement in the
       first FD frame of every channel
     - passes, copies reset after the frame's bus idle, entry 7,182 to 7,442 cycles after
       the MODE write
   * - ``top/canfd_selftest_inject``
     - frames of 64 bytes on all channels and CKPT_REQ once all are in their data phase, so
       that every guardian injection (A+11+c) falls in a data bit; then the same with the
       checker inverting the first data bit of channel 0 after the commit
     - passes, no flag and one commit, then the flag one data bit after D
   * - ``top/canfd_reset_data_phase``
     - ``rst_ni`` in a data bit of channel 0 with frames on all channels, the first five
       bits of a frame from both copies right after ``main_can_ctl_o.reset`` falls, a frame
       with a data-bit disagreement as soon as STATUS shows the channel Armed (fail-silent,
       both sets at their reset value), then a second reset and a frame at 1 Mbit/s with
       8 Mbit/s
     - passes, TXD recessive while Held, Armed 870 cycles after the release, flag in D+80
       and CAUSE_CAN_FAILSILENT
   * - ``top/canfd_dbt_write``
     - ID, CAN_DBTc reset values, a write with configuration closed, reserved bits, a byte
       write, writes from 5 to 8 Mbit/s and back in an arbitration bit or a data bit with a
       disagreement later on BRS, a data bit or the CRC delimiter, and KEY_LOCK
     - passes, 5 flags on their cycle
   * - ``top/canfd_rollback``
     - a CAN disagreement in a data bit before and after the re-arm of a rollback started
       by a retire mismatch, a checker dominant while masked and in the re-arm cycle, the
       repeat window at gaps 5,999 and 6,000 with FTTI 6,000 and on another channel, and
       copies that go on sending their frame after a data-bit disagreement
     - fails, the last case only (see below)
   * - ``top/canfd_failsilent``
     - in fail-silent mode, a disagreement on a data bit at 1 Mbit/s with 8 Mbit/s and on
       BRS at 500 kbit/s with 2 Mbit/s, and on channel 1 while the other channels are in
       their data phases
     - passes, the others recessive from their next data bit boundary

Each test takes 2 to 10 s of CPU. We ran all ten at seeds 1, 2 and 3 on the RTL with the
data phase, and before it on the RTL without one, where every test failed on the CAN_DBTc
write and on the flag timing.

``top/canfd_rollback`` fails on one case. When both copies go on sending their frame after
the checker has inverted one data bit, their agreed edges come every few data bits during
the guardian's flag. Each edge restarts the flag's count, so the flag ends six nominal bit
times after the copies' last agreed edge. At 1 Mbit/s with 8 Mbit/s it was dominant for
2,390, 3,370 and 3,070 cycles at seeds 1 to 3, where States gives six nominal bit times
(480 cycles), and the restart pulse came that much later. Copies that see the flag stop
sooner, but the length of the flag should not depend on them. The other cases of that test
let the copies stop at the flag and pass.

The tests do not check a BRP change inside a data bit, a CAN_BTc write inside a frame,
error passive nodes, overload frames, a loop delay other than 14 clocks, or sigrok-cli on
these captures.

Voting mode
-----------

The harness has a third core-half model that replays the checker's Spike commit log, takes
the checker's outputs as its inputs, and is held in reset while ``thd_rst_no`` is low. A
third set of CAN controller copies sees what the checker's copies see and drives
``thd_can_tx_i``. Faults can be planted in any one of the three halves, by slice and field.
The transaction-level model predicts an outvote, its resynchronization and a rollback from
the specification (Voting), and after each resynchronization it checks TCM, architectural
state and released writes against a run without the fault.

.. list-table:: Voting tests at the top level
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Case
   * - ``top/vote_faults_each_half``, ``top/vote_faults_random``
     - Faults in each half and slice, by field and at random, with the pin edge at D+3 for
       each, outvotes of the checker and the third half, and rollbacks for faults of the
       main
   * - ``top/vote_resync_bound_full``, ``top/vote_resync_in_ckpt``
     - Resynchronization from the outvote with a full log and 96 words, and with the outvote
       inside a running checkpoint, against the 400-cycle bound, with no write lost or
       released twice
   * - ``top/vote_main_fault_rollback``
     - A fault of the main in voting, rolled back within 1,300 cycles
   * - ``top/vote_remaining_mismatch``, ``top/vote_mismatch_in_rollback``
     - A mismatch of the remaining two halves before the resynchronization commits
       (rollback), and during that rollback (fatal)
   * - ``top/vote_two_slices_one_cycle``
     - Faults of the checker and the third half in two slices in one cycle (rollback)
   * - ``top/vote_se_read_outvote``
     - An outvote while a side-effecting read waits for its compare: the read leaves once
   * - ``top/vote_selftest``, ``top/vote_selftest_miss``
     - The 32 injections of every checkpoint, outvotes in injection cycles, and a miss
   * - ``top/vote_mode_changes``, ``top/vote_reset_in_resync``, ``top/vote_ftti_resync``
     - Changes among all four modes, a reset in mid-resynchronization with an access in the
       first cycle after it, and an FTTI expiry when a snapshot is held off
   * - ``top/vote_stall``
     - Undo-logging stall in voting at 30 % TCM stores
   * - ``top/vote_can_upsets_125k``, ``_500k``, ``_1m``, ``_1m_8m``
     - Finding 29: an upset in each copy's receive and transmit path, with the flag at the
       first bit boundary, one outcome at every node and copy, and the 2-clock TX delay
   * - ``top/vote_entry_exit_frames``
     - Finding 30: entries into voting from each mode and returns to each mode with a frame
       on the bus, read once and intact by sigrok

The comparator's unit testbench has its own model of the three trees and the decision table
and runs 214 voting cases beside the 251 of the lockstep modes (``+only=voting`` and
``+only=lockstep`` select them). ``vote_stuck_tree_main_fault`` forces one tree's stage-2
flag to 0 with a fault of the main in that slice, and ``vote_two_slices_unit`` puts faults of
the checker and the third half in two slices in one cycle. Its stuck flags are forced on the
comparator's output nets, so Verilator turns off every assertion while a flag is forced. The
guardian's unit testbench has a third copy per channel and a voting section. The proof
``formal/vote.sby`` shows that no half is outvoted unless exactly its two pairs are set, and
the guardian proof covers three copies in voting with the mode held constant.

Gate-level checks
-----------------

``make gl-sim`` and ``make gl-reset`` run outside CI on the netlist of ``make synth`` (or on
the one named by ``GL_NETLIST``). ``gl-sim`` builds the top-level harness around the netlist,
with the standard cells read from their Liberty files and the PDK's SRAM models, and runs
``top/lockstep`` with all of its checks, the zlib CRC of every committed slot included.
``gl-reset`` starts the netlist from X in Icarus with the PDK's cell models and
``-gno-specify``, holds ``rst_ni`` low with the clock running, and checks that 80 control
bits of the outputs are known from the third reset cycle to 2,000 cycles after the release:
the half resets, ``err_o``, ``irq_o``, ``rst_req_o``, every TXD bit, every AXI4 valid and
ready of the four AXI4 ports, the TCM request valids, ``pready`` and the valid and halt bits
of the core control ports. A copy of the netlist with the reset pin of the ``err_o`` flop
left open makes ``gl-reset`` fail, which shows that the check can fail.

Both simulations are zero-delay and use no SDF, so they check neither timing nor glitches.
Verilator is two-state, so only the Icarus run sees X. The inputs of ``gl-reset`` are idle,
and payload fields are not checked. RTL assertions are not in a netlist.
