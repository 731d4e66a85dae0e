# ============================================================================
# port.mk  Top-level tests of the host ports and the ingress pool
# ============================================================================

# ---- Pool through one lane or both ----
TOP_TESTS += switched_pool_lane0
switched_pool_lane0_BUILD := switched
switched_pool_lane0_ARGS  := +test=pool_lane0 +verilator+seed+31 $(TOP_RUN)

TOP_TESTS += switched_pool_lane1
switched_pool_lane1_BUILD := switched
switched_pool_lane1_ARGS  := +test=pool_lane1 +verilator+seed+32 $(TOP_RUN)

TOP_TESTS += switched_pool_spread
switched_pool_spread_BUILD := switched
switched_pool_spread_ARGS  := +test=pool_spread +verilator+seed+33 $(TOP_RUN)

# ---- Access error found at admission ----
TOP_TESTS += direct_access_admission
direct_access_admission_BUILD := direct
direct_access_admission_ARGS  := +test=access_admission +verilator+seed+34 $(TOP_RUN)

TOP_TESTS += switched_access_admission
switched_access_admission_BUILD := switched
switched_access_admission_ARGS  := +test=access_admission +verilator+seed+35 $(TOP_RUN)

# ---- Error capture and counters on more seeds ----
TOP_TESTS += switched_access_cedar
switched_access_cedar_BUILD := switched
switched_access_cedar_ARGS  := +test=access +verilator+seed+4123 $(TOP_RUN)

TOP_TESTS += switched_access_larch
switched_access_larch_BUILD := switched
switched_access_larch_ARGS  := +test=access +verilator+seed+5234 $(TOP_RUN)

TOP_TESTS += switched_malformed_cedar
switched_malformed_cedar_BUILD := switched
switched_malformed_cedar_ARGS  := +test=malformed +verilator+seed+4123 $(TOP_RUN)

TOP_TESTS += switched_malformed_larch
switched_malformed_larch_BUILD := switched
switched_malformed_larch_ARGS  := +test=malformed +verilator+seed+5234 $(TOP_RUN)
