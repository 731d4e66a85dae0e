# ============================================================================
# errlog.mk  Top-level tests of scrub and error log
# ============================================================================

# Host reads and a scrub read of one faulty line together, every trial held
# by a firmware wait until all of them are queued
TOP_TESTS += direct_scrub_collide
direct_scrub_collide_BUILD := direct
direct_scrub_collide_ARGS  := +test=scrub_collide +verilator+seed+31 $(TOP_RUN)

TOP_TESTS += switched_scrub_collide
switched_scrub_collide_BUILD := switched
switched_scrub_collide_ARGS  := +test=scrub_collide +verilator+seed+32 $(TOP_RUN)

# Walker over extents added, cleared, released and reassigned
TOP_TESTS += direct_scrub_owned
direct_scrub_owned_BUILD := direct
direct_scrub_owned_ARGS  := +test=scrub_owned +verilator+seed+33 $(TOP_RUN)

TOP_TESTS += switched_scrub_owned
switched_scrub_owned_BUILD := switched
switched_scrub_owned_ARGS  := +test=scrub_owned +verilator+seed+34 $(TOP_RUN)

# Scrub read and host read of uncorrectable lines on paired subchannels,
# detected in one cycle
TOP_TESTS += direct_scrub_host_cycle
direct_scrub_host_cycle_BUILD := direct
direct_scrub_host_cycle_ARGS  := +test=scrub_host_cycle +verilator+seed+48 $(TOP_RUN)

# Counter clears, scrub capture fields and extent command interrupts
TOP_TESTS += direct_errlog_clear
direct_errlog_clear_BUILD := direct
direct_errlog_clear_ARGS  := +test=errlog_clear +verilator+seed+51 $(TOP_RUN)
