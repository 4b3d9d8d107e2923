Verification notes
==================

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
       voluntary checkpoints, one reset per run
     - 2,049,618
     - 13 s
   * - ``tap.m``
     - 2 doublewords of two one-bit byte lanes, every strobe pattern, 2 log entries,
       sequence numbers modulo 4, up to 4 stores and one rollback per run
     - 519,384
     - 54 s

The interval model fires its rules one at a time, so two requests in one cycle appear in
both orders. The cycle-level collisions of the store path are left to the tap model.

The models leave out the following, which the tests cover instead:

- fail-silent and split mode, and every mode change,
- ordinary reads, the per-ID discard of late responses and the page rule for reads that are
  not side-effecting,
- bursts, the beat space of the buffer and the SLVERR cases,
- the CAN guardians, the CAN window and the self-test,
- slot and log upsets, CRC and SECDED (a slot is modelled as valid or torn),
- the replay's SECDED stage, which lengthens the replay pipeline without adding a
  forwarding path,
- the timing of the error pin, the interrupt and the registers.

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
     - none yet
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
