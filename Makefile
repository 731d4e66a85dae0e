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

# Wall-clock limit of one run, a guard against a hung run only, since every
# testbench has its own cycle watchdog. The longest runs took 250 CPU-seconds
# and more than 750 seconds on a loaded machine, and on two cores they share
# the machine with elaboration and the proofs.
TEST_LIMIT ?= 1800

# The C++ compiles of every build go through ccache where it is installed,
# so the Verilator runtime is compiled once and unchanged files are reused.
OBJCACHE   ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export OBJCACHE CCACHE_DIR

# Every test binary carries assertions and line and user coverage, so each
# run of make test leaves the coverage data that make coverage merges.
# COVERAGE=0 leaves the counters out, for runs that need no coverage data.
COVERAGE   ?= 1
# Code that runs once is compiled without optimization. With coverage its
# files hold every point's registration, and the top-level builds spent most
# of their time optimizing them. The optimization of the code that runs
# every cycle is chosen per build below.
VFLAGS     := --binary --timing --assert -Wall --x-initial unique -j $(JOBS) \
              -MAKEFLAGS OPT_SLOW=-O0 -Idv/tb rtl/lint/waivers.vlt
VLT_FILES  := rtl/lint/waivers.vlt
ifeq ($(COVERAGE),1)
VLT_FILES  += dv/coverage/tb_coverage.vlt
VFLAGS     += --coverage-line --coverage-user dv/coverage/tb_coverage.vlt
endif
BUILDS     := direct switched
direct_TOP   := epm_direct_top
switched_TOP := epm_switched_top

# CPU seconds in a file written by the shell's time keyword with
# TIMEFORMAT='%U %S'
cpu_of = $$(awk '{ printf "%.0f", $$1 + $$2 }' $(1))

.PHONY: all lint test elab coverage formal model mutants mutants-draw clean unit top
all: lint test elab

# ---- Lint ----
# One job per build and tool
LINT_JOBS := $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))

lint:
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(LINT_JOBS)

lint-verilator-%:
	@mkdir -p $(BUILD)/lint
	@start=$$(date +%s); TIMEFORMAT='%U %S'; \
	{ time $(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f rtl/epm_$*.f --top-module $($*_TOP) \
	  2>&3; } 3>&2 2> $(BUILD)/lint/verilator-$*.cpu; status=$$?; \
	echo "lint: verilator -Wall $* ($$(( $$(date +%s) - start ))s, $(call cpu_of,$(BUILD)/lint/verilator-$*.cpu) CPU-s)"; \
	exit $$status

lint-slang-%:
	@mkdir -p $(BUILD)/lint
	@start=$$(date +%s); TIMEFORMAT='%U %S'; \
	{ time $(SLANG) -q -f rtl/epm_$*.f --top $($*_TOP) 2>&3; } 3>&2 2> $(BUILD)/lint/slang-$*.cpu; \
	status=$$?; \
	echo "lint: slang $* ($$(( $$(date +%s) - start ))s, $(call cpu_of,$(BUILD)/lint/slang-$*.cpu) CPU-s)"; \
	exit $$status

# ---- Elaboration ----
# The script reaches Yosys in double quotes, so the $ of each cell type is
# escaped from the shell
ELAB_CHECK := hierarchy -check -top TOP; proc; opt_clean; check -assert; \
              select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr

elab:
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	@start=$$(date +%s); TIMEFORMAT='%U %S'; \
	{ time $(YOSYS) -q -l $(BUILD)/elab/$*.log \
	  -p "read_slang -f rtl/epm_$*.f --top $($*_TOP); $(subst TOP,$($*_TOP),$(ELAB_CHECK))" \
	  > /dev/null; } 2> $(BUILD)/elab/$*.cpu; status=$$?; \
	timing="$$(( $$(date +%s) - start ))s, $(call cpu_of,$(BUILD)/elab/$*.cpu) CPU-s"; \
	if [ $$status -eq 0 ]; then echo "elab: yosys $* ($$timing)"; \
	else echo "elab: $* failed after $$timing, see $(BUILD)/elab/$*.log"; exit 1; fi

# ---- Tests ----
TB_UTIL    := dv/common/epm_tb_util_pkg.sv
UNIT_TESTS :=
TOP_BUILDS :=
TOP_TESTS  :=
include $(wildcard dv/unit/*/unit.mk dv/ddr5/unit.mk syn/unit.mk)
-include dv/top.mk

# Test-plan cover points and formal properties in both top-level builds
DV_BIND := dv/cover/epm_cover_host.sv dv/cover/epm_cover_core.sv dv/cover/epm_cover_bind.sv \
           dv/cover/epm_cover_ports.sv dv/cover/epm_cover_ports_bind.sv \
           dv/cover/epm_cover_extent.sv dv/cover/epm_cover_extent_bind.sv \
           formal/cdc_fifo/epm_cdc_fifo_props.sv formal/cdc_fifo/epm_cdc_fifo_bind.sv \
           formal/extent_mgr/epm_extent_mgr_props.sv formal/extent_mgr/epm_extent_mgr_bind.sv \
           formal/tracker/epm_tracker_part_props.sv formal/tracker/epm_tracker_part_bind.sv \
           formal/age_matrix/epm_age_matrix_props.sv formal/age_matrix/epm_age_matrix_bind.sv \
           formal/refresh/epm_refresh_props.sv formal/refresh/epm_refresh_bind.sv \
           formal/sched_queue/epm_sched_queue_props.sv formal/sched_queue/epm_sched_queue_bind.sv \
           formal/sched_dir/epm_sched_dir_props.sv formal/sched_dir/epm_sched_dir_bind.sv
direct_SRCS   += $(DV_BIND)
switched_SRCS += $(DV_BIND)

# The longest runs start first, so that make -j does not end on one of them.
# The order is that of their CPU time in the last CI run.
LONG_TESTS := decode_clear_full direct_errlog_saturate direct_bandwidth_mixed \
              direct_lat_load_same_bank direct_lat_load_all_bank direct_bandwidth \
              direct_lat_load_hot switched_lat_load_same_bank switched_lat_load_all_bank \
              direct_corner_reset_each direct_model_e2 direct_model_t5 switched_random_ember \
              switched_extent_traffic_jade switched_reset_host direct_random_cobalt \
              switched_corner_reset_extent_core direct_latency_zero_write \
              direct_corner_reset_extent_host switched_corner_reset_extent_host switched_latency \
              switched_latency_zero_write direct_seq_bandwidth_all direct_random_basalt \
              direct_latency direct_reset_core sched_latency direct_random_amber direct_qos_tokens \
              direct_seq_bandwidth_one direct_sched_aged_read direct_random_dune \
              direct_sched_aged_write
long_first  = $(filter $(1),$(LONG_TESTS)) $(filter-out $(LONG_TESTS),$(1))

UNIT_RESULTS := $(patsubst %,$(RESULTS)/%.result,$(call long_first,$(UNIT_TESTS)))
TOP_RESULTS  := $(patsubst %,$(RESULTS)/%.result,$(call long_first,$(TOP_TESTS)))
TOP_BINARIES := $(foreach b,$(TOP_BUILDS),$(BUILD)/top/$(b)/V$($(b)_TB))

# Unit tests with the same top, flags and sources share the binary of the
# first of them.
unit_key   = $(strip $($(1)_TOP) | $($(1)_FLAGS) | $($(1)_SRCS))
same_text  = $(and $(findstring <$(1)>,<$(2)>),$(findstring <$(2)>,<$(1)>))
unit_build = $(firstword $(foreach u,$(UNIT_TESTS),$(if $(call same_text,$(call unit_key,$(u)),$(call unit_key,$(1))),$(u))))
unit_bin   = $(BUILD)/unit/$(1)/V$($(1)_TOP)
$(foreach t,$(UNIT_TESTS),$(eval $(t)_UNIT_BUILD := $(call unit_build,$(t))))
UNIT_BUILDS := $(sort $(foreach t,$(UNIT_TESTS),$($(t)_UNIT_BUILD)))

# A failed build removes the old binary, so that its tests fail instead of
# running a model of older sources. A build that changes nothing leaves the
# binary's date, so the binary is touched. Every build prints its wall-clock
# and CPU time.
#
# Once the binary is linked, the generated C++, objects and precompiled
# headers of its folder are deleted, over 90% of the folder. Nothing reads
# them again: a rebuild generates every file anew and takes unchanged objects
# from the object cache, and a mutant builds in its own copy of the tree.
# KEEP_OBJECTS=1 leaves them in place.
KEEP_OBJECTS ?= 0
define build_recipe
	@mkdir -p $(dir $(2))
	@start=$$$$(date +%s); TIMEFORMAT='%U %S'; \
	{ time $(VERILATOR) $(VFLAGS) $(3) --top-module $(4) -Mdir $(dir $(2)) $(5) \
	  > $(1).build.log 2>&1; } 2> $(1).build.cpu; status=$$$$?; \
	timing="$$$$(( $$$$(date +%s) - start ))s, $$$$(awk '{ printf "%.0f", $$$$1 + $$$$2 }' $(1).build.cpu) CPU-s"; \
	rm -f $(1).build.cpu; \
	if [ $$$$status -eq 0 ]; then \
	  touch $(2); echo "build: $(notdir $(1)) ($$$$timing)"; \
	  if [ "$(KEEP_OBJECTS)" != 1 ]; then \
	    find $(dir $(2)) -maxdepth 1 -type f ! -name $(notdir $(2)) -delete; \
	  fi; \
	else \
	  echo "build: $(notdir $(1)) failed after $$$$timing, see $(1).build.log"; rm -f $(2); \
	fi
endef

# The Verilator runtime is the same in every build with timing. The first
# unit build compiles it and the other unit builds wait for it, so that they
# take it from the object cache instead of compiling it each. The model build
# has no timing and compiles another runtime. The top-level builds wait for
# nothing, since the first of them is the longest job of make test.
RUNTIME_FIRST ?= $(if $(OBJCACHE),$(call unit_bin,$(firstword $(filter common_fifo,$(UNIT_BUILDS)) $(UNIT_BUILDS))))

# Every C++ file of a unit build is compiled alone, whatever the job count,
# so that a mutant takes each file that its line leaves unchanged from the
# object cache. The top-level builds keep Verilator's grouping, which saves
# compile time on their hundreds of small files.
UNIT_VFLAGS := --output-groups 0

# Unit builds compile without optimization, which takes about a third of the
# compile time of -O1 and runs 3.5 to 5 times slower. The builds whose runs
# would lose more than their compile saves are optimized, as are the
# top-level builds.
UNIT_OPTIMIZED := sched decode_clear_full decode_extent decode_clear_race host_port_switched
opt_fast = -MAKEFLAGS OPT_FAST=$(if $(filter $(1),$(UNIT_OPTIMIZED)),-O1,-O0)
TOP_OPT  := -MAKEFLAGS OPT_FAST=-O1

define unit_build_rule
$(call unit_bin,$(1)): $$($(1)_SRCS) $(VLT_FILES) | $$(filter-out $(call unit_bin,$(1)),$$(RUNTIME_FIRST))
	$(call build_recipe,$(BUILD)/unit/$(1),$(call unit_bin,$(1)),$(UNIT_VFLAGS) $(call opt_fast,$(1)) $$($(1)_FLAGS),$$($(1)_TOP),$$($(1)_SRCS))
endef
$(foreach b,$(UNIT_BUILDS),$(eval $(call unit_build_rule,$(b))))

# Top-level builds run one at a time, each on every job, to bound memory
TOP_BEFORE :=
define build_rule
$(BUILD)/top/$(1)/V$$($(1)_TB): $$($(1)_SRCS) $(VLT_FILES) | $(TOP_BEFORE)
	@echo "build: $(1)"
	$(call build_recipe,$(BUILD)/top/$(1),$(BUILD)/top/$(1)/V$($(1)_TB),$(TOP_OPT) $$($(1)_FLAGS),$$($(1)_TB),$$($(1)_SRCS))
TOP_BEFORE := $(BUILD)/top/$(1)/V$($(1)_TB)
endef
$(foreach b,$(TOP_BUILDS),$(eval $(call build_rule,$(b))))

# Each run writes its result, its log and its coverage data. Under make test
# and make coverage every top-level run waits for every top-level build.
# Make -j takes up a waiting run again only on its next pass over the list,
# so a run whose build ended late would start after every run listed below
# it, however long it is.
RUN_AFTER_BUILDS ?=
define run_rule
$(RESULTS)/$(1).result: $(2) | $(4)
	@RESULTS=$(RESULTS) dv/run_test.sh $(1) "$$($(1)_XFAIL)" $(TEST_LIMIT) $(3).build.log \
	  "$(2) $$($(1)_ARGS) +verilator+coverage+file+$(RESULTS)/$(1).dat"
endef
$(foreach t,$(UNIT_TESTS),$(eval $(call run_rule,$(t),$(call unit_bin,$($(t)_UNIT_BUILD)),$(BUILD)/unit/$($(t)_UNIT_BUILD))))
$(foreach t,$(TOP_TESTS),$(eval $(call run_rule,$(t),$(BUILD)/top/$($(t)_BUILD)/V$($($(t)_BUILD)_TB),$(BUILD)/top/$($(t)_BUILD),$(if $(RUN_AFTER_BUILDS),$(TOP_BINARIES)))))

unit: $(UNIT_RESULTS)
top: $(TOP_BINARIES) $(TOP_RESULTS)

test:
	@rm -rf $(RESULTS)
	@$(MAKE) --no-print-directory -k -j $(JOBS) RUN_AFTER_BUILDS=1 top unit || true
	@dv/summary.sh $(RESULTS) $(UNIT_TESTS) $(TOP_TESTS)

# ---- Coverage ----
# Merges the coverage data of the test runs. Tests without a current result
# run first, and a run that ended without data is listed.
coverage:
	@$(MAKE) --no-print-directory -k -j $(JOBS) RUN_AFTER_BUILDS=1 top unit || true
	@for t in $(UNIT_TESTS) $(TOP_TESTS); do \
	  [ -s $(RESULTS)/$$t.dat ] || echo "coverage: no data from $$t"; \
	done
	@start=$$(date +%s); \
	verilator_coverage --write $(BUILD)/coverage.dat $(RESULTS)/*.dat; status=$$?; \
	echo "coverage: merge of $$(ls $(RESULTS)/*.dat | wc -l) data files ($$(( $$(date +%s) - start ))s)"; \
	exit $$status
	@start=$$(date +%s); \
	python3 dv/coverage/report.py $(BUILD)/coverage.dat dv/coverage/exclusions.tsv \
	  doc/test_plan.rst; status=$$?; \
	echo "coverage: report ($$(( $$(date +%s) - start ))s)"; exit $$status

# ---- Formal ----
# The scheduler's issue-bound proof did not close within its 30-minute limit,
# so it runs alone through make formal-sched_bound and is not part of
# make formal.
FORMAL_ALONE  := sched_bound
FORMAL_PROOFS := $(filter-out $(FORMAL_ALONE),$(notdir $(patsubst %/,%,$(dir $(wildcard formal/*/*.sby)))))

# A proof with tasks runs each of them, and fails if any fails. Every task
# has a wall-clock limit in its .sby file, and a task that ends UNKNOWN,
# TIMEOUT or ERROR fails like a disproved one. FORMAL_LIMIT only stops a run
# of sby that hangs.
FORMAL_LIMIT ?= 4000

formal-%:
	@mkdir -p $(BUILD)/formal
	@mode="$$(awk '/^\[/ {section = $$0; next} \
	  section == "[tasks]" && (NF == 1 || $$NF == "default") {for (i = 1; i <= NF; i++) run[$$i] = 1} \
	  /^([a-z_]+: )?(mode|depth) / {task = $$1; sub(/:$$/, "", task); \
	    if ($$1 !~ /:$$/ || run[task]) {printf "%s%s", sep, $$0; sep=", "}}' formal/$*/$*.sby)"; \
	start=$$(date +%s); TIMEFORMAT='%U %S'; \
	{ time timeout -k 30 $(FORMAL_LIMIT) sby -f --prefix $(BUILD)/formal/$* formal/$*/$*.sby \
	  > $(BUILD)/formal/$*.log 2>&1; } 2> $(BUILD)/formal/$*.cpu; rc=$$?; \
	seconds="$$(( $$(date +%s) - start )) s, $(call cpu_of,$(BUILD)/formal/$*.cpu) CPU-s"; \
	result="$$(grep -o 'DONE.*' $(BUILD)/formal/$*.log | sort -u | paste -sd ' ')"; \
	other="$$(grep -o 'DONE ([A-Z]*' $(BUILD)/formal/$*.log | grep -v 'DONE (PASS')"; \
	if [ $$rc -eq 0 ] && [ -n "$$result" ] && [ -z "$$other" ]; then \
	  echo "PASS   formal $* ($$mode: $$result, $$seconds)"; \
	else \
	  [ $$rc -eq 124 ] && result="stopped after $(FORMAL_LIMIT) s"; \
	  echo "FAIL   formal $* ($$mode: $${result:-no result}, $$seconds, see $(BUILD)/formal/$*.log)"; \
	  exit 1; \
	fi

formal:
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix formal-,$(FORMAL_PROOFS))

# ---- Mutants ----
# Units whose own tests pass; their rows of dv/mutants/mutants.tsv run here
MUTANT_UNITS ?= common regs decode qos tracker datapath sched host_port

# Mutants build with the flags and object cache of make test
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
