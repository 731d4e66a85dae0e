# ============================================================================
# syn.mk  Synthesis and pre-layout timing targets
# ============================================================================

# One scheduler alone maps to about 250,000 cells, so the whole top is too
# large for a 2-core machine. synth runs every unit from one config and SDC,
# once per build where the build changes the unit's parameters.
SYN_UNITS_direct   := host_port decode extent_mgr qos tracker sched bank_timing refresh \
                      phy_if datapath scrub regs
SYN_UNITS_switched := host_port decode qos tracker scrub regs
SYN_DESIGNS        := $(addprefix direct/,$(SYN_UNITS_direct)) \
                      $(addprefix switched/,$(SYN_UNITS_switched))
SYN_TOPS           := direct switched
SYN_JOBS           ?= 2

.PHONY: synth synth-top $(addprefix synth/,$(SYN_DESIGNS) $(SYN_TOPS))

synth:
	@$(MAKE) --no-print-directory -f syn/syn.mk -k -j $(SYN_JOBS) $(addprefix synth/,$(SYN_DESIGNS)); \
	  syn/scripts/summary.sh $(SYN_DESIGNS)

# Whole tops, for a machine with the memory and time for them
synth-top:
	@$(MAKE) --no-print-directory -f syn/syn.mk -k $(addprefix synth/,$(SYN_TOPS)); \
	  syn/scripts/summary.sh $(SYN_TOPS)

$(addprefix synth/,$(SYN_DESIGNS) $(SYN_TOPS)): synth/%:
	@syn/scripts/synth.sh $(subst /, ,$*)

# ---- Layout ----
# Units that meet timing in make synth are laid out, one at a time, each from
# the same config and SDC. A unit past 40,000 cells is laid out at reduced
# sizes set by its parameters.
PNR_DESIGNS ?= direct/refresh direct/scrub switched/scrub direct/datapath direct/phy_if
PNR_CORES   ?= 2

.PHONY: pnr $(addprefix pnr/,$(PNR_DESIGNS))

pnr:
	@$(MAKE) --no-print-directory -f syn/syn.mk -k $(addprefix pnr/,$(PNR_DESIGNS)); \
	  python3 syn/scripts/pnr_check.py build/syn $(PNR_DESIGNS)

# A flow that stops leaves reports missing, which the check reports as a failure
$(addprefix pnr/,$(PNR_DESIGNS)): pnr/%:
	@mkdir -p build/syn
	@echo "pnr: $*"
	@unset MAKEFLAGS MFLAGS MAKELEVEL; export TMPDIR=/tmp; \
	make --no-print-directory -f "$(FLOW_HOME)/Makefile" DESIGN_CONFIG="$(CURDIR)/syn/config.mk" \
	  EPM_BUILD=$(word 1,$(subst /, ,$*)) EPM_UNIT=$(word 2,$(subst /, ,$*)) NUM_CORES=$(PNR_CORES) \
	  > build/syn/pnr_$(subst /,_,$*).log 2>&1 || \
	  echo "pnr: $* stopped, see build/syn/pnr_$(subst /,_,$*).log"

# ---- Gate-level check ----
# Outside CI. The direct build is synthesized to Yosys's generic cells at the
# reduced size set of the design package (EPM_SIZE_REDUCED). The same
# testbench, without binds and with an empty probe, is built around the
# netlist and around the RTL at the same sizes as its control.
GATE_DIR      := build/gate
GATE_NETLIST  := $(GATE_DIR)/epm_direct_top.v
GATE_MACROS   := syn/macros/fakeregfile_32x46.v syn/macros/fakeregfile_64x64.v \
                 syn/macros/fakeregfile_128x64.v
GATE_TB       := $(DV_ENV) $(DV_TESTS) dv/tb/epm_tb_dram.sv syn/gate/epm_tb_probe.sv \
                 dv/cover/epm_cover_host.sv dv/tb/tb_direct.sv
GATE_DEFINES  := -DEPM_SIZE_REDUCED
GATE_VFLAGS   := --binary --timing --assert -Wall --x-initial unique -j $(JOBS) $(GATE_DEFINES) \
                 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -Idv/tb --timescale 1ps/1fs \
                 rtl/lint/waivers.vlt syn/gate/netlist.vlt --top-module tb_direct
GATE_PKGS     := rtl/pkg/epm_pkg.sv rtl/pkg/epm_reg_pkg.sv
GATE_RTL      := $(shell cat rtl/epm_direct.f)
GATE_TEST     ?= +test=random +requests=400 +verilator+seed+1101 $(TOP_RUN)
GATE_LIMIT    ?= 14400

.PHONY: gate-netlist gate-sim gate-control gate-reset

gate-netlist: $(GATE_NETLIST)

$(GATE_NETLIST): $(GATE_RTL) syn/gate/macro_stubs.sv syn/gate/synth.ys
	@mkdir -p $(GATE_DIR)
	@start=$$(date +%s); \
	$(YOSYS) -q -l $(GATE_DIR)/synth.log -s syn/gate/synth.ys > /dev/null; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -ne 0 ]; then rm -f $@; echo "gate: synthesis failed after $${seconds}s, see $(GATE_DIR)/synth.log"; exit 1; fi; \
	echo "gate: netlist $@ ($${seconds}s, $$(grep -o '[0-9.]* MB peak' $(GATE_DIR)/synth.log | tail -1)), $$(awk '$$2 == "cells" {count = $$1} END {print count}' $(GATE_DIR)/stat.txt) cells"

# One build per design, each with the same testbench and flags
define gate_build_rule
$(GATE_DIR)/$(1)/Vtb_direct: $(2) $(GATE_TB) syn/gate/netlist.vlt
	@mkdir -p $(GATE_DIR)/$(1)
	@start=$$$$(date +%s); \
	$(VERILATOR) $(GATE_VFLAGS) -Mdir $(GATE_DIR)/$(1) $(2) $(GATE_TB) > $(GATE_DIR)/$(1).build.log 2>&1; \
	status=$$$$?; seconds=$$$$(( $$$$(date +%s) - start )); \
	if [ $$$$status -eq 0 ]; then touch $$@; echo "build: gate $(1) ($$$${seconds}s)"; \
	else rm -f $$@; echo "build: gate $(1) failed after $$$${seconds}s, see $(GATE_DIR)/$(1).build.log"; fi
endef
$(eval $(call gate_build_rule,netlist,$(GATE_PKGS) $(GATE_NETLIST) $(GATE_MACROS)))
$(eval $(call gate_build_rule,rtl,$(GATE_RTL)))

# The two builds run one after the other, to bound memory
$(GATE_DIR)/netlist/Vtb_direct: | $(GATE_DIR)/rtl/Vtb_direct

# The RTL control runs first, and a netlist run counts only beside its pass.
# gate-control runs the control alone.
gate_run = RESULTS=$(GATE_DIR)/results dv/run_test.sh gate_$(1) "" $(GATE_LIMIT) \
             $(GATE_DIR)/$(1).build.log "$(GATE_DIR)/$(1)/Vtb_direct $(GATE_TEST)"

gate-control: $(GATE_DIR)/rtl/Vtb_direct
	@$(call gate_run,rtl); grep -q '^PASS' $(GATE_DIR)/results/gate_rtl.result

gate-sim: $(GATE_DIR)/rtl/Vtb_direct $(GATE_DIR)/netlist/Vtb_direct
	@$(call gate_run,rtl); $(call gate_run,netlist); \
	grep -q '^PASS' $(GATE_DIR)/results/gate_rtl.result && \
	grep -q '^PASS' $(GATE_DIR)/results/gate_netlist.result

# Icarus starts every net and flop of the netlist at X. A netlist with an
# initial value would hide that, so one fails the check.
gate-reset: $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)/reset
	@if grep -nE '^\s*initial\b' $(GATE_NETLIST) > $(GATE_DIR)/reset/initial.txt; then \
	  echo "FAIL   gate-reset (the netlist sets initial values, see $(GATE_DIR)/reset/initial.txt)"; exit 1; fi
	@start=$$(date +%s); \
	iverilog -g2012 $(GATE_DEFINES) -o $(GATE_DIR)/reset/tb.vvp $(GATE_PKGS) $(GATE_NETLIST) $(GATE_MACROS) \
	  syn/gate/tb_gate_reset.sv > $(GATE_DIR)/reset/build.log 2>&1 || \
	  { echo "FAIL   gate-reset (Icarus build failed, see $(GATE_DIR)/reset/build.log)"; exit 1; }; \
	vvp -n $(GATE_DIR)/reset/tb.vvp > $(GATE_DIR)/reset/run.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	grep '^gate-reset:' $(GATE_DIR)/reset/run.log; \
	if grep -q '^gate-reset: PASS' $(GATE_DIR)/reset/run.log; then echo "PASS   gate-reset ($${seconds}s)"; \
	else echo "FAIL   gate-reset ($${seconds}s, see $(GATE_DIR)/reset/run.log)"; exit 1; fi
