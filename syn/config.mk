# ============================================================================
# config.mk  OpenROAD flow settings for the controller
# ============================================================================

EPM_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
EPM_BUILD ?= direct
EPM_UNIT  ?=

# ---- Units ----
# A unit named by EPM_UNIT is synthesized as the top, with the parameters that
# its instance has in the build named by EPM_BUILD.
UNIT_MODULE_host_port   := epm_host_port
UNIT_MODULE_decode      := epm_addr_decode
UNIT_MODULE_extent_mgr  := epm_extent_mgr
UNIT_MODULE_qos         := epm_qos
UNIT_MODULE_tracker     := epm_tracker
UNIT_MODULE_sched       := epm_sched
UNIT_MODULE_bank_timing := epm_bank_timing
UNIT_MODULE_refresh     := epm_refresh
UNIT_MODULE_phy_if      := epm_phy_if
UNIT_MODULE_datapath    := epm_datapath
UNIT_MODULE_scrub       := epm_scrub
UNIT_MODULE_regs        := epm_regs

UNIT_PARAMS_host_port_direct   := LANES 1 HOSTS 1 LANE_BASE 0 SWITCHED 0
UNIT_PARAMS_host_port_switched := LANES 2 HOSTS 16 LANE_BASE 0 SWITCHED 1
UNIT_PARAMS_decode_direct      := LANE 0 SWITCHED 0
UNIT_PARAMS_decode_switched    := LANE 0 SWITCHED 1
UNIT_PARAMS_qos_direct         := NLANES 4 SWITCHED 0
UNIT_PARAMS_qos_switched       := NLANES 2 SWITCHED 1
UNIT_PARAMS_tracker_direct     := NLANES 4
UNIT_PARAMS_tracker_switched   := NLANES 2
UNIT_PARAMS_datapath_direct    := SC 0
UNIT_PARAMS_datapath_switched  := SC 0
UNIT_PARAMS_scrub_direct       := NREPORTS 10
UNIT_PARAMS_scrub_switched     := NREPORTS 6
UNIT_PARAMS_regs_direct        := NLANES 4 SWITCHED 0
UNIT_PARAMS_regs_switched      := NLANES 2 SWITCHED 1

# ---- Design ----
export PLATFORM  = asap7
export WORK_HOME = $(EPM_ROOT)/build/syn

ifeq ($(EPM_UNIT),)
  export DESIGN_NAME     = epm_$(EPM_BUILD)_top
  export DESIGN_NICKNAME = epm_$(EPM_BUILD)
else
  export DESIGN_NAME        = $(UNIT_MODULE_$(EPM_UNIT))
  export DESIGN_NICKNAME    = epm_$(EPM_BUILD)_$(EPM_UNIT)
  export VERILOG_TOP_PARAMS = $(UNIT_PARAMS_$(EPM_UNIT)_$(EPM_BUILD))
endif

EPM_FILE_LIST := $(EPM_ROOT)/rtl/epm_$(EPM_BUILD).f

export VERILOG_FILES   = $(addprefix $(EPM_ROOT)/,$(filter %.sv %.v,$(shell cat $(EPM_FILE_LIST))))
export VERILOG_DEFINES = -D EPM_RAM_MACROS
export SDC_FILE        = $(EPM_ROOT)/syn/constraints.sdc

# The flow reads the period from the first -period in the SDC, which is a
# variable there, so the core period is given here.
export ABC_CLOCK_PERIOD_IN_PS = 1667

# ---- Synthesis ----
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc $(if $(filter $(EPM_BUILD)/$(EPM_UNIT),$(NOSHARE_DESIGNS)),-noshare)
export ADDER_MAP_FILE    :=

# ABC's speed script ran past 40 minutes on the extent manager (128,000
# gates) and the host port (54,000 gates) on a shared 8-core machine. These
# units and the tracker are mapped with the area script, and their slack is
# that of an area-mapped netlist.
ABC_AREA_UNITS    := extent_mgr tracker host_port
export ABC_AREA    = $(if $(filter $(EPM_UNIT),$(ABC_AREA_UNITS)),1,0)

# Yosys's SAT-based resource sharing ran for over 15 minutes on the flat
# switched QoS unit without finishing, and with sharing skipped the flat run
# spent over ten minutes merging the pool header flops into memory read
# ports. That unit is therefore synthesized by module, and sharing is skipped
# in the pass over the kept modules. Sharing only merges operators behind a
# multiplexer to save area, so the netlist holds the same logic.
NOSHARE_DESIGNS := switched/qos

# These designs are synthesized hierarchically, so ABC maps every large
# module alone. As one flat module of 128,000 gates the extent manager did not
# finish ABC's area script within 40 minutes, while its clear engine alone
# (72,000 gates) finished in five. The switched host port also ran past 40
# minutes flat. By module it maps to about 330,000 cells in about 11 minutes
# with its timing run.
HIER_DESIGNS              := direct/extent_mgr direct/tracker switched/tracker switched/host_port \
                             switched/qos
export SYNTH_HIERARCHICAL  = $(if $(filter $(EPM_BUILD)/$(EPM_UNIT),$(HIER_DESIGNS)),1,0)

# The host-port clock-crossing FIFOs keep eight messages of up to 569 bits in
# flops, because the reading side takes data straight from flops written in
# the other clock domain. The switched QoS pool keeps 64 headers of 92 bits
# (5,888) in flops, because every header is read at once and each compares
# its own extent with a released one. The flow counts both as memories, so its
# limit is raised to 4,608 bits, and to 5,888 where the switched pool is
# synthesized. Every RAM still goes to macros past 4,096 bits.
MEMORY_WIDE_DESIGNS         := switched/qos switched/
export SYNTH_MEMORY_MAX_BITS = $(if $(filter $(EPM_BUILD)/$(EPM_UNIT),$(MEMORY_WIDE_DESIGNS)),5888,4608)

# ---- Register-file macros ----
EPM_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach m,$(EPM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(EPM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# ---- Corners ----
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ---- Floorplan and placement ----
# The scrubber's error reports give it 2,724 pins, more than the die of a
# 40% utilization can place along its edge, so its core is drawn at 18%.
PIN_BOUND_DESIGNS      := direct/scrub switched/scrub
# The PHY interface's first layout at 40% still had 4,016 router violations in
# the second detailed-routing pass, so its core is drawn at 30%.
ROUTE_BOUND_DESIGNS    := direct/phy_if
export CORE_UTILIZATION = $(if $(filter $(EPM_BUILD)/$(EPM_UNIT),$(PIN_BOUND_DESIGNS)),18,$(if \
                          $(filter $(EPM_BUILD)/$(EPM_UNIT),$(ROUTE_BOUND_DESIGNS)),30,40))
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 2 2

# ---- Layout reports ----
# The final report of the flow gives the worst slack over both corners
# together, so a hook writes each corner and the routed nets apart.
export POST_FINAL_REPORT_TCL = $(EPM_ROOT)/syn/scripts/signoff.tcl
