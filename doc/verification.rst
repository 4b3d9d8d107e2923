Verification notes
==================

Runs of the current RTL
-----------------------

We ran the following on the RTL with side-effecting reads issued after their compare, held
responses, page parity and window burst addresses, on an 8-core machine that was also
running a layout, synthesis and a second CI run:

- ``make ci`` in a clean clone, without the package installs: passed in 1,649 s on 8 job
  slots. The stages took lint 12 s, elab 75 s, test 696 s (73 passed, 0 failed), mutants
  860 s (59 rows, 57 killed, 2 waived), the coverage report 6 s (line 98.0 %, branch
  98.1 %, one cover point missed), and formal 597 s beside them (4 proofs passed).
- ``make ci`` in another clean clone confined to 2 cores with ``taskset -c 0,1``:
  4,929 s (82 minutes). The stages took lint 48 s, elab 108 s, test 2,756 s, mutants
  2,010 s, the coverage report 7 s, and formal 1,233 s beside them. This clone was made
  before the unit case that kills M063 and while M061 was still in the table, so its mutant
  stage reported M063 as a survivor and removed M061, and the run failed on that stage
  alone. Every other stage passed.
- The new mutant rows M061 to M073 were drawn over the lines added or changed since the
  previous release with ``scripts/mutants.py draw --since``, committed, and then run. M061
  did not build and left the table. M063 survived, and a commit buffer case now kills it:
  an error burst passes from entry 0, then split writes are accepted back to back into
  entries 31 and 0, and the stale error-burst flag would make the release skip the split
  write (``a_skip_error_burst`` fires).
- The nine new top-level tests at seeds 2 and 3 with the command line of ``make
  top-seeds``: all passed. The commit buffer's unit testbench at seeds 2, 3 and 4: passed.
- ``make synth``: 63,838 cells and 10 macros. Setup is met at the slow corner with ideal
  clocks (+0.222 ns). Hold is met at the fast corner (+0.021 ns) after the repair of the
  unplaced netlist inserted 1,381 delay buffers. The port-path check found no violation in
  1,289 output bits.
- ``make gl-sim gl-reset`` on that synthesized netlist: both passed. ``top/lockstep`` gave
  5,784 retired, 260 commits and 458 device writes, the same counts as the RTL run, and 80
  control bits were known from reset cycle 3.
- ``make model``: both models passed (see `Protocol models`_).
- ``make pnr-grt PNR_SIZE=reduced`` with the macros in edge rows, on the RTL with both slots
  in one RAM: no global route overflow (see the README). Its detailed route was not run.
- ``make pnr PNR_SIZE=unit PNR_UNIT=undo_log``: passed. ``PNR_UNIT=commit_buf`` on the RTL
  before the page and beat RAM changes reached the detailed route with a clean global route.
  The other units were not laid out. No routed netlist of the block exists, so the
  gate-level checks have not run on one.

We did not run ``make top-seeds`` over every top-level test on the current RTL.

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

Top-level tests at further seeds
--------------------------------

CI runs the top-level tests at seed 1. The seed also sets the random initial state of the
design, the bus latencies and the cycles of the injected faults. We ran every test of
``TOP_TESTS`` once at seeds 2, 3, 4 and 5, outside CI, with the command line of
``make top-seeds`` and two tests at a time, on three versions of the RTL.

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
   * - The current RTL, with the held command check and the commit buffer fixes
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
``rumur``, compiled with ``-O2 -mcx16`` and run to completion. Both finish well inside five
minutes with two threads.

.. list-table:: Model runs
   :header-rows: 1
   :widths: 18 52 15 15

   * - Model
     - Size
     - States
     - Time
   * - ``interval.m``
     - 2 doublewords, data values 0 to 2, 2 log entries (high water 1), 1 held write,
       2 stream words, 6 program operations, up to 3 mismatches, RB_LIMIT 2, up to 2
       voluntary checkpoints, up to 2 uncorrectable upsets of held commands or beats with
       at most 3 mismatches and upsets together, the side-effecting read's AR fields as
       programmed or upset (an upset counts among the 3 mismatches), one reset per run
     - 11,170,935
     - 129 s
   * - ``tap.m``
     - 2 doublewords of two one-bit byte lanes, every strobe pattern, 2 log entries,
       sequence numbers modulo 4, up to 4 stores and one rollback per run
     - 519,384
     - 55 s

Both figures are from one ``make model`` run with two threads (``RUMUR="rumur --threads
2"``), next to other builds on an 8-core machine. It took 203 s in all and found no error,
and every liveness constraint held. The tap model has not changed since release 1.0.

The interval model issues a side-effecting read only once the comparator has cleared it,
and a mismatch in the wait drops it with no record. The record keeps the AR, and a re-run
read with an upset AR escalates to fail-silent, before or after the record is filled. A
response shown at the rollback start or at a fatal fault stays shown until the main's
handshake or the half reset, and a handshake in that window answers nothing. Its
invariants say that a waiting read has no record and is not on the bus, that the record
keeps the AR as programmed, that nothing is shown to a main in reset and that no read with
an upset AR reaches the device. Two weakened copies, not in the repository, show that these
checks bite. A copy that issues the read before the compare fails the record invariant
after 378,944 states, and a copy that takes a handshake after the rollback start as the
answer lets the device see the read twice after 3,658,392 states.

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

- A fatal fault drops every write not yet released. The model drops uncommitted writes at
  once, and it lets the committed writes whose command has not been taken either be
  dropped or leave, so both readings of "released" are checked.
- The model frees a held write's place when its command is taken, earlier than the
  specification's entry rule, so a younger write can be accepted while an older one is
  still in the release stages.

The models leave out the following, which the tests cover instead:

- fail-silent and split mode, and every mode change,
- ordinary reads, the per-ID discard of late responses and the page rule for reads that are
  not side-effecting,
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
   * - A handshake of the main after the rollback start taken as the read's answer, on a
       copy. The record is freed at the next commit and the device sees the read twice.
     - interval
     - ``top/ports_response_hold`` (a handshake in each cycle from S to the half reset)

Formal proofs
-------------

``make formal`` runs the four SymbiYosys proofs in ``formal/``, two at a time, with every
task under a 400 s time-out. A proof passes only if each of its tasks passes. A failed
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
     - Bounded at depth 21 (abc bmc3), with the beat and command decoders cut. The SECDED
       round trip is proved on its own.
     - 429 s for the BMC and 556 s for the cover, on a loaded machine
   * - ``can_guardian``
     - One guardian channel in a lockstep mode, time quantum of up to 2 clocks and
       segments of up to 2 quanta
     - Proved (abc pdr)
     - 71 s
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

Two of these tests first failed on a difference between the RTL and the specification that
we settled in the specification, because the RTL's extra register stages were intended. A
bus B frees its command entry two cycles later, so ``aw_ready`` rises in b+3, the cycle in
which a page-held read is accepted too. The half resets follow a fatal fault one cycle
after ``halt``, which the held response rule already assumed.

``top/ports_registers_seed3`` failed because its model took the slot in progress as torn
once any stream word was written into it. At seed 3 the first four stream words were 0 in
the slot's old checkpoint too, so the slot kept a matching header and rightly stayed
valid. The Sequence section now gives the exact rule, the model tracks each slot's words,
and the test passes on unchanged RTL.

Counter clear with corrections waiting
--------------------------------------

``top/cnt_corrected_clear`` writes CNT_CORRECTED while corrections wait to be added. The
program ``writes33`` posts single-beat writes against a bus that is always ready. A bit is
flipped in the command word and in the beat of every write held in a full buffer, about
30 writes, so two corrections come in most cycles of the release while the counter rises
by one per cycle. Every correction of a write is seen before the write is presented, so
once the last flipped write is on ``axi_req_o`` all of them lie before the clear. The test
reads the counter, writes it in the following cycles, and requires that at least one
correction was still waiting at the write. The counter must then read 0, and 3 after
three more beats are flipped and released.

The Registers section discards the corrections of earlier cycles at a clear, and the
test follows it. The table of requests that meet says instead that the waiting
corrections are added after the clear, so the two disagree. Log replay corrections come
one per cycle and cannot build a backlog alone, and the specification does not give their
cycle at the ports, so the write falls in the release of held writes and not in a replay.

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
