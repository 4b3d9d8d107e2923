SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
RUMUR ?= rumur
PYTHON ?= python3

# Yosys's abc can hang with a long TMPDIR.
export TMPDIR := /tmp

TOP := flm_top
TOP_F := rtl/flm_top.f
UNITS := $(sort $(notdir $(patsubst %/,%,$(wildcard dv/unit/*/))))
MODELS := $(wildcard dv/model/*.m)
KNOWN_FAILURES := dv/known_failures.txt
TEST_DIR := $(BUILD)/test

.PHONY: all lint lint-verilator lint-slang elab test unit-tests top-tests model synth mutants \
  mutants-draw clean
.PHONY: formal
.PHONY: coverage ci

all: lint test elab

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) -Wall --lint-only --top-module $(TOP) rtl/lint_waivers.vlt -f $(TOP_F)

lint-slang:
	$(SLANG) --top $(TOP) -Werror -f $(TOP_F)

# ELABORATION CHECKS
elab:
	@mkdir -p $(BUILD)/elab
	BUILD=$(BUILD) $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# TESTS
# Every unit testbench and every top-level test prints one result line, and
# the summary moves the tests listed in $(KNOWN_FAILURES) to their own count.
TOP_BUILD ?= $(BUILD)/top
-include dv/top/top.mk

# GATE-LEVEL CHECKS (outside CI)
-include dv/gl/gl.mk

# One build per testbench, with assertions, line coverage and cover points, gives the
# results of the test target and the data of the coverage target. The mutants start from
# the objects of the unit testbenches. Units and top-level tests share JOBS slots. Result
# lines go to $(TEST_DIR)/results.txt in a fixed order, with the measurement lines of the
# top-level tests.
# Unit testbenches at seeds that once failed, named <unit>_seed<n>. Each runs on the
# objects of its testbench's own build, so it waits for that run.
UNIT_SEED_TESTS := comparator_seed2 comparator_seed7
UNIT_LOGS := $(UNITS:%=$(TEST_DIR)/unit/%.txt) $(UNIT_SEED_TESTS:%=$(TEST_DIR)/unit/%.txt)
$(foreach t,$(UNIT_SEED_TESTS),$(eval $(TEST_DIR)/unit/$(t).txt: $(TEST_DIR)/unit/$(firstword $(subst _seed, ,$(t))).txt))
TOP_TEST_LINES := ^(mismatch-to-pin|rollback with|undo-logging|release bound|CAN FD)

.PHONY: test-run test-results
test-run:
	@rm -rf $(TEST_DIR) $(TOP_DAT) $(TOP_LOGS)
	@mkdir -p $(TEST_DIR)/unit $(TEST_DIR)/dat
	@$(MAKE) --no-print-directory -k -j $(JOBS) test-results \
	  TOP_RUN_DEPS=$(TEST_DIR)/top-build.ok > $(TEST_DIR)/make.log 2>&1; true
	@for u in $(UNITS) $(UNIT_SEED_TESTS); do \
	  cat $(TEST_DIR)/unit/$$u.txt 2>/dev/null || echo "unit/$$u: FAIL no result line"; \
	done > $(TEST_DIR)/results.txt
	@if [ -f $(TEST_DIR)/top-build.ok ]; then \
	  for t in $(TOP_TESTS); do \
	    grep -E '$(TOP_TEST_LINES)' $(TOP_BUILD)/$$t.txt; \
	    line=$$(grep "^top/$$t:" $(TOP_BUILD)/$$t.txt | tail -1); \
	    echo "$${line:-top/$$t: FAIL no result line}"; \
	  done; \
	else \
	  echo "top/build: FAIL (build error, $(TEST_DIR)/top-build.log)"; \
	fi >> $(TEST_DIR)/results.txt 2>/dev/null

# Longest first: the harness, then the unit testbenches, then the top-level tests
test-results: $(TEST_DIR)/top-build.ok $(UNIT_LOGS) $(TOP_LOGS)

$(TEST_DIR)/top-build.ok:
	+@$(MAKE) --no-print-directory top-build > $(TEST_DIR)/top-build.log 2>&1
	@touch $@

$(UNIT_LOGS): $(TEST_DIR)/unit/%.txt:
	+@scripts/unit_test.sh $* $(SEED) $(BUILD)/unit $(TEST_DIR)/dat/unit_$*.dat > $@; true

test: test-run
	@cat $(TEST_DIR)/results.txt
	@scripts/test_summary.sh $(TEST_DIR)/results.txt $(KNOWN_FAILURES)

unit-%:
	@mkdir -p $(TEST_DIR)/dat
	scripts/unit_test.sh $* $(SEED) $(BUILD)/unit $(TEST_DIR)/dat/unit_$*.dat

# PROTOCOL MODELS (outside CI)
model:
	@mkdir -p $(BUILD)/model
	@set -e; for m in $(MODELS); do \
	  name=$$(basename $$m .m); \
	  echo "model: $$name"; \
	  $(RUMUR) --output $(BUILD)/model/$$name.c $$m; \
	  cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  $(BUILD)/model/$$name; \
	done

# SYNTHESIS
# Setup is timed at the slow corner and hold at the fast one, in parallel
# with the port-path check, which takes its allowed paths from the table in
# the specification and fails the target last.
synth:
	@mkdir -p $(BUILD)/synth
	@rm -f $(BUILD)/synth/flm_top.v $(BUILD)/synth/area_units.txt $(BUILD)/synth/sta_* \
	  $(BUILD)/synth/port_*
	BUILD=$(BUILD) $(YOSYS) -q -l $(BUILD)/synth/yosys.log -c syn/synth.tcl
	@cat $(BUILD)/synth/area_units.txt
	BUILD=$(BUILD) openroad -no_init -no_splash -exit syn/hold.tcl > $(BUILD)/synth/hold.log 2>&1
	@grep -E '^(worst slack|\[INFO RSZ-00(32|33)\])' $(BUILD)/synth/hold.log
	$(SLANG) -DSYNTHESIS -f $(TOP_F) --top $(TOP) --ast-json $(BUILD)/synth/flm_top_ast.json \
	  > $(BUILD)/synth/slang.log
	$(PYTHON) syn/port_paths.py doc/interface.rst $(BUILD)/synth/flm_top_ast.json \
	  $(BUILD)/synth/port_allowed.txt
	@BUILD=$(BUILD) sta -no_init -no_splash -exit syn/port_paths.tcl \
	  > $(BUILD)/synth/port_paths.log 2>&1 & \
	for corner in slow fast; do \
	  STA_CORNER=$$corner BUILD=$(BUILD) sta -no_init -no_splash -exit syn/sta.tcl \
	    > $(BUILD)/synth/sta_$$corner.log 2>&1 & \
	done; wait
	@for corner in slow fast; do \
	  echo "$$corner corner:"; \
	  sed -n '/^unit /,/^$$/p' $(BUILD)/synth/sta_$$corner.rpt 2>/dev/null; \
	done
	@setup=$$(sed -n 's/^sta: slow wns \([^ ]*\) .*/\1/p' $(BUILD)/synth/sta_slow.log); \
	hold=$$(sed -n 's/^sta: fast wns \([^ ]*\) .*/\1/p' $(BUILD)/synth/sta_fast.log); \
	if [ -z "$$setup" ] || [ -z "$$hold" ]; then \
	  echo "synth: the timing could not be computed, see $(BUILD)/synth/sta_*.log"; \
	  exit 1; \
	fi; \
	echo "synth: setup WNS $$setup ns at slow corner, hold WNS $$hold ns at fast corner"; \
	case "$$setup$$hold" in *-*) echo "synth: FAIL (negative slack)"; exit 1;; esac
	@cat $(BUILD)/synth/port_paths.log
	@grep -q '^port paths: [0-9]* output bits, [0-9]* paths checked, 0 violations$$' \
	  $(BUILD)/synth/port_paths.log

# FORMAL
# Every proof prints one result line. An undecided proof fails like a refuted one.
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard formal/*.sby))))

# Half the job slots, at least one. The proofs run beside the tests in make ci, and the
# commit buffer's two long tasks then start together on four slots or more.
FORMAL_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))

formal:
	@mkdir -p $(BUILD)/formal
	@FORMAL_JOBS=$(FORMAL_JOBS) VERILATOR=$(VERILATOR) formal/run_proof.sh $(abspath $(BUILD))/formal \
	  $(FORMAL_PROOFS) | tee $(BUILD)/formal/results.txt
	@test "$$(grep -c ': PASS' $(BUILD)/formal/results.txt)" -eq $(words $(FORMAL_PROOFS))

# LAYOUT (outside CI)
# The stock OpenROAD flow works in its own folder, and the checker reads the
# final reports of that folder. PNR_SIZE=reduced lays out flm_top_reduced, and
# PNR_SIZE=unit lays out the unit PNR_UNIT, each in a folder of its own.
# pnr-units lays out every unit, PNR_JOBS at a time, and checks them all.
PNR_SIZE ?= full
PNR_UNITS := regs lockstep_shell comparator selftest fault mode_ctrl tcm_tap undo_log \
  ckpt_ctrl slot_store rollback commit_buf can_guardians synchronizers
PNR_JOBS ?= 2
ifeq ($(PNR_SIZE),reduced)
PNR_DESIGN := flm_top_reduced
PNR_WORK ?= $(abspath $(BUILD))/pnr_reduced
else ifeq ($(PNR_SIZE),full)
PNR_DESIGN := flm_top
PNR_WORK ?= $(abspath $(BUILD))/pnr
else ifeq ($(PNR_SIZE),unit)
ifeq ($(filter $(PNR_UNIT),$(PNR_UNITS)),)
$(error PNR_UNIT must be one of $(PNR_UNITS))
endif
PNR_DESIGN := flm_$(PNR_UNIT)
PNR_WORK ?= $(abspath $(BUILD))/pnr_unit/$(PNR_UNIT)
else
$(error PNR_SIZE must be full, reduced or unit, not $(PNR_SIZE))
endif
PNR_LOGS = $(PNR_WORK)/logs/ihp-sg13g2/$(PNR_DESIGN)/base
PNR_REPORTS = $(PNR_WORK)/reports/ihp-sg13g2/$(PNR_DESIGN)/base
PNR_RESULTS = $(PNR_WORK)/results/ihp-sg13g2/$(PNR_DESIGN)/base
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
  WORK_HOME=$(PNR_WORK) PNR_SIZE=$(PNR_SIZE) PNR_UNIT=$(PNR_UNIT)
PNR_CHECK = $(PYTHON) syn/pnr/check_reports.py --name pnr/$(PNR_DESIGN)

.PHONY: pnr pnr-grt pnr-check pnr-gl pnr-clean pnr-units

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FAIL (FLOW_HOME is not set)"; exit 1; }
	$(PNR_FLOW) finish
	$(PNR_CHECK) $(PNR_LOGS) $(PNR_REPORTS)

# pnr-grt stops after global routing, so its congestion can be read by layer
# before the detailed route. make pnr continues from its results.
pnr-grt:
	@test -n "$(FLOW_HOME)" || { echo "pnr-grt: FAIL (FLOW_HOME is not set)"; exit 1; }
	$(PNR_FLOW) grt
	@sed -n '/^Final congestion report/,/^Total/p' $(PNR_LOGS)/5_1_grt.log

pnr-check:
	$(PNR_CHECK) $(PNR_LOGS) $(PNR_REPORTS)

# Every unit runs to the end even when another fails, and the checks of all
# of them decide the target.
pnr-units:
	@mkdir -p $(BUILD)/pnr_unit
	-@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(PNR_UNITS:%=pnr-unit-%)
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory -s pnr-check PNR_SIZE=unit PNR_UNIT=$$unit || status=1; \
	done; exit $$status

pnr-unit-%:
	@mkdir -p $(BUILD)/pnr_unit
	@$(MAKE) --no-print-directory pnr PNR_SIZE=unit PNR_UNIT=$* > $(BUILD)/pnr_unit/$*.log 2>&1

# The gate-level checks on the routed netlist, with their own models folder
pnr-gl:
	$(MAKE) gl-sim GL_NETLIST=$(PNR_RESULTS)/6_final.v GL_BUILD=$(PNR_WORK)/gl
	$(MAKE) gl-reset GL_NETLIST=$(PNR_RESULTS)/6_final.v GL_BUILD=$(PNR_WORK)/gl

pnr-clean:
	rm -rf $(PNR_WORK)

# COVERAGE
# The report reads the data of the test run, and fails on the figure, on a missed cover
# point that the verification notes do not allow, on a step that cannot run and on a
# failed test that is not a known failure.
.PHONY: coverage-report
coverage: test-run
	@$(MAKE) --no-print-directory coverage-report

coverage-report:
	@scripts/coverage.sh $(TEST_DIR) $(TOP_DAT) $(BUILD)/coverage $(KNOWN_FAILURES)

# MUTANTS
mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS) --build $(BUILD)

# CI
# The proofs start first and run beside the other stages. The other stages run at a
# lower priority, so that a proof keeps its share of the cores and its time-out
# still means what it says on two cores. Every stage prints its own lines and its
# time, and the run fails at the end if any stage failed.
CI_STAGES := lint elab test mutants coverage-report

ci:
	@mkdir -p $(BUILD)/ci
	@start=$$(date +%s); \
	{ $(MAKE) --no-print-directory formal; status=$$?; \
	  echo "ci: formal took $$(( $$(date +%s) - start )) s, beside the other stages"; \
	  exit $$status; } > $(BUILD)/ci/formal.log 2>&1 & formal=$$!; \
	failed=; \
	for stage in $(CI_STAGES); do \
	  begin=$$(date +%s); \
	  nice -n 10 $(MAKE) --no-print-directory $$stage || failed="$$failed $$stage"; \
	  echo "ci: $$stage took $$(( $$(date +%s) - begin )) s"; \
	done; \
	wait $$formal || failed="$$failed formal"; \
	cat $(BUILD)/ci/formal.log; \
	echo "ci: $$(( $$(date +%s) - start )) s on $(JOBS) job slots"; \
	if [ -n "$$failed" ]; then echo "ci: FAIL in$$failed"; exit 1; fi; \
	echo "ci: PASS"

clean:
	rm -rf $(BUILD)
