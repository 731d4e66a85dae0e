# ============================================================================
# stress.mk  Randomized stress of extents, resets and traffic
# ============================================================================

TOP_TESTS += direct_stress_flint
direct_stress_flint_BUILD := direct
direct_stress_flint_ARGS  := +test=stress +verilator+seed+7101 $(TOP_RUN)

# Few requests go out here, because each host of the switched port has three
# bandwidth credits and one latency credit at their reset values
TOP_TESTS += switched_stress_slate
switched_stress_slate_BUILD := switched
switched_stress_slate_ARGS  := +test=stress +verilator+seed+7201 $(TOP_RUN)
