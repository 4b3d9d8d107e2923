Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it. They
worked concrete cases through it and reported only faults they could show, and each of those
was fixed in the architecture before the RTL was written. A second review of the revised
architecture added six cases, which were worked into the design and the specification while
the RTL was being written. The specification states the resulting rule of every row. The last
column names the test or run that covers the case. A unit testbench is named by its folder,
with the case in parentheses, a top-level test by its result name, and a protocol model by its
file, which ``make model`` runs.

.. list-table:: Findings
   :header-rows: 1
   :widths: 36 9 31 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A store accepted in cycle t reaches the log in t+2. A snapshot acknowledged in t+1
       took its mark from the append pointer, so a rollback undid a store that the restored
       state already held. With 1,023 live entries and one store in flight, a second store
       passed the full check and overwrote the entry at base.
     - serious
     - Every store takes its sequence number at acceptance. The mark, the high-water
       trigger and the full check use that count.
     - ``dv/unit/tcm_log`` (snapshot offsets, full log), ``top/high_water``,
       ``top/rollback_full``, ``dv/model/tap.m``
   * - The commit buffer accepted AW 32 and then stalled WREADY, so the write never
       completed and the main never reached a snapshot boundary. A stalled 33rd AW cannot be
       withdrawn, so a boundary that needs every older request accepted never came.
     - serious
     - Accepting AW reserves the entry and the beats of the whole burst, and a full
       buffer stalls AW alone. A younger request may wait unaccepted at the boundary and
       belongs to the next interval.
     - ``dv/unit/commit_buf`` (33 back-to-back single-beat writes, 31 writes of 120 beats
       then a 16-beat burst, buffer fills while a checkpoint streams), ``top/buffer_full``,
       ``dv/model/interval.m``
   * - A side-effecting read was issued after its checkpoint committed, and a rollback came
       before the response. The drain discarded the response without a record, so the
       re-executed read reached the device a second time.
     - serious
     - The record is allocated when the read is accepted, and its response fills it
       whenever it arrives. The re-executed read is answered from the record.
     - ``dv/unit/commit_buf`` (rollback with a side-effecting read outstanding, and held),
       ``top/se_read_rollback``, ``dv/model/interval.m``
   * - A CAN disagreement lasts the rest of the bit, past the comparator re-arm, so in
       rollback mode it became a mismatch during rollback and went fatal. Masked, the two
       controller copies kept different protocol state and disagreed again on the
       retransmission.
     - serious
     - The channel is masked out of the comparator until re-armed. At bus idle after the
       delimiter both copies are restarted, the checker two cycles later. A repeat within
       the FTTI is fatal.
     - ``dv/unit/can_guardian`` (flipped bits at the three rates), ``top/can_1m``,
       ``top/can_500k``, ``top/can_125k``, ``top/can_eof_last_bit``
   * - The split-to-lockstep checkpoint ran the checker compare and the self-test while the
       checker held its own program's state, so it failed every time and the change never
       committed.
     - serious
     - A mode-change checkpoint out of split reads the main alone, without compare or
       self-test. The checker is reset and restored from the main's slot.
     - ``dv/unit/rollback`` (mode-change checkpoint out of split),
       ``top/split_to_lockstep``, ``top/can_after_entry``
   * - An upset made the checker issue a read the main never issued, so no response came
       and the checker never acknowledged a halt. The rollback waited for the FTTI and went
       fatal, and slave latency entered the 1,300-cycle bound.
     - serious
     - The halves are reset 8 cycles after the rollback start. The tap finishes accepted
       stores, the buffer ignores the halves, and late read responses are discarded per ID.
     - ``top/faults_rollback`` (a flip in each slice of either half, the checker's AR
       included), ``top/ar_held_rollback``, ``top/rollback_full`` (budget)
   * - A mismatch during rollback escalated to fatal while the pin already showed a
       pattern, so nothing changed at the second fault's D+3.
     - serious
     - Every fault event forces a pin edge at its own D+3 and restarts the pattern. Fatal
       faults use their own pattern.
     - ``dv/unit/comparator`` (new recoverable event during a running pattern, mismatch
       after re-arm), ``top/mismatch_in_rollback``
   * - Lockstep entry cleared the guardian's bit timing, so the channel passed the main
       copy ungated until it saw bus idle again, up to about 109,000 cycles at 125 kbit/s.
     - serious
     - Bit timing and idle tracking run through mode changes, and only compare and flag
       state is cleared. The channel is Armed from the release.
     - ``dv/unit/can_guardian`` (lockstep entry with a frame on the bus),
       ``top/can_after_entry``
   * - A commit moves the log base to the new mark, so when the newest committed slot
       failed its CRC the older slot's entries were gone, and one upset in a slot reset
       the zone. Keeping two intervals would send the older interval's writes twice.
     - serious
     - Slot words carry SECDED, so a single upset is corrected and counted. The other slot
       is used only for a slot that was never committed. An uncorrectable committed slot
       is fatal.
     - ``dv/unit/rollback`` (slot upsets, mismatch in mid-stream, torn candidate),
       ``top/slot_upset_single``, ``top/slot_upset_double``, ``top/reset_mid_ckpt``
   * - In fail-silent mode a channel that disagreed was told both to flag and to go
       recessive at the same bit boundary.
     - lesser
     - The channel finishes its flag and delimiter, then stays recessive.
     - ``dv/unit/can_guardian`` (fail-silent), ``top/can_failsilent``
   * - After a rollback restores a checkpoint with a read record, an interrupt could divert
       the re-executed program before the read, and a commit could free the record before
       the read came again, so the device would see it twice.
     - serious
     - Interrupts to the halves are masked, ahead of the checker delay, until the
       recorded read has been answered. The record is kept across every commit until then.
     - ``dv/unit/commit_buf`` (record outlives a commit, interrupt mask),
       ``top/irq_rollback``, ``dv/model/interval.m``
   * - The self-test injected into a CAN channel that was masked or not Armed. The mask
       hid the injection, the expected flag was missing, and a recovering channel caused a
       fatal self-test miss.
     - serious
     - For such a channel the detector is observed before the mask and the expected value
       is the inverse of the uninjected comparison.
     - ``dv/unit/comparator`` (self-test with a masked CAN channel),
       ``dv/unit/can_guardian`` (self-test injection)
   * - The CAN controller copies had no register path that respects the commit buffer, so
       an uncommitted register write could reach a copy, or the two copies could differ.
     - serious
     - A CAN window on the main's AXI4 path behind the commit buffer. The main copy gets
       each committed access, the checker copy the same access two cycles later, and only
       the main copy answers.
     - ``dv/unit/commit_buf`` (CAN window), ``top/can_window``
   * - An AR, AW or W already presented on the system AXI4 port was dropped by a rollback or
       a fatal fault, which AXI4 forbids.
     - serious
     - The request is held stable until accepted, and its response is discarded.
     - ``dv/unit/commit_buf`` (AR held through a rollback, fail-silent mismatch drop),
       ``top/ar_held_rollback``
   * - A permanent fault makes every rollback restore the same checkpoint and fail again,
       so the pair never leaves recovery.
     - serious
     - Consecutive rollbacks to one checkpoint are counted, the count clears at a commit,
       and reaching RB_LIMIT is fatal.
     - ``dv/unit/comparator`` (rollback repeat limit), ``dv/unit/rollback`` (repeat
       limit), ``top/rb_repeat``
   * - On lockstep entry a controller copy that keeps sending frames keeps the bus busy,
       so the wait for bus idle never ends.
     - serious
     - The wait is bounded by ENTRY_TIMEOUT. On expiry lockstep is entered with every
       channel that is not idle Held.
     - ``dv/unit/comparator`` (lockstep entry bounded by the timeout),
       ``dv/unit/can_guardian`` (stuck bus at entry), ``top/entry_timeout``
