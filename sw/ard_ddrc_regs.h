/* Ardara-DDRC register map */

#ifndef ARD_DDRC_REGS_H
#define ARD_DDRC_REGS_H

/* Identification */
#define ARD_REG_ID                      0x000u
#define ARD_REG_VERSION                 0x004u
#define ARD_ID_VALUE                    0x41524444u
#define ARD_VERSION_VALUE               0x00010000u

/* Control */
#define ARD_REG_CTRL                    0x008u
#define ARD_CTRL_INIT_START_SHIFT       0u
#define ARD_CTRL_INIT_START_MASK        0x00000001u
#define ARD_CTRL_QUIESCE_SHIFT          1u
#define ARD_CTRL_QUIESCE_MASK           0x00000002u
#define ARD_CTRL_FREQ_START_SHIFT       2u
#define ARD_CTRL_FREQ_START_MASK        0x00000004u
#define ARD_CTRL_FREQ_TARGET_SHIFT      4u
#define ARD_CTRL_FREQ_TARGET_MASK       0x00000030u
#define ARD_CTRL_ECC_FLUSH_SHIFT        8u
#define ARD_CTRL_ECC_FLUSH_MASK         0x00000100u

/* Status */
#define ARD_REG_STATUS                  0x00Cu
#define ARD_STATUS_RUNNING_SHIFT        0u
#define ARD_STATUS_RUNNING_MASK         0x00000001u
#define ARD_STATUS_INIT_BUSY_SHIFT      1u
#define ARD_STATUS_INIT_BUSY_MASK       0x00000002u
#define ARD_STATUS_QUIESCED_SHIFT       2u
#define ARD_STATUS_QUIESCED_MASK        0x00000004u
#define ARD_STATUS_FREQ_BUSY_SHIFT      3u
#define ARD_STATUS_FREQ_BUSY_MASK       0x00000008u
#define ARD_STATUS_ACTIVE_SET_SHIFT     4u
#define ARD_STATUS_ACTIVE_SET_MASK      0x00000030u
#define ARD_STATUS_PHY_FAULT_SHIFT      8u
#define ARD_STATUS_PHY_FAULT_MASK       0x00000100u
#define ARD_STATUS_FREQ_ERR_SHIFT       9u
#define ARD_STATUS_FREQ_ERR_MASK        0x00000200u
#define ARD_STATUS_FREQ_CAUSE_SHIFT     10u
#define ARD_STATUS_FREQ_CAUSE_MASK      0x00000C00u
#define ARD_STATUS_RQ_EMPTY_SHIFT       16u
#define ARD_STATUS_RQ_EMPTY_MASK        0x00010000u
#define ARD_STATUS_WQ_EMPTY_SHIFT       17u
#define ARD_STATUS_WQ_EMPTY_MASK        0x00020000u

/* Static configuration, refused with an error while the controller runs */
#define ARD_REG_CFG                     0x010u
#define ARD_CFG_RESET                   0x00001052u
#define ARD_CFG_BANK_ORG_SHIFT          0u
#define ARD_CFG_BANK_ORG_MASK           0x00000003u
#define ARD_CFG_TWO_RANKS_SHIFT         2u
#define ARD_CFG_TWO_RANKS_MASK          0x00000004u
#define ARD_CFG_MAP_SHIFT               4u
#define ARD_CFG_MAP_MASK                0x00000030u
#define ARD_CFG_BL32_SHIFT              6u
#define ARD_CFG_BL32_MASK               0x00000040u
#define ARD_CFG_ECC_EN_SHIFT            7u
#define ARD_CFG_ECC_EN_MASK             0x00000080u
#define ARD_CFG_ROW_BITS_SHIFT          8u
#define ARD_CFG_ROW_BITS_MASK           0x00001F00u
#define ARD_CFG_REF_PER_BANK_SHIFT      16u
#define ARD_CFG_REF_PER_BANK_MASK       0x00010000u
#define ARD_REG_ECC_BASE                0x014u
#define ARD_ECC_BASE_LINE_SHIFT         0u
#define ARD_ECC_BASE_LINE_MASK          0x07FFFFFFu

/* Bank organizations and address maps */
#define ARD_ORG_8B                      0u
#define ARD_ORG_16B                     1u
#define ARD_ORG_BG                      2u
#define ARD_MAP_CONT                    0u
#define ARD_MAP_INTLV                   1u
#define ARD_MAP_XOR                     2u

/* Run-time settings */
#define ARD_REG_PAGE                    0x018u
#define ARD_PAGE_POLICY_SHIFT           0u
#define ARD_PAGE_POLICY_MASK            0x00000003u
#define ARD_PAGE_TIMER_SHIFT            16u
#define ARD_PAGE_TIMER_MASK             0xFFFF0000u
#define ARD_PAGE_OPEN                   0u
#define ARD_PAGE_CLOSED                 1u
#define ARD_PAGE_TIMER                  2u
#define ARD_REG_SCHED                   0x01Cu
#define ARD_SCHED_RESET                 0x00100818u
#define ARD_SCHED_WR_HI_SHIFT           0u
#define ARD_SCHED_WR_HI_MASK            0x0000003Fu
#define ARD_SCHED_WR_LO_SHIFT           8u
#define ARD_SCHED_WR_LO_MASK            0x00003F00u
#define ARD_SCHED_RANK_GROUP_SHIFT      16u
#define ARD_SCHED_RANK_GROUP_MASK       0x00FF0000u
#define ARD_REG_REF                     0x020u
#define ARD_REF_RESET                   0x00000108u
#define ARD_REF_LIMIT_SHIFT             0u
#define ARD_REF_LIMIT_MASK              0x0000000Fu
#define ARD_REF_EN_SHIFT                8u
#define ARD_REF_EN_MASK                 0x00000100u
#define ARD_REG_PWR                     0x024u
#define ARD_PWR_PD_IDLE_SHIFT           0u
#define ARD_PWR_PD_IDLE_MASK            0x0000FFFFu
#define ARD_PWR_SR_IDLE_SHIFT           16u
#define ARD_PWR_SR_IDLE_MASK            0xFFFF0000u
#define ARD_REG_AGE                     0x028u
#define ARD_AGE_RESET                   0x00000100u
#define ARD_AGE_LIMIT_SHIFT             0u
#define ARD_AGE_LIMIT_MASK              0x00000FFFu
#define ARD_REG_SEQ                     0x02Cu
#define ARD_SEQ_MRW_COUNT_SHIFT         0u
#define ARD_SEQ_MRW_COUNT_MASK          0x0000003Fu

/* Interrupts, status bits are cleared by writing 1 */
#define ARD_REG_INT_STATUS              0x030u
#define ARD_REG_INT_ENABLE              0x034u
#define ARD_INT_PHY_FAULT_SHIFT         0u
#define ARD_INT_PHY_FAULT_MASK          0x00000001u
#define ARD_INT_ECC_CE_SHIFT            1u
#define ARD_INT_ECC_CE_MASK             0x00000002u
#define ARD_INT_ECC_UE_SHIFT            2u
#define ARD_INT_ECC_UE_MASK             0x00000004u
#define ARD_INT_INIT_DONE_SHIFT         3u
#define ARD_INT_INIT_DONE_MASK          0x00000008u
#define ARD_INT_FREQ_DONE_SHIFT         4u
#define ARD_INT_FREQ_DONE_MASK          0x00000010u
#define ARD_INT_FREQ_ERR_SHIFT          5u
#define ARD_INT_FREQ_ERR_MASK           0x00000020u

/* Mode-register read result */
#define ARD_REG_MRR_DATA                0x038u
#define ARD_MRR_DATA_SHIFT              0u
#define ARD_MRR_DATA_MASK               0x000000FFu
#define ARD_MRR_VALID_SHIFT             8u
#define ARD_MRR_VALID_MASK              0x00000100u

/* Frequency switch acknowledge time-out and the causes in STATUS.FREQ_CAUSE */
#define ARD_REG_FREQ                    0x03Cu
#define ARD_FREQ_RESET                  0x00001000u
#define ARD_FREQ_TIMEOUT_SHIFT          0u
#define ARD_FREQ_TIMEOUT_MASK           0x0000FFFFu
#define ARD_FREQ_CAUSE_BUSY             1u
#define ARD_FREQ_CAUSE_SET              2u
#define ARD_FREQ_CAUSE_TIMEOUT          3u

/* Per-port QoS */
#define ARD_NPORT                       8u
#define ARD_REG_QOS_BASE                0x100u
#define ARD_REG_QOS_STRIDE              0x010u
#define ARD_QOS_CFG                     0x000u
#define ARD_QOS_DEADLINE                0x004u
#define ARD_QOS_TOKEN                   0x008u
#define ARD_REG_QOS(port, reg)          (ARD_REG_QOS_BASE + (port) * ARD_REG_QOS_STRIDE + (reg))
#define ARD_QOS_CLASS_SHIFT             0u
#define ARD_QOS_CLASS_MASK              0x00000003u
#define ARD_QOS_MAX_RD_SHIFT            8u
#define ARD_QOS_MAX_RD_MASK             0x0000FF00u
#define ARD_QOS_DEADLINE_VAL_SHIFT      0u
#define ARD_QOS_DEADLINE_VAL_MASK       0x00000FFFu
#define ARD_QOS_RATE_SHIFT              0u
#define ARD_QOS_RATE_MASK               0x0000FFFFu
#define ARD_QOS_DEPTH_SHIFT             16u
#define ARD_QOS_DEPTH_MASK              0x00FF0000u
#define ARD_CLASS_BE                    0u
#define ARD_CLASS_LL                    1u
#define ARD_CLASS_RT                    2u

/* Timing sets, one 16-bit word per field */
#define ARD_NSET                        3u
#define ARD_TIM_N                       32u
#define ARD_REG_TSET_BASE               0x200u
#define ARD_REG_TSET_STRIDE             0x080u
#define ARD_REG_TSET(set, field)        (ARD_REG_TSET_BASE + (set) * ARD_REG_TSET_STRIDE + (field) * 4u)
#define ARD_TSET_VALUE_MASK             0x0000FFFFu
#define ARD_T_RCD                       0u
#define ARD_T_RPPB                      1u
#define ARD_T_RPAB                      2u
#define ARD_T_RAS                       3u
#define ARD_T_RC                        4u
#define ARD_T_RRDL                      5u
#define ARD_T_RRDS                      6u
#define ARD_T_FAW                       7u
#define ARD_T_CCDL                      8u
#define ARD_T_CCDS                      9u
#define ARD_T_WTRL                      10u
#define ARD_T_WTRS                      11u
#define ARD_T_RTW                       12u
#define ARD_T_WR                        13u
#define ARD_T_RTP                       14u
#define ARD_T_CCDMW                     15u
#define ARD_T_RKRD                      16u
#define ARD_T_RKWR                      17u
#define ARD_T_RFCAB                     18u
#define ARD_T_RFCPB                     19u
#define ARD_T_PBR2PBR                   20u
#define ARD_T_REFI                      21u
#define ARD_T_REFIPB                    22u
#define ARD_T_XP                        23u
#define ARD_T_XSR                       24u
#define ARD_T_SR                        25u
#define ARD_T_MRW                       26u
#define ARD_T_MRD                       27u
#define ARD_T_RDLAT                     28u
#define ARD_T_WDLAT                     29u

/* Mode-register table */
#define ARD_REG_MRW_BASE                0x400u
#define ARD_MRW_N                       32u
#define ARD_REG_MRW(idx)                (ARD_REG_MRW_BASE + (idx) * 4u)
#define ARD_MRW_RANK_SHIFT              0u
#define ARD_MRW_RANK_MASK               0x00000003u
#define ARD_MRW_IS_MRR_SHIFT            2u
#define ARD_MRW_IS_MRR_MASK             0x00000004u
#define ARD_MRW_MA_SHIFT                8u
#define ARD_MRW_MA_MASK                 0x0000FF00u
#define ARD_MRW_OP_SHIFT                16u
#define ARD_MRW_OP_MASK                 0x00FF0000u
#define ARD_MRW_WAIT_SHIFT              24u
#define ARD_MRW_WAIT_MASK               0xFF000000u

/* ECC, scrub and error log */
#define ARD_REG_ECC_CTRL                0x500u
#define ARD_REG_SCRUB_START             0x504u
#define ARD_REG_SCRUB_END               0x508u
#define ARD_REG_SCRUB_RATE              0x50Cu
#define ARD_REG_ERR_ADDR                0x510u
#define ARD_REG_ERR_INFO                0x514u
#define ARD_REG_ERR_CE_COUNT            0x518u
#define ARD_REG_ERR_UE_COUNT            0x51Cu
#define ARD_ECC_CTRL_SCRUB_EN_SHIFT     0u
#define ARD_ECC_CTRL_SCRUB_EN_MASK      0x00000001u
#define ARD_ECC_CTRL_INIT_START_SHIFT   1u
#define ARD_ECC_CTRL_INIT_START_MASK    0x00000002u
#define ARD_ECC_CTRL_CNT_CLEAR_SHIFT    2u
#define ARD_ECC_CTRL_CNT_CLEAR_MASK     0x00000004u
#define ARD_ECC_CTRL_DRAIN_AFTER_SHIFT  8u
#define ARD_ECC_CTRL_DRAIN_AFTER_MASK   0x00000F00u
#define ARD_ECC_CTRL_RESET              0x00000400u
#define ARD_ECC_CTRL_INIT_BUSY_SHIFT    16u
#define ARD_ECC_CTRL_INIT_BUSY_MASK     0x00010000u
#define ARD_ECC_CTRL_INIT_DONE_SHIFT    17u
#define ARD_ECC_CTRL_INIT_DONE_MASK     0x00020000u
#define ARD_ECC_CTRL_FLUSH_BUSY_SHIFT   18u
#define ARD_ECC_CTRL_FLUSH_BUSY_MASK    0x00040000u
#define ARD_SCRUB_LINE_SHIFT            0u
#define ARD_SCRUB_LINE_MASK             0x07FFFFFFu
#define ARD_SCRUB_RATE_RESET            0x00001000u
#define ARD_SCRUB_INTERVAL_SHIFT        0u
#define ARD_SCRUB_INTERVAL_MASK         0x00FFFFFFu
#define ARD_ERR_ADDR_WORD_SHIFT         0u
#define ARD_ERR_ADDR_WORD_MASK          0x3FFFFFFFu
#define ARD_ERR_INFO_SYNDROME_SHIFT     0u
#define ARD_ERR_INFO_SYNDROME_MASK      0x000000FFu
#define ARD_ERR_INFO_UE_SHIFT           8u
#define ARD_ERR_INFO_UE_MASK            0x00000100u
#define ARD_ERR_INFO_SOURCE_SHIFT       12u
#define ARD_ERR_INFO_SOURCE_MASK        0x00003000u
#define ARD_ERR_INFO_PORT_SHIFT         16u
#define ARD_ERR_INFO_PORT_MASK          0x00070000u
#define ARD_ERR_INFO_OVERFLOW_SHIFT     30u
#define ARD_ERR_INFO_OVERFLOW_MASK      0x40000000u
#define ARD_ERR_INFO_VALID_SHIFT        31u
#define ARD_ERR_INFO_VALID_MASK         0x80000000u
#define ARD_ERR_SRC_PORT                0u
#define ARD_ERR_SRC_RMW                 1u
#define ARD_ERR_SRC_SCRUB               2u

/* Performance counters */
#define ARD_REG_CNT_CTRL                0x600u
#define ARD_CNT_CLEAR_SHIFT             0u
#define ARD_CNT_CLEAR_MASK              0x00000001u
#define ARD_CNT_FREEZE_SHIFT            1u
#define ARD_CNT_FREEZE_MASK             0x00000002u
#define ARD_REG_CNT_TOTAL_LO            0x604u
#define ARD_REG_CNT_TOTAL_HI            0x608u
#define ARD_REG_CNT_RD_DATA             0x60Cu
#define ARD_REG_CNT_WR_DATA             0x610u
#define ARD_REG_CNT_IDLE_REF            0x614u
#define ARD_REG_CNT_IDLE_TURN           0x618u
#define ARD_REG_CNT_IDLE_BANK           0x61Cu
#define ARD_REG_CNT_IDLE_CMD            0x620u
#define ARD_REG_CNT_IDLE_NOREQ          0x624u
#define ARD_REG_CNT_WASTE_WR_32         0x628u
#define ARD_REG_CNT_WASTE_RD_32         0x62Cu
#define ARD_REG_CNT_WASTE_WR_64         0x630u
#define ARD_REG_CNT_WASTE_RD_64         0x634u
#define ARD_REG_CNT_READS               0x638u
#define ARD_REG_CNT_WRITES              0x63Cu
#define ARD_REG_CNT_RT_LAT_BASE         0x640u
#define ARD_REG_CNT_RT_LAT(port)        (ARD_REG_CNT_RT_LAT_BASE + (port) * 4u)
#define ARD_REG_CNT_ACTS                0x660u
#define ARD_REG_CNT_REFS                0x664u
#define ARD_REG_CNT_ECC_CE              0x668u
#define ARD_REG_CNT_ECC_UE              0x66Cu
#define ARD_REG_CNT_RT_LATE_BASE        0x680u
#define ARD_REG_CNT_RT_LATE(port)       (ARD_REG_CNT_RT_LATE_BASE + (port) * 4u)
#define ARD_REG_CNT_RT_BOUND_BASE       0x6A0u
#define ARD_REG_CNT_RT_BOUND(port)      (ARD_REG_CNT_RT_BOUND_BASE + (port) * 4u)

#endif
