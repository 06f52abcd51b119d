#ifndef PK_REGS_H
#define PK_REGS_H

/* REGISTER OFFSETS */
#define PK_REG_ID            0x000u
#define PK_REG_VERSION       0x004u
#define PK_REG_CAPABILITY    0x008u
#define PK_REG_CTRL          0x010u
#define PK_REG_STATUS        0x014u
#define PK_REG_REFUSE        0x018u
#define PK_REG_FLAGS         0x020u
#define PK_REG_IRQ_EN        0x024u
#define PK_REG_TIME_FRAME    0x030u
#define PK_REG_TIME_WORD     0x034u
#define PK_REG_TIME_CYCLE    0x038u
#define PK_REG_CUTOFF        0x080u
#define PK_REG_DEADLINE      0x084u
#define PK_REG_POLL          0x088u
#define PK_REG_STALE_FRAMES  0x08Cu
#define PK_REG_QW_ALLOW      0x090u
#define PK_REG_T_EQ          0x094u
#define PK_REG_TX_LATENCY    0x098u
#define PK_REG_EQD_MAX       0x09Cu
#define PK_REG_RESP_TIME     0x0A0u
#define PK_REG_DISC_PERIOD   0x0A4u
#define PK_REG_DISC_SPREAD   0x0A8u
#define PK_REG_RANGE_RETRY   0x0ACu
#define PK_REG_RANGE_CMD     0x0B0u
#define PK_REG_DRIFT_WINDOW  0x0B4u
#define PK_REG_DRIFT_THRESH  0x0B8u
#define PK_REG_MISS_LIMIT    0x0BCu
#define PK_REG_PROF_A(p)     (0x100u + 8u * (p))
#define PK_REG_PROF_B(p)     (0x104u + 8u * (p))
#define PK_REG_PIN_A(s)      (0x200u + 8u * (s))
#define PK_REG_PIN_B(s)      (0x204u + 8u * (s))
#define PK_REG_TBL_CMD       0x300u
#define PK_REG_TBL_DATA(w)   (0x310u + 4u * (w))
#define PK_REG_STAT_INDEX    0x320u
#define PK_REG_STAT_LO       0x324u
#define PK_REG_STAT_HI       0x328u
#define PK_REG_STAT_CLEAR    0x32Cu
#define PK_REG_STAT_STATUS   0x330u
#define PK_REG_DISC_LOG      0x340u
#define PK_REG_DISC_LOG_LEVEL 0x344u
#define PK_REG_MON_ONU       0x350u
#define PK_REG_RANGE_ONU     0x354u

/* RESET VALUES */
#define PK_RST_CUTOFF        50000u
#define PK_RST_DEADLINE      60000u
#define PK_RST_POLL          0x00081008u
#define PK_RST_STALE_FRAMES  64u
#define PK_RST_QW_ALLOW      0u
#define PK_RST_T_EQ          10000u
#define PK_RST_TX_LATENCY    2000u
#define PK_RST_EQD_MAX       1600000u
#define PK_RST_RESP_TIME     0u
#define PK_RST_DISC_PERIOD   0u
#define PK_RST_DISC_SPREAD   0u
#define PK_RST_RANGE_RETRY   3u
#define PK_RST_DRIFT_WINDOW  512u
#define PK_RST_DRIFT_THRESH  0x00040010u
#define PK_RST_MISS_LIMIT    4u
#define PK_RST_PROF_A        0x50204020u
#define PK_RST_PROF_B        0x00002808u
#define PK_RST_PIN_A         0x00000000u
#define PK_RST_PIN_B         0x00000000u
#define PK_RST_STATUS        0x00000002u

/* IDENTIFICATION */
#define PK_ID_VALUE          0x504B4442u
#define PK_VERSION_VALUE     0x00010000u

#define PK_CAP_NOTICE        (1u << 0)
#define PK_CAP_STAT          (1u << 1)
#define PK_CAP_ROGUE         (1u << 2)
#define PK_CAP_LOG2_ONU_SHIFT    16
#define PK_CAP_LOG2_ONU_MASK     (0xFFu << 16)
#define PK_CAP_LOG2_ALLOC_SHIFT  24
#define PK_CAP_LOG2_ALLOC_MASK   (0xFFu << 24)

/* CONTROL AND STATUS */
#define PK_CTRL_COMMIT       (1u << 0)

#define PK_STATUS_LOCKED     (1u << 0)
#define PK_STATUS_READY      (1u << 1)
#define PK_STATUS_COMMIT     (1u << 2)
#define PK_STATUS_BANK       (1u << 3)
#define PK_STATUS_DBA_BUSY   (1u << 4)

#define PK_REFUSE_REASON_SHIFT   0
#define PK_REFUSE_REASON_MASK    0x0000000Fu
#define PK_REFUSE_INDEX_SHIFT    16
#define PK_REFUSE_INDEX_MASK     0x03FF0000u

/* COMMIT REFUSAL REASONS */
#define PK_RSN_NONE          0u
#define PK_RSN_ALLOC_RANGE   1u
#define PK_RSN_ALLOC_ONU     2u
#define PK_RSN_RATE          3u
#define PK_RSN_PIN_OVERLAP   4u
#define PK_RSN_PIN_FRAME     5u
#define PK_RSN_PROFILE       6u
#define PK_RSN_TIMELINE      7u
#define PK_RSN_ADMISSION     8u
#define PK_RSN_RECORDS       9u
#define PK_RSN_MODE          10u
#define PK_RSN_RANGE_FIT     11u
#define PK_RSN_MONITOR       12u

/* FLAGS AND IRQ_EN */
#define PK_FL_MISSING        (1u << 0)
#define PK_FL_SLIP           (1u << 1)
#define PK_FL_DEADLINE       (1u << 2)
#define PK_FL_ABORT          (1u << 3)
#define PK_FL_REFUSED        (1u << 4)
#define PK_FL_SHADOW_WR      (1u << 5)
#define PK_FL_RPT_DROP       (1u << 6)
#define PK_FL_STALE          (1u << 7)
#define PK_FL_SWAPPED        (1u << 8)
#define PK_FL_LOCK           (1u << 9)
#define PK_FL_RANGE_FAIL     (1u << 10)
#define PK_FL_SUSPEND        (1u << 11)
#define PK_FL_NOTICE_MISS    (1u << 12)
#define PK_FL_ROGUE          (1u << 13)
#define PK_FL_BRX_LATE       (1u << 14)
#define PK_FL_DISC_OVF       (1u << 15)
#define PK_FL_RANGED         (1u << 16)
#define PK_FL_UNMATCHED      (1u << 17)
#define PK_FL_MISS_BURST     (1u << 18)
#define PK_FL_ALL            0x0007FFFFu

/* COUNTERS */
#define PK_CNT_RPT_ACCEPTED      0x040u
#define PK_CNT_RPT_DROP_RANGE    0x044u
#define PK_CNT_RPT_DROP_DISABLED 0x048u
#define PK_CNT_RPT_DROP_ONU      0x04Cu
#define PK_CNT_RPT_DROP_INACTIVE 0x050u
#define PK_CNT_RPT_DROP_RSVD     0x054u
#define PK_CNT_RPT_DROP_TAG      0x058u
#define PK_CNT_STALE             0x05Cu
#define PK_CNT_MAP_SENT          0x060u
#define PK_CNT_MAP_ABORT         0x064u
#define PK_CNT_DEADLINE_MISS     0x068u
#define PK_CNT_MISSING_STROBE    0x06Cu
#define PK_CNT_SLIP              0x070u
#define PK_CNT_DBA_CUT           0x074u
#define PK_CNT_BRX_LATE          0x078u
#define PK_CNT_NOTICE_MISS       0x07Cu
#define PK_CNT_NTC_ACCEPTED      0x0C0u
#define PK_CNT_NTC_LATE          0x0C4u
#define PK_CNT_NTC_HORIZON       0x0C8u
#define PK_CNT_NTC_NO_SLOT       0x0CCu
#define PK_CNT_NTC_REASSIGNED    0x0D0u
#define PK_CNT_NTC_DISABLED      0x0D4u
#define PK_CNT_NTC_EXPIRED       0x0D8u
#define PK_CNT_NTC_TRUNCATED     0x0DCu
#define PK_CNT_NTC_QW_DROP       0x0E0u
#define PK_CNT_RANGE_FAIL        0x0E4u
#define PK_CNT_DISC_OVF          0x0E8u
#define PK_CNT_MON_UNMATCHED     0x0ECu
#define PK_CNT_MON_MISSING       0x0F0u
#define PK_CNT_MON_SUSPEND       0x0F4u
#define PK_CNT_ROGUE_TOTAL       0x0F8u
#define PK_CNT_ROGUE_FRAME       0x0FCu

/* GLOBAL FIELDS */
#define PK_WORD_MASK             0x0001FFFFu
#define PK_POLL_PERIOD_SHIFT     0
#define PK_POLL_PERIOD_MASK      0x000000FFu
#define PK_POLL_LIMIT_SHIFT      8
#define PK_POLL_LIMIT_MASK       0x0000FF00u
#define PK_POLL_WORDS_SHIFT      16
#define PK_POLL_WORDS_MASK       0xFFFF0000u
#define PK_STALE_FRAMES_MASK     0x000000FFu
#define PK_TX_LATENCY_MASK       0x0000FFFFu
#define PK_EQD_MAX_MASK          0x003FFFFFu
#define PK_RESP_TIME_MASK        0x0000FFFFu

/* RANGING AND MONITOR FIELDS */
#define PK_DISC_PERIOD_MASK      0x0000FFFFu
#define PK_DISC_SPREAD_MASK      0x0001FFFFu
#define PK_RANGE_RETRY_MASK      0x0000000Fu
#define PK_RANGE_CMD_DISC_NOW    (1u << 0)
#define PK_DRIFT_WINDOW_MASK     0x0000FFFFu
#define PK_DRIFT_THRESH_SHIFT    0
#define PK_DRIFT_THRESH_MASK     0x0000FFFFu
#define PK_DRIFT_SHIFT_SHIFT     16
#define PK_DRIFT_SHIFT_MASK      0x000F0000u
#define PK_MISS_LIMIT_MASK       0x000000FFu

#define PK_DISC_LOG_VALID        (1u << 31)
#define PK_DISC_LOG_BIT_SHIFT    17
#define PK_DISC_LOG_BIT_MASK     0x003E0000u
#define PK_DISC_LOG_WORD_SHIFT   0
#define PK_DISC_LOG_WORD_MASK    0x0001FFFFu
#define PK_DISC_LOG_LEVEL_MASK   0x0000003Fu

#define PK_MON_ONU_SHIFT         0
#define PK_MON_ONU_MASK          0x000000FFu
#define PK_MON_CAUSE_SHIFT       8
#define PK_MON_CAUSE_MASK        0x00000300u
#define PK_MON_CAUSE_WINDOW      1u
#define PK_MON_CAUSE_MISSING     2u
#define PK_RANGE_ONU_MASK        0x000000FFu

/* STATISTICS WINDOW */
#define PK_STAT_INDEX_ALLOC_SHIFT 0
#define PK_STAT_INDEX_ALLOC_MASK  0x000003FFu
#define PK_STAT_INDEX_RECEIVED    (1u << 16)
#define PK_STAT_HI_MASK           0x0000FFFFu
#define PK_STAT_CLEAR_ALLOC_MASK  0x000003FFu
#define PK_STAT_CLEAR_ALL         (1u << 31)
#define PK_STAT_STATUS_SWEEP      (1u << 0)

/* PROFILE FIELDS */
#define PK_PROF_A_GUARD_SHIFT       0
#define PK_PROF_A_GUARD_MASK        0x000000FFu
#define PK_PROF_A_PREAMBLE_SHIFT    8
#define PK_PROF_A_PREAMBLE_MASK     0x0000FF00u
#define PK_PROF_A_DELIM_SHIFT       16
#define PK_PROF_A_DELIM_MASK        0x00FF0000u
#define PK_PROF_A_RESET_LEAD_SHIFT  24
#define PK_PROF_A_RESET_LEAD_MASK   0xFF000000u
#define PK_PROF_B_OPEN_LEAD_SHIFT   0
#define PK_PROF_B_OPEN_LEAD_MASK    0x000000FFu
#define PK_PROF_B_CLOSE_LAG_SHIFT   8
#define PK_PROF_B_CLOSE_LAG_MASK    0x0000FF00u

/* PINNED SLOT FIELDS */
#define PK_PIN_A_OFFSET_SHIFT    0
#define PK_PIN_A_OFFSET_MASK     0x0001FFFFu
#define PK_PIN_A_EN              (1u << 31)
#define PK_PIN_B_SIZE_SHIFT      0
#define PK_PIN_B_SIZE_MASK       0x0001FFFFu
#define PK_PIN_B_ALLOC_SHIFT     20
#define PK_PIN_B_ALLOC_MASK      0x3FF00000u

/* TABLE WINDOW */
#define PK_TBL_CMD_INDEX_SHIFT   0
#define PK_TBL_CMD_INDEX_MASK    0x000003FFu
#define PK_TBL_CMD_TABLE_SHIFT   16
#define PK_TBL_CMD_TABLE_MASK    0x00070000u
#define PK_TBL_CMD_WRITE         (1u << 31)

#define PK_TBL_SLA_SHADOW        0u
#define PK_TBL_ONU_SHADOW        1u
#define PK_TBL_SLA_ACTIVE        2u
#define PK_TBL_ONU_ACTIVE        3u
#define PK_TBL_ALLOC_CTX         4u
#define PK_TBL_ONU_CTX           5u

/* SLA ENTRY, AS 32-BIT WORDS DATA0 TO DATA3 */
#define PK_SLA_W0_FIXED_SHIFT    0
#define PK_SLA_W0_FIXED_MASK     0x007FFFFFu
#define PK_SLA_W1_ASSURED_SHIFT  0
#define PK_SLA_W1_ASSURED_MASK   0x007FFFFFu
#define PK_SLA_W2_MAXR_SHIFT     0
#define PK_SLA_W2_MAXR_MASK      0x0001FFFFu
#define PK_SLA_W2_WEIGHT_SHIFT   24
#define PK_SLA_W2_WEIGHT_MASK    0xFF000000u
#define PK_SLA_W3_ONU_SHIFT      0
#define PK_SLA_W3_ONU_MASK       0x000000FFu
#define PK_SLA_W3_EN             (1u << 31)

/* ONU ENTRY, AS 32-BIT WORDS DATA0 AND DATA1 */
#define PK_ONU_W0_PRESET_SHIFT   0
#define PK_ONU_W0_PRESET_MASK    0x003FFFFFu
#define PK_ONU_W1_MODE_SHIFT     0
#define PK_ONU_W1_MODE_MASK      0x00000003u
#define PK_ONU_W1_PROFILE_SHIFT  4
#define PK_ONU_W1_PROFILE_MASK   0x00000030u
#define PK_ONU_W1_FIRST_SHIFT    8
#define PK_ONU_W1_FIRST_MASK     0x0003FF00u
#define PK_ONU_W1_COUNT_SHIFT    24
#define PK_ONU_W1_COUNT_MASK     0x1F000000u

#define PK_MODE_OFF              0u
#define PK_MODE_RANGING          1u
#define PK_MODE_PRESET           2u

/* ALLOCATION CONTEXT, AS 32-BIT WORDS DATA0 TO DATA3 */
#define PK_ACX_W0_EST_SHIFT      0
#define PK_ACX_W0_EST_MASK       0x00FFFFFFu
#define PK_ACX_LRF_BIT           24
#define PK_ACX_LGF_BIT           40
#define PK_ACX_FRAME_BITS        16
#define PK_ACX_HIST_BIT(h)       (56 + 20 * (h))
#define PK_ACX_HIST_GRANT_MASK   0x0001FFFFu
#define PK_ACX_HIST_TAG_SHIFT    17
#define PK_ACX_HIST_TAG_MASK     0x000E0000u

/* ONU CONTEXT, AS 32-BIT WORDS DATA0 AND DATA1 */
#define PK_OCX_W0_EQD_SHIFT      0
#define PK_OCX_W0_EQD_MASK       0x003FFFFFu
#define PK_OCX_W0_STATE_SHIFT    24
#define PK_OCX_W0_STATE_MASK     0x07000000u
#define PK_OCX_W0_HOLD           (1u << 31)
#define PK_OCX_W1_DRIFT_SHIFT    0
#define PK_OCX_W1_DRIFT_MASK     0x0000FFFFu
#define PK_OCX_W1_MISS_SHIFT     16
#define PK_OCX_W1_MISS_MASK      0x00FF0000u
#define PK_OCX_W1_SAMPLES_SHIFT  24
#define PK_OCX_W1_SAMPLES_MASK   0xFF000000u

#define PK_OST_OFF               0u
#define PK_OST_UNRANGED          1u
#define PK_OST_EQD_PENDING       2u
#define PK_OST_IN_SERVICE        3u
#define PK_OST_SUSPENDED         4u
#define PK_OST_RANGING_FAILED    5u

#endif
