# ============================================================================
# maint.mk  Top-level tests of error log, scrub and firmware queue
# ============================================================================

# ---- Syndrome and fields of every ECC capture ----
TOP_TESTS += direct_errlog_syndrome
direct_errlog_syndrome_BUILD := direct
direct_errlog_syndrome_ARGS  := +test=errlog_syndrome +verilator+seed+3801 $(TOP_RUN)

TOP_TESTS += switched_errlog_syndrome
switched_errlog_syndrome_BUILD := switched
switched_errlog_syndrome_ARGS  := +test=errlog_syndrome +verilator+seed+3802 $(TOP_RUN)

# ---- Error counters held at their limit ----
TOP_TESTS += direct_errlog_saturate
direct_errlog_saturate_BUILD := direct
direct_errlog_saturate_ARGS  := +test=errlog_saturate +verilator+seed+3803 $(TOP_RUN)

# ---- Firmware queue: PREab, full queue, overflow and undefined ops ----
TOP_TESTS += direct_fwq_queue
direct_fwq_queue_BUILD := direct
direct_fwq_queue_ARGS  := +test=fwq_queue +verilator+seed+3804 $(TOP_RUN)

# ---- Patrol scrub interval, pause and walk order ----
TOP_TESTS += direct_scrub_interval
direct_scrub_interval_BUILD := direct
direct_scrub_interval_ARGS  := +test=scrub_interval +verilator+seed+3805 $(TOP_RUN)

# ---- Histogram read while its lane streams samples ----
TOP_TESTS += direct_hist_stream
direct_hist_stream_BUILD := direct
direct_hist_stream_ARGS  := +test=hist_stream +verilator+seed+3806 $(TOP_RUN)

TOP_TESTS += switched_hist_stream
switched_hist_stream_BUILD := switched
switched_hist_stream_ARGS  := +test=hist_stream +verilator+seed+3807 $(TOP_RUN)
