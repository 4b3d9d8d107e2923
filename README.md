# Fulmar-DCLS

Fulmar-DCLS is a dual-core lockstep and rollback safety subsystem for a pair of 64-bit AXI4
cores in an automotive zonal controller. The checker half runs two cycles behind the main half,
and every output of the pair is compared. A mismatch drives the error pin three cycles after
the checker diverges. In rollback mode the TCM is restored from a 1,024-entry undo log and the
architectural state from the last committed checkpoint slot, and the pair is restarted.
Peripheral writes are held until their interval commits, and four CAN guardians keep a
disagreeing bit off the bus, in classical CAN frames and in both phases of CAN FD frames with
bit-rate switching. In voting mode a third core half runs beside the checker, a fault of the
checker or the third half is outvoted and repaired by a resynchronization at a checkpoint, and a
fault of the main still rolls back.

The reference flow targets IHP SG13G2 at 80 MHz with one clock. The specification is
`doc/interface.rst`, the design review table is `doc/design_review.rst` and the verification
notes are `doc/verification.rst`.

```
                 +--------------------------- flm_top -------------------------------+
 main half  ---->| lockstep shell ---> comparator ---> fault collection ------------|--> err_o, irq_o, rst_req_o
 checker    ---->|  (2-cycle delay)       ^ self-test        |                      |
 third half ---->|  (voting only)                            |                      |
                 |                                           v                      |
 main TCM   ---->| write tap ---> undo log RAM         rollback engine              |--> TCM macro
 main AXI4  ---->| commit buffer ---> CAN register bridge ---------------------------|--> AXI4 master, CAN copies
 ckpt port  ---->| checkpoint ctrl ---> slot RAM (2 slots) <-+                      |
 CAN TX x2  ---->| CAN guardians x4 -------------------------------------------------|--> CAN TXD
 APB4       ---->| registers, mode controller                                       |
                 +-------------------------------------------------------------------+
```

## Features

- Two-cycle delayed lockstep with a two-stage compare of 428 output bits in seven slices, plus
  the 69-bit checkpoint slice, and an error pin edge exactly three cycles after a divergence.
- Four modes chosen at run time through APB4: lockstep with rollback, lockstep fail-silent
  (the reset mode), split and voting. A change takes effect at a committed checkpoint with the
  halves held.
- Voting mode with a third core half that takes the checker's inputs. Three compare trees per
  slice keep the D+3 pin, the odd half is decided from each pair's flags combined over the
  slices, an outvoted checker or third half is repaired by a resynchronization without a
  rollback, and the guardians compare three CAN copies and do not vote.
- Undo log of 1,024 entries under SECDED, one store per cycle, with a forced checkpoint at 768
  live entries.
- Two alternating checkpoint slots of 96 words under SECDED in the two halves of one RAM, with
  a CRC-32 header written last.
- Rollback that quiesces the pair by reset, replays the log at one entry per cycle and
  restores the slot of the last commit since reset, with its check and restore in one read
  pass under the replay.
- Output commit buffer of 32 writes and 128 beats, released once and in order at commit, with
  side-effecting reads issued only after their compare, their records, and 4 KiB page
  ordering in every mode under a check of every stored bit that decides a page hold.
- Four CAN guardians with their own bit timing up to 1 Mbit/s nominal and a second
  parameter set for the CAN FD data phase (8 Mbit/s tested), a frame tracker that switches
  the set at BRS and the CRC delimiter, an active error flag and delimiter at the first bit
  boundary in either phase, and a CAN register window that feeds both controller copies two
  cycles apart, with AXI4 beat addresses for FIXED, INCR and WRAP bursts.
- Latent-fault self-test of every comparator slice and guardian at each checkpoint, through
  the same XOR gates and disagreement registers that report a real divergence. In rollback
  mode a miss rolls back, and a second miss of the same bit is fatal.
- SECDED over every held write beat and every held write command. The command is decoded in
  a stage of its own before any field is used, and every beat is checked before the write's
  AW leaves, so a write with an uncorrectable command or beat never reaches the bus.
- Every output of the block from a flop, at most through a 2:1 mux with a registered
  select, apart from the few input-to-output paths that the specification lists.
- APB4 registers behind a write key and lock, with interrupts and saturating counters. The C
  header is `include/flm_regs.h`.

## Build and test

The tools are Verilator 5, slang, Yosys with the slang frontend, SymbiYosys, Verible, Rumur,
the RISC-V GCC cross compiler, Spike, the device-tree compiler and sigrok-cli. Spike is not a
Debian package, so it is installed from the PyPI package `spike`, which carries the Spike
binary. `.ci/run` installs every package and runs the test command:

```
make ci
```

`make ci` starts the proofs first and runs lint, elab, test, mutants and the coverage report
beside them, on `JOBS` job slots (by default the core count from `nproc`). Every stage
prints its result lines and its time, and the run fails at its end if any stage failed. The
same checks also run one by one with `make lint test elab formal mutants coverage`.

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang over `rtl/flm_top.f`, waivers with reasons in `rtl/lint_waivers.vlt` |
| `test` | every unit testbench in `dv/unit/` and the top-level tests in `dv/top/`, each testbench built once with assertions, line coverage and cover points, and the mutants start from the objects of the unit builds |
| `elab` | Yosys elaboration, failing on latches, logic loops and undriven or multiply driven nets |
| `formal` | SymbiYosys proofs in `formal/` |
| `mutants` | the one-line RTL faults of `dv/mutants.tsv` (deliberate test bugs, each applied to a copy), and the eqy proof of each survivor that has one in `formal/mutant_<id>.eqy` |
| `coverage` | line and branch coverage of the RTL and the cover points, from the data of the test run; it fails on a failed test that is not a known failure, and on a missed cover point that the verification notes (Cover points) do not list with its reason |
| `ci` | every CI stage above, with the proofs beside the others |
| `model` | the Rumur protocol models in `dv/model/` (not part of CI) |
| `synth` | Yosys synthesis to SG13G2 cells and SRAM macros, hold repair of the unplaced netlist in OpenROAD, static timing at both corners, and the port-path check against the specification's table; fails on negative slack or an unlisted path |
| `pnr` | the stock OpenROAD flow, at full size, with `PNR_SIZE=reduced` (`syn/pnr/flm_top_reduced.sv`, the same ports with 4 held writes and 32 beats) or for one unit with `PNR_SIZE=unit PNR_UNIT=<unit>` (`syn/pnr/unit.sdc`), then `syn/pnr/check_reports.py` on its reports (not part of CI) |
| `pnr-grt` | the same flow up to global routing, with its congestion table by layer (not part of CI) |
| `pnr-units` | every unit laid out, `PNR_JOBS` flows at a time (by default 2), and the check of each; fails if any unit fails (not part of CI) |
| `gl-sim`, `gl-reset` | `top/lockstep` on the synthesized netlist, and the netlist from X in Icarus; `GL_NETLIST` names another netlist, and `pnr-gl` runs both on the routed one (not part of CI) |
| `top-seeds` | every top-level test whose stimulus draws from the seed, at seeds 2 to 5 (not part of CI) |

`make test SEED=n` changes the seed of every unit test. A single unit testbench runs with
`make unit-<name>`. Tests listed in `dv/known_failures.txt` still run and are reported as
`KNOWN-FAIL` without failing the target.

The top-level tests run at seed 1 in CI. The seed also sets the random initial state of the
design. `make top-seeds` runs every top-level test whose stimulus draws from the seed at
seeds 2 to 5 outside CI (`TOP_SEEDS` and `TOP_SEED_TESTS`), on `JOBS` slots. The tests of
`TOP_SEED_FIXED` keep their stimulus at every seed and are left out, each with its reason in
the verification notes. The run took about 38 minutes on two slots of a loaded machine
before the CAN FD tests were added, and has not been timed since.

Synthesis defines `SYNTHESIS` and `FLM_SRAM_MACROS`, which map the RAM wrappers onto the
sg13g2_sram macros. Simulation and lint use the behavioral model inside each wrapper. The
programs in `dv/tests/cases/` are built and run on Spike by the test target, and their commit
logs drive the three core-half models of the top-level harness (the third only in voting).

## Release 1.2

Release 1.2 adds the triple-modular voting mode, the second later feature of the requirements.
The ID register reads 0x464C4D12. The specification's section Voting gives the rules and the
cycle tables, and the design review has rows 29 to 31 for it.

- The third half has a reset output (`thd_rst_no`) and inputs for its AXI4 and TCM requests,
  retire trace, status with checkpoint stream and the TX of its four CAN controller copies. It
  takes the checker's outputs at the system level, is released with the checker's reset and is
  held in reset outside voting, where its inputs are ignored. Its CAN copies follow the
  checker's copy control, so a rollback does not reset them.
- MODE takes 3. An entry into voting waits with every half halted for every CAN bus to be idle,
  resets every channel's controller copies there, and resets, restores and releases all three
  halves. Leaving voting keeps the main and checker copies and holds the third half in reset.
- The comparator has three XOR trees per slice with the same two stages. Fault collection
  combines each pair's stage-2 flags over every slice but CAN, and a half is odd only when both
  of its pairs are set and the third pair is clear. Every other pattern is a mismatch of
  rollback mode. The decision is taken in D+2 and the pin edge stays at D+3.
- An outvote takes the odd half out of every compare, counts in CNT_VOTED and CNT_MISMATCH,
  shows the half in VOTE_STATUS, raises IRQ_VOTED and requests a resynchronization: a
  checkpoint with every half halted after its snapshot, then a reset, restore and release of
  all three halves. No log entry is replayed and no write is dropped. The specification bounds
  it at 400 cycles from the outvote.
- In voting each guardian compares three copies every clock and drives TXD dominant only while
  all three are dominant. A difference of any copy is a disagreement of rollback mode, with the
  flag at the next bit boundary and a restart of all three copies at bus idle.
- The self-test injects into each of the three trees of every slice and into the checker and
  third inputs of every guardian, 32 injections per checkpoint.
- In the nominal phase of an own frame the guardian also resynchronizes on falling edges of
  RXD as the checker copy sees it, as a transmitting controller does at the ACK slot, and a
  flag that waits for the next boundary starts at an agreed edge of the copies when that edge
  comes first. One register holds each channel's parameter set for the bit timing and the
  tracker. The controller copies' TX must be recessive while they are held in reset, and the
  harness checks it.
- The record of a side-effecting read lives until the first commit of a checkpoint whose
  `snap_ack` came after the read was accepted, the compare wait included, so a rollback to a
  checkpoint that already follows the read leaves nothing pending. After a rollback the same
  holds from the re-run read's acceptance. The interrupt mask still ends when the main takes
  the answer from the record.
- A change to fail-silent or split waits after a rollback that left a read record pending
  until the main has taken the answer of the re-run read, and only then asks for its
  checkpoint, so its commit frees the record and the device sees the read once. A change
  into voting or between voting and rollback mode keeps the record (specification, Changes
  after a rollback).

## Release 1.1

Release 1.1 adds the CAN FD data phase to the four guardians, the first later feature of the
requirements. The ID register reads 0x464C4D11.

- Each channel has a data-phase bit timing register, CAN_DBTc at 0x0A0 + 4c, beside CAN_BTc,
  with the same fields, key and lock. The data set takes over at the sample point of a
  recessive BRS and the nominal set takes back at the sample point of the CRC delimiter, at
  a tracker error, at the channel's own flag and at a lockstep entry.
- A frame tracker per channel (`flm_can_tracker`) follows classical and FD frames of the
  base and extended formats at the sample points: destuffing, FDF, BRS, ESI, the DLC with
  its byte count, the stuff count, the fixed stuff bits and the CRC-17 or CRC-21 length. It
  does not check the CRC.
- During an own frame the channel times its bits from the edges on which both copies agree,
  error flags included, because the bus comes back to RXD more than a data bit late at
  5 Mbit/s and above. A lost arbitration ends the own frame, and a received frame is timed
  from RXD with the SJW of the set in use. A falling edge after ten recessive bits is a start
  of frame, so the frame after an error frame is never missed.
- The two-clock transmit delay, the compare in every clock and the TXD gate are unchanged,
  and the flag and delimiter are nominal bits in either phase.
- The mode controller no longer drives a comparator clear of its own, because it only ever
  pulsed together with the re-arm that both units already take.

The specification's sections Bit timing and Data phase (under CAN guardian) give the rules
and the cycle tables, and the design review has five rows for the data phase.

## Release 1.0

Release 1.0 has every feature of the first scope: the lockstep shell and comparator, the TCM
write tap and undo log, the checkpoint controller with its two slots, the rollback engine, the
output commit buffer with the CAN register window, the four CAN guardians, fault collection,
the mode controller, the latent-fault self-test and the APB4 registers. Its ID register read
0x464C4D10, which carries the release number 1.0 in its low byte (`FLM_ID_MAJOR` and
`FLM_ID_MINOR` in the C header).

Layout sign-off of this RTL (20d7726) is still open after two attempts, and the miss is
listed in the known issues. The commit buffer alone at full size reaches its final reports
with every net routed, no router DRC and setup met, and misses hold at the fast corner by
6 ps on one path. The reduced top reaches its final reports with every net routed, no router DRC and setup
met, and misses hold by 0.044 ns at the slow and 0.027 ns at the fast corner. Against the earlier 1.0 RTL the block has the following.

- Every output of `flm_top` comes from a flop, at most through one 2:1 mux with a registered
  select. The only input-to-output paths are the guardian's TXD gate, the TCM read request,
  the TCM read data through the forward mux and the checker's split-mode ports. The table is
  in the interface specification (Port timing), and `make synth` checks the netlist against
  it.
- The main's AXI4 readies are registers fed by registered checks, and no request is
  accepted that must then wait inside the block. B and R toward the main, the system master
  and the CAN register port are registered. APB read data, PSLVERR and PREADY are
  registered in the setup phase, with no wait state.
- A TCM store writes its own bytes under its strobes in the cycle after its old-data read,
  from registers. The merged doubleword feeds only the log entry and the forwarding
  register.
- The AW fields and tags of every held write carry SECDED made at acceptance. The head of the
  release is decoded in a stage of its own, a correction is counted, and an uncorrectable
  command stops the release in order with CAUSE_CB_UE.
- The specification bounds how long a committed write takes to leave (Release bound).
- The main's port is closed from the `snap_ack` of a mode-change checkpoint to the release,
  so a write waiting at that boundary can no longer leave twice.
- A counter clear discards the events that still wait to be counted. A slot's sequence
  register reads 0 while the slot is not valid.
- The SDC references the port delays to the clock as it arrives at the neighbours, and
  `make synth` repairs hold on the unplaced netlist and fails on negative slack.
- A read that starts in a side-effecting window goes to the system only once the comparator
  has cleared the cycle in which the main's port accepted it, in both lockstep modes, and a
  fault before then drops it. The read record keeps every AR field, and a re-run read whose
  AR differs from the record is fatal (CAUSE_SE_REPLAY).
- A B or R response shown to the main stays shown, with its payload, until its handshake or
  the half reset, also across a rollback start or a fatal fault.
- Every stored page of a held write has a parity bit, which also covers its error-burst and
  split flags, and its split and finished flags are kept twice. A failed check holds reads
  to every page until that write's B, or until its entry is freed where it had finished,
  and a split flag whose copies differ is restored from the parity. The page rule holds
  reads in every mode, split mode included.
- Beats of a CAN register window burst take the address AXI4 defines for FIXED, INCR and
  WRAP bursts and for an unaligned start.
- The commit buffer's write side is split into the fill side (`flm_cb_write`) and the
  release side (`flm_cb_release`).
- Both checkpoint slots share one single-port RAM of 256 words (one 256x64 and one 256x8
  macro), so the block has 8 macros. The RAM's address and write data come from flops
  without reset, so a reset in mid-write spoils at most the addressed word of the slot
  being written, and `make synth` fails if those flops have a reset.
- The slot check after reset reads the two slots one after the other and ends within 240
  cycles. No checkpoint starts before it has ended, and a trigger or mode request that
  comes earlier stays pending.
- A rollback restores the slot of the last commit since reset, whose slot, sequence number
  and mark are held in registers. The headers are checked and never choose a slot, and a
  committed slot that fails its check is fatal (CAUSE_NO_SLOT). A rollback that abandons a
  checkpoint after its `snap_ack` counts the target slot once as torn.
- A command of a held write is taken up to the cycle before the E of an uncorrectable beat
  of an older write, so its correction is counted as the held command check states.
- The beat RAM is never read and written at one word in one cycle, and its wrapper asserts
  it. The RTL carries 33 cover points for the corner cases of the requirements and the
  meetings of the specification, and `make coverage` fails on a missed one.
- A MODE write that arrives while a mode change runs is kept (the latest one wins) and
  starts its own change once the running one has reached its target. It was dropped before.
- The restore of a lockstep entry re-arms the comparator as a rollback does, and a mismatch
  from then up to the release is fatal. Before, nothing was compared until the release.
- A rollback that starts in the commit cycle of a change to fail-silent keeps the
  differences of its own half resets to its event, instead of turning fatal.
- A CAN channel's repeat window runs FTTI cycles from the first disagreement, not from the
  re-arm, is cleared in split mode, and a repeat reaches `err_o` in D+3 like every other
  fault (it came one cycle early).
- A fatal fault in the cycle of a rollback's release stops the rollback, and no release or
  IRQ_RB_DONE is reported.

## Measured results

All figures below come from runs of the current RTL unless the row says otherwise. Every
test named in the `make test` rows passed at seed 1 in the clean-clone `.ci/run` of ed31dee,
whose RTL is the current RTL. We compared the rollback, stall, detection latency, voting
fault count, full-log resynchronization and CAN flag and transmit delay figures with that
run's output, and they are the same. Figures at further seeds, and the other rows' counts, come from
earlier runs of release 1.2 and were not read again. `make synth`, `make gl-sim` and
`make gl-reset` ran on bac479b, whose RTL is the current RTL too.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Mismatch to error pin, every injected fault | exactly 3 cycles | 3 cycles (min and max) over 36 random faults in each lockstep mode, 551 faults in rollback mode (every compared bit of the checker and the main's request and retire fields), 71 in fail-silent mode (every field) and 75 in 66 timed cases | `make test` (top/faults_rollback, top/faults_failsilent, top/detect_every_bit, top/detect_fields_failsilent, top/detect_cycles) |
| Rollback, full log and 96 words, pin edge to restarted fetch | at most 1,300 cycles | 1,037 cycles | `make test` (top/rollback_full) |
| Rollback, one log entry and 96 words | at most 1,300 cycles | 114 cycles | `make test` (top/rollback_one_entry) |
| Guardian transmit delay | exactly 2 clocks | 2 clocks on every bit | `make test` (unit/can_guardian) |
| Guardian error flag after a disagreement | first bit boundary after it | next bit start, offset 0, at 1 Mbit/s, 500 kbit/s and 125 kbit/s | `make test` (top/can_1m, top/can_500k, top/can_125k) |
| Guardian transmit delay, CAN FD | exactly 2 clocks in both phases | 2 clocks on about 5,030 edges at each rate pair, 3,785 of them in the data phase | `make test` (top/canfd_500k_2m, top/canfd_1m_5m, top/canfd_1m_8m) |
| Guardian error flag, CAN FD | first bit boundary after it in both phases | offset 0 for all 26 own-frame disagreements at each rate pair (500 kbit/s with 2 Mbit/s, 1 Mbit/s with 5 and 8 Mbit/s: 3 arbitration, 5 control, 7 data, 7 CRC, 4 after the CRC), and 3 in received frames within their bit; 92 flags on the cycle of the reference model in the unit testbench | `make test` (top/canfd_500k_2m, top/canfd_1m_5m, top/canfd_1m_8m, unit/can_fd) |
| Guardian error flag after an ACK that moved the copies' grid | first bit boundary after the disagreement | missed by one clock in one case: offset 0 on 25 of 26 cases at each of 125 kbit/s, 500 kbit/s and 1 Mbit/s (ACK delimiter, each EOF bit and each intermission bit, after an ACK up to the jump width early and late), +1 clock where an agreed edge of the copies comes one clock before the counted boundary; offset 0 on all 24 cases at 1 Mbit/s with 8 Mbit/s; transmit delay 2 clocks on every edge | `make test` (top/can_ack_125k, top/can_ack_500k, top/can_ack_1m, top/canfd_ack_1m_8m) |
| Mismatch to error pin in voting, faults in every half | exactly 3 cycles | 3 cycles for 24 faults by field, 8 in each of the main, checker and third half (14 outvotes, 10 rollbacks), and 12 random faults (10 outvotes, 2 rollbacks), the same at seeds 1 to 3 | `make test` (top/vote_faults_each_half, top/vote_faults_random) |
| Resynchronization, outvote to the main's release | the specification's bound, 400 cycles | 224 cycles with no checkpoint running, 330 cycles with a full log, 96 words and one checkpoint running, 235 to 323 cycles at seeds 1 to 3 with the outvote inside a running checkpoint | `make test` (top/vote_resync_bound_full, top/vote_resync_in_ckpt) |
| Rollback of a fault of the main in voting, full log and 96 words | at most 1,300 cycles | 1,037 cycles | `make test` (top/vote_main_fault_rollback) |
| Undo logging stall in voting at 30 % TCM stores | under 3 % | 0.07 % | `make test` (top/vote_stall) |
| Guardian in voting, an upset in each copy's receive and transmit path | transmit delay exactly 2 clocks, flag at the first bit boundary | 2 clocks on every edge, flag offset 0 for every transmit upset, and every receive-upset flag within the bit, at 125 kbit/s, 500 kbit/s, 1 Mbit/s and 1 Mbit/s with 8 Mbit/s (6 upsets each, channel 0); no disagreeing bit at TXD in the unit testbench's voting section | `make test` (top/vote_can_upsets_125k, _500k, _1m, _1m_8m, unit/can_guardian) |
| Entries into and exits from voting with a frame on the bus | every frame intact | 6 mode changes, each frame read once and intact by sigrok, no error flag, no fatal fault | `make test` (top/vote_entry_exit_frames) |
| Rollback, checkpoint stream with gaps, 96 words | at most 1,300 cycles | 789 to 877 cycles at seeds 1 to 3 | `make test` (top/ckpt_stream_gaps) |
| Undo logging stall at 30 % TCM stores | under 3 % | 0.07 % on the store stream, 0.06 % on a stream with loads and stores right after stores to the same doubleword | `make test` (top/stall, top/ports_stall) |
| Release of committed writes | the specification's Release bound | no write over the limit in 998 writes (bus and window writes, both lockstep modes, ready bus and backpressure); first write on an idle port at R+AWLEN+6 | `make test` (top/release_bound) |
| Cells and area, full size, after synthesis | | 69,806 cells with 8 SRAM macros, 2.08 mm2 (commit buffer 37,432 cells, comparator 8,075, guardians 5,015) | `make synth` |
| Setup at 80 MHz, slow corner, ideal clocks | no negative slack | worst slack +0.222 ns (TCM read data through the forward mux), guardians +1.378 ns, comparator +7.085 ns | `make synth` |
| Hold, fast corner, ideal clocks | no negative slack | +0.021 ns after 1,350 hold buffers (-0.905 ns before the repair) | `make synth` |
| Port paths | only the specification's table | 1,290 output bits, 3,455 paths checked, 0 violations | `make synth` |
| Layout, reduced size (4 held writes, 32 beats, 8 macros), edge-row floorplan | every net routed, no router DRC, no antenna violation, no negative setup or hold slack at the slow and fast corners | not signed off: on the release 1.0 RTL (20d7726) every net routed, 0 DRC, 58,130 cells at 32.9 %, setup +0.159 / +0.366 ns, hold -0.044 ns slow and -0.027 ns fast, antenna passes 159, 14, 1; on the release 1.1 RTL (c27dd72) the detailed route ended with 0 DRC after 1 h 29 min on six threads and the run was stopped in its first antenna pass (215 violations before it), so it has no final report; not laid out on the release 1.2 RTL | `make pnr PNR_SIZE=reduced` |
| Layout, commit buffer alone at full size (3 macros, 1,890 x 1,100 um), RTL of b077d50, whose commit buffer files are those of the current RTL | every net routed, no router DRC, no antenna violation, no negative setup or hold slack at the slow and fast corners | passes: every net routed, 0 DRC, 0 antenna violations (36 after the route, then 2, 1 and 0 over three diode passes of 66, 2 and 1 diodes), 50,648 cells, 1,167,210 um2 at 59.8 % (standard cells 53.9 %), 2.56 m of wire, setup +0.451 ns slow and +5.118 ns fast, hold +0.140 ns slow and +0.108 ns fast; a whole run from synthesis, not an ECO, in 1 h 35 min on four threads (4,815 s in the flow's stages, of which the detailed route with the antenna passes took 1 h 3 min) | `make pnr PNR_SIZE=unit PNR_UNIT=commit_buf` |
| Layout, CAN guardians alone, unit SDC with the third half's ports in the block's budget, run on a commit between d79bc85 and b077d50, whose guardian RTL and unit SDC are those of the current RTL | the same | passes: 6,604 cells at 84.6 %, setup +0.204 / +1.409 ns (worst on `chk_can_tx_i` to `can_txd_o` under the 2.5 ns TXD limit), hold +0.432 / +0.175 ns, 0 DRC, 0 antenna violations, 191 mm, 1 h 39 min on two threads of a loaded machine | `make pnr PNR_SIZE=unit PNR_UNIT=can_guardians` |
| Layout, unit by unit | every net routed, no router DRC, no negative setup or hold slack at the slow and fast corners | missed: 8 of 14 units passed, six of them on earlier RTL (table below), `regs` routed globally without overflow, the other 5 not laid out | `make pnr PNR_SIZE=unit PNR_UNIT=<unit>`, `make pnr-units` |
| Gate-level top-level test, synthesized full-size netlist of the current RTL (bac479b) | passes | `top/lockstep` passes (5,784 retired, 260 commits, 458 device writes), the same counts as RTL | `make gl-sim` |
| Netlist from X, synthesized full-size netlist of the current RTL (bac479b) | every control output known after reset | 80 control bits known from the third reset cycle to 2,000 cycles after release | `make gl-reset` |

The unit-by-unit flow, which the requirements allow past 40,000 cells, lays out each module
instance of `flm_top` on its own by `make pnr PNR_SIZE=unit PNR_UNIT=<unit>`,
from one configuration (`syn/pnr/config.mk`) and one SDC (`syn/pnr/unit.sdc`), and the reset
and input synchronizers go together in one wrapper (`syn/pnr/flm_synchronizers.sv`). A unit
port that is a port of `flm_top` keeps the block's budget. A port between two units gets
20 % of the cycle on the far side in both directions, because most unit outputs are
registers. A path with logic in two units is therefore timed whole only by `make synth`.
The few gates of `flm_top` itself (the halt register and its OR terms) belong to no unit.

| Unit (die) | Cells | Area (um2) | Utilization | Setup WNS slow / fast (ns) | Hold WNS slow / fast (ns) | DRC | Wire | Result |
|---|---|---|---|---|---|---|---|---|
| `undo_log` (3 macros, 1,410 x 520 um) | 4,054 | 511,212 | 78.4 % (standard cells 29.0 %) | +1.668 / +5.075 | +0.117 / +0.113 | 0 | 235 mm | pass |
| `synchronizers` (140 x 140 um) | 54 | 1,339 | 14.2 % | +8.694 / +9.311 | +0.550 / +0.184 | 0 | 1.6 mm | pass |
| `selftest` (200 x 200 um) | 761 | 14,952 | 60.4 % | +4.735 / +6.199 | +0.388 / +0.175 | 0 | 21.1 mm | pass |
| `mode_ctrl` (220 x 220 um) | 453 | 6,633 | 21.3 % | +5.881 / +6.663 | +0.423 / +0.188 | 0 | 12.4 mm | pass |
| `fault` (240 x 240 um) | 803 | 11,565 | 29.5 % | +5.003 / +6.317 | +0.421 / +0.172 | 0 | 23.1 mm | pass |
| `tcm_tap` (280 x 280 um) | 2,154 | 36,682 | 65.3 % | +0.141 / +0.350 | +0.399 / +0.180 | 0 | 76.0 mm | pass |
| `regs` (400 x 400 um) | 4,811 after the clock tree | | 58.9 % after the clock tree | +1.239 on global route parasitics | +0.207 on global route parasitics | | 355 mm global route, no overflow | detailed route stopped unfinished |
| `commit_buf` (3 macros, 1,890 x 1,100 um), current RTL | 50,648 | 1,167,210 | 59.8 % (standard cells 53.9 %) | +0.451 / +5.118 | +0.140 / +0.108 | 0 | 2.56 m | pass, 0 antenna violations |
| `can_guardians` (370 x 370 um), current RTL | 6,604 | 90,649 | 84.6 % | +0.204 / +1.409 | +0.432 / +0.175 | 0 | 191 mm | pass, 0 antenna violations |

The `commit_buf` row, which the sign-off rule of the floorplan lays out at full size, and
the `can_guardians` row are of the current RTL and SDC (commits in the measured results
above). The `mode_ctrl` and `fault` rows are of the release 1.0 RTL, and the other rows of
RTL that its fixes left unchanged. `ckpt_ctrl`, `rollback`, `comparator`, `slot_store` and
`lockstep_shell` have not been laid out. For the unit runs the hold repair
at the clock tree may add buffers up to the unit's own cell count (`syn/pnr/unit_cts.tcl`),
because nearly every port of a small unit takes a delay cell for the 0.2 ns hold margin and
the stock limit of 20 % stopped `selftest` and `tcm_tap`. The added buffers take those two
units from about 40 % to over 60 % utilization.

The eight SRAM macros stand in two rows against the north and south edges, with their pins
facing the core (`syn/pnr/macros.tcl`). The north row holds the 64-bit slot tile and the
three undo log tiles, and the south row holds the 8-bit slot tile and the three beat RAM
tiles. No macro stands free in the core, so no vertical route is walled off. The block's
2,400 um die is set by the pin perimeter (about 2,700 pins three tracks apart). The east edge
takes the TCM ports, the main's AXI4 slave, the system master and the CAN pins, next to the
write tap at the east end of the log row and the commit buffer at the east end of the beat
row. The west edge between the rows takes the checker's AXI4 slave with its split-mode
pass-through and the traces and core control of both halves. The clock, resets, APB and
safety outputs sit at the east end of the south edge (`syn/pnr/io.tcl`). Each pass-through
pair sits side by side. A unit with macros is as wide as its row, and its pins keep off the
edge that the row stands on. Routing stays on Metal2 to Metal5, because TopMetal1 was not
needed and the flow's extraction rules have no entry for it. The port buffers are left out,
so the gate of the TCM forward path drives its pin directly.

## Verification gates

| Gate | Result | Make target |
|---|---|---|
| Unit and top-level tests | 169 passed, 0 failed, 3 known failures (`top/can_ack_125k`, `_500k`, `_1m`, see the known issues): 7 unit testbenches at seed 1, the comparator's again at seeds 2 and 7, and 163 top-level tests at seed 1, in `.ci/run` of ed31dee | `make test` |
| Formal proofs | 5 passed: guardian with the frame tracker, both parameter sets and three copies in voting, detection latency, and the odd-half decision (no half is outvoted unless exactly its two pairs are set), proved (abc pdr); undo log proved by induction with the SECDED decoder cut and its round trip proved apart (bounded at depth 14 with the real decoder); commit buffer write side with the held command store and one flipped bit per held write among its page, page parity, error-burst flag and both copies of its split and finished flags, bounded at depth 21 at two writes and four beats | `make formal` |
| Formal properties in simulation | every asserted property runs as bound SVA in the unit test of its unit | `make test` |
| Mutants | 87 rows, 83 killed, 4 survivors: M076, M095 and M106 proved equivalent by eqy in the same run, M052 waived by a written argument, in `.ci/run` of ed31dee. No rows were drawn over the lines of the voting mode | `make mutants` |
| Coverage with exclusions | line 98.3 %, branch 99.4 % (target 90 %), 102 cover points hit and 8 missed, each listed with its reason in the verification notes (Cover points), in `.ci/run` of ed31dee | `make coverage` |
| Lint and elaboration | clean for `flm_top` and the reduced layout top, waivers with reasons in `rtl/lint_waivers.vlt` | `make lint elab` |

The coverage figures count Verilator's statement, case item and `if`/`else` points of the RTL
and leave out continuous assignments. `dv/coverage_exclusions.txt` lists each exclusion with
its reason. `doc/verification.rst` describes the proofs, the bound properties, the port
tests, the runs at further seeds, the self-test runs against stuck nets and the gate-level
checks.

## Known issues

- The layout is not signed off, because the reduced top has no final report. Its release 1.1
  run (c27dd72) ended its detailed route with 0 DRC after 1 h 29 min on six threads and was
  stopped in its first antenna pass to free the machine for CI, and it has not been laid out
  on the release 1.2 RTL, whose die grows for the third half's pins. `make pnr-gl` has not
  run on a routed netlist of the block. The commit buffer alone at full size passes every
  criterion on the current RTL (measured results above).
- What we found of the hold misses: the repairs at the clock tree and at the global route meet
  their 0.2 ns margin on their estimates, but the nets change after the global route repair
  (the incremental reroute and the antenna diodes), and on the reduced top a beat RAM address
  path was at +0.105 ns at the fast corner on the global-route estimate after that step. The
  earlier commit buffer miss was on the same kind of path. The global route repair now sees
  0.25 ns of extra hold uncertainty at the SRAM macro clock pins, removed before the SDC is
  written (`syn/pnr/global_route.tcl`, `FLM_MACRO_HOLD_MARGIN`). A hold repair on the routed
  design does not work with this OpenROAD. In the router's process a hold buffer crashed the
  pin access (signal 11 in FlexPA::genInstAccessPoints), and in a new process the router
  routes the whole design again and stops with DRT-1010 on the pin wires at the die edge.
- The unit SDC gives a port between units 20 % of the cycle on the far side. A path with
  logic in two units, such as the halt, hold and fault decisions of the next cycle, is timed
  whole only by `make synth`, with ideal clocks and no wires. Half the cycle on each side
  would fail paths that pass in the block, for example the checkpoint timer compare.
- The global route uses a workaround for a crash of OpenROAD's 3D maze router (GRT-0183) in
  `syn/pnr/global_route.tcl`.
- The TCM read data reaches `main_tcm_rsp_o` through the forward mux in the cycle it leaves
  the macro. Under the 8.0 ns TCM budget and the 3.75 ns output budget only 0.5 ns is left
  for the block, so this path has the least setup slack of the design. After the clock tree
  of the layout runs it had +0.17 ns with the port buffers left out, and no routed figure
  exists.
- `make synth` repairs hold on a netlist without placement, so wires are not counted. The
  layout repairs hold again on its own clock tree.
- Held command words, the decoded AW fields in the AW queue, checked beats in the staging
  registers, and the per-entry copies of AWLEN, ID and the error-burst flag that the fill
  side uses are not covered by a code while they wait. The pointers and counters of the
  commit buffer are unprotected control state. An upset there, or in the B lookup that
  finishes a write (the writes waiting for a B and their IDs), can still end a page hold
  early. An upset of a decoded error-burst flag before its write leaves disturbs the
  release and is not detected.
- The page check finds one flipped bit among the stored page, the error-burst flag, the
  page parity bit and the two copies of the split and finished flags of a held write. Two
  flipped bits of one held write can let a read to its page pass it, or restore a wrong
  split flag, and are not detected.
- No self-test can find the guardian's TXD gate register stuck at 0 without touching TXD, so
  that latent fault is not covered.
- An agreed edge of the copies in Blocked exactly one clock before the channel's counted
  bit boundary starts the flag one clock late, on the counted boundary, where the
  specification has it start on the edge. An edge the jump width early is flagged on its
  cycle. `top/can_ack_125k`, `top/can_ack_500k` and `top/can_ack_1m` fail on that case
  alone, in which the copies end their last intermission bit early as after a
  resynchronization that the channel did not see, and stay in the known failures.
- After a lockstep entry in the middle of a data phase the own frame goes on until the bus
  is between frames, so a Held channel neither resynchronizes on the bus nor follows the
  copies until then.
- The guardian proof covers the tracker and both parameter sets with BRP and every segment
  at most 1. That the whole flag and delimiter stay on nominal bits is checked by an
  assertion in simulation only, because the proof stalled on the counting invariant.
- sigrok's CAN decoder takes a 16-byte FD frame (DLC 10) as one with CRC-21 and applies its
  stuff-bit rule into the CRC field, so it cannot read some FD frames. The harness lists
  them with the reason and reads them with its own decoder (see the verification notes,
  CAN FD from the ports).
- In the three rate-pair tests only channel 0 carries FD frames. The controller models keep
  no error counters and send no overload frames, and their CRC-17 and CRC-21 start values
  are checked model against model only.
- The cover point of a disagreement in each field of the tracker shows in the coverage
  data as one merged point, so the unit testbench counts its own cases per field (33 of
  33 hit).
- A guardian self-test miss cannot be made from the ports, so it is tested in
  `dv/unit/comparator` and `dv/unit/can_guardian` only, and `top/selftest_miss_rollback`
  leaves out the CAN slice.
- The commit buffer write-side proof is bounded (depth 21 at two writes and four beats), and
  the undo log's induction cuts the SECDED decoder. The decoder's round trip is proved for the
  zero payload and every one-bit payload, and the extension to every payload is an argument
  of linearity written in the verification notes, not machine-checked. Two cut points of the
  write-side proof (the beat and command decoders) match no net after read_slang flattens
  the design, so they have no effect, and the decoder assumption constrains the real
  decoders instead.
- The bound SVA copies check only while a unit test stays inside its proof's environment, and
  the detection latency in rollback mode is proved but not checked in simulation.
- The main's checkpoint stream waits only where the core model holds its valid at 0
  (`top/ckpt_stream_gaps`, `top/high_water`, `top/buffer_full`). `ckpt_ready` stayed 1 under
  every presented word in our runs, so no test has the block stall the stream.
- The block asserts no stability of the main's waiting AXI4 requests, because an upset main
  breaks that rule by design and the comparator reports it. The unit testbench's own
  driver keeps its requests stable.
- `rtl/flm_cb_read.sv` holds about 577 lines of logic, close to the house guide of about 600.
- The tests run at seed 1 in CI, and the runs at further seeds are made by hand. On the RTL
  before the fixes of the mode controller, the guardian's repeat window, fault collection
  and the rollback release listed under Release 1.0, every top-level test that draws from
  the seed ran at seeds 2 to 15, and the unit testbenches of the rollback engine, undo log,
  registers, CAN guardian and comparator passed at seeds 2 to 20. `top/ports_registers`
  failed at seeds 5 and 12, because it flipped a word of the committed slot while a
  checkpoint was open whose commit then stood, and the test now flips only while no
  checkpoint is open (`top/ports_registers_seed5`). `top/cmd_ue_in_rollback` failed at seed
  7 on the rollback release fault, now fixed (`top/cmd_ue_in_rollback_seed7`). On the fixed
  RTL the top-level tests ran at seed 2 only, the new detection tests at seeds 1 to 5, the
  new CAN and meeting tests at seeds 1 to 3, and the commit buffer's unit testbench at seeds
  1 to 60. `top/slot_upset_single` flips the committed slot without checking that no
  checkpoint is open, the exposure that broke `top/ports_registers`, and did not fail at
  seeds 2 to 15.
- 25 top-level tests keep their stimulus at every seed and are left out of `make top-seeds`
  (`TOP_SEED_FIXED`, with the reason of each in the verification notes). `top/high_water`,
  `top/reset_traffic` and `top/rollback_full` still print the same output at every seed.
  In `top/buffer_full` the beat limit never gives a trigger two cycles or less after a
  commit, and its burst run has no window writes or error bursts.
- The harness cannot see the phase of a guardian's bit timing after `rst_ni`, so it takes
  the first bus idle to fall 10 to 11 bit times into the recessive run, and takes a
  disagreement of the copies in that range as one of an Armed channel. The harness fails a
  test whose controller copy drives TX dominant while it is held in reset, or within ten
  bit times of recessive RX after its reset or restart, which is shorter than the eleven
  bits of bus integration because the harness cannot see the copy's sample phase.
- The undo log RAM still takes its address from logic fed by reset flops. A reset in the
  cycle of an append can write another entry, which no restore reads after a reset.
- Mutant M075 (the slot check's done pulse also at the end of a rollback's slot read) does
  not change any port of the block, because the checkpoint controller reads that pulse only
  during the slot check after reset. The unit testbench kills it with a check of that
  internal handshake (one slot check end per reset), not at the ports.
- A mismatch on the last bit of a CAN end of frame and a reset in mid-checkpoint are covered
  through what the RTL can see of them (an error flag in the recessive run before bus idle,
  and a torn slot beside a valid one at the slot check after reset).
- `top/can_injection_cycle` and `top/can_after_injection` place a CAN disagreement in a
  guardian's injection cycle and in the cycle after it, on the SOF or on a bit in mid-frame,
  and check every port outcome. In the injection cycle itself the ports cannot tell the
  passing check from a miss, which differs only in the channel's repeat flag, so the pass
  is shown only in the comparator's unit testbench. The mid-frame cases take the cycle of
  the `snap_ack` from a measured delay, not from the specification.
- `top/corrected_together` and `top/corrected_log_and_beats` show that slot and log entry
  corrections fall inside a stream of beat corrections and that each counts once, but the
  ports do not show that two of them met in one cycle.
- The comparator's unit testbench passed at seeds 1 to 30. Its earlier failures at seeds 2,
  7, 11, 13, 14, 17, 18 and 20 came from its own self-test model, which took a start in the
  cycle of a rollback start and waited for a done after a rollback start in the cycle of the
  last check. Its sweep of the guardian states puts only 1 to 4 injections into the
  four-cycle restart state at each seed.
- CI time: `.ci/run` in a clean clone of ed31dee took 24 minutes (1,419 s) and 118 minutes
  of CPU on the 8 cores of this machine, with a layout beside it for its first 19 minutes
  (lint 11 s, elab 37 s, test 738 s, mutants 620 s, coverage 7 s, formal 347 s beside
  them). A second clean-clone run of c381013, with the folded test code and the documents of
  this release, passed with the same counts in 17 minutes (1,019 s) and 124 minutes of CPU
  with nothing beside it. On a machine with two cores that CPU time would take about an
  hour, twice the half hour aim. That was not measured.
- Voting mode gaps: no mutant rows were drawn over its new lines yet, eight cover points of it
  and of the ACK-slot rules are not reached by any test (verification notes, Cover points),
  and `make pnr` has not run on the new top, whose die grows to 2,400 by 2,800 um for the
  third half's pins (`syn/pnr/io.tcl` checked by hand only).
- Software must not change the side-effecting windows while a read record is pending, and
  the block does not refuse such a write. A re-run read that no longer starts in a window
  reaches the device a second time, the record stays pending, and a change to fail-silent or
  split waits until the next read in a window (design review, last row).
- The third half's CAN controller copies follow the checker's copy control and are not held in
  reset by `thd_rst_no`, because that reset follows the checker's half reset and a rollback
  must not reset CAN copies. Outside voting their TX is ignored instead, and an entry into
  voting resets every copy (specification, Voting).
- The voting tests use channel 0 for CAN, one bit per upset, and check receive-upset flags
  only to fall within their bit. `top/vote_selftest` shows the voting self-test by its outcome
  (outvotes in 12 of the 32 injection cycles), and `top/vote_selftest_miss` shows a miss only
  through the fatal fault of its second event. The comparator's unit testbench forces stuck
  flags on output nets, which turns off every assertion while they are forced, and stands in
  for the mode controller's resynchronization itself.
- The guardian proof ties `clear_i` and `fatal_i` to 0 and uses short bit timings, and the
  bound guardian SVA checks only while the mode stays the same, so the entry into and exit
  from voting are checked by the proof's mode changes and by `top/vote_entry_exit_frames`.
- The commit buffer's write-side BMC with one flipped bit per held write took 1,800 s of
  wall-clock time at a load average near 20, so the task time-out of `make formal` is now
  2,700 s.
- The Rumur models were written alongside the RTL of the memory path, not ahead of it.
- The RTL holds about 10,600 lines, against the 15,000 to 20,000 lines the requirements give
  as a guide.
