Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it. They
worked concrete cases through it and reported only faults they could show, and each of those
was fixed in the architecture before the RTL was written. A second review of the revised
architecture added six cases, which were worked into the design and the specification while
the RTL was being written. A later review took three faults found by reading the RTL, with
the specification changes that fix them, and worked cases through the changed rules. It
added eight rows, one for each of those faults and one for each case it found. The next six
rows come from a review of the change that drives every port from a register, protects held
write commands and changes the TCM write tap. The first form of that change put two-entry
register slices on the main's request channels and held a load after a store to the same
doubleword for one cycle. The next seven rows come from a review of the held command check
and the release bound in the specification. The next eight rows come from a review of the
response slice and page compare changes (the first five) and from faults found by reading
the RTL and by the top-level tests of those changes. The next row comes from following
every path to the ports of the beat RAM for a read and a write of one word in one cycle.
The next three rows come from a review of the change that puts both checkpoint slots in one
single-port RAM. Its first form still chose the rollback's slot from the headers in the RAM.
The next row is a fault found by reading the RTL of the page check and by its top-level
test. The next row is a fault found by a top-level test of the held command check. The last
six rows are faults found by top-level tests written from the specification without the
RTL, of the requests that meet, the detection timing and the CAN guardian, and by a run of
the tests at further seeds. The five rows after them come from a review of the CAN FD data
phase, which worked cases through the bit-rate switch, the frame tracker and the timing of
own and received frames at 1 Mbit/s with 8 Mbit/s and a loop of 14 clocks from TXD to RXD.
The next five rows are faults of the data-phase design found while it was built, by its
unit and top-level tests and by reading the specification against the ISO frame rules.
None of the fixes before that review has had a review of its own. The next four rows come
from a review of the triple-modular voting mode against the whole design, which also worked
cases through two additions to the guardian's own-frame timing: the resynchronization on the
delayed RX at the ACK slot, and a flag that starts on an agreed edge of the copies. The
3-cycle latency of each compare tree, the rollback bound, and a resynchronization without
replay or dropped writes held up. The next row is a fault of the read record's life in the
specification and the RTL, with two failing cases. The last row comes from a review of its
fix, which worked cases through the compare wait, rollbacks, commits and mode changes that
meet the record. Its fix, in the mode controller, had a review of its own, which worked
cases through rollbacks, outvotes, MODE writes, commits and window writes that meet a change
waiting for the record, recomputed the rollback, resynchronization and release bounds, and
added the last three rows. The specification states the resulting rule of every row. The last column names the test or run that covers the case. A
unit testbench is named by its folder, with the case in parentheses, a top-level test by its
result name, and a protocol model by its file, which ``make model`` runs.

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
       ``top/split_to_lockstep``, ``top/split_programs_to_lockstep``,
       ``top/can_after_entry``
   * - An upset made the checker issue a read the main never issued, so no response came
       and the checker never acknowledged a halt. The rollback waited for the FTTI and went
       fatal, and slave latency entered the 1,300-cycle bound.
     - serious
     - The halves are reset 8 cycles after the rollback start. The tap finishes accepted
       stores, the buffer ignores the halves, and late read responses are discarded per ID.
     - ``top/faults_rollback`` (a flip in each slice of either half, the checker's AR
       included), ``top/ar_held_rollback``, ``top/quiesce_slow_reads``,
       ``top/rollback_full`` (budget)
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
     - Slot words carry SECDED, so a single upset is corrected and counted. An
       uncorrectable committed slot is fatal, and the other slot is never restored in its
       place.
     - ``dv/unit/rollback`` (slot upsets, mismatch in mid-stream),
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
       recorded read has been answered. No commit frees the record until the re-run read
       is accepted.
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
   * - The guardian self-test formed its own detect and raw flops from the compare net, and
       neither was the flop that reports a disagreement to fault collection. A stuck compare
       net, a stuck disagreement flop or a broken arm gate all passed the self-test.
     - serious
     - The injection inverts the checker TX at the input of the one compare, and the check
       reads the disagreement register in T+1 against the comparator's compare of the
       channel. The state machine, the repeat check and the report take the compare with
       the injection removed. A masked or not Armed channel is still observed ahead of the
       gating.
     - ``dv/unit/can_guardian`` (self-test through the disagreement register), directed
       stuck-net runs listed in the verification notes, ``top/selftest_checkpoints``
   * - In rollback mode a real divergence on the injected bit in the injection cycle
       cancels the injection and shows as a miss. The miss was fatal, so one transient
       upset reset the zone.
     - serious
     - In rollback mode a first miss is recoverable and rolls back to the last committed
       checkpoint. The bit moves only at a commit, so the next self-test repeats it, and a
       second miss of that bit in a row is fatal (CAUSE_SELFTEST). In fail-silent mode a
       miss stays fatal.
     - ``top/selftest_miss_rollback``, ``top/selftest_stuck_bit``
   * - Held W beats wait in the beat RAM for up to a whole interval after the compare has
       cleared them. An upset there left the chip in a committed write.
     - serious
     - SECDED over the data and strobes of every beat, checked as the beat is read for
       release. A single error is corrected and counted in CNT_CORRECTED. A write with an
       uncorrectable beat never starts, the fault is fatal (CAUSE_CB_UE), and that write
       and every later one stay held.
     - ``dv/unit/commit_buf`` (beat SECDED), ``top/held_beat_upset``
   * - In fail-silent mode the checker drove the last W beat of a write with the injected
       bit of the W slice flipped, in that slice's injection cycle. The divergence showed
       as a miss, not a mismatch, and the release rule waited only for a mismatch, so the
       write left in t+5 although fault collection had seen a fatal fault in t+4.
     - serious
     - A fail-silent write is released in t+5 only if fault collection has seen no
       mismatch, self-test miss or other fatal fault up to and including t+4.
     - ``dv/unit/commit_buf`` (fail-silent release held back by a fatal fault in t+4),
       ``top/selftest_failsilent_write``
   * - Split mode has no burst limit, but every write had to pass the held beat check, so a
       32-beat write waited for all its beats to be checked while at most 20 checked beats
       can wait. Its AW never left and the main waited for its B forever. A burst longer
       than 128 beats could not even be accepted.
     - serious
     - The held beat check applies in the two lockstep modes. In split mode writes pass
       through without waiting in the beat RAM and are not checked.
     - ``dv/unit/commit_buf`` (split mode bursts of 17, 32 and 256 beats to the bus and
       to the CAN window), ``top/split_long_burst``
   * - A rollback whose replay runs while committed writes drain can correct a log entry
       and a held beat in many cycles in a row, so increments wait to be added to
       CNT_CORRECTED. A write that cleared the counter meanwhile had no stated outcome.
     - lesser
     - Increments that still wait when a write clears CNT_CORRECTED are added after the
       clear.
     - ``dv/unit/comparator`` (corrections of one cycle counted in consecutive cycles),
       ``dv/unit/regs`` (clear and increment in one cycle). The clear while increments
       wait has no direct test.
   * - A rollback dropped an error burst and then a write with beats. The next write was
       to start at the first word of the first dropped write, which had none, so a test
       could not tell which beat word to upset.
     - lesser
     - The next write starts at the first word of the oldest dropped write that took
       words, and allocation is unchanged when none did.
     - ``dv/unit/commit_buf`` (beat words after a rollback that drops an error burst
       first)
   * - A CAN slice injection in the last cycle before its channel was re-armed. The channel
       was masked in T, so the slice flag could not show the injection, but the check was
       not tied to the mask of T, and one taken on the later, unmasked state missed on a
       healthy channel and rolled back.
     - lesser
     - The CAN slice check is chosen by the channel's mask in the injection cycle.
     - ``dv/unit/comparator`` (CAN slice injection in the cycle the mask is set and in the
       last masked cycle)
   * - A register slice on the request channels accepted the AR of a status load in a page
       with a held write. The buffer held the read and asked for a checkpoint, but the core
       had an accepted load outstanding and never acknowledged the snapshot, so the write
       waited for a commit that never came. A side-effecting read hung the same way.
     - serious
     - No slices on the request channels. The readies are registers fed by registered
       checks, a held read waits at the port with ARREADY low, and AWREADY needs a free
       entry and 16 free beats.
     - ``dv/unit/commit_buf`` (held reads wait at the port, readies a cycle after valid),
       ``top/ports_held_reads``, ``top/se_read_after_writes``,
       ``top/se_read_after_writes_rollback``
   * - A slice passed an AW accepted at the port in the snapshot acknowledge cycle to the
       buffer a cycle later, after the interval had switched. The commit left the write
       out, and a rollback dropped a write that the restored state counts as done, so it
       never left.
     - serious
     - A write belongs to the interval open when the main's port accepts its AW.
     - ``dv/unit/commit_buf`` (AW accepted in the snapshot acknowledge cycle),
       ``top/ports_snap_ack_write``
   * - An AR taken by a slice in the rollback start cycle was issued after the release, and
       its response went to the restarted main, which had never issued it. Both halves took
       the same wrong data, so the comparator could not see it.
     - serious
     - No request of the main is accepted from the rollback start, and the per-ID discard
       counts only reads issued on the system port. Responses waiting in the response
       registers are dropped at the rollback start.
     - ``dv/unit/commit_buf`` (no acceptance from the rollback start),
       ``top/ports_rollback_sweep``
   * - An upset set the error-burst flag of a committed write, so the release skipped it
       before any check and it vanished without a fault. A flipped beat base or CAN target
       bit misrouted beats before the command was checked.
     - serious
     - Every held command carries SECDED made at acceptance. The command at the head of
       the release is decoded in a stage of its own, and only the corrected fields drive
       the skip, the beat reads, the CAN routing and the AW. An uncorrectable command stops
       the release in order and is fatal (CAUSE_CB_UE).
     - ``dv/unit/commit_buf`` (command SECDED), ``top/held_cmd_upset`` (single and double
       upsets in each field group, rollback and fail-silent), ``dv/model/interval.m``
   * - Unoptimized code stores a loop variable and loads it in the next instruction on
       every iteration, so holding a load after a store to the same doubleword cost more
       than 3 % stall at 30 % stores. Writing the store in the cycle of its old-data read
       was rejected as well, because the log would then rely on what the TCM returns for a
       read of the address written in the same cycle, which SRAM macros leave undefined.
     - serious
     - The forwarding register stays, behind one 2:1 mux with a registered select on the
       read data toward the main. The TCM write comes from registers, with the store's own
       bytes under their strobes, in the cycle after the read.
     - ``dv/unit/tcm_log`` (loads and stores after stores, every strobe pattern),
       ``dv/model/tap.m``, ``top/ports_stall``, ``top/ports_same_doubleword``, ``top/stall``
   * - The list of allowed input-to-output paths lacked the TCM read request and the
       checker's split-mode responses, and the TCM read data toward the halves had a reset
       value that a path without a register cannot give.
     - lesser
     - Both paths are listed. Read data toward the halves is defined only while its valid
       is asserted.
     - ``make synth`` port-path check
   * - A command was taken "at the earliest" in its R and after the command before it. With
       w1 (AWLEN 15) and w2 (AWLEN 0) in one interval and two flips in w2's word, at C-20
       and C+4, a design that took w2 in C+2 counted a correction, and one that took it in
       C+17 raised a fatal fault in C+20. Both followed the text.
     - serious
     - The command of w is taken in the latest of R(w), the cycle after the command before
       it was taken and, when the write before it has beats, the cycle before its last beat
       is read. The decoded word is the stored word at the end of that cycle. Beat reads,
       the room for checked beats and the cycle in which a write is presented are exact
       too, and at most two commands are decoded ahead of their beat reads.
     - ``dv/unit/commit_buf`` (flips in, one cycle after and well before the take cycle,
       behind heads of one beat and an error burst), ``top/held_cmd_upset``
   * - Entries were taken modulo 32 but freed at each write's own B. With B responses of
       other IDs returning before that of write 0, write 32 took entry 0 and overwrote
       write 0's stored page, so a status read to that page passed the write with no upset.
     - serious
     - Entries are taken and freed in acceptance order. An entry is free once its write and
       every older write have finished (B absorbed, error burst passed, window accesses
       answered, or dropped), so ``aw_ready`` counts every write from the oldest unfinished
       one to the newest.
     - ``top/b_out_of_order``, ``top/ports_held_reads``
   * - 31 error bursts and then w with AWLEN 0 committed in one cycle put w's AW in C+38,
       while the bound without an earlier bus write gave C+9. It was also unclear whether
       error bursts, which never leave, had to leave before the first limit applied.
     - lesser
     - Every error burst taken in or after R(w), or P(v) if that is earlier, adds one
       cycle, and the first limit needs every older bus or window write to have left.
     - ``top/release_bound_errors``
   * - A window read with ARLEN 255 put 256 accesses on ``main_can_reg_o`` while a
       committed window write waited behind it. The text gave neither the order of the
       two nor a term in the bound for the wait.
     - lesser
     - Bursts on ``main_can_reg_o`` are never interleaved, and the write goes first when
       both would start in one cycle. Every cycle in which a window read holds
       ``main_can_reg_o`` adds one cycle to the bound of a window write.
     - ``top/window_write_behind_read``, ``top/release_bound``
   * - An uncorrectable command in the E of a recoverable mismatch had no stated outcome,
       so a test could not tell whether a rollback started.
     - lesser
     - The row for an uncorrectable held beat and a recoverable mismatch in one cycle
       covers a beat or command. One fatal event with CAUSE_CB_UE, and no rollback.
     - ``top/cmd_ue_with_mismatch`` (mismatch seen one cycle before, in and one cycle after
       the command's E), ``top/held_cmd_upset``
   * - Two changes of the commit buffer gave different beat read cycles for one paragraph.
       One read beat i in R+i and presented the AW in R+AWLEN+4, the other read it in R+2+i
       after the command decode, so ``err_o`` for a beat UE moved by two cycles.
     - lesser
     - Beat i is read in R+2+i with E = R+i+5, the AW follows in R+AWLEN+6 and the first W
       beat in R+AWLEN+7. The W register holds one beat beyond the 20 checked beats.
     - ``dv/unit/commit_buf`` (beat read cycles and E), ``top/held_beat_upset``,
       ``top/release_bound``
   * - The testbench was told to flip bits of the command words, but they are flops
       inside the block with no named place to reach them.
     - lesser
     - The command words are flops of the commit buffer's write side, reached by a
       hierarchical path that the testbench configuration names. The path is not part of
       the port interface.
     - ``top/held_cmd_upset``, ``dv/unit/commit_buf`` (command SECDED)
   * - A side-effecting read of a FIFO pop waits at the port while a checkpoint streams.
       An upset flips an address bit in the main two cycles before ARREADY rises, so the
       read pops an interrupt-clear register before the error pin shows the divergence.
       After the rollback the re-run read of the FIFO is answered from the record of the
       wrong register, and both halves agree.
     - serious
     - A read that starts in a window enters the read queue at the end of t+4 only if fault
       collection saw no fault in t+1 to t+4, in both lockstep modes, and is presented from
       t+6. A fault in those cycles drops it with no record and no discard count. The
       record keeps every AR field, and a re-run read whose AR differs is never accepted
       and is fatal (CAUSE_SE_REPLAY).
     - ``top/se_read_upset``, ``dv/unit/commit_buf`` (side-effecting read compare wait,
       drop and record compare), ``dv/model/interval.m``
   * - The main takes a response held in the R or B register just before its reset, while
       the checker sees it two cycles later in another state. A comparator re-armed too
       early would turn that difference into fail-silent. The earlier rule withdrew the
       response in S+1 instead, against the AXI4 rule that a valid stays until its
       handshake.
     - lesser
     - From S nothing new is loaded into R or B. A response shown in S stays, with its
       payload, until its handshake or the end of the cycle before ``main_rst_no`` falls
       (S+7 after a rollback start, S+1 after a fatal fault), and a handshake from S on
       changes nothing. The comparator is re-armed only after both halves have held reset
       through the delay line and both compare stages.
     - ``top/ports_response_hold``, ``top/ports_rollback_sweep``, the response hold check of
       every top-level test, ``dv/unit/commit_buf``, ``dv/model/interval.m``
   * - A read to the page of a write whose AW is accepted in the same cycle, or whose AW
       has left but whose B has not come back, passes ahead of it.
     - serious
     - The hit set runs from the AW handshake to the cycle after the bus B (or the last
       window access). The acceptance cycle is compared with the AWADDR at the port, and
       the parity covers every stored page in the set.
     - ``top/page_hold_bus``, ``top/ports_held_reads``, ``dv/unit/commit_buf``,
       ``formal/cb_write`` (``p_page_hit``)
   * - A read of a status register passes a committed control write that is still queued
       when the halves restart in split mode. Split mode accepted reads on room alone.
     - serious
     - The page rule holds reads in every mode. Split writes take entries behind the
       queued ones and hold their pages until their bus B.
     - ``top/page_hold_bus`` (changes into split mode with writes stuck at the bus),
       ``dv/unit/commit_buf`` (split reads behind queued and split writes)
   * - An upset holds the checker's RREADY low after the main took the beat, so the checker
       sees RVALID fall with no handshake. A handshake assertion on the checker's port
       would fire on every such injection.
     - lesser
     - The stable-valid rule and its assertions are on the main's port only. The checker's
       R and B are the main's, delayed by STAGGER cycles, and a difference of its readies
       is a mismatch of the ready slice.
     - ``top/ports_response_hold``
   * - One flipped bit in a held write's stored page makes the undecoded page compare miss.
       A driver's status read then overtakes its control write in both halves alike, and
       nothing is detected.
     - serious
     - A parity bit per entry, written at AW acceptance from AWADDR 31:12 outside the
       command's SECDED code, is checked every cycle for every write that holds a page. A
       failed check holds every page until that write's B.
     - ``top/page_upset``, ``dv/unit/commit_buf`` (every page bit and the parity bit of the
       oldest, youngest and loading write), ``formal/cb_write`` (one flipped stored page
       bit per held entry)
   * - A FIXED burst of four beats to a window FIFO register at 0x040 reached 0x040, 0x048,
       0x050 and 0x058. A WRAP from 0x018 ran on past its boundary, and an unaligned INCR
       start carried its offset into every beat, so legal bursts wrote or popped the wrong
       controller registers.
     - serious
     - Window beats take the address AXI4 defines for the burst type, from a step mask
       and a size mask registered at acceptance. Bursts that AXI4 forbids are stepped as
       INCR, as the bus gets them.
     - ``top/can_window_bursts``, the address assertions of the CAN register bridge
   * - An upset of a waiting side-effecting AR in the main fired the block's assertion that
       the main holds a waiting request stable, although the block handles exactly that
       case.
     - lesser
     - The block asserts no stability of the main's waiting requests. The comparator
       reports a change, and the side-effecting read is dropped.
     - ``top/se_read_upset``
   * - The two-port macro behind the commit buffer's beat RAM has no conflict handling, so
       a read and a write of one word in one cycle return undefined data. The RAM wrapper
       only covered that case, and no test reached it. The paths followed were W beats
       stored into freed words, the release's beat reads, split writes, error bursts,
       window writes, and the drops of a rollback or fatal fault.
     - none
     - No user can make that access. A beat is read only after its write has been accepted
       in full, and a store stays inside the at most 128 words reserved from the oldest word
       not yet read, so the written word lies 1 to 127 words after the read one. The cover
       point is now an assertion in the wrapper, the write side asserts that a read word
       was stored earlier, and the specification states the rule.
     - ``dv/unit/commit_buf`` (a write one word behind the read in a full RAM, a window
       write one word ahead past an error burst, a write one word ahead after a rollback
       drop)
   * - Boot code asks for rollback mode within the first 200 cycles after reset. The
       mode-change checkpoint writes slot B with a reset-value sequence while the reset
       check still reads the RAM, so the check counts B as torn or old, the next
       checkpoint overwrites the only commit since reset, and a rollback before it commits
       restores a checkpoint from before the reset.
     - serious
     - No snapshot is taken until the reset check has read both slots. Triggers that
       arrive earlier, a mode change included, stay pending and start the first
       checkpoint after it, with the slot and sequence that the check chose.
     - ``top/ckpt_after_reset_check``, ``dv/unit/rollback`` (software trigger during the
       slot check)
   * - Slot B holds the newest commit 42, and a double-bit upset hits its first header
       word. A choice by header takes slot A (41), whose CRC is good, replays past base
       toward mark 41, and the re-run interval sends the writes released at commit 42 a
       second time, with no fault raised.
     - serious
     - The controller keeps the slot, sequence and mark of the last commit since reset in
       flops. The rollback restores that slot alone, replays to base, and escalates with
       CAUSE_NO_SLOT when the slot fails its check. The headers are checked and never
       choose, and the fallback pass is gone. A rollback during a checkpoint counts the
       abandoned slot as torn.
     - ``top/slot_ue_header``, ``top/slot_ue_word``, ``top/rollback_ckpt_phases``,
       ``top/rollback_one_entry``, ``dv/unit/rollback`` (uncorrectable committed header,
       newer header in the other slot), ``dv/model/interval.m``
   * - ``rst_ni`` asserts just before a clock edge while slot B is written. The
       reset-cleared address register drops its top bit inside the macro's setup window
       before the write enable falls, and a word of B lands in slot A, so neither slot is
       valid after reset.
     - serious
     - The slot RAM's address and write data come from flops without reset, and only its
       enables are reset, so a reset spoils at most the addressed word of the slot being
       written.
     - Not visible in RTL simulation. The RAM wrapper's model checks that held inputs
       change only after a rising edge, the slot store asserts that its address and data
       registers hold across a reset assertion (``top/reset_ckpt_phases``,
       ``top/reset_mid_ckpt``, ``top/reset_each``), and ``make synth`` fails when those
       registers have a reset.
   * - One upset of a held write's error-burst flag or finished flag takes it out of the
       page rule, because the page parity covered the stored page alone. A status read then
       overtakes its control write, and nothing is detected. A flipped decoded error-burst
       flag freed the entry of a write that still waited for its bus B. A flipped split flag
       of a held write sent its AW from the raw command and never its W, so the release
       stopped for good.
     - serious
     - The page parity bit also covers the error-burst and split flags, and a failed check
       holds every page until the write's finished flag. The split and finished flags are
       kept twice, the copy inverted. Split copies that differ hold every page like a
       failed parity, and the split flag is then restored from the parity. Finished copies
       that differ hold every page until they agree or the entry is freed. The decoded
       error-burst flag and differing finished copies free an entry only once its write
       waits for no B.
     - ``dv/unit/commit_buf`` (each flag of the oldest, middle and youngest write, waiting
       and on the bus, the finished flag of a finished write and the split flag of a split
       write), ``top/page_flag_upset``, ``formal/cb_write`` (one flipped bit per held write)
   * - w1 (AWLEN 15) and w2 to w6 (AWLEN 0) commit in C, and beat 15 of w1 is
       uncorrectable, so its E is C+21. The command of w5 was not taken in C+20, because
       the take waited for the read of w4's beat in C+21, and no beat is read from that E
       on. One flipped bit in w5's command was therefore not counted in CNT_CORRECTED,
       although the take rule takes that command before the E.
     - lesser
     - The take no longer looks at the result of the beat in the decoder, only at the room
       for checked beats in the next cycle. A command is taken up to the cycle before the
       E of an uncorrectable beat, and its correction is counted in its own E.
     - ``top/beat_ue_take_stop``
   * - In rollback mode MODE is written to 0, and 12 cycles after the ``snap_ack`` of the
       mode-change checkpoint MODE is written to 2. The first change commits, and the
       second request is dropped. MODE reads 0x00 with no change pending, and no second
       mode-change checkpoint starts.
     - serious
     - A MODE write during a change is kept (the latest one wins) and starts its own change
       once the running one has reached its target. MODE bit 4 and STATUS stay pending
       until then.
     - ``top/mode_write_in_mode_change``
   * - A channel disagrees in D1 and is restarted 1,414 cycles later. A second disagreement
       in D1+6,000 with FTTI 6,000 is fatal (CAUSE_CAN_REPEAT), because the repeat window
       was loaded at the re-arm and ran FTTI cycles from there.
     - lesser
     - The window is loaded at the disagreement, so only a second D less than FTTI cycles
       after the first is fatal.
     - ``top/can_repeat_window``, ``dv/unit/can_guardian``
   * - A repeat disagreement on a CAN channel in D showed its fatal edge on ``err_o`` and
       ``rst_req_o`` in D+2, because fault collection took the guardian's repeat report in
       the cycle it was raised and its disagreement report one cycle later.
     - lesser
     - The repeat report is delayed like the disagreement report, so both are seen in D+2
       and the pin changes in D+3.
     - ``top/can_masked``, ``top/can_repeat_window``
   * - In rollback mode a change to fail-silent commits in C, and a mismatch seen in C
       starts a rollback as the old mode requires. From C+1 the effective mode is
       fail-silent, and the difference of the half resets in S+8 was taken as a fail-silent
       mismatch, so the rollback turned fatal (CAUSE_MISMATCH) and never released.
     - serious
     - Fault collection takes a mismatch as a fail-silent one only while no rollback is
       under way. Until the re-arm differences belong to the rollback's event, and after it
       a mismatch is CAUSE_RB_MISMATCH.
     - ``top/detect_cycles``
   * - On a lockstep entry from split mode a checker output flipped for one cycle anywhere
       from the rise of ``chk_rst_no`` to the cycle before the release (887 to 992 in the
       test) is never detected, because the comparator was enabled by the effective mode,
       which changes only after the release.
     - serious
     - The restore of an entry re-arms the comparator as a rollback does, once both halves
       have held reset long enough, and a mismatch from then up to the release is fatal
       (CAUSE_MISMATCH).
     - ``top/detect_cycles``, ``dv/unit/comparator``
   * - In a rollback an uncorrectable held command reaches fault collection in the cycle of
       the main's last restore handshake. The halves stay held as a fatal fault requires,
       but the rollback still reported its release, so IRQ_RB_DONE was set and the release
       coincided with the half resets of the fatal fault.
     - lesser
     - A fatal fault that stops the rollback in its release cycle takes the place of the
       release, which is then not reported.
     - ``top/cmd_ue_in_rollback_seed7``
   * - The copies lose arbitration at an identifier bit to node W and resynchronize on W's
       edges, which reach RXD a loop delay late. A guardian that keeps its own-frame rule to
       the end of the frame stays 14 clocks ahead, switches to data bits early and locks
       onto the bus one data bit off. Its tracker reads BRS again as ESI, takes a shifted
       DLC and finds the CRC delimiter in the wrong place.
     - serious
     - The main copy recessive at a sample point of the arbitration field while the delayed
       RX is dominant ends the own frame at that bit, for the synchronization rules as well
       as for the tracker.
     - ``top/canfd_arbitration_loss``, ``dv/unit/can_fd`` (arbitration loss, FD and
       classical)
   * - Another node's error flag starts just after BRS of our frame. The copies see a bit
       error and start their flag at F on nominal bits. A guardian that reads the copies' TX
       on data bits finds a stuff violation only at F+57 and runs its nominal timing from
       there, 7 clocks off the copies' boundaries. An error frame has no recessive-to-dominant
       edge to realign it, so a disagreement in the delimiter or intermission is flagged off
       the copies' timing.
     - serious
     - During an own frame, error flags included, every agreed edge of the copies' TX,
       rising and falling, is a bit boundary until the channel is between frames again
       (ten recessive nominal bits).
     - ``top/canfd_other_flag``, ``dv/unit/can_fd`` (other node's flag)
   * - The copies disagree on a fixed stuff bit and TXD shows it recessive. A tracker that
       takes it as a violation switches to nominal at the sample point, so the flag starts
       13 clocks after the data bit's end. At the CRC delimiter the opposite rule starts the
       flag on the data timing, inside the delimiter's nominal phase segment 2.
     - serious
     - The flag starts at the next boundary of the timing the copies use. From a
       disagreement on, the tracker takes that bit as TXD drove it and finds no error, so
       only the position of the bit switches the set.
     - ``top/canfd_fields``, ``top/canfd_500k_2m``, ``top/canfd_1m_5m``, ``top/canfd_1m_8m``,
       ``dv/unit/can_fd`` (fields)
   * - Node T, whose nominal timing after its error leads ours by part of a bit, starts its
       retransmission in our third intermission bit. The copies take it as a start of frame,
       as ISO 11898-1 requires. A guardian that has counted 10 recessive bits ignores the
       frame and times its data phase in nominal bits, so a disagreement there is flagged up
       to 70 clocks late.
     - serious
     - A recessive-to-dominant edge after ten recessive nominal bits is a start of frame with
       a hard synchronization. The 11-bit idle still decides a lockstep entry and the
       restart in Held.
     - ``top/canfd_third_intermission``, ``dv/unit/can_fd`` (third intermission bit,
       FD and classical)
   * - A self-test injection must not move the timing. The late echo of own data bits must
       not resynchronize the timing after the switch back. In split mode the checker runs
       its own program, so it cannot share the own-frame timing.
     - lesser
     - The injection is taken out before the edge check and the tracker. The delayed RX is
       not used for synchronization during an own frame. In split mode the main copy alone
       sets the own-frame timing.
     - ``top/canfd_selftest_inject``, ``top/canfd_split``, ``dv/unit/can_fd``
       (injection, echo, split)
   * - An own frame lasted until bus idle and the delayed RX could hard-synchronize only
       outside one. A frame of another node that starts in the third intermission bit after
       an own frame was therefore never taken, the timing stayed on the copies and the
       tracker never started, so a disagreement in that frame's data phase was flagged on
       nominal bits.
     - serious
     - An own frame ends once the channel is between frames again (ten recessive nominal
       bits).
     - ``dv/unit/can_fd`` (other node's frame in the third intermission bit)
   * - Copies with a pending frame that take a dominant third intermission bit as a start of
       frame send their identifier from the next bit without an SOF of their own. No own
       frame started, so their data phase was timed from RXD, more than a data bit late at
       5 and 8 Mbit/s.
     - serious
     - In Split or Armed, the first agreed edge of the copies in the arbitration field of a
       frame taken from RXD starts an own frame, and that edge is its first boundary.
     - ``dv/unit/can_fd`` (copies join in the third intermission bit),
       ``top/canfd_1m_5m``
   * - Copies that go on sending after a data-bit disagreement restarted the guardian's count
       at each of their agreed edges, so its flag stayed dominant up to six nominal bits
       after their last edge (2,390 cycles instead of 480), and their edges in Held moved
       the wait for bus idle.
     - serious
     - Agreed edges move the timing only while the channel is Split, Armed or Blocked.
     - ``top/canfd_rollback``, ``dv/unit/can_fd``
   * - The first agreed edge of copies that join a frame could meet a resynchronization on
       RXD in the same cycle. The bit start of the resynchronization was still reported,
       one clock after the agreed edge had made its own cycle the bit start, and two
       assertions of the bit timing failed.
     - lesser
     - An agreed edge takes the place of a resynchronization or bit end in its cycle.
     - ``top/canfd_1m_5m``
   * - A lockstep entry raises the clear while the channel is still Split, and the clear
       was not taken in Split, so a channel in the data phase of the main copy's frame kept
       the data set and its tracker through the entry.
     - lesser
     - The entry clear is taken in Split too. If the data set is in use, the cycle after
       the entry starts a nominal phase segment 2.
     - ``dv/unit/can_fd`` (entry in the data phase)
   * - In voting, channel 0 receives frame R. An upset in the main copy's receive register
       fails its CRC, so that copy gives no ACK and flags after the ACK delimiter. A guardian
       that voted would pass the other copies' ACK and hide the flag, so R is intact on the
       bus, but at EOF the main copy reports an error while the other two report R. The
       halves read different status, and the rollback that follows cannot repair the copies,
       which diverge again after it. An upset on the transmit side makes the main copy resend
       a frame that the others do not.
     - serious
     - The guardians do not vote. In voting a difference of any copy is a disagreement of
       rollback mode, with the flag at the next bit boundary and all three copies restarted
       at bus idle, and TXD is dominant only while all three copies are dominant.
     - ``top/vote_can_upsets_125k``, ``top/vote_can_upsets_500k``,
       ``top/vote_can_upsets_1m``, ``top/vote_can_upsets_1m_8m``
   * - In rollback mode channel 0 sends a 130-bit frame at 125 kbit/s. MODE is set to
       voting, and the mode-change checkpoint commits about 150 cycles later, in mid-frame.
       An entry that resets every controller copy at once drives TXD recessive in mid-frame,
       the other nodes flag a stuff error, and the frame is lost while the restored halves
       still hold it queued.
     - serious
     - An entry into voting from any mode waits, with every half halted, until every CAN bus
       is idle, and resets the copies of every channel at that idle before the halves are
       released. Leaving voting keeps the main and checker copies, which were compared all
       along.
     - ``top/vote_entry_exit_frames``
   * - The main-third tree's stage-2 flag of the AR slice sticks at 0 after a self-test, and
       the main's AR address of a side-effecting read then flips. Only the main-checker flag
       is set, a pattern that the first form left undecided, so the read was cleared and
       reached the wrong device register. In a second case the checker diverges in the
       RETIRE slice and the third half in the TCM slice in one cycle. Each slice names a
       different odd half, both leave the compare, and the main runs on unchecked.
     - serious
     - Fault collection combines each pair's flags over every slice but CAN before it
       decides. A half is odd only when both of its pairs are set and the third pair is
       clear, and any other set of flags, one pair alone included, is a mismatch of rollback
       mode.
     - ``dv/unit/comparator`` (vote_stuck_tree_main_fault), ``top/vote_two_slices_one_cycle``
   * - The resynchronization had no bound of its own, and one that meets a running
       checkpoint takes longer. An outvote that dropped a side-effecting read would leave
       the main waiting for its response forever. An own-frame resynchronization on RXD as
       the main copy sees it, instead of as the checker copy sees it, puts a flag in the EOF
       field two clocks early.
     - lesser
     - The bound is counted from the outvote and includes a running checkpoint that finishes
       first, with a limit of 400 cycles, and the smallest FTTI that covers it is 400. An
       outvote drops no side-effecting read, and only a mismatch of rollback mode does. The
       own-frame resynchronization uses the delayed RX, two clocks late.
     - No test names these cases yet.
   * - In rollback mode side-effecting read A of a FIFO data register is accepted, and
       CKPT_REQ is written. That checkpoint's ``snap_ack`` comes while A is on the bus, and
       it commits. After the main takes A's answer, a mismatch rolls back to it. The record
       was kept until a snapshot after the answer, so it was still pending although the
       restored state follows A. The next side-effecting read of the restored path was
       answered from A's record with stale data when its AR fields equalled A's, and was
       fatal (CAUSE_SE_REPLAY) when they differed, so one transient upset reset the zone.
       In a second case the checkpoint of side-effecting read B took its ``snap_ack``
       before A's answer and committed, so B was accepted while A's record lived, and B's
       issue overwrote it.
     - serious
     - The record lives until the first commit of a checkpoint whose ``snap_ack`` came
       after the read's acceptance, the compare wait included (after a rollback, after the
       re-run read's acceptance). The interrupt mask still lasts until the main takes
       the answer from the record, and a rollback that finds no record ends it. A second
       read's checkpoint follows the first read's acceptance, so its commit frees the
       first record.
     - ``top/se_record_after_snapshot_same``, ``top/se_record_after_snapshot_other``,
       ``top/se_second_read``, ``dv/unit/commit_buf`` (read record cases)
   * - In rollback mode a rollback leaves the record of a side-effecting read pending, and
       MODE is written to fail-silent while the rollback runs. The change's checkpoint
       takes its ``snap_ack`` after the release and before the re-run read, and a change
       out of rollback mode discards the record. The re-run read is then an ordinary
       fail-silent read and reaches the device a second time.
     - serious
     - A change to fail-silent or split waits while the record's interrupt mask is on, up
       to the main's handshake h of the re-run read's answer, and requests its checkpoint
       in h+2. Its snapshot follows the re-run read, so its commit frees the record. A
       change into voting or between voting and rollback mode keeps the record, and an
       outvote during the wait turns the change into a resynchronization, after which it
       waits again.
     - ``top/se_record_mode_change`` (fail-silent and split), ``top/se_record_vote_entry``,
       ``top/se_record_vote_exit``, ``top/se_record_outvote_wait``
   * - In rollback mode side-effecting read A is accepted and answered, and its record
       lives. A MODE write to fail-silent finds no mask on, so the change's checkpoint takes
       its ``snap_ack`` after A. A mismatch before that commit rolls back, finds the record
       living and makes it pending. A change that asked for its checkpoint again at the
       release would commit before the re-run read, and the device would see A twice.
     - serious
     - A change whose checkpoint a rollback abandons waits again by the same rules, so it
       waits for the answer of the re-run read (h) and asks for its checkpoint in h+2.
     - ``top/se_record_change_abandoned``
   * - A checkpoint whose ``snap_ack`` followed A's acceptance commits in the rollback start
       cycle S, and MODE is written to fail-silent during the rollback. The specification
       did not say whether that rollback finds a living record. If it set the mask, no
       re-run read would ever end it, and the change would wait for good.
     - minor
     - The commit in S stands and frees the record, so the rollback finds none, sets no
       mask, and the change asks for its checkpoint in H+1.
     - ``top/se_record_commit_in_start``
   * - A record is pending after a rollback, and software clears the read's window in
       SE_EN during the rollback. The re-run read is then an ordinary read and reaches the
       device again, the record stays pending, and a change to fail-silent or split waits
       until the next read in a window.
     - minor
     - Not fixed in the RTL. Software must not change the windows while a record is
       pending, as Side-effecting reads states. Refusing such writes would be a new
       feature.
     - none (a rule for software, listed in the known issues)
