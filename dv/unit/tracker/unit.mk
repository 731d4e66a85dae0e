# ============================================================================
# unit.mk  Transaction tracker unit test
# ============================================================================

UNIT_TESTS += tracker
tracker_TOP  := tb_epm_tracker
tracker_SRCS := rtl/pkg/epm_pkg.sv rtl/decode/epm_decode_pkg.sv rtl/common/epm_pick_first.sv rtl/common/epm_rr_arb.sv \
                rtl/tracker/epm_tracker_part.sv rtl/tracker/epm_tracker.sv \
                $(TB_UTIL) dv/unit/tracker/tb_epm_tracker.sv
