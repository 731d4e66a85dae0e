# ============================================================================
# unit.mk  PHY interface, data path and scrub unit tests
# ============================================================================

DATAPATH_RTL := rtl/pkg/epm_pkg.sv rtl/common/epm_fifo.sv rtl/common/epm_pick_first.sv \
                rtl/common/epm_rr_arb.sv rtl/common/epm_ram_1r1w.sv \
                rtl/phy_if/epm_phy_if.sv rtl/datapath/epm_secded_pkg.sv \
                rtl/datapath/epm_secded_enc.sv rtl/datapath/epm_secded_dec.sv \
                rtl/datapath/epm_datapath.sv

UNIT_TESTS += datapath
datapath_TOP   := tb_epm_datapath
datapath_SRCS  := $(DATAPATH_RTL) dv/ddr5/epm_ddr5_ref_cfg.sv dv/ddr5/epm_ddr5_model.sv \
                 $(TB_UTIL) dv/unit/datapath/epm_secded_ref_pkg.sv dv/unit/datapath/tb_epm_datapath.sv

UNIT_TESTS += scrub
scrub_TOP   := tb_epm_scrub
scrub_SRCS  := rtl/pkg/epm_pkg.sv rtl/decode/epm_decode_pkg.sv rtl/common/epm_pick_first.sv \
              rtl/decode/epm_dram_map.sv rtl/scrub/epm_scrub.sv $(TB_UTIL) \
              dv/unit/datapath/tb_epm_scrub.sv

# A corrected line right behind its early index, and the next line two cycles later
UNIT_TESTS += datapath_late_line
datapath_late_line_TOP  := tb_epm_datapath_late
datapath_late_line_SRCS := rtl/pkg/epm_pkg.sv rtl/common/epm_fifo.sv rtl/common/epm_pick_first.sv \
                           rtl/common/epm_rr_arb.sv rtl/common/epm_ram_1r1w.sv \
                           rtl/datapath/epm_secded_pkg.sv rtl/datapath/epm_secded_enc.sv \
                           rtl/datapath/epm_secded_dec.sv rtl/datapath/epm_datapath.sv \
                           $(TB_UTIL) dv/unit/datapath/epm_secded_ref_pkg.sv \
                           dv/unit/datapath/tb_epm_datapath_late.sv
