# ============================================================================
# top.mk  Top-level testbench builds and tests
# ============================================================================

DV_ENV := dv/env/epm_tb_waivers.vlt \
          dv/ddr5/epm_ddr5_ref_cfg.sv dv/ddr5/epm_ddr5_model.sv \
          dv/env/epm_ctl_if.sv dv/env/epm_host_if.sv dv/env/epm_apb_if.sv \
          dv/env/epm_phy_mon_if.sv dv/env/epm_tb_pkg.sv dv/env/epm_pool_model_pkg.sv \
          dv/env/epm_scoreboard_pkg.sv dv/env/epm_apb_agent_pkg.sv dv/env/epm_fw_cfg_pkg.sv \
          dv/env/epm_host_agent_pkg.sv dv/env/epm_phy_monitor_pkg.sv dv/env/epm_env_pkg.sv

# Test packages: the base class first, the area packages, then the selection
DV_TESTS := dv/tests/epm_test_base_pkg.sv $(sort $(wildcard dv/tests/epm_tests_*pkg.sv)) \
            dv/tests/epm_test_registry_pkg.sv

# Every run starts the design from random state on a fixed seed.
TOP_RUN := +verilator+rand+reset+2

# ---- Reference model self-test ----
TOP_BUILDS += model
model_TB    := tb_pool_model
model_FLAGS := --timescale 1ps/1fs
model_SRCS  := dv/env/epm_tb_waivers.vlt rtl/pkg/epm_pkg.sv dv/env/epm_tb_pkg.sv \
               dv/env/epm_pool_model_pkg.sv dv/tb/tb_pool_model.sv

TOP_TESTS += model_selftest
model_selftest_BUILD := model
model_selftest_ARGS  := +verilator+seed+1

# ---- Direct build ----
TOP_BUILDS += direct
direct_TB    := tb_direct
direct_FLAGS := --timescale 1ps/1fs
direct_SRCS  := $(shell cat rtl/epm_direct.f) $(DV_ENV) $(DV_TESTS) \
                dv/tb/epm_tb_dram.sv dv/tb/epm_tb_probe.sv dv/tb/tb_direct.sv

TOP_TESTS += direct_smoke
direct_smoke_BUILD := direct
direct_smoke_ARGS  := +test=smoke +verilator+seed+1 $(TOP_RUN)

TOP_TESTS += direct_opcodes
direct_opcodes_BUILD := direct
direct_opcodes_ARGS  := +test=opcodes +verilator+seed+2 $(TOP_RUN)

TOP_TESTS += direct_malformed
direct_malformed_BUILD := direct
direct_malformed_ARGS  := +test=malformed +verilator+seed+3 $(TOP_RUN)

TOP_TESTS += direct_access
direct_access_BUILD := direct
direct_access_ARGS  := +test=access +verilator+seed+4 $(TOP_RUN)

TOP_TESTS += direct_credit
direct_credit_BUILD := direct
direct_credit_ARGS  := +test=credit +verilator+seed+5 $(TOP_RUN)

TOP_TESTS += direct_ecc
direct_ecc_BUILD := direct
direct_ecc_ARGS  := +test=ecc +verilator+seed+6 $(TOP_RUN)

TOP_TESTS += direct_same_line
direct_same_line_BUILD := direct
direct_same_line_ARGS  := +test=same_line +verilator+seed+7 $(TOP_RUN)

TOP_TESTS += direct_first_access
direct_first_access_BUILD := direct
direct_first_access_ARGS  := +test=first_access +verilator+seed+8 $(TOP_RUN)

TOP_TESTS += direct_extent
direct_extent_BUILD := direct
direct_extent_ARGS  := +test=extent +verilator+seed+9 $(TOP_RUN)

# Random traffic, one seed per name
TOP_TESTS += direct_random_amber
direct_random_amber_BUILD := direct
direct_random_amber_ARGS  := +test=random +verilator+seed+1101 $(TOP_RUN)

TOP_TESTS += direct_random_basalt
direct_random_basalt_BUILD := direct
direct_random_basalt_ARGS  := +test=random +verilator+seed+2202 $(TOP_RUN)

TOP_TESTS += direct_random_cobalt
direct_random_cobalt_BUILD := direct
direct_random_cobalt_ARGS  := +test=random +verilator+seed+3303 $(TOP_RUN)

TOP_TESTS += direct_random_dune
direct_random_dune_BUILD := direct
direct_random_dune_ARGS  := +test=random +verilator+seed+4404 $(TOP_RUN)

# Resets in mid-traffic. With 2,000 requests a host, as in
# switched_corner_reset_core, the core reset of this seed still finds 92
# requests in flight, and most of the run is the traffic after it.
TOP_TESTS += direct_reset_core
direct_reset_core_BUILD := direct
direct_reset_core_ARGS  := +test=reset_core +requests=2000 +verilator+seed+5505 $(TOP_RUN)

TOP_TESTS += direct_reset_host
direct_reset_host_BUILD := direct
direct_reset_host_ARGS  := +test=reset_host +verilator+seed+6606 $(TOP_RUN)

# ---- Switched build ----
TOP_BUILDS     += switched
switched_TB    := tb_switched
switched_FLAGS := --timescale 1ps/1fs
switched_SRCS  := $(shell cat rtl/epm_switched.f) $(DV_ENV) $(DV_TESTS) \
                  dv/tb/epm_tb_dram.sv dv/tb/tb_switched.sv

TOP_TESTS += switched_smoke
switched_smoke_BUILD := switched
switched_smoke_ARGS  := +test=smoke +verilator+seed+21 $(TOP_RUN)

TOP_TESTS += switched_malformed
switched_malformed_BUILD := switched
switched_malformed_ARGS  := +test=malformed +verilator+seed+22 $(TOP_RUN)

TOP_TESTS += switched_access
switched_access_BUILD := switched
switched_access_ARGS  := +test=access +verilator+seed+23 $(TOP_RUN)

TOP_TESTS += switched_same_line
switched_same_line_BUILD := switched
switched_same_line_ARGS  := +test=same_line +verilator+seed+24 $(TOP_RUN)

TOP_TESTS += switched_random_ember
switched_random_ember_BUILD := switched
switched_random_ember_ARGS  := +test=random +verilator+seed+9909 $(TOP_RUN)

TOP_TESTS += switched_reset_host
switched_reset_host_BUILD := switched
switched_reset_host_ARGS  := +test=reset_host +verilator+seed+9910 $(TOP_RUN)

# ---- Tests of each area ----
-include $(sort $(wildcard dv/tests/*.mk))
