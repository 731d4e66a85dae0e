REGS_SRCS := rtl/pkg/epm_pkg.sv rtl/pkg/epm_reg_pkg.sv rtl/common/epm_fifo.sv \
             rtl/common/epm_sync.sv rtl/common/epm_ram_1r1w.sv rtl/regs/epm_hist.sv \
             rtl/regs/epm_regs.sv

UNIT_TESTS += regs_direct
regs_direct_TOP   := tb_epm_regs
regs_direct_SRCS  := $(REGS_SRCS) $(TB_UTIL) dv/unit/regs/tb_epm_regs.sv
regs_direct_FLAGS := -GSWITCHED=0

UNIT_TESTS += regs_switched
regs_switched_TOP   := tb_epm_regs
regs_switched_SRCS  := $(REGS_SRCS) $(TB_UTIL) dv/unit/regs/tb_epm_regs.sv
regs_switched_FLAGS := -GSWITCHED=1

UNIT_TESTS += reg_header
reg_header_TOP  := tb_epm_reg_header
reg_header_SRCS := rtl/pkg/epm_pkg.sv rtl/pkg/epm_reg_pkg.sv dv/unit/regs/tb_epm_reg_header.sv \
                   dv/unit/regs/reg_header.cpp
