/* Nagpur-BF register map, byte addresses on the AXI4-Lite slave */
#ifndef NGP_REGS_H
#define NGP_REGS_H

#define NGP_ID                 0x000u
#define NGP_VERSION            0x004u
#define NGP_CTRL               0x008u
#define NGP_STATUS             0x00Cu
#define NGP_IRQ_STATUS         0x010u
#define NGP_IRQ_ENABLE         0x014u
#define NGP_TB_LOAD_LO         0x018u
#define NGP_TB_LOAD_HI         0x01Cu
#define NGP_TB_ARM             0x020u
#define NGP_TB_LO              0x024u
#define NGP_TB_HI              0x028u
#define NGP_EPOCH_LO           0x030u
#define NGP_EPOCH_HI           0x034u
#define NGP_EPOCH_ARM          0x038u
#define NGP_MODE               0x040u
#define NGP_MODE_ACTIVE        0x044u
#define NGP_PWR_SAMPLES        0x048u
#define NGP_SWITCH_LO          0x050u
#define NGP_SWITCH_HI          0x054u
#define NGP_SWITCH_ARM         0x058u
#define NGP_PROBE_SEL          0x060u
#define NGP_PROBE_TICK_LO      0x064u
#define NGP_PROBE_TICK_HI      0x068u
#define NGP_PROBE_ARM          0x06Cu
#define NGP_PROBE_STATE        0x070u
#define NGP_PROBE_MU           0x074u
#define NGP_PROBE_WX_I         0x078u
#define NGP_PROBE_WX_Q         0x07Cu
#define NGP_PROBE_WY_I         0x080u
#define NGP_PROBE_WY_Q         0x084u

/* Counters */
#define NGP_CNT_IN_LATE        0x100u
#define NGP_CNT_IN_EARLY       0x104u
#define NGP_CNT_IN_TS          0x108u
#define NGP_CNT_UNDERRUN       0x10Cu
#define NGP_CNT_CLAMP          0x110u
#define NGP_CNT_RX_CRC         0x114u
#define NGP_CNT_RX_ALIGN       0x118u
#define NGP_CNT_RX_LANE_OVF    0x11Cu
#define NGP_CNT_UP_MISSING     0x120u
#define NGP_CNT_UP_STALE       0x124u
#define NGP_CNT_UP_FULL        0x128u
#define NGP_CNT_UP_MODE        0x12Cu
#define NGP_CNT_UP_MATCH       0x130u
#define NGP_CNT_TX_DROP        0x134u
#define NGP_CNT_PKT_DROP       0x138u
#define NGP_CNT_PKT_SENT       0x13Cu
#define NGP_CNT_FRAMES         0x140u
#define NGP_CNT_BF_SAT         0x144u

/* Arrays, index times 4. POWER takes APs 0 to 31 and POWER_UPPER APs 32 to
   63, because FLAGCNT follows POWER. */
#define NGP_POWER(p)           (0x200u + 4u * (p))
#define NGP_FLAGCNT(a)         (0x280u + 4u * (a))
#define NGP_COARSE_DELAY(a)    (0x300u + 4u * (a))
#define NGP_FARROW(i)          (0x400u + 4u * (i))
#define NGP_TAIL_SCALE(i)      (0x500u + 4u * (i))
#define NGP_SAT_CNT(i)         (0x600u + 4u * (i))
#define NGP_POWER_UPPER(p)     (0x700u + 4u * ((p) - 32u))

/* Spectral-kurtosis flagging */
#define NGP_SK_CTRL            0x800u
#define NGP_SK_CTRL_ACTIVE     0x804u
#define NGP_SK_R_LOW           0x808u
#define NGP_SK_R_HIGH          0x80Cu
#define NGP_SK_FLOOR           0x810u
#define NGP_SK_FLAGGED         0x814u
#define NGP_SK_CAP_SEL         0x818u
#define NGP_SK_CAP_TICK_LO     0x81Cu
#define NGP_SK_CAP_TICK_HI     0x820u
#define NGP_SK_CAP_ARM         0x824u
#define NGP_SK_CAP_STATE       0x828u
#define NGP_SK_CAP_S1          0x82Cu
#define NGP_SK_CAP_S2_LO       0x830u
#define NGP_SK_CAP_S2_HI       0x834u
#define NGP_SK_CAP_BLOCK_LO    0x838u
#define NGP_SK_CAP_BLOCK_HI    0x83Cu
#define NGP_SK_CNT(a)          (0x880u + 4u * (a))

#define NGP_NUM_AP             32u
#define NGP_NUM_ANT            16u
#define NGP_NUM_COEF           32u
#define NGP_NUM_SCALE          64u
#define NGP_NUM_AP_4BIT        64u
#define NGP_NUM_ANT_4BIT       32u
#define NGP_NUM_SCALE_4BIT     32u

/* Reset and fixed values */
#define NGP_ID_VALUE           0x4E475042u
#define NGP_VERSION_VALUE      0x00010002u
#define NGP_PWR_SAMPLES_RESET  1024u
#define NGP_TAIL_SCALE_RESET   0x00070001u
#define NGP_SK_CTRL_RESET      0x00000A00u
#define NGP_SK_R_LOW_RESET     0u
#define NGP_SK_R_HIGH_RESET    0x3FFFFu
#define NGP_SK_FLOOR_RESET     1u

/* CTRL fields */
#define NGP_CTRL_ENABLE        (1u << 0)
#define NGP_CTRL_ROLE_SHIFT    2u
#define NGP_CTRL_ROLE_MASK     (3u << 2)
#define NGP_CTRL_POSITION_SHIFT 8u
#define NGP_CTRL_POSITION_MASK (15u << 8)
#define NGP_CTRL_WIDTH_SHIFT   12u
#define NGP_CTRL_WIDTH_MASK    (1u << 12)
#define NGP_ROLE_SINGLE        0u
#define NGP_ROLE_HEAD          1u
#define NGP_ROLE_MIDDLE        2u
#define NGP_ROLE_TAIL          3u
#define NGP_WIDTH_8BIT         0u
#define NGP_WIDTH_4BIT         1u

/* STATUS fields */
#define NGP_STATUS_TB_RUNNING     (1u << 0)
#define NGP_STATUS_RUNNING        (1u << 1)
#define NGP_STATUS_TB_ARMED       (1u << 2)
#define NGP_STATUS_EPOCH_PENDING  (1u << 3)
#define NGP_STATUS_SWITCH_PENDING (1u << 4)
#define NGP_STATUS_ACTIVE_BANK    (1u << 5)
#define NGP_STATUS_TABLE_VALID    (1u << 6)
#define NGP_STATUS_RX_ALIGNED     (1u << 7)
#define NGP_STATUS_UP_STALE       (1u << 8)
#define NGP_STATUS_RX_IN_RESET    (1u << 9)
#define NGP_STATUS_TX_IN_RESET    (1u << 10)

/* IRQ_STATUS and IRQ_ENABLE bits */
#define NGP_IRQ_IN_LATE        (1u << 0)
#define NGP_IRQ_IN_EARLY       (1u << 1)
#define NGP_IRQ_IN_TS          (1u << 2)
#define NGP_IRQ_CLAMP          (1u << 3)
#define NGP_IRQ_SWITCH_LATE    (1u << 4)
#define NGP_IRQ_RX_ALIGN       (1u << 5)
#define NGP_IRQ_RX_CRC         (1u << 6)
#define NGP_IRQ_UP_MISSING     (1u << 7)
#define NGP_IRQ_TX_DROP        (1u << 8)
#define NGP_IRQ_PKT_DROP       (1u << 9)
#define NGP_IRQ_SK_FLAG        (1u << 10)
#define NGP_IRQ_ALL            0x7FFu

/* TB_ARM, EPOCH_ARM, SWITCH_ARM, PROBE_ARM */
#define NGP_ARM                (1u << 0)

/* PROBE_SEL fields */
#define NGP_PROBE_SEL_ANTENNA_SHIFT 0u
#define NGP_PROBE_SEL_ANTENNA_MASK  (15u << 0)
#define NGP_PROBE_SEL_SLOT_SHIFT    4u
#define NGP_PROBE_SEL_SLOT_MASK     (3u << 4)

/* PROBE_STATE fields */
#define NGP_PROBE_STATE_OFFSET_MASK 0xFFu
#define NGP_PROBE_STATE_VALID       (1u << 8)
#define NGP_PROBE_STATE_CLAMPED     (1u << 9)
#define NGP_PROBE_STATE_CTX_SHIFT   10u
#define NGP_PROBE_STATE_CTX_MASK    (7u << 10)
#define NGP_PROBE_STATE_ARMED       (1u << 30)
#define NGP_PROBE_STATE_DONE        (1u << 31)

/* TAIL_SCALE fields */
#define NGP_TAIL_SCALE_MULT_MASK    0xFFFFu
#define NGP_TAIL_SCALE_SHIFT_SHIFT  16u
#define NGP_TAIL_SCALE_SHIFT_MASK   (31u << 16)

/* SK_CTRL fields */
#define NGP_SK_CTRL_ENABLE     (1u << 0)
#define NGP_SK_CTRL_M_SHIFT    8u
#define NGP_SK_CTRL_M_MASK     (31u << 8)
#define NGP_SK_M_MIN           8u
#define NGP_SK_M_MAX           16u

/* SK_CAP_STATE fields */
#define NGP_SK_CAP_TESTED      (1u << 0)
#define NGP_SK_CAP_LOW         (1u << 1)
#define NGP_SK_CAP_HIGH        (1u << 2)
#define NGP_SK_CAP_FLOOR       (1u << 3)
#define NGP_SK_CAP_ARMED       (1u << 30)
#define NGP_SK_CAP_DONE        (1u << 31)

/* SK timing, in ticks or core cycles */
#define NGP_SK_START_SAMPLES   256u
#define NGP_SK_COPY_LAG        16u
#define NGP_SK_DECISION_LAT    128u
#define NGP_SK_REPORT_LAG      10u
#define NGP_SK_BOUND_FRAC      16u

/* Model-table slave, byte addresses */
#define NGP_TBL_PAIR(a, b)     (32u * (32u * (a) + (b)))
#define NGP_TBL_PAIR_4BIT(a, b) (32u * (16u * (a) + (b)))
#define NGP_TBL_GAIN(p)        (0x4000u + 8u * (p))
#define NGP_TBL_END            0x4200u

#endif
