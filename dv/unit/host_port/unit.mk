# ============================================================================
# unit.mk  Host port unit tests, direct and switched builds
# ============================================================================

HOST_PORT_SRCS := rtl/pkg/epm_pkg.sv rtl/common/epm_sync.sv rtl/common/epm_ram_dual_clock.sv \
                  rtl/common/epm_cdc_fifo.sv \
                  rtl/common/epm_ram_1r1w.sv rtl/common/epm_pick_first.sv rtl/common/epm_rr_arb.sv \
                  rtl/host_port/epm_host_ingress.sv rtl/host_port/epm_host_credit.sv \
                  rtl/host_port/epm_host_tags.sv rtl/host_port/epm_host_rsp_buf.sv \
                  rtl/host_port/epm_host_rsp_lane.sv rtl/host_port/epm_host_port.sv \
                  $(TB_UTIL) dv/unit/host_port/tb_epm_host_port.sv

UNIT_TESTS += host_port_direct
host_port_direct_TOP   := tb_epm_host_port
host_port_direct_SRCS  := $(HOST_PORT_SRCS)
host_port_direct_FLAGS := -GSWITCHED=0

UNIT_TESTS += host_port_switched
host_port_switched_TOP   := tb_epm_host_port
host_port_switched_SRCS  := $(HOST_PORT_SRCS)
host_port_switched_FLAGS := -GSWITCHED=1
