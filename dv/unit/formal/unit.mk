# ============================================================================
# unit.mk  Random runs of the proof harnesses with cycle bounds
# ============================================================================

# The bounds p_issue_bound and p_urgent_bound rest on the assumptions of
# their harness, so they run in simulation on the harness itself, with the
# assumptions checked as assertions.
UNIT_TESTS += formal_age_matrix
formal_age_matrix_TOP  := tb_fv_age_matrix
formal_age_matrix_SRCS := rtl/common/epm_age_matrix.sv formal/age_matrix/epm_age_matrix_props.sv \
                          formal/age_matrix/epm_age_matrix_bind.sv \
                          formal/age_matrix/fv_epm_age_matrix.sv \
                          $(TB_UTIL) dv/unit/formal/tb_fv_age_matrix.sv

# The refresh runs take tREFI in DRAM clocks. The short run is at the least
# tREFI of the owed limit for the harness's service time of four cycles,
# 64 (4 + 1) clocks in same-bank mode and 16 (4 + 1) in all-bank mode.
UNIT_TESTS += formal_refresh
formal_refresh_ARGS := +refi=512
formal_refresh_TOP  := tb_fv_refresh
formal_refresh_SRCS := rtl/pkg/epm_pkg.sv rtl/pkg/epm_reg_pkg.sv rtl/common/epm_pick_first.sv \
                       rtl/common/epm_fifo.sv rtl/refresh/epm_fw_queue.sv rtl/refresh/epm_refresh.sv \
                       formal/refresh/epm_refresh_props.sv formal/refresh/epm_refresh_bind.sv \
                       formal/refresh/fv_epm_refresh.sv \
                       $(TB_UTIL) dv/unit/formal/tb_fv_refresh.sv

UNIT_TESTS += formal_refresh_short
formal_refresh_short_ARGS  := +refi=320 +refi_all_bank=80
formal_refresh_short_TOP   := $(formal_refresh_TOP)
formal_refresh_short_SRCS  := $(formal_refresh_SRCS)
