# ============================================================================
# unit.mk  Address decoder and extent manager unit tests
# ============================================================================

UNIT_TESTS += decode
decode_TOP  := tb_epm_addr_decode
decode_SRCS := rtl/pkg/epm_pkg.sv rtl/common/epm_pick_first.sv rtl/decode/epm_decode_pkg.sv \
               rtl/decode/epm_dram_map.sv rtl/decode/epm_addr_decode.sv $(TB_UTIL) \
               dv/unit/decode/tb_epm_addr_decode.sv

DECODE_EXTENT_SRCS := rtl/pkg/epm_pkg.sv rtl/common/epm_fifo.sv rtl/common/epm_pick_first.sv \
                      rtl/common/epm_rr_arb.sv \
                      rtl/decode/epm_decode_pkg.sv rtl/decode/epm_dram_map.sv \
                      rtl/decode/epm_clear_engine.sv rtl/decode/epm_extent_mgr.sv $(TB_UTIL) \
                      dv/unit/decode/tb_epm_extent_mgr.sv

# Commands, drains, demands and resets, with six regions per extent so that
# many clears finish within the run
UNIT_TESTS += decode_extent
decode_extent_TOP   := tb_epm_extent_mgr
decode_extent_SRCS  := $(DECODE_EXTENT_SRCS)
decode_extent_FLAGS := -GCLEAR_REGIONS=6

# One full-size clear at full rate, timed. It is the only run in which an
# extent finishes its whole clear, so it carries the extent cover points.
UNIT_TESTS += decode_clear_full
decode_clear_full_TOP  := tb_epm_extent_mgr
decode_clear_full_SRCS := $(DECODE_EXTENT_SRCS) dv/cover/epm_cover_extent.sv \
                          dv/cover/epm_cover_extent_bind.sv
decode_clear_full_ARGS := +measure

# Demands and parks timed against region completions, the group walk's
# hand-off of a region and every position of a pass
UNIT_TESTS += decode_clear_race
decode_clear_race_TOP   := tb_epm_clear_race
decode_clear_race_SRCS  := rtl/pkg/epm_pkg.sv rtl/common/epm_fifo.sv rtl/common/epm_pick_first.sv \
                           rtl/common/epm_rr_arb.sv rtl/decode/epm_decode_pkg.sv \
                           rtl/decode/epm_dram_map.sv rtl/decode/epm_clear_engine.sv \
                           rtl/qos/epm_qos_hold.sv $(TB_UTIL) dv/unit/decode/tb_epm_clear_race.sv
decode_clear_race_FLAGS := -GCLEAR_REGIONS=16

# Host writes whose extent read falls in the cycle of an Add, a Release or a
# Reassign, through the extent manager and a decoder
UNIT_TESTS += decode_release_race
decode_release_race_TOP  := tb_epm_release_race
decode_release_race_SRCS := rtl/pkg/epm_pkg.sv rtl/common/epm_fifo.sv rtl/common/epm_pick_first.sv \
                            rtl/common/epm_rr_arb.sv rtl/decode/epm_decode_pkg.sv \
                            rtl/decode/epm_dram_map.sv rtl/decode/epm_clear_engine.sv \
                            rtl/decode/epm_extent_mgr.sv rtl/decode/epm_addr_decode.sv $(TB_UTIL) \
                            dv/unit/decode/tb_epm_release_race.sv
