# ============================================================================
# unit.mk  DDR5 device model self-test
# ============================================================================

UNIT_TESTS += ddr5_model
ddr5_model_TOP  := tb_epm_ddr5_model
ddr5_model_SRCS := rtl/pkg/epm_pkg.sv dv/ddr5/epm_ddr5_ref_cfg.sv dv/ddr5/epm_ddr5_model.sv \
                   $(TB_UTIL) dv/ddr5/tb_epm_ddr5_model.sv
