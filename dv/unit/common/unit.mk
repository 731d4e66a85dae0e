# ============================================================================
# unit.mk  Unit tests of the common library
# ============================================================================

UNIT_TESTS += common_fifo
common_fifo_TOP  := tb_epm_fifo
common_fifo_SRCS := rtl/pkg/epm_pkg.sv rtl/common/epm_fifo.sv $(TB_UTIL) dv/unit/common/tb_epm_fifo.sv

UNIT_TESTS += common_cdc_fifo
common_cdc_fifo_TOP  := tb_epm_cdc_fifo
common_cdc_fifo_SRCS := rtl/pkg/epm_pkg.sv rtl/common/epm_sync.sv rtl/common/epm_ram_dual_clock.sv \
                        rtl/common/epm_cdc_fifo.sv formal/cdc_fifo/epm_cdc_fifo_props.sv \
                        formal/cdc_fifo/epm_cdc_fifo_bind.sv $(TB_UTIL) dv/unit/common/tb_epm_cdc_fifo.sv

# Words as wide as a host message, stored in the dual-clock RAM wrapper
UNIT_TESTS += common_cdc_fifo_ram
common_cdc_fifo_ram_TOP   := tb_epm_cdc_fifo
common_cdc_fifo_ram_SRCS  := $(common_cdc_fifo_SRCS)
common_cdc_fifo_ram_FLAGS := -GWIDTH=600

UNIT_TESTS += common_ram_1r1w
common_ram_1r1w_TOP  := tb_epm_ram_1r1w
common_ram_1r1w_SRCS := rtl/pkg/epm_pkg.sv rtl/common/epm_ram_1r1w.sv \
                        $(TB_UTIL) dv/unit/common/tb_epm_ram_1r1w.sv

UNIT_TESTS += common_arbiters
common_arbiters_TOP  := tb_epm_arbiters
common_arbiters_SRCS := rtl/pkg/epm_pkg.sv rtl/common/epm_pick_first.sv rtl/common/epm_rr_arb.sv \
                        rtl/common/epm_age_matrix.sv $(TB_UTIL) dv/unit/common/tb_epm_arbiters.sv

UNIT_TESTS += common_sync
common_sync_TOP  := tb_epm_sync
common_sync_SRCS := rtl/pkg/epm_pkg.sv rtl/common/epm_sync.sv rtl/common/epm_reset_sync.sv \
                    $(TB_UTIL) dv/unit/common/tb_epm_sync.sv
