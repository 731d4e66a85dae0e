rtl/pkg/epm_pkg.sv
rtl/pkg/epm_reg_pkg.sv
rtl/common/epm_sync.sv
rtl/common/epm_reset_sync.sv
rtl/common/epm_fifo.sv
rtl/common/epm_ram_dual_clock.sv
rtl/common/epm_cdc_fifo.sv
rtl/common/epm_ram_1r1w.sv
rtl/common/epm_rr_arb.sv
rtl/common/epm_pick_first.sv
rtl/common/epm_age_matrix.sv
rtl/host_port/epm_host_port.sv
rtl/host_port/epm_host_ingress.sv
rtl/host_port/epm_host_credit.sv
rtl/host_port/epm_host_tags.sv
rtl/host_port/epm_host_rsp_buf.sv
rtl/host_port/epm_host_rsp_lane.sv
rtl/decode/epm_decode_pkg.sv
rtl/decode/epm_dram_map.sv
rtl/decode/epm_addr_decode.sv
rtl/decode/epm_extent_mgr.sv
rtl/decode/epm_clear_engine.sv
rtl/qos/epm_qos_bucket.sv
rtl/qos/epm_qos_queue.sv
rtl/qos/epm_qos_budget.sv
rtl/qos/epm_qos_pool.sv
rtl/qos/epm_qos_arb.sv
rtl/qos/epm_qos_hold.sv
rtl/qos/epm_qos_request.sv
rtl/qos/epm_qos_fetch.sv
rtl/qos/epm_qos_hint.sv
rtl/qos/epm_qos.sv
rtl/tracker/epm_tracker_part.sv
rtl/tracker/epm_tracker.sv
rtl/sched/epm_sched_pkg.sv
rtl/sched/epm_sched_queue.sv
rtl/sched/epm_sched_special.sv
rtl/sched/epm_sched_dir.sv
rtl/sched/epm_sched_issue.sv
rtl/sched/epm_sched.sv
rtl/sched/epm_bank_state.sv
rtl/sched/epm_bank_timing.sv
rtl/refresh/epm_fw_queue.sv
rtl/refresh/epm_refresh.sv
rtl/phy_if/epm_phy_if.sv
rtl/datapath/epm_secded_pkg.sv
rtl/datapath/epm_secded_enc.sv
rtl/datapath/epm_secded_dec.sv
rtl/datapath/epm_datapath.sv
rtl/scrub/epm_scrub.sv
rtl/regs/epm_hist.sv
rtl/regs/epm_regs.sv
rtl/top/epm_core.sv
rtl/top/epm_switched_top.sv
