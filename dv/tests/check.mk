# ============================================================================
# check.mk  Unlisted register bits and request credit overruns
# ============================================================================

# ---- Bits not listed, and an access in the first cycle after a core reset ----
TOP_TESTS += direct_regs_unlisted_bits
direct_regs_unlisted_bits_BUILD := direct
direct_regs_unlisted_bits_ARGS  := +test=regs_unlisted +verilator+seed+9201 $(TOP_RUN)

TOP_TESTS += switched_regs_unlisted_bits
switched_regs_unlisted_bits_BUILD := switched
switched_regs_unlisted_bits_ARGS  := +test=regs_unlisted +verilator+seed+9202 $(TOP_RUN)

# ---- Message sent without a request credit ----
TOP_TESTS += direct_credit_overrun
direct_credit_overrun_BUILD := direct
direct_credit_overrun_ARGS  := +test=credit_overrun +verilator+seed+9203 $(TOP_RUN)

TOP_TESTS += switched_credit_overrun
switched_credit_overrun_BUILD := switched
switched_credit_overrun_ARGS  := +test=credit_overrun +verilator+seed+9204 $(TOP_RUN)

# ---- Message in the host cycle in which its credit is presented ----
TOP_TESTS += direct_credit_same_cycle
direct_credit_same_cycle_BUILD := direct
direct_credit_same_cycle_ARGS  := +test=credit_same_cycle +verilator+seed+9205 $(TOP_RUN)

TOP_TESTS += switched_credit_same_cycle
switched_credit_same_cycle_BUILD := switched
switched_credit_same_cycle_ARGS  := +test=credit_same_cycle +verilator+seed+9206 $(TOP_RUN)
