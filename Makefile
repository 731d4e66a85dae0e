# ============================================================================
# Makefile  Lint, test, elaboration and model targets
# ============================================================================

SHELL      := /bin/bash
BUILD      := build
RESULTS    := $(BUILD)/results
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
JOBS       ?= $(shell nproc)
TEST_LIMIT ?= 900

VFLAGS     := --binary --timing --assert -Wall --x-initial unique -j $(JOBS) \
              -CFLAGS -O1 -Idv/tb rtl/lint/waivers.vlt

# Coverage runs use builds of their own under $(BUILD)/coverage, with
# assertions on. Sharing the test builds is not safe: the coverage counters
# split blocks that Verilator would otherwise order as one, which raises
# UNOPTFLAT and changes the settling of such loops (the datapath test fails
# a one-hot assertion of epm_pick_first when built with coverage).
COVER_FLAGS := --coverage-line --coverage-user -Wno-UNOPTFLAT
ifeq ($(COVERAGE),1)
VFLAGS     += $(COVER_FLAGS)
endif
BUILDS     := direct switched
direct_TOP   := epm_direct_top
switched_TOP := epm_switched_top

.PHONY: all lint test elab coverage formal model mutants mutants-draw clean unit top
all: lint test elab

# ---- Lint ----
lint:
	@set -e; for b in $(BUILDS); do \
	  top=$$( [ $$b = direct ] && echo $(direct_TOP) || echo $(switched_TOP) ); \
	  echo "lint: verilator -Wall $$b"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f rtl/epm_$$b.f --top-module $$top; \
	  echo "lint: slang $$b"; \
	  $(SLANG) -q -f rtl/epm_$$b.f --top $$top; \
	done

# ---- Elaboration ----
ELAB_CHECK := hierarchy -check -top TOP; proc; opt_clean; check -assert; \
              select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for b in $(BUILDS); do \
	  top=$$( [ $$b = direct ] && echo $(direct_TOP) || echo $(switched_TOP) ); \
	  echo "elab: yosys $$b"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$b.log \
	    -p "read_slang -f rtl/epm_$$b.f --top $$top; $(subst TOP,$$top,$(ELAB_CHECK))" \
	    > /dev/null || { echo "elab: $$b failed, see $(BUILD)/elab/$$b.log"; exit 1; }; \
	done

# ---- Tests ----
TB_UTIL    := dv/common/epm_tb_util_pkg.sv
UNIT_TESTS :=
TOP_BUILDS :=
TOP_TESTS  :=
include $(wildcard dv/unit/*/unit.mk dv/ddr5/unit.mk syn/unit.mk)
-include dv/top.mk

# Test-plan cover points and formal properties in both top-level builds
DV_BIND := dv/cover/epm_cover_host.sv dv/cover/epm_cover_core.sv dv/cover/epm_cover_bind.sv \
           formal/cdc_fifo/epm_cdc_fifo_props.sv formal/cdc_fifo/epm_cdc_fifo_bind.sv \
           formal/extent_mgr/epm_extent_mgr_props.sv formal/extent_mgr/epm_extent_mgr_bind.sv
direct_SRCS   += $(DV_BIND)
switched_SRCS += $(DV_BIND)

UNIT_RESULTS := $(patsubst %,$(RESULTS)/%.result,$(UNIT_TESTS))
TOP_RESULTS  := $(patsubst %,$(RESULTS)/%.result,$(TOP_TESTS))

define unit_rule
$(RESULTS)/$(1).result: $$($(1)_SRCS) rtl/lint/waivers.vlt
	@mkdir -p $(RESULTS) $(BUILD)/unit
	@RESULTS=$(RESULTS) dv/run_test.sh $(1) "$$($(1)_XFAIL)" $(TEST_LIMIT) \
	  "$(VERILATOR) $(VFLAGS) $$($(1)_FLAGS) --top-module $$($(1)_TOP) -Mdir $(BUILD)/unit/$(1) $$($(1)_SRCS)" \
	  "$(BUILD)/unit/$(1)/V$$($(1)_TOP) $$($(1)_ARGS) $(if $(COVERAGE),+verilator+coverage+file+$(RESULTS)/$(1).dat)"
endef
$(foreach t,$(UNIT_TESTS),$(eval $(call unit_rule,$(t))))

# A failed build removes the old binary, so that its tests fail instead of
# running a model of older sources.
define build_rule
$(BUILD)/top/$(1)/V$$($(1)_TB): $$($(1)_SRCS) rtl/lint/waivers.vlt
	@mkdir -p $(BUILD)/top
	@echo "build: $(1)"
	@$(VERILATOR) $(VFLAGS) $$($(1)_FLAGS) --top-module $$($(1)_TB) -Mdir $(BUILD)/top/$(1) \
	  $$($(1)_SRCS) > $(BUILD)/top/$(1).build.log 2>&1 || \
	  { echo "build: $(1) failed, see $(BUILD)/top/$(1).build.log"; rm -f $$@; }
endef
$(foreach b,$(TOP_BUILDS),$(eval $(call build_rule,$(b))))

define top_rule
$(RESULTS)/$(1).result: $(BUILD)/top/$$($(1)_BUILD)/V$$($$($(1)_BUILD)_TB)
	@mkdir -p $(RESULTS)
	@RESULTS=$(RESULTS) dv/run_test.sh $(1) "$$($(1)_XFAIL)" $(TEST_LIMIT) "" \
	  "$(BUILD)/top/$$($(1)_BUILD)/V$$($$($(1)_BUILD)_TB) $$($(1)_ARGS) \
	  $(if $(COVERAGE),+verilator+coverage+file+$(RESULTS)/$(1).dat)"
endef
$(foreach t,$(TOP_TESTS),$(eval $(call top_rule,$(t))))

unit: $(UNIT_RESULTS)
top: $(TOP_RESULTS)

test:
	@rm -rf $(RESULTS)
	@$(MAKE) --no-print-directory -k -j $(JOBS) unit top || true
	@dv/summary.sh $(RESULTS) $(UNIT_TESTS) $(TOP_TESTS)

# ---- Coverage ----
# Reruns every test on coverage builds, lists the runs that failed there, and
# merges their data
COVER_BUILD := $(BUILD)/coverage

coverage:
	@rm -rf $(COVER_BUILD)/results
	@$(MAKE) --no-print-directory -k -j $(JOBS) COVERAGE=1 BUILD=$(COVER_BUILD) unit top || true
	@dv/summary.sh $(COVER_BUILD)/results $(UNIT_TESTS) $(TOP_TESTS) | sed 's/^/coverage run: /' || true
	@verilator_coverage --write $(COVER_BUILD)/merged.dat $(COVER_BUILD)/results/*.dat
	@python3 dv/coverage/report.py $(COVER_BUILD)/merged.dat dv/coverage/exclusions.tsv \
	  doc/test_plan.rst

# ---- Formal ----
FORMAL_PROOFS := $(notdir $(patsubst %/,%,$(dir $(wildcard formal/*/*.sby))))

# A proof with tasks runs each of them, and fails if any fails
formal-%:
	@mkdir -p $(BUILD)/formal
	@mode="$$(awk '/^(mode|depth) / {printf "%s%s", sep, $$0; sep=", "}' formal/$*/$*.sby)"; \
	if sby -f --prefix $(BUILD)/formal/$* formal/$*/$*.sby > $(BUILD)/formal/$*.log 2>&1; then \
	  echo "PASS   formal $* ($$mode: $$(grep -o 'DONE.*' $(BUILD)/formal/$*.log | sort -u | paste -sd ' '))"; \
	else \
	  echo "FAIL   formal $* ($$mode: $$(grep -o 'DONE.*' $(BUILD)/formal/$*.log | sort -u | paste -sd ' '), see $(BUILD)/formal/$*.log)"; \
	  exit 1; \
	fi

formal:
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix formal-,$(FORMAL_PROOFS))

# ---- Mutants ----
# Units whose own tests pass; their rows of dv/mutants/mutants.tsv run here
MUTANT_UNITS ?= common regs decode qos tracker datapath sched host_port

mutants:
	@MUTANT_JOBS=$(JOBS) python3 dv/mutants/run.py $(MUTANT_UNITS)

# Adds rows until the table holds MUTANT_ROWS live ones. The table is then
# committed before the next run.
MUTANT_ROWS  ?= 30
MUTANT_DRAW  := --unit sched sched 'rtl/sched/*.sv' --unit sched sched 'rtl/refresh/*.sv' \
                --unit tracker tracker 'rtl/tracker/*.sv' --unit qos qos 'rtl/qos/*.sv' \
                --unit decode decode_extent 'rtl/decode/epm_[ce]*.sv' \
                --unit decode decode 'rtl/decode/epm_addr_decode.sv' \
                --unit datapath datapath 'rtl/datapath/*.sv' --unit datapath scrub 'rtl/scrub/*.sv' \
                --unit host_port host_port_direct 'rtl/host_port/*.sv' \
                --unit regs regs_direct 'rtl/regs/*.sv' \
                --unit common common_cdc_fifo 'rtl/common/epm_cdc_fifo.sv'

mutants-draw:
	@live=$$(python3 dv/mutants/run.py --live); \
	if [ $$live -lt $(MUTANT_ROWS) ]; then \
	  python3 dv/mutants/draw.py --count $$(( $(MUTANT_ROWS) - live )) \
	    --seed table-top-up-$$live $(MUTANT_DRAW); \
	else echo "mutants: $$live live rows, none drawn"; fi

# ---- Protocol models ----
-include model/model.mk
-include syn/syn.mk

clean:
	rm -rf $(BUILD)
