# ============================================================================
# stress.mk  Randomized stress of extents, resets and traffic
# ============================================================================

TOP_TESTS += direct_stress_flint
direct_stress_flint_BUILD := direct
direct_stress_flint_ARGS  := +test=stress +verilator+seed+7101 $(TOP_RUN)
