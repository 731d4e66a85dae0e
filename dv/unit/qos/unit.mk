# ============================================================================
# unit.mk  Ingress QoS unit tests, direct and switched builds
# ============================================================================

QOS_SRCS := rtl/pkg/epm_pkg.sv rtl/common/epm_fifo.sv rtl/common/epm_pick_first.sv \
            rtl/common/epm_ram_1r1w.sv rtl/common/epm_rr_arb.sv rtl/qos/epm_qos_bucket.sv \
            rtl/qos/epm_qos_queue.sv rtl/qos/epm_qos_budget.sv rtl/qos/epm_qos_pool.sv \
            rtl/qos/epm_qos_arb.sv rtl/qos/epm_qos_hold.sv rtl/qos/epm_qos_request.sv \
            rtl/qos/epm_qos_fetch.sv \
            rtl/qos/epm_qos_hint.sv rtl/qos/epm_qos.sv \
            $(TB_UTIL) dv/unit/qos/tb_epm_qos.sv

UNIT_TESTS += qos
qos_TOP  := tb_epm_qos
qos_SRCS := $(QOS_SRCS)

UNIT_TESTS += qos_switched
qos_switched_TOP   := tb_epm_qos
qos_switched_SRCS  := $(QOS_SRCS)
qos_switched_FLAGS := -GSWITCHED=1
