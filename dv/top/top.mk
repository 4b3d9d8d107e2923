TOP_BUILD ?= build/top
TOP_SEED ?= 1
# Further seeds, run by top-seeds outside the test target. The seed sets the device's
# readiness and response delays, the bit of a planned fault and a test's own draws. The
# two stall tests use no bus and plan no fault, a test named <test>_seed<n> sets its own,
# and the tests of TOP_SEED_FIXED keep their stimulus at every seed (the verification
# notes give the reasons).
TOP_SEEDS ?= 2 3 4 5
TOP_SEED_FIXED ?= apb can_fields can_failsilent_others can_other_flags can_in_rollback can_repeat_window \
  can_split can_masked can_entry_timings can_selftest_meet beat_ue_take_stop cmd_take_cycle cmd_ue_with_mismatch \
  corrected_together window_beat_ue window_read_meets_write window_write_behind_read clear_meets_event \
  corrected_log_and_beats mismatch_before_rearm mode_write_in_mode_change mode_write_in_rollback replay_corrected \
  reset_in_rollback selftest_failsilent_write canfd_models canfd_500k_2m canfd_1m_5m canfd_1m_8m \
  canfd_1m_8m_arbitration_loss canfd_1m_8m_other_flag canfd_1m_8m_third_intermission
TOP_SEED_TESTS ?= $(filter-out stall ports_stall $(TOP_SEED_FIXED),$(foreach t,$(TOP_TESTS),$(if $(findstring _seed,$(t)),,$(t))))
TOP_INSNS ?= 100000
# Slot RAM array for the CRC check (256 x 72, slot 0 in the lower half and slot 1 from
# word 128), as a path below flm_top. When empty, the one 256 x 72 array with "slot" in
# its path is used.
TOP_SLOTS ?= u_slots.u_ram.mem
# Command words of the held writes (32 x 80), as a path below flm_top, for top/held_cmd_upset
TOP_CMD ?= u_commit_buf.u_write.u_cmd.cmd_word_q
# Page parity bits of the held writes (32 x 1), as a path below flm_top, for top/page_upset
TOP_PAGE_PARITY ?= u_commit_buf.u_write.u_cmd.page_par_q
# The other per-entry bits of the page rule, for top/page_flag_upset: the fill
# side's error-burst flag, the split flag and its complement, the finished flag
# and its complement, and the release's decoded error-burst flag
TOP_ERROR_BURST ?= u_commit_buf.u_write.error_burst_q
TOP_SPLIT_FLAG ?= u_commit_buf.u_write.split_q
TOP_SPLIT_N ?= u_commit_buf.u_write.split_n_q
TOP_DONE ?= u_commit_buf.u_write.u_done.done_q
TOP_DONE_N ?= u_commit_buf.u_write.u_done.done_n_q
TOP_RELEASE_BAD ?= u_commit_buf.u_write.u_release.rel_bad_q
TOP_TESTS ?= apb lockstep lockstep_failsilent faults_rollback faults_failsilent rollback_full stall \
  reset_mid_ckpt mismatch_in_rollback can_1m can_500k can_125k can_eof_last_bit can_failsilent can_checker_only \
  split_to_lockstep can_after_entry high_water buffer_full se_read_rollback slot_upset_single \
  slot_upset_double reset_traffic irq_rollback can_window ar_held_rollback rb_repeat entry_timeout \
  log_ue reset_each se_read_after_writes se_read_after_writes_rollback split_programs_to_lockstep \
  quiesce_slow_reads selftest_checkpoints selftest_miss_rollback selftest_stuck_bit selftest_failsilent_write \
  held_beat_upset split_long_burst \
  ports_backpressure_rollback ports_backpressure_failsilent ports_backpressure_split ports_rollback_sweep \
  ports_same_doubleword ports_tcm_rollback ports_stall ports_registers ports_snap_ack_write ports_mode_change_write ports_held_reads ports_reset \
  release_bound held_cmd_upset cnt_corrected_clear entry_timeout_seed2 selftest_checkpoints_seed2 \
  ports_registers_seed3 b_out_of_order release_bound_errors window_write_behind_read cmd_ue_with_mismatch \
  se_read_upset ports_response_hold se_record_after_snapshot_same se_record_after_snapshot_other se_second_read se_record_mode_change se_record_mode_change_split \
  page_upset page_hold_bus can_window_bursts page_flag_upset cmd_ue_in_rollback \
  cmd_ue_after_fatal page_finished_upset window_beat_ue corrected_together cmd_take_cycle \
  beat_ue_take_stop \
  ckpt_after_reset_check slot_ue_header slot_ue_word rollback_ckpt_phases reset_ckpt_phases rollback_one_entry \
  cnt_corrected_clear_seed6 detect_every_bit detect_fields_failsilent detect_cycles \
  replay_corrected mode_write_in_rollback clear_meets_event trigger_meets_checkpoint \
  mode_write_in_mode_change fatal_causes_together selftest_meets_fault \
  mismatch_before_rearm reset_in_rollback window_read_meets_write corrected_log_and_beats \
  can_fields can_failsilent_others can_other_flags can_in_rollback \
  can_repeat_window can_split can_masked can_entry_timings can_selftest_meet can_after_reset \
  ports_registers_seed5 cmd_ue_in_rollback_seed7 ckpt_stream_gaps can_injection_cycle can_after_injection \
  canfd_models canfd_500k_2m canfd_1m_5m canfd_1m_8m canfd_1m_8m_arbitration_loss canfd_1m_8m_other_flag \
  canfd_1m_8m_third_intermission \
  canfd_fields canfd_other_flag canfd_arbitration_loss canfd_third_intermission canfd_split \
  canfd_selftest_inject canfd_reset_data_phase canfd_dbt_write canfd_rollback canfd_failsilent \
  ckpt_req_cycle \
  can_ack_125k can_ack_500k can_ack_1m canfd_ack_1m_8m \
  vote_can_upsets_125k vote_can_upsets_500k vote_can_upsets_1m vote_can_upsets_1m_8m vote_entry_exit_frames \
  vote_faults_each_half vote_faults_random vote_resync_bound_full vote_resync_in_ckpt vote_main_fault_rollback vote_remaining_mismatch vote_mismatch_in_rollback vote_two_slices_one_cycle vote_se_read_outvote vote_selftest vote_selftest_miss vote_mode_changes vote_reset_in_resync vote_ftti_resync vote_stall \
  se_record_vote_entry se_record_vote_exit se_record_outvote_wait se_record_change_abandoned se_record_commit_in_start

TOP_CASES := dv/tests/cases
TOP_PROGS := $(basename $(notdir $(wildcard $(TOP_CASES)/*.S)))
TOP_PROG_DIR := $(TOP_BUILD)/progs
TOP_PROG_OUT := $(foreach p,$(TOP_PROGS),$(TOP_PROG_DIR)/$(p).log $(TOP_PROG_DIR)/$(p).bin)
TOP_RTL := $(if $(wildcard rtl/flm_top.f),-f rtl/flm_top.f,rtl/flm_pkg.sv rtl/flm_top.sv)
TOP_CPP := $(wildcard dv/top/*.cpp)
TOP_BIN := $(TOP_BUILD)/obj/tb_top

TOP_RISCV_CC ?= riscv64-unknown-elf-gcc
TOP_RISCV_OBJCOPY ?= riscv64-unknown-elf-objcopy
TOP_SPIKE ?= spike
# TCM at 0x8000_0000, peripherals at 0x4000_0000 and the CAN window at 0x5000_0000
TOP_SPIKE_MEM := -m0x80000000:0x40000,0x40000000:0x10000,0x50000000:0x1000

.PHONY: top-progs top-build top-test top-seeds top-selftest top-force

$(TOP_PROG_DIR)/%.elf: $(TOP_CASES)/%.S $(TOP_CASES)/link.ld
	@mkdir -p $(@D)
	$(TOP_RISCV_CC) -march=rv64im -mabi=lp64 -nostdlib -nostartfiles -Wl,--no-warn-rwx-segments \
	  -T $(TOP_CASES)/link.ld -o $@ $<

$(TOP_PROG_DIR)/%.bin: $(TOP_PROG_DIR)/%.elf
	$(TOP_RISCV_OBJCOPY) -O binary $< $@

$(TOP_PROG_DIR)/%.log: $(TOP_PROG_DIR)/%.elf
	$(TOP_SPIKE) --isa=rv64im $(TOP_SPIKE_MEM) --instructions=$(TOP_INSNS) --log-commits $< 2> $@

top-progs: $(TOP_PROG_OUT)

$(TOP_BUILD)/pkg_regs.h: rtl/flm_pkg.sv dv/top/pkg_regs.sh
	@mkdir -p $(@D)
	sh dv/top/pkg_regs.sh $< > $@

# HARNESS
# One build with assertions, line coverage and cover points gives the test results
# and the coverage data. A run writes its data only where COVERAGE_DAT names a
# folder. Verilator only writes the C++ here, so that the compile shares the job
# slots of a parallel make and takes JOBS slots otherwise.
TOP_CFLAGS = -O2 -std=c++17 -I$(CURDIR)/dv/top -I$(abspath $(TOP_BUILD)) -I$(CURDIR)/include
TOP_VERILATE = verilator --cc --exe --assert --vpi -Wno-fatal -O2 --x-assign unique --x-initial unique \
  --output-groups $(JOBS) --top-module flm_top -o tb_top dv/top/top.vlt $(TOP_CPP)
TOP_COMPILE_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))
TOP_DEPS = $(TOP_CPP) $(wildcard dv/top/*.h) dv/top/top.vlt $(TOP_BUILD)/pkg_regs.h \
  $(wildcard rtl/*.sv rtl/*.f)

$(TOP_BUILD)/obj/Vflm_top.mk: $(TOP_DEPS) scripts/coverage_hook.cpp
	$(TOP_VERILATE) --coverage-line --coverage-user --Mdir $(@D) $(TOP_RTL) scripts/coverage_hook.cpp \
	  -CFLAGS "$(TOP_CFLAGS) -DCOVERAGE_WRAP_FINAL" -LDFLAGS "-lz -Wl,--wrap=_ZN8Vflm_top5finalEv"

$(TOP_BIN): $(TOP_BUILD)/obj/Vflm_top.mk top-force
	+$(MAKE) --no-print-directory -C $(@D) -f Vflm_top.mk $(TOP_COMPILE_JOBS)

# A copy of the design with one compare bit stuck at 0, for top/selftest_stuck_bit.
# It is built without coverage, so that run adds no coverage data.
TOP_STUCK := $(TOP_BUILD)/stuck
TOP_STUCK_BIN := $(TOP_STUCK)/obj/tb_top

$(TOP_STUCK)/obj/Vflm_top.mk: $(TOP_DEPS) dv/top/stuck_copy.sh
	sh dv/top/stuck_copy.sh $(TOP_STUCK)
	$(TOP_VERILATE) --Mdir $(@D) -f $(TOP_STUCK)/rtl/flm_top.f -CFLAGS "$(TOP_CFLAGS)" -LDFLAGS "-lz"

# The copy links the harness and run-time objects of the main build, which do not depend
# on the design. They are copied after Verilator has written the copy's makefile, so they
# are newer than it and are not compiled again. The copy is therefore linked again on
# every build.
TOP_SHARED_OBJS := $(notdir $(TOP_CPP:.cpp=.o)) verilated.o verilated_dpi.o verilated_vpi.o \
  verilated_threads.o

$(TOP_STUCK_BIN): $(TOP_STUCK)/obj/Vflm_top.mk $(TOP_BIN) top-force
	cp $(addprefix $(TOP_BUILD)/obj/,$(TOP_SHARED_OBJS)) $(@D)
	+$(MAKE) --no-print-directory -C $(@D) -f Vflm_top.mk $(TOP_COMPILE_JOBS)

top-build: $(TOP_BIN) $(TOP_STUCK_BIN) top-progs

# RUNS
# Every test writes its own log and data folder, so the tests can run in parallel
# (make -j). A log without a result line gets a FAIL line.
TOP_TIMEOUT ?= 900
TOP_DAT := $(TOP_BUILD)/dat
TOP_LOGS := $(TOP_TESTS:%=$(TOP_BUILD)/%.txt)
TOP_RUN_DEPS ?= top-build
TOP_PATHS = $(if $(TOP_SLOTS),"+slot0=$(TOP_SLOTS):0" "+slot1=$(TOP_SLOTS):128") $(if $(TOP_CMD),"+cmd=$(TOP_CMD)") \
  $(if $(TOP_PAGE_PARITY),"+parity=$(TOP_PAGE_PARITY)") $(if $(TOP_ERROR_BURST),"+error_burst=$(TOP_ERROR_BURST)") \
  $(if $(TOP_SPLIT_FLAG),"+split_flag=$(TOP_SPLIT_FLAG)") $(if $(TOP_SPLIT_N),"+split_n=$(TOP_SPLIT_N)") \
  $(if $(TOP_DONE),"+done=$(TOP_DONE)") \
  $(if $(TOP_DONE_N),"+done_n=$(TOP_DONE_N)") $(if $(TOP_RELEASE_BAD),"+release_bad=$(TOP_RELEASE_BAD)")
TOP_RUN = ./$(TOP_BIN) +progs=$(TOP_PROG_DIR) +out=$(TOP_BUILD) $(TOP_PATHS)

$(TOP_LOGS): $(TOP_BUILD)/%.txt: $(TOP_RUN_DEPS)
	@rm -rf $(TOP_DAT)/$* && mkdir -p $(TOP_DAT)/$*
	@COVERAGE_DAT=$(TOP_DAT)/$* timeout $(TOP_TIMEOUT) $(TOP_RUN) +test=$* +seed=$(TOP_SEED) > $@ 2>&1; \
	status=$$?; \
	if [ $$status -eq 124 ]; then echo "top/$*: FAIL (wall-clock time-out after $(TOP_TIMEOUT) s)" >> $@; \
	elif ! grep -q "^top/$*:" $@; then echo "top/$*: FAIL no result line (exit status $$status)" >> $@; fi

top-test: $(TOP_LOGS)
	@pass=0; fail=0; \
	for t in $(TOP_TESTS); do \
	  grep -E '^(mismatch-to-pin|rollback with|undo-logging|guardian flag|release bound|CAN FD)' $(TOP_BUILD)/$$t.txt; \
	  line=$$(grep "^top/$$t:" $(TOP_BUILD)/$$t.txt | tail -1); \
	  if [ -z "$$line" ]; then line="top/$$t: FAIL no result line"; fi; \
	  echo "$$line"; \
	  case "$$line" in *": PASS"*) pass=$$((pass + 1));; *) fail=$$((fail + 1));; esac; \
	done; \
	echo "top: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# Seed by seed, so that no test runs at two seeds at once, because a test's VCD capture
# has one name in the build folder.
TOP_SEED_LOGS := $(foreach s,$(TOP_SEEDS),$(TOP_SEED_TESTS:%=$(TOP_BUILD)/seeds/%.seed$(s).txt))

$(TOP_SEED_LOGS): $(TOP_BUILD)/seeds/%.txt:
	@mkdir -p $(@D)
	@test=$(basename $*); \
	timeout $(TOP_TIMEOUT) $(TOP_RUN) +test=$$test +seed=$(subst .seed,,$(suffix $*)) > $@ 2>&1; \
	if [ $$? -eq 124 ]; then echo "top/$$test: FAIL (wall-clock time-out after $(TOP_TIMEOUT) s)" >> $@; fi

top-seeds: top-build
	@rm -rf $(TOP_BUILD)/seeds
	@$(MAKE) --no-print-directory -j $(JOBS) $(TOP_SEED_LOGS)
	@fail=0; \
	for s in $(TOP_SEEDS); do \
	  for t in $(TOP_SEED_TESTS); do \
	    line=$$(grep "^top/$$t:" $(TOP_BUILD)/seeds/$$t.seed$$s.txt | tail -1); \
	    echo "seed $$s $${line:-top/$$t: FAIL no result line}"; \
	    case "$$line" in *": PASS"*) ;; *) fail=$$((fail + 1));; esac; \
	  done; \
	done; \
	echo "top-seeds: $$fail failed"; \
	[ $$fail -eq 0 ]

# The harness against a stand-in of wires, without the block
top-selftest: top-build
	./$(TOP_BIN) +test=selftest +progs=$(TOP_PROG_DIR) +out=$(TOP_BUILD) +seed=$(TOP_SEED)
