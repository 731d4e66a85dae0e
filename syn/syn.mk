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
PNR_DESIGNS ?= direct/refresh direct/scrub direct/datapath direct/phy_if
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
