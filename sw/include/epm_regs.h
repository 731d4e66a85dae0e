/* ============================================================================
 * epm_regs.h  Estepona-PMC register map for software
 * ============================================================================ */

#ifndef EPM_REGS_H
#define EPM_REGS_H

#define EPM_FIELD(value, shift, mask) (((unsigned)(value) & (mask)) << (shift))
#define EPM_GET(reg, shift, mask)     (((unsigned)(reg) >> (shift)) & (mask))

/* ---- Global ---- */
#define EPM_ID                   0x0000u
#define EPM_ID_VALUE             0x45504D01u
#define EPM_CTRL                 0x0004u
#define EPM_CTRL_ENABLE_SHIFT    0
#define EPM_CTRL_ENABLE_MASK     0x1u
#define EPM_STATUS               0x0008u
#define EPM_STATUS_ENABLED_SHIFT     0
#define EPM_STATUS_ENABLED_MASK      0x1u
#define EPM_STATUS_LANE_READY_SHIFT  4
#define EPM_STATUS_LANE_READY_MASK   0xFu
#define EPM_STATUS_FWQ_IDLE_SHIFT    8
#define EPM_STATUS_FWQ_IDLE_MASK     0xFu
#define EPM_STATUS_CLEARING_SHIFT    12
#define EPM_STATUS_CLEARING_MASK     0xFu
#define EPM_COMMIT               0x000Cu
#define EPM_HOSTS                0x0010u
#define EPM_HOSTS_COUNT_SHIFT    0
#define EPM_HOSTS_COUNT_MASK     0x1Fu

/* ---- DRAM timing, in DRAM clocks ---- */
#define EPM_TIM0                 0x0100u
#define EPM_TIM0_T_RCD_SHIFT     0
#define EPM_TIM0_T_RP_SHIFT      8
#define EPM_TIM0_T_RAS_SHIFT     16
#define EPM_TIM0_T_RC_SHIFT      24
#define EPM_TIM1                 0x0104u
#define EPM_TIM1_T_RRD_S_SHIFT   0
#define EPM_TIM1_T_RRD_L_SHIFT   8
#define EPM_TIM1_T_FAW_SHIFT     16
#define EPM_TIM1_T_RTP_SHIFT     24
#define EPM_TIM2                 0x0108u
#define EPM_TIM2_T_CCD_S_SHIFT   0
#define EPM_TIM2_T_CCD_L_SHIFT   8
#define EPM_TIM2_T_CCD_L_WR_SHIFT 16
#define EPM_TIM2_T_WR_SHIFT      24
#define EPM_TIM3                 0x010Cu
#define EPM_TIM3_T_WTR_S_SHIFT   0
#define EPM_TIM3_T_WTR_L_SHIFT   8
#define EPM_TIM3_T_RTW_SHIFT     16
#define EPM_TIM3_T_RTRS_SHIFT    24
#define EPM_TIM4                 0x0110u
#define EPM_TIM4_CL_SHIFT        0
#define EPM_TIM4_CWL_SHIFT       8
#define EPM_TIM4_T_REFSBRD_SHIFT 16
#define EPM_TIM_BYTE_MASK        0xFFu
#define EPM_TIM5                 0x0114u
#define EPM_TIM5_T_RFC_SHIFT     0
#define EPM_TIM5_T_RFCSB_SHIFT   16
#define EPM_TIM5_MASK            0xFFFu
#define EPM_PHYLAT               0x0118u
#define EPM_PHYLAT_RD_LAT_SHIFT  0
#define EPM_PHYLAT_WR_LAT_SHIFT  8
#define EPM_REFCTL               0x011Cu
#define EPM_REFCTL_T_REFI_SHIFT       0
#define EPM_REFCTL_T_REFI_MASK        0xFFFFu
#define EPM_REFCTL_POSTPONE_SHIFT     16
#define EPM_REFCTL_POSTPONE_MASK      0xFu
#define EPM_REFCTL_SAME_BANK_SHIFT    24
#define EPM_REFCTL_REF_ENABLE_SHIFT   25
#define EPM_SCHED0               0x0120u
#define EPM_SCHED0_WR_HIGH_SHIFT 0
#define EPM_SCHED0_WR_LOW_SHIFT  8
#define EPM_SCHED0_MASK          0x3Fu
#define EPM_SCHED1               0x0124u
#define EPM_SCHED1_RD_AGE_SHIFT  0
#define EPM_SCHED1_WR_AGE_SHIFT  16
#define EPM_SCHED1_MASK          0xFFFu
#define EPM_PAGE                 0x0128u
#define EPM_PAGE_MIN_SHIFT       0
#define EPM_PAGE_MAX_SHIFT       8
#define EPM_PAGE_ADAPTIVE_SHIFT  16
#define EPM_TEMP                 0x012Cu

/* ---- QoS global ---- */
#define EPM_QOS_RSV              0x0300u
#define EPM_QOS_RSV_READ_SHIFT   0
#define EPM_QOS_RSV_WRITE_SHIFT  8
#define EPM_QOS_RSV_MASK         0x1Fu
#define EPM_CLEAR_RATE           0x0304u
#define EPM_SCRUB_RATE           0x0308u

/* ---- Extent commands ---- */
#define EPM_EXT_CMD              0x0400u
#define EPM_EXT_CMD_EXTENT_SHIFT 0
#define EPM_EXT_CMD_EXTENT_MASK  0x1FFu
#define EPM_EXT_CMD_HOST_SHIFT   16
#define EPM_EXT_CMD_HOST_MASK    0xFu
#define EPM_EXT_CMD_OP_SHIFT     24
#define EPM_EXT_CMD_OP_MASK      0x7u
#define EPM_EXT_CMD_CLEAR_SHIFT  28
#define EPM_EXT_OP_ADD           1u
#define EPM_EXT_OP_RELEASE       2u
#define EPM_EXT_OP_REASSIGN      3u
#define EPM_EXT_STATUS           0x0404u
#define EPM_EXT_STATUS_BUSY_SHIFT    0
#define EPM_EXT_STATUS_RESULT_SHIFT  4
#define EPM_EXT_STATUS_RESULT_MASK   0xFu
#define EPM_EXT_RESULT_OK        0u
#define EPM_EXT_RESULT_INVALID   1u
#define EPM_EXT_RESULT_BUSY      2u
#define EPM_EXT_RESULT_PENDING   15u
#define EPM_EXT_SEL              0x0408u
#define EPM_EXT_INFO             0x040Cu
#define EPM_EXT_INFO_STATE_SHIFT 0
#define EPM_EXT_INFO_STATE_MASK  0x3u
#define EPM_EXT_INFO_OWNER_SHIFT 4
#define EPM_EXT_INFO_OWNER_MASK  0xFu
#define EPM_EXT_INFO_DIRTY_SHIFT 8
#define EPM_EXT_STATE_FREE       0u
#define EPM_EXT_STATE_ACTIVE     1u
#define EPM_EXT_STATE_DRAINING   2u
#define EPM_EXT_STATE_CLEARING   3u

/* ---- Scrub and error log ---- */
#define EPM_SCRUB_CTRL           0x0500u
#define EPM_SCRUB_CTRL_ENABLE_SHIFT   0
#define EPM_SCRUB_CTRL_INTERVAL_SHIFT 8
#define EPM_SCRUB_CTRL_INTERVAL_MASK  0xFFFFFFu
#define EPM_ERR_CE               0x0510u
#define EPM_ERR_UE               0x0514u
#define EPM_ERR_ACCESS           0x0518u
#define EPM_ERR_MALFORM          0x051Cu
#define EPM_ERR_CLEAR            0x0520u
#define EPM_ERR_CLEAR_REARM_SHIFT 4
#define EPM_ERR_CLEAR_SCRUB_SHIFT 5
#define EPM_ERR_SCRUB            0x0524u
#define EPM_ERR_SCRUB_CE_SHIFT   0
#define EPM_ERR_SCRUB_UE_SHIFT   16
#define EPM_FIRST_INFO           0x0530u
#define EPM_FIRST_INFO_VALID_SHIFT    0
#define EPM_FIRST_INFO_KIND_SHIFT     1
#define EPM_FIRST_INFO_SCRUB_SHIFT    3
#define EPM_FIRST_INFO_SC_SHIFT       4
#define EPM_FIRST_INFO_RANK_SHIFT     6
#define EPM_FIRST_INFO_BG_SHIFT       8
#define EPM_FIRST_INFO_BANK_SHIFT     12
#define EPM_FIRST_INFO_HOST_SHIFT     16
#define EPM_FIRST_INFO_SYNDROME_SHIFT 24
#define EPM_FIRST_RC             0x0534u
#define EPM_FIRST_RC_ROW_SHIFT   0
#define EPM_FIRST_RC_COL_SHIFT   24
#define EPM_FIRST_HA_LO          0x0538u
#define EPM_FIRST_HA_HI          0x053Cu
#define EPM_INT_STATUS           0x0540u
#define EPM_INT_MASK             0x0544u
#define EPM_INT_CE               (1u << 0)
#define EPM_INT_UE               (1u << 1)
#define EPM_INT_ACCESS           (1u << 2)
#define EPM_INT_MALFORM          (1u << 3)
#define EPM_INT_PROTOCOL         (1u << 4)
#define EPM_INT_EXTENT           (1u << 5)
#define EPM_INT_FWQ              (1u << 6)

/* ---- Firmware command queues ---- */
#define EPM_FWQ_DATA(sc)         (0x0600u + 0x10u * (unsigned)(sc))
#define EPM_FWQ_PUSH(sc)         (0x0604u + 0x10u * (unsigned)(sc))
#define EPM_FWQ_STATUS(sc)       (0x0608u + 0x10u * (unsigned)(sc))
#define EPM_FWQ_DATA_MR_ADDR_SHIFT 0
#define EPM_FWQ_DATA_MR_DATA_SHIFT 8
#define EPM_FWQ_DATA_WAIT_SHIFT    16
#define EPM_FWQ_DATA_WAIT_MASK     0xFFFu
#define EPM_FWQ_PUSH_OP_SHIFT      0
#define EPM_FWQ_PUSH_RANK_SHIFT    4
#define EPM_FWQ_OP_MRW           0u
#define EPM_FWQ_OP_MPC           1u
#define EPM_FWQ_OP_PREAB         2u
#define EPM_FWQ_OP_REFAB         3u
#define EPM_FWQ_OP_WAIT          4u
#define EPM_FWQ_DEPTH            16u
#define EPM_FWQ_STATUS_COUNT_MASK     0x1Fu
#define EPM_FWQ_STATUS_IDLE_SHIFT     8
#define EPM_FWQ_STATUS_OVERFLOW_SHIFT 9

/* ---- Histograms ---- */
#define EPM_HIST_CTRL            0x0700u
#define EPM_HIST_CLEAR           0x0704u
#define EPM_HIST(lane, host, bin) \
  (0x4000u + 0x400u * (unsigned)(lane) + 0x40u * (unsigned)(host) + 4u * (unsigned)(bin))

/* ---- Ranges and QoS per host, shadowed ---- */
#define EPM_RANGE_BASE(host, range) (0x1000u + 0x40u * (unsigned)(host) + 8u * (unsigned)(range))
#define EPM_RANGE_MAP(host, range)  (EPM_RANGE_BASE(host, range) + 4u)
#define EPM_RANGE_BASE_BASE_MASK    0xFFFFFu
#define EPM_RANGE_BASE_VALID_SHIFT  31
#define EPM_RANGE_MAP_COUNT_MASK    0x3FFu
#define EPM_RANGE_MAP_EXTENT_SHIFT  16
#define EPM_RANGE_MAP_EXTENT_MASK   0x1FFu
#define EPM_QOS_CTRL(host)       (0x2000u + 0x20u * (unsigned)(host))
#define EPM_QOS_TOKEN(host)      (0x2004u + 0x20u * (unsigned)(host))
#define EPM_QOS_LIMIT(host)      (0x2008u + 0x20u * (unsigned)(host))
#define EPM_QOS_CREDIT(host)     (0x200Cu + 0x20u * (unsigned)(host))
#define EPM_QOS_CTRL_LAT_ENABLE_SHIFT 0
#define EPM_QOS_CTRL_CAP_MODE_SHIFT   1
#define EPM_QOS_TOKEN_RATE_SHIFT      0
#define EPM_QOS_TOKEN_DEPTH_SHIFT     16
#define EPM_QOS_LIMIT_MASK            0x1FFu
#define EPM_QOS_CREDIT_LAT_SHIFT      0
#define EPM_QOS_CREDIT_BW_SHIFT       8
#define EPM_QOS_CREDIT_MASK           0x3Fu

#endif
