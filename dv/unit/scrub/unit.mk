# ============================================================================
# unit.mk  Error counter, scrub walker and SEC-DED unit tests
# ============================================================================

UNIT_TESTS += err_saturate
err_saturate_TOP  := tb_epm_err_saturate
err_saturate_SRCS := rtl/pkg/epm_pkg.sv rtl/decode/epm_decode_pkg.sv rtl/common/epm_pick_first.sv \
                     rtl/decode/epm_dram_map.sv rtl/scrub/epm_scrub.sv $(TB_UTIL) \
                     dv/unit/scrub/tb_epm_err_saturate.sv

UNIT_TESTS += secded
secded_TOP  := tb_epm_secded
secded_SRCS := rtl/pkg/epm_pkg.sv rtl/datapath/epm_secded_pkg.sv rtl/datapath/epm_secded_enc.sv \
               rtl/datapath/epm_secded_dec.sv $(TB_UTIL) dv/unit/scrub/tb_epm_secded.sv

UNIT_TESTS += scrub_walk
scrub_walk_TOP  := tb_epm_scrub_walk
scrub_walk_SRCS := rtl/pkg/epm_pkg.sv rtl/decode/epm_decode_pkg.sv rtl/common/epm_pick_first.sv \
                   rtl/decode/epm_dram_map.sv rtl/scrub/epm_scrub.sv $(TB_UTIL) \
                   dv/unit/scrub/tb_epm_scrub_walk.sv
