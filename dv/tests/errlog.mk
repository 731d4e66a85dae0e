# ============================================================================
# errlog.mk  Top-level tests of scrub and error log
# ============================================================================

# Host read and scrub read of one faulty line in flight together
TOP_TESTS += direct_scrub_collide
direct_scrub_collide_BUILD := direct
direct_scrub_collide_ARGS  := +test=scrub_collide +verilator+seed+31 $(TOP_RUN)
# Known failure: the scrub detection of trial 0 comes before any host read of the line is in flight
direct_scrub_collide_XFAIL := 1

TOP_TESTS += switched_scrub_collide
switched_scrub_collide_BUILD := switched
switched_scrub_collide_ARGS  := +test=scrub_collide +verilator+seed+32 $(TOP_RUN)
# Known failure: the scrub detection of trial 0 comes before any host detection is captured
switched_scrub_collide_XFAIL := 1

# Walker over extents added, cleared, released and reassigned
TOP_TESTS += direct_scrub_owned
direct_scrub_owned_BUILD := direct
direct_scrub_owned_ARGS  := +test=scrub_owned +verilator+seed+33 $(TOP_RUN)

TOP_TESTS += switched_scrub_owned
switched_scrub_owned_BUILD := switched
switched_scrub_owned_ARGS  := +test=scrub_owned +verilator+seed+34 $(TOP_RUN)

# Scrub read and host read of uncorrectable lines ending in one cycle
TOP_TESTS += direct_scrub_host_cycle
direct_scrub_host_cycle_BUILD := direct
direct_scrub_host_cycle_ARGS  := +test=scrub_host_cycle +verilator+seed+48 $(TOP_RUN)

# Counter clears, scrub capture fields and extent command interrupts
TOP_TESTS += direct_errlog_clear
direct_errlog_clear_BUILD := direct
direct_errlog_clear_ARGS  := +test=errlog_clear +verilator+seed+51 $(TOP_RUN)
