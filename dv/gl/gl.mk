# GATE-LEVEL CHECKS (outside CI)
# gl-sim runs one top-level test on a netlist in Verilator, and gl-reset
# starts the netlist from X in Icarus. GL_NETLIST names the netlist, by
# default the one of make synth. The routed netlist of make pnr is the flow's
# 6_final.v (make pnr-gl runs both checks on it).
GL_BUILD ?= $(BUILD)/gl
GL_NETLIST ?= $(BUILD)/synth/flm_top.v
GL_TEST ?= lockstep
GL_SEED ?= 1
GL_TIMEOUT ?= 7200

GL_PDK = $(PDK_ROOT)/ihp-sg13g2/libs.ref
GL_STDCELL_V = $(GL_PDK)/sg13g2_stdcell/verilog
GL_SRAM_V = $(GL_PDK)/sg13g2_sram/verilog
GL_SRAM_MODELS = $(GL_SRAM_V)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  $(GL_SRAM_V)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
GL_CPP := $(filter-out dv/top/hier.cpp,$(wildcard dv/top/*.cpp)) dv/gl/hier_gl.cpp
GL_BIN := $(GL_BUILD)/obj/tb_top
# VPI name of a tile's array in the PDK's single-port macro model
GL_TILE_ARRAY = i_SRAM_1P_behavioral_bm_bist.memory

.PHONY: gl-sim gl-reset gl-force

$(GL_NETLIST):
	@echo "gl: no netlist at $@, run make synth or set GL_NETLIST"; exit 1

# The netlist path is recorded, so that a different netlist rebuilds the models.
$(GL_BUILD)/netlist.path: gl-force
	@mkdir -p $(@D)
	@echo '$(abspath $(GL_NETLIST))' | cmp -s - $@ || echo '$(abspath $(GL_NETLIST))' > $@

# The testbenches instantiate flm_top, and the layout of the reduced size has
# a top of its own name with the same ports, so the netlist is read through a
# copy whose top is renamed.
GL_TOP_NETLIST = $(GL_BUILD)/netlist/flm_top.v
$(GL_TOP_NETLIST): $(GL_NETLIST) $(GL_BUILD)/netlist.path
	@mkdir -p $(@D)
	sed 's/^module flm_top_reduced *(/module flm_top(/' $(GL_NETLIST) > $@

# VERILATOR
$(GL_BUILD)/flm_top_netlist.v: $(GL_TOP_NETLIST) dv/gl/gl_netlist.tcl
	GL_NETLIST=$(GL_TOP_NETLIST) GL_OUT=$(GL_BUILD) $(YOSYS) -q -l $(GL_BUILD)/netlist.log -c dv/gl/gl_netlist.tcl

$(GL_BUILD)/pkg_regs.h: rtl/flm_pkg.sv dv/top/pkg_regs.sh
	@mkdir -p $(@D)
	sh dv/top/pkg_regs.sh $< > $@

$(GL_BIN): $(GL_BUILD)/flm_top_netlist.v dv/gl/flm_top.sv dv/gl/gl.vlt rtl/flm_pkg.sv $(GL_CPP) \
  $(wildcard dv/top/*.h) $(GL_BUILD)/pkg_regs.h
	$(VERILATOR) --cc --exe --build --vpi -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique --top-module flm_top --Mdir $(GL_BUILD)/obj -o tb_top \
	  +define+FUNCTIONAL rtl/flm_pkg.sv dv/gl/flm_top.sv $(GL_BUILD)/flm_top_netlist.v \
	  $(GL_SRAM_MODELS) -y $(GL_SRAM_V) dv/gl/gl.vlt $(GL_CPP) \
	  -CFLAGS "-O1 -std=c++17 -I$(CURDIR)/dv/top -I$(abspath $(GL_BUILD)) -I$(CURDIR)/include" \
	  -LDFLAGS "-lz" > $(GL_BUILD)/verilator.log 2>&1 \
	  || { tail -20 $(GL_BUILD)/verilator.log; exit 1; }

gl-sim: $(GL_BIN) top-progs
	@slots=$$(sed 's|.*|TOP.flm_top.u_netlist.&.$(GL_TILE_ARRAY)|' $(GL_BUILD)/slots.txt | paste -sd+); \
	if [ -z "$$slots" ]; then \
	  echo "gl-sim: $(GL_TEST): FAIL no checkpoint slot macros found in $(GL_NETLIST)"; exit 1; \
	fi; \
	start=$$(date +%s); \
	timeout $(GL_TIMEOUT) ./$(GL_BIN) +test=$(GL_TEST) +progs=$(TOP_PROG_DIR) +out=$(GL_BUILD) +seed=$(GL_SEED) \
	  "+slots=$$slots" > $(GL_BUILD)/$(GL_TEST).txt 2>&1; \
	status=$$?; \
	line=$$(grep "^top/$(GL_TEST):" $(GL_BUILD)/$(GL_TEST).txt | tail -1); \
	if [ -z "$$line" ]; then line="top/$(GL_TEST): FAIL no result line (exit status $$status)"; fi; \
	grep -E '^  (FAIL|\[cycle)' $(GL_BUILD)/$(GL_TEST).txt | head -20; \
	echo "gl-sim: $${line#top/} in $$(( $$(date +%s) - start )) s ($(GL_NETLIST))"; \
	echo "gl-sim: zero-delay and two-state, so neither timing nor X propagation is checked"; \
	case "$$line" in *": PASS"*) exit 0;; *) exit 1;; esac

# ICARUS FROM X
$(GL_BUILD)/fields/reset_x_fields: dv/gl/reset_x_fields.sv rtl/flm_pkg.sv
	@mkdir -p $(@D)
	$(VERILATOR) --binary -Wno-fatal --top-module reset_x_fields --Mdir $(@D) -o reset_x_fields \
	  rtl/flm_pkg.sv dv/gl/reset_x_fields.sv > $(@D)/verilator.log 2>&1 || { tail -20 $(@D)/verilator.log; exit 1; }

$(GL_BUILD)/reset_x_fields.svh: $(GL_BUILD)/fields/reset_x_fields
	$< > $@.log
	grep '^localparam' $@.log > $@

gl-reset: $(GL_TOP_NETLIST) $(GL_BUILD)/reset_x_fields.svh
	iverilog -g2012 -gno-specify -DFUNCTIONAL -o $(GL_BUILD)/tb_reset_x.vvp -I $(GL_BUILD) -s tb_reset_x \
	  dv/gl/tb_reset_x.sv $(GL_TOP_NETLIST) $(GL_STDCELL_V)/sg13g2_stdcell.v $(GL_STDCELL_V)/sg13g2_udp.v \
	  $(GL_SRAM_MODELS) -y $(GL_SRAM_V) -Y .v > $(GL_BUILD)/iverilog.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(GL_BUILD)/iverilog.log | head -20; exit 1; }
	@if grep -E 'expects [0-9]+ bit' $(GL_BUILD)/iverilog.log; then \
	  echo "gl-reset: FAIL port widths of the netlist differ from the package"; exit 1; \
	fi
	@timeout $(GL_TIMEOUT) vvp -n $(GL_BUILD)/tb_reset_x.vvp +netlist=$(GL_NETLIST) > $(GL_BUILD)/reset_x.txt 2>&1; \
	line=$$(grep '^gl-reset:' $(GL_BUILD)/reset_x.txt | tail -1); \
	if [ -z "$$line" ]; then line="gl-reset: FAIL no result line, see $(GL_BUILD)/reset_x.txt"; fi; \
	echo "$$line"; \
	case "$$line" in *": PASS"*) exit 0;; *) exit 1;; esac
