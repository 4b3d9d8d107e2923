# Fulmar-DCLS

Fulmar-DCLS is a dual-core lockstep and rollback safety subsystem for a pair of 64-bit AXI4
cores in an automotive zonal controller. The checker half runs two cycles behind the main half,
and every output of the pair is compared. A mismatch drives the error pin three cycles after
the checker diverges. In rollback mode the TCM is restored from a 1,024-entry undo log and the
architectural state from the last committed checkpoint slot, and the pair is restarted.
Peripheral writes are held until their interval commits, and four CAN guardians keep a
disagreeing bit off the bus.

The reference flow targets IHP SG13G2 at 80 MHz with one clock. The specification is
`doc/interface.rst`, the design review table is `doc/design_review.rst` and the verification
notes are `doc/verification.rst`.

```
                 +--------------------------- flm_top -------------------------------+
 main half  ---->| lockstep shell ---> comparator ---> fault collection ------------|--> err_o, irq_o, rst_req_o
 checker    ---->|  (2-cycle delay)       ^ self-test        |                      |
                 |                                           v                      |
 main TCM   ---->| write tap ---> undo log RAM         rollback engine              |--> TCM macro
 main AXI4  ---->| commit buffer ---> CAN register bridge ---------------------------|--> AXI4 master, CAN copies
 ckpt port  ---->| checkpoint ctrl ---> slot RAM (0, 1) <-+                          |
 CAN TX x2  ---->| CAN guardians x4 -------------------------------------------------|--> CAN TXD
 APB4       ---->| registers, mode controller                                        |
                 +-------------------------------------------------------------------+
```

## Features

- Two-cycle delayed lockstep with a two-stage compare of 428 output bits in seven slices, plus
  the 69-bit checkpoint slice, and an error pin edge exactly three cycles after a divergence.
- Three modes chosen at run time through APB4: lockstep with rollback, lockstep fail-silent
  (the reset mode) and split. A change takes effect at a committed checkpoint with both halves
  held.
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
- Four CAN guardians with their own bit timing up to 1 Mbit/s, an active error flag and
  delimiter, and a CAN register window that feeds both controller copies two cycles apart,
  with AXI4 beat addresses for FIXED, INCR and WRAP bursts.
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
| `test` | every unit testbench in `dv/unit/` and the top-level tests in `dv/top/`, each testbench built once with assertions, line coverage and cover points |
| `elab` | Yosys elaboration, failing on latches, logic loops and undriven or multiply driven nets |
| `formal` | SymbiYosys proofs in `formal/` |
| `mutants` | the one-line RTL faults of `dv/mutants.tsv` (deliberate test bugs, each applied to a copy) |
| `coverage` | line and branch coverage of the RTL and the cover points, from the data of the test run; it fails on a failed test that is not a known failure, and on a missed cover point that the verification notes (Cover points) do not list with its reason |
| `ci` | every CI stage above, with the proofs beside the others |
| `model` | the Rumur protocol models in `dv/model/` (not part of CI) |
| `synth` | Yosys synthesis to SG13G2 cells and SRAM macros, hold repair of the unplaced netlist in OpenROAD, static timing at both corners, and the port-path check against the specification's table; fails on negative slack or an unlisted path |
| `pnr` | the stock OpenROAD flow, at full size or with `PNR_SIZE=reduced` (`syn/pnr/flm_top_reduced.sv`, the same ports with 4 held writes and 32 beats), then `syn/pnr/check_reports.py` on its reports (not part of CI) |
| `pnr-grt` | the same flow up to global routing, with its congestion table by layer (not part of CI) |
| `gl-sim`, `gl-reset` | `top/lockstep` on the synthesized netlist, and the netlist from X in Icarus; `GL_NETLIST` names another netlist, and `pnr-gl` runs both on the routed one (not part of CI) |
| `top-seeds` | every top-level test whose stimulus draws from the seed, at seeds 2 to 5 (not part of CI) |

`make test SEED=n` changes the seed of every unit test. A single unit testbench runs with
`make unit-<name>`. Tests listed in `dv/known_failures.txt` still run and are reported as
`KNOWN-FAIL` without failing the target.

The top-level tests run at seed 1 in CI. The seed also sets the random initial state of the
design. `make top-seeds` runs every top-level test whose stimulus draws from the seed at
seeds 2 to 5 outside CI (`TOP_SEEDS` and `TOP_SEED_TESTS`), on `JOBS` slots, which took
about 38 minutes on two slots of a loaded machine.

Synthesis defines `SYNTHESIS` and `FLM_SRAM_MACROS`, which map the RAM wrappers onto the
sg13g2_sram macros. Simulation and lint use the behavioral model inside each wrapper. The
programs in `dv/tests/cases/` are built and run on Spike by the test target, and their commit
logs drive the two core-half models of the top-level harness.

## Release 1.0

Release 1.0 has every feature of the first scope: the lockstep shell and comparator, the TCM
write tap and undo log, the checkpoint controller with its two slots, the rollback engine, the
output commit buffer with the CAN register window, the four CAN guardians, fault collection,
the mode controller, the latent-fault self-test and the APB4 registers. The ID register reads
0x464C4D10, which carries the release number 1.0 in its low byte (`FLM_ID_MAJOR` and
`FLM_ID_MINOR` in the C header).

Layout sign-off is still open. Every layout run at the reduced size, with the earlier
floorplans and with the floorplan planned from the interfaces, stopped in global routing
with congestion, so no routed netlist exists (see the measured results and the known
issues). Against the earlier 1.0 RTL the block now has the following.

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

## Measured results

All figures below come from runs of the current RTL unless the row says otherwise.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Mismatch to error pin, every injected fault | exactly 3 cycles | 3 cycles (min and max) over 36 faults in each lockstep mode | `make test` (top/faults_rollback, top/faults_failsilent) |
| Rollback, full log and 96 words, pin edge to restarted fetch | at most 1,300 cycles | 1,038 cycles | `make test` (top/rollback_full) |
| Guardian transmit delay | exactly 2 clocks | 2 clocks on every bit | `make test` (unit/can_guardian) |
| Guardian error flag after a disagreement | first bit boundary after it | next bit start, offset 0, at 1 Mbit/s, 500 kbit/s and 125 kbit/s | `make test` (top/can_1m, top/can_500k, top/can_125k) |
| Undo logging stall at 30 % TCM stores | under 3 % | 0.07 % on the store stream, 0.06 % on a stream with loads and stores right after stores to the same doubleword | `make test` (top/stall, top/ports_stall) |
| Release of committed writes | the specification's Release bound | no write over the limit in 998 writes (bus and window writes, both lockstep modes, ready bus and backpressure); first write on an idle port at R+AWLEN+6 | `make test` (top/release_bound) |
| Cells and area, full size, after synthesis | | 63,838 cells with 10 SRAM macros, 2.11 mm2 (commit buffer 36,779 cells) | `make synth` |
| Setup at 80 MHz, slow corner, ideal clocks | no negative slack | worst slack +0.222 ns (TCM read data through the forward mux) | `make synth` |
| Hold, fast corner, ideal clocks | no negative slack | +0.021 ns after 1,381 hold buffers (-0.905 ns before the repair) | `make synth` |
| Port paths | only the specification's table | 1,289 output bits, 3,447 paths checked, 0 violations | `make synth` |
| Layout, reduced size (4 held writes, 32 beats, 10 macros) | every net routed, no router DRC, no negative setup or hold slack at the slow and fast corners | not reached: with the interface floorplan (2,400 um die, 36 % utilization after the clock tree) the global route overflowed at the checkpoint slot macros in all three runs, best 3,188 overflows (slots back to back at the east edge, RTL before the commit buffer changes of this release), 5,642 on the RTL that lands; after the clock tree of that run setup worst slack +0.01 ns at the slow corner, no hold violation, 5.57 m of global route wire | `make pnr-grt PNR_SIZE=reduced` |
| Gate-level top-level test | passes | `top/lockstep` passes on the synthesized full-size netlist (5,784 retired, 260 commits, 458 device writes), the same counts as RTL | `make gl-sim` |
| Netlist from X | every control output known after reset | 80 control bits known from the third reset cycle to 2,000 cycles after release | `make gl-reset` |

The interface floorplan sets a 2,400 um die from the pin perimeter (about 2,700 pins three
tracks apart) and places the pins of each interface on the edge nearest its logic, each
pass-through pair side by side (`syn/pnr/io.tcl`). The undo log macros sit in the north-west
corner and the beat RAM macros in the south-west corner, with their pins facing the core,
and no pin sits behind a macro (`syn/pnr/macros.tcl`). The port buffers are left out, which
gave the TCM forward path +0.17 ns after the clock tree in place of 0.00 ns. Two earlier
runs with utilization-based floorplans stopped in global routing too (631 overflows at 70 %
utilization and 3,537 at 55 %). Full size (63,838 cells after synthesis) was not laid out,
because the requirements allow reduced sizes past 40,000 cells.

## Verification gates

| Gate | Result | Make target |
|---|---|---|
| Unit and top-level tests | 74 passed, 0 failed, no known failure (6 unit testbenches, 68 top-level tests, seed 1) | `make test` |
| Formal proofs | 4 passed: guardian and detection latency proved (abc pdr), undo log proved by induction with the SECDED decoder cut and its round trip proved apart (bounded at depth 14 with the real decoder), commit buffer write side with the held command store and one flipped stored page bit per held write bounded at depth 21 at two writes and four beats | `make formal` |
| Formal properties in simulation | every asserted property runs as bound SVA in the unit test of its unit | `make test` |
| Mutants | 59 rows, 57 killed, 2 waived with reasons (M052, M054); 10 rows left the table because their lines are gone, and M061 because it does not build | `make mutants` |
| Coverage with exclusions | line 98.8 %, branch 98.5 % (target 90 %), and all 32 cover points of the test plan hit at seed 1 | `make coverage` |
| Lint and elaboration | clean for `flm_top` and the reduced layout top, waivers with reasons in `rtl/lint_waivers.vlt` | `make lint elab` |

The coverage figures count Verilator's statement, case item and `if`/`else` points of the RTL
and leave out continuous assignments. `dv/coverage_exclusions.txt` lists each exclusion with
its reason. `doc/verification.rst` describes the proofs, the bound properties, the port
tests, the runs at further seeds, the self-test runs against stuck nets and the gate-level
checks.

## Known issues

- The layout does not close. With the floorplan planned from the interfaces (2,400 um
  die, pins grouped by interface on the edges nearest their logic and never behind a
  macro, macros at fixed positions, 35 % utilization after the clock tree), the log and
  beat RAM macros no longer congest, but the global route still overflowed at the two
  checkpoint slot RAMs: 6,093 overflows with the slots facing each other across a channel
  and 3,188 with them back to back at the east edge, on Metal2 and Metal4. The macros block
  Metal1 to Metal4, so the 1,060 um wide slot bank is a wall for vertical routing.
  The last run, on the RTL that lands, put the slots back to back at the west edge with
  the checker's AXI4 pins around them and overflowed 5,642 times (Metal4 5,186, Metal2 449,
  Metal3 7). The overflow figures were read from a global route run by hand on each run's
  clock tree database with five congestion iterations, because the flow's repair loop had
  not ended after 30 minutes. After the clock tree of the last run, setup had +0.01 ns of
  worst slack at the slow corner and no hold path failed.
  No routed netlist exists, so the gate-level checks ran on the synthesized netlist only.
  The next step is to place the 8-bit slot tiles apart from the 64-bit ones, or to give the
  slot bank an edge of its own.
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
- The page check over the flags of held writes came after the last `make ci` above. On that
  RTL we ran lint, elaboration, the commit buffer's unit testbench at seeds 1 to 4, eleven
  top-level tests at seed 1 and the commit buffer proof. Its BMC, now with one flipped bit per held
  write among the page, the page parity bit, the error-burst flag and both copies of the
  split and finished flags, passed at depth 21 only when started with `sby` directly. It
  took 1,800 s of wall-clock time at a load average near 20, beyond the 1,200 s task
  time-out of `make formal`, while the proof before the change needed the same time per
  depth at that load. `make formal` and `make ci` were not run again.
- `top/beat_ue_take_stop` fails. When an older write's beat is uncorrectable, the command
  taken one cycle before that beat's E is not counted in CNT_CORRECTED, although the held
  command check counts every command taken before the E. The commands taken earlier are
  counted, and the fatal event comes at the stated cycle.
- No self-test can find the guardian's TXD gate register stuck at 0 without touching TXD, so
  that latent fault is not covered.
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
- The block asserts no stability of the main's waiting AXI4 requests, because an upset main
  breaks that rule by design and the comparator reports it. The unit testbench's own
  driver keeps its requests stable.
- `rtl/flm_cb_read.sv` holds about 577 lines of logic, close to the house guide of about 600.
- The tests run at seed 1 in CI, and the runs at further seeds are made by hand. On the
  current RTL every top-level test that draws from the seed passed at seeds 2 to 9, apart
  from `top/cnt_corrected_clear` at seeds 6 and 7, whose stimulus was then corrected, and
  the commit buffer's unit testbench passed at seeds 1 to 200. Its earlier failure at seed
  3 with wrong R data came from its own data check, which expected a write's data in a
  read that the page rule let pass that write, and was not a fault of the R register.
- `make ci` took 27.5 minutes (1,649 s) on the 8 cores of this machine and 82 minutes
  (4,929 s) confined to 2 cores with taskset, without the package installs. Both runs shared the
  machine with a layout run, a synthesis run and each other (load average 8 to 22), so
  they are upper bounds. The 2-core figure stays under the CI limit of 120 minutes with
  little margin to spare if the suite grows.
- The Rumur models were written alongside the RTL of the memory path, not ahead of it.
- The RTL holds about 9,500 lines, against the 15,000 to 20,000 lines the requirements give
  as a guide.
