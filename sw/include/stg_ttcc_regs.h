/* Stanger-TTCC register map */

#ifndef STG_TTCC_REGS_H
#define STG_TTCC_REGS_H

/* Register byte offsets */
#define STG_REG_ID              0x0000u
#define STG_REG_POC_CMD         0x0004u
#define STG_REG_POC_STATUS      0x0008u
#define STG_REG_ERROR_FLAGS     0x000Cu
#define STG_REG_CYCLE_STATUS    0x0010u
#define STG_REG_ERROR_COUNT     0x0014u
#define STG_REG_CHANNEL_STATUS  0x0018u
#define STG_REG_SLOT_STATUS     0x001Cu
#define STG_REG_MEMBERSHIP_LO   0x0020u
#define STG_REG_MEMBERSHIP_HI   0x0024u
#define STG_REG_WAKEUP_STATUS   0x0028u
#define STG_REG_CHAN_ERR_A      0x002Cu
#define STG_REG_CHAN_ERR_B      0x0030u
#define STG_REG_MTS_CTRL        0x0034u
#define STG_REG_TIME_LO         0x0038u
#define STG_REG_TIME_HI         0x003Cu
#define STG_REG_ECC_CFG         0x0040u
#define STG_REG_ECC_STATUS      0x0044u
#define STG_REG_ECC_COUNT       0x0048u
#define STG_REG_ECC_CORR_REC    0x004Cu
#define STG_REG_ECC_UNCORR_REC  0x0050u
#define STG_REG_ECC_INJECT      0x0054u
#define STG_REG_NODE_CFG        0x0100u
#define STG_REG_LINE_CFG        0x0104u
#define STG_REG_CYCLE_CFG       0x0108u
#define STG_REG_STATIC_CFG      0x010Cu
#define STG_REG_DYN_CFG         0x0110u
#define STG_REG_SEG_CFG         0x0114u
#define STG_REG_SYNC_LIMITS     0x0118u
#define STG_REG_SYNC_CFG        0x011Cu
#define STG_REG_STARTUP_CFG     0x0120u
#define STG_REG_POC_CFG         0x0124u
#define STG_REG_MA_CFG          0x0128u
#define STG_REG_MEMBER_SLOT     0x012Cu
#define STG_REG_IRQ_STATUS      0x0200u
#define STG_REG_IRQ_ENABLE      0x0204u
#define STG_REG_IRQ_LINE        0x0208u
#define STG_REG_TIMER0_CFG      0x0210u
#define STG_REG_TIMER1_CFG      0x0214u
#define STG_REG_REL_TIMER_CFG   0x0218u
#define STG_REG_REL_TIMER_COUNT 0x021Cu
#define STG_REG_SYNC_STATUS     0x0300u
#define STG_REG_SYNC_FLAGS      0x0304u
#define STG_REG_CHAN_SLOT_A     0x0308u
#define STG_REG_CHAN_SLOT_B     0x030Cu
#define STG_REG_SYNC_COUNT      0x0310u
#define STG_REG_OFFSET_HISTORY  0x0314u
#define STG_REG_SYNC_ID_EVEN(i) (0x0320u + 4u * (unsigned)(i))
#define STG_REG_SYNC_ID_ODD(i)  (0x0340u + 4u * (unsigned)(i))
#define STG_REG_NEW_DATA(i)     (0x0400u + 4u * (unsigned)(i))
#define STG_REG_TX_PENDING(i)   (0x0410u + 4u * (unsigned)(i))
#define STG_REG_FIFO_STATUS     0x0420u
#define STG_REG_FIFO_FILTER     0x0424u
#define STG_REG_FIFO_CFG        0x0428u
#define STG_REG_DYN_STATUS      0x042Cu
#define STG_REG_GUARDIAN_BASE   0x0800u
#define STG_REG_GUARDIAN_LAST   0x0BFCu
#define STG_REG_GD_CTRL         0x0800u
#define STG_REG_GD_STATUS       0x0804u
#define STG_REG_GD_MEASURED     0x0808u
#define STG_REG_GD_RATE         0x080Cu
#define STG_REG_GD_LINE_CFG     0x0810u
#define STG_REG_GD_CYCLE_CFG    0x0814u
#define STG_REG_GD_STATIC_CFG   0x0818u
#define STG_REG_GD_SEG_CFG      0x081Cu
#define STG_REG_GD_WINDOW_CFG   0x0820u
#define STG_REG_GD_LISTEN_CFG   0x0824u
#define STG_REG_GD_LIMIT_CFG    0x0828u
#define STG_REG_GD_RATE_CFG     0x082Cu
#define STG_REG_GD_SLOT_TABLE(w) (0x0A00u + 4u * (unsigned)(w))
#define STG_REG_IBF_CFG         0x1000u
#define STG_REG_IBF_PTR         0x1004u
#define STG_REG_IBF_CMD         0x1008u
#define STG_REG_IBF_STATUS      0x100Cu
#define STG_REG_IBF_DATA(i)     (0x1100u + 4u * (unsigned)(i))
#define STG_REG_OBF_CFG         0x1200u
#define STG_REG_OBF_PTR         0x1204u
#define STG_REG_OBF_HDR         0x1208u
#define STG_REG_OBF_SLOT_STATUS 0x120Cu
#define STG_REG_OBF_CMD         0x1210u
#define STG_REG_OBF_STATUS      0x1214u
#define STG_REG_OBF_DATA(i)     (0x1300u + 4u * (unsigned)(i))

/* Sizes */
#define STG_NUM_BUFFERS         128u
#define STG_BUF_DATA_WORDS      64u
#define STG_MSG_DATA_BASE       512u
#define STG_MSG_RAM_WORDS       2048u
#define STG_ID_VALUE            0x53540100u
#define STG_SYNC_ID_WORDS       8u
#define STG_SYNC_IDS_MAX        15u

/* Field access */
#define STG_FIELD_GET(reg, name) (((reg) & name##_MASK) >> name##_SHIFT)
#define STG_FIELD_SET(name, value) (((unsigned long)(value) << name##_SHIFT) & name##_MASK)

/* POC_CMD */
#define STG_POC_CMD_SHIFT       0u
#define STG_POC_CMD_MASK        0x0000000Fu

/* POC_STATUS */
#define STG_POC_STATUS_STATE_SHIFT      0u
#define STG_POC_STATUS_STATE_MASK       0x0000000Fu
#define STG_POC_STATUS_STARTUP_SHIFT    4u
#define STG_POC_STATUS_STARTUP_MASK     0x000000F0u
#define STG_POC_STATUS_RUNNING_SHIFT    8u
#define STG_POC_STATUS_RUNNING_MASK     0x00000100u
#define STG_POC_STATUS_COLDSTART_SHIFT  9u
#define STG_POC_STATUS_COLDSTART_MASK   0x00000200u

/* ERROR_FLAGS, write 1 to clear */
#define STG_ERR_CMD_REFUSED     (1u << 0)
#define STG_ERR_CFG_CHECK       (1u << 1)
#define STG_ERR_FEW_READINGS    (1u << 2)
#define STG_ERR_MISSING_SYNC    (1u << 3)
#define STG_ERR_OFFSET_CLAMPED  (1u << 4)
#define STG_ERR_RATE_CLAMPED    (1u << 5)
#define STG_ERR_LOCK_LATE       (1u << 6)
#define STG_ERR_UNDERRUN_A      (1u << 7)
#define STG_ERR_UNDERRUN_B      (1u << 8)
#define STG_ERR_TBUF_OVERRUN    (1u << 9)
#define STG_ERR_IBF_REFUSED     (1u << 10)
#define STG_ERR_OBF_REFUSED     (1u << 11)
#define STG_ERR_FIFO_OVERFLOW   (1u << 12)
#define STG_ERR_CORR_FAILED     (1u << 13)
#define STG_ERR_ALL             0x00003FFFu

/* CYCLE_STATUS */
#define STG_CYCLE_STATUS_MACROTICK_SHIFT 0u
#define STG_CYCLE_STATUS_MACROTICK_MASK  0x00003FFFu
#define STG_CYCLE_STATUS_CYCLE_SHIFT     16u
#define STG_CYCLE_STATUS_CYCLE_MASK      0x003F0000u
#define STG_CYCLE_STATUS_SEGMENT_SHIFT   24u
#define STG_CYCLE_STATUS_SEGMENT_MASK    0x03000000u

/* ERROR_COUNT */
#define STG_ERROR_COUNT_CORR_FAIL_SHIFT  0u
#define STG_ERROR_COUNT_CORR_FAIL_MASK   0x0000000Fu

/* CHANNEL_STATUS */
#define STG_CHANNEL_STATUS_IDLE_A        (1u << 0)
#define STG_CHANNEL_STATUS_IDLE_B        (1u << 1)

/* Per channel slot status, six bits */
#define STG_CHAN_ACTIVITY       (1u << 0)
#define STG_CHAN_TX_CONFLICT    (1u << 1)
#define STG_CHAN_BOUNDARY_ERR   (1u << 2)
#define STG_CHAN_CONTENT_ERR    (1u << 3)
#define STG_CHAN_SYNTAX_ERR     (1u << 4)
#define STG_CHAN_VALID_FRAME    (1u << 5)
#define STG_CHAN_STATUS_MASK    0x3Fu

/* SLOT_STATUS */
#define STG_SLOT_STATUS_SLOT_ID_SHIFT    0u
#define STG_SLOT_STATUS_SLOT_ID_MASK     0x000007FFu
#define STG_SLOT_STATUS_STATUS_A_SHIFT   11u
#define STG_SLOT_STATUS_STATUS_A_MASK    0x0001F800u
#define STG_SLOT_STATUS_STATUS_B_SHIFT   17u
#define STG_SLOT_STATUS_STATUS_B_MASK    0x007E0000u
#define STG_SLOT_STATUS_DELIVERED_SHIFT  23u
#define STG_SLOT_STATUS_DELIVERED_MASK   0x00800000u
#define STG_SLOT_STATUS_CHANNEL_SHIFT    24u
#define STG_SLOT_STATUS_CHANNEL_MASK     0x01000000u
#define STG_SLOT_STATUS_CYCLE_SHIFT      25u
#define STG_SLOT_STATUS_CYCLE_MASK       0x7E000000u

/* MEMBERSHIP_LO and MEMBERSHIP_HI, read LO first */
#define STG_MEMBER_BIT(node)             (1u << ((unsigned)(node) & 31u))

/* WAKEUP_STATUS */
#define STG_WAKEUP_STATUS_RESULT_SHIFT   0u
#define STG_WAKEUP_STATUS_RESULT_MASK    0x00000003u
#define STG_WAKEUP_STATUS_WUS_RX_A       (1u << 8)
#define STG_WAKEUP_STATUS_WUS_RX_B       (1u << 9)

/* CHAN_ERR_A and CHAN_ERR_B, a write clears the counters of its enabled byte lanes */
#define STG_CHAN_ERR_SYNTAX_SHIFT        0u
#define STG_CHAN_ERR_SYNTAX_MASK         0x000000FFu
#define STG_CHAN_ERR_CONTENT_SHIFT       8u
#define STG_CHAN_ERR_CONTENT_MASK        0x0000FF00u
#define STG_CHAN_ERR_BOUNDARY_SHIFT      16u
#define STG_CHAN_ERR_BOUNDARY_MASK       0x00FF0000u

/* MTS_CTRL */
#define STG_MTS_CTRL_REQUEST_A           (1u << 0)
#define STG_MTS_CTRL_REQUEST_B           (1u << 1)
#define STG_MTS_CTRL_REFUSED             (1u << 2)
#define STG_MTS_CTRL_RX_A                (1u << 8)
#define STG_MTS_CTRL_RX_B                (1u << 9)

/* TIME_LO, a read copies CYCLE_STATUS into TIME_HI */
#define STG_TIME_LO_MICROTICK_SHIFT      0u
#define STG_TIME_LO_MICROTICK_MASK       0x001FFFFFu

/* ECC_CFG, a scrub interval above STG_ECC_SCRUB_INTERVAL_MAX is refused */
#define STG_ECC_CFG_SCRUB_INTERVAL_SHIFT 0u
#define STG_ECC_CFG_SCRUB_INTERVAL_MASK  0x00000FFFu
#define STG_ECC_SCRUB_INTERVAL_MAX       3900u

/* ECC_STATUS */
#define STG_ECC_STATUS_INIT_BUSY         (1u << 0)

/* ECC_COUNT, a write clears the counts of its enabled byte lanes */
#define STG_ECC_COUNT_CORRECTED_SHIFT    0u
#define STG_ECC_COUNT_CORRECTED_MASK     0x0000FFFFu
#define STG_ECC_COUNT_UNCORRECTABLE_SHIFT 16u
#define STG_ECC_COUNT_UNCORRECTABLE_MASK 0xFFFF0000u

/* ECC_CORR_REC and ECC_UNCORR_REC, valid clears with IRQ_STATUS bit 21 or 22 */
#define STG_ECC_REC_ADDRESS_SHIFT        0u
#define STG_ECC_REC_ADDRESS_MASK         0x000007FFu
#define STG_ECC_REC_CLIENT_SHIFT         12u
#define STG_ECC_REC_CLIENT_MASK          0x00007000u
#define STG_ECC_REC_VALID                (1u << 31)

/* ECC_INJECT, codeword bits 0 to 31 are data, 32 to 38 check bits */
#define STG_ECC_INJECT_ADDRESS_SHIFT     0u
#define STG_ECC_INJECT_ADDRESS_MASK      0x000007FFu
#define STG_ECC_INJECT_BIT_A_SHIFT       16u
#define STG_ECC_INJECT_BIT_A_MASK        0x003F0000u
#define STG_ECC_INJECT_BIT_B_SHIFT       24u
#define STG_ECC_INJECT_BIT_B_MASK        0x3F000000u
#define STG_ECC_INJECT_DOUBLE            (1u << 30)
#define STG_ECC_INJECT_ARMED             (1u << 31)
#define STG_ECC_CODEWORD_BITS            39u

/* NODE_CFG */
#define STG_NODE_CFG_NODE_ID_SHIFT       0u
#define STG_NODE_CFG_NODE_ID_MASK        0x0000003Fu
#define STG_NODE_CFG_COLDSTART_SHIFT     8u
#define STG_NODE_CFG_COLDSTART_MASK      0x00000100u
#define STG_NODE_CFG_SYNC_NODE_SHIFT     9u
#define STG_NODE_CFG_SYNC_NODE_MASK      0x00000200u
#define STG_NODE_CFG_KEY_SLOT_SHIFT      16u
#define STG_NODE_CFG_KEY_SLOT_MASK       0x03FF0000u

/* LINE_CFG */
#define STG_LINE_CFG_RATE_SHIFT          0u
#define STG_LINE_CFG_RATE_MASK           0x00000003u
#define STG_LINE_CFG_TSS_LEN_SHIFT       4u
#define STG_LINE_CFG_TSS_LEN_MASK        0x000000F0u
#define STG_LINE_CFG_CHANNELS_SHIFT      8u
#define STG_LINE_CFG_CHANNELS_MASK       0x00000300u
#define STG_LINE_CFG_DELAY_COMP_A_SHIFT  16u
#define STG_LINE_CFG_DELAY_COMP_A_MASK   0x00FF0000u
#define STG_LINE_CFG_DELAY_COMP_B_SHIFT  24u
#define STG_LINE_CFG_DELAY_COMP_B_MASK   0xFF000000u
#define STG_LINE_CFG_RESET               0x00000350u

/* CYCLE_CFG */
#define STG_CYCLE_CFG_CYCLE_LEN_SHIFT    0u
#define STG_CYCLE_CFG_CYCLE_LEN_MASK     0x00003FFFu
#define STG_CYCLE_CFG_STATIC_SLOTS_SHIFT 16u
#define STG_CYCLE_CFG_STATIC_SLOTS_MASK  0x03FF0000u

/* STATIC_CFG */
#define STG_STATIC_CFG_SLOT_LEN_SHIFT    0u
#define STG_STATIC_CFG_SLOT_LEN_MASK     0x000007FFu
#define STG_STATIC_CFG_ACTION_POINT_SHIFT 16u
#define STG_STATIC_CFG_ACTION_POINT_MASK 0x003F0000u
#define STG_STATIC_CFG_PAYLOAD_SHIFT     24u
#define STG_STATIC_CFG_PAYLOAD_MASK      0x7F000000u

/* DYN_CFG */
#define STG_DYN_CFG_MINISLOTS_SHIFT      0u
#define STG_DYN_CFG_MINISLOTS_MASK       0x000007FFu
#define STG_DYN_CFG_MINISLOT_LEN_SHIFT   16u
#define STG_DYN_CFG_MINISLOT_LEN_MASK    0x003F0000u
#define STG_DYN_CFG_MINISLOT_AP_SHIFT    24u
#define STG_DYN_CFG_MINISLOT_AP_MASK     0x1F000000u

/* SEG_CFG */
#define STG_SEG_CFG_SYMBOL_WINDOW_SHIFT  0u
#define STG_SEG_CFG_SYMBOL_WINDOW_MASK   0x000000FFu
#define STG_SEG_CFG_NIT_SHIFT            16u
#define STG_SEG_CFG_NIT_MASK             0x03FF0000u

/* SYNC_LIMITS */
#define STG_SYNC_LIMITS_OFFSET_SHIFT     0u
#define STG_SYNC_LIMITS_OFFSET_MASK      0x0000FFFFu
#define STG_SYNC_LIMITS_RATE_SHIFT       16u
#define STG_SYNC_LIMITS_RATE_MASK        0xFFFF0000u

/* SYNC_CFG */
#define STG_SYNC_CFG_RATE_DAMP_SHIFT     0u
#define STG_SYNC_CFG_RATE_DAMP_MASK      0x0000000Fu

/* STARTUP_CFG */
#define STG_STARTUP_CFG_LISTEN_SHIFT     0u
#define STG_STARTUP_CFG_LISTEN_MASK      0x0000FFFFu
#define STG_STARTUP_CFG_NOISE_SHIFT      16u
#define STG_STARTUP_CFG_NOISE_MASK       0xFFFF0000u

/* POC_CFG */
#define STG_POC_CFG_PASSIVE_LIMIT_SHIFT  0u
#define STG_POC_CFG_PASSIVE_LIMIT_MASK   0x0000000Fu
#define STG_POC_CFG_HALT_LIMIT_SHIFT     4u
#define STG_POC_CFG_HALT_LIMIT_MASK      0x000000F0u
#define STG_POC_CFG_ACTIVE_RETURN_SHIFT  8u
#define STG_POC_CFG_ACTIVE_RETURN_MASK   0x00000F00u
#define STG_POC_CFG_RECOVERY_SHIFT       12u
#define STG_POC_CFG_RECOVERY_MASK        0x0000F000u
#define STG_POC_CFG_WAKEUP_CH_SHIFT      16u
#define STG_POC_CFG_WAKEUP_CH_MASK       0x00010000u

/* MA_CFG */
#define STG_MA_CFG_SHADOW_DELAY_SHIFT    0u
#define STG_MA_CFG_SHADOW_DELAY_MASK     0x000000FFu
#define STG_MA_CFG_BG_MARGIN_SHIFT       8u
#define STG_MA_CFG_BG_MARGIN_MASK        0x001FFF00u

/* MEMBER_SLOT */
#define STG_MEMBER_SLOT_SLOT_SHIFT       0u
#define STG_MEMBER_SLOT_SLOT_MASK        0x000003FFu
#define STG_MEMBER_SLOT_CHECKED          0x00008000u
#define STG_MEMBER_SLOT_NODE_ID_SHIFT    16u
#define STG_MEMBER_SLOT_NODE_ID_MASK     0x003F0000u

/* IRQ_STATUS, IRQ_ENABLE and IRQ_LINE bits */
#define STG_IRQ_CYCLE_START     (1u << 0)
#define STG_IRQ_RX_DONE         (1u << 1)
#define STG_IRQ_TX_DONE         (1u << 2)
#define STG_IRQ_FIFO_NOT_EMPTY  (1u << 3)
#define STG_IRQ_POC_CHANGE      (1u << 4)
#define STG_IRQ_ERROR_SET       (1u << 5)
#define STG_IRQ_IBF_DONE        (1u << 6)
#define STG_IRQ_OBF_DONE        (1u << 7)
#define STG_IRQ_CORR_FAILED     (1u << 8)
#define STG_IRQ_TIMER0          (1u << 9)
#define STG_IRQ_TIMER1          (1u << 10)
#define STG_IRQ_REL_TIMER       (1u << 11)
#define STG_IRQ_MEMBERSHIP      (1u << 12)
#define STG_IRQ_MINORITY        (1u << 13)
#define STG_IRQ_WAKEUP_RX       (1u << 14)
#define STG_IRQ_WAKEUP_DONE     (1u << 15)
#define STG_IRQ_BG_VIOLATION    (1u << 16)
#define STG_IRQ_BG_STUCK        (1u << 17)
#define STG_IRQ_BG_BABBLE       (1u << 18)
#define STG_IRQ_SYNC_FLAGS      (1u << 19)
#define STG_IRQ_CHAN_ERROR      (1u << 20)
#define STG_IRQ_ECC_CORRECTED   (1u << 21)
#define STG_IRQ_ECC_UNCORRECTABLE (1u << 22)
#define STG_IRQ_ALL             0x007FFFFFu

/* TIMER0_CFG and TIMER1_CFG */
#define STG_TIMER_MACROTICK_SHIFT        0u
#define STG_TIMER_MACROTICK_MASK         0x00003FFFu
#define STG_TIMER_CYCLE_BASE_SHIFT       16u
#define STG_TIMER_CYCLE_BASE_MASK        0x003F0000u
#define STG_TIMER_REPETITION_SHIFT       24u
#define STG_TIMER_REPETITION_MASK        0x07000000u
#define STG_TIMER_CONTINUOUS             (1u << 30)
#define STG_TIMER_ENABLE                 (1u << 31)

/* REL_TIMER_CFG and REL_TIMER_COUNT */
#define STG_REL_TIMER_COUNT_SHIFT        0u
#define STG_REL_TIMER_COUNT_MASK         0x00FFFFFFu
#define STG_REL_TIMER_CONTINUOUS         (1u << 30)
#define STG_REL_TIMER_ENABLE             (1u << 31)

/* SYNC_STATUS, both fields signed microticks */
#define STG_SYNC_STATUS_OFFSET_SHIFT     0u
#define STG_SYNC_STATUS_OFFSET_MASK      0x0000FFFFu
#define STG_SYNC_STATUS_RATE_SHIFT       16u
#define STG_SYNC_STATUS_RATE_MASK        0xFFFF0000u

/* SYNC_FLAGS */
#define STG_SYNC_FLAGS_READINGS_SHIFT    0u
#define STG_SYNC_FLAGS_READINGS_MASK     0x0000000Fu
#define STG_SYNC_FLAGS_FEW               (1u << 4)
#define STG_SYNC_FLAGS_MISSING           (1u << 5)
#define STG_SYNC_FLAGS_OFFSET_CLAMPED    (1u << 6)
#define STG_SYNC_FLAGS_RATE_CLAMPED      (1u << 7)

/* CHAN_SLOT_A and CHAN_SLOT_B */
#define STG_CHAN_SLOT_SLOT_ID_SHIFT      0u
#define STG_CHAN_SLOT_SLOT_ID_MASK       0x000007FFu
#define STG_CHAN_SLOT_STATUS_SHIFT       11u
#define STG_CHAN_SLOT_STATUS_MASK        0x0001F800u
#define STG_CHAN_SLOT_CYCLE_SHIFT        17u
#define STG_CHAN_SLOT_CYCLE_MASK         0x007E0000u

/* SYNC_COUNT */
#define STG_SYNC_COUNT_EVEN_SHIFT        0u
#define STG_SYNC_COUNT_EVEN_MASK         0x0000000Fu
#define STG_SYNC_COUNT_ODD_SHIFT         8u
#define STG_SYNC_COUNT_ODD_MASK          0x00000F00u
#define STG_SYNC_COUNT_EVEN_CYCLE_SHIFT  16u
#define STG_SYNC_COUNT_EVEN_CYCLE_MASK   0x003F0000u
#define STG_SYNC_COUNT_ODD_CYCLE_SHIFT   24u
#define STG_SYNC_COUNT_ODD_CYCLE_MASK    0x3F000000u

/* OFFSET_HISTORY, both fields signed microticks */
#define STG_OFFSET_HISTORY_EVEN_SHIFT    0u
#define STG_OFFSET_HISTORY_EVEN_MASK     0x0000FFFFu
#define STG_OFFSET_HISTORY_ODD_SHIFT     16u
#define STG_OFFSET_HISTORY_ODD_MASK      0xFFFF0000u

/* SYNC_ID_EVEN and SYNC_ID_ODD, entry 2i in word i low half, entry 2i + 1 in the high half */
#define STG_SYNC_ID_FIRST_SHIFT          0u
#define STG_SYNC_ID_FIRST_MASK           0x000003FFu
#define STG_SYNC_ID_SECOND_SHIFT         16u
#define STG_SYNC_ID_SECOND_MASK          0x03FF0000u

/* FIFO_STATUS */
#define STG_FIFO_STATUS_COUNT_SHIFT      0u
#define STG_FIFO_STATUS_COUNT_MASK       0x000000FFu
#define STG_FIFO_STATUS_OVERFLOW         (1u << 8)

/* FIFO_FILTER */
#define STG_FIFO_FILTER_VALUE_SHIFT      0u
#define STG_FIFO_FILTER_VALUE_MASK       0x000007FFu
#define STG_FIFO_FILTER_MASK_SHIFT       16u
#define STG_FIFO_FILTER_MASK_MASK        0x07FF0000u

/* FIFO_CFG */
#define STG_FIFO_CFG_CHANNEL_A           (1u << 0)
#define STG_FIFO_CFG_CHANNEL_B           (1u << 1)
#define STG_FIFO_CFG_REJECT_NULL         (1u << 2)

/* DYN_STATUS */
#define STG_DYN_STATUS_DEFERRED_A        (1u << 0)
#define STG_DYN_STATUS_DEFERRED_B        (1u << 1)
#define STG_DYN_STATUS_MUTED_A           (1u << 8)
#define STG_DYN_STATUS_MUTED_B           (1u << 9)
#define STG_DYN_STATUS_BUFFER_SHIFT      16u
#define STG_DYN_STATUS_BUFFER_MASK       0x007F0000u

/* IBF_CMD */
#define STG_IBF_CMD_BUFFER_SHIFT         0u
#define STG_IBF_CMD_BUFFER_MASK          0x0000007Fu
#define STG_IBF_CMD_WRITE_CFG            (1u << 8)
#define STG_IBF_CMD_WRITE_DATA           (1u << 9)
#define STG_IBF_CMD_SET_PENDING          (1u << 10)

/* IBF_STATUS */
#define STG_IBF_STATUS_BUSY              (1u << 0)
#define STG_IBF_STATUS_BUFFER_SHIFT      8u
#define STG_IBF_STATUS_BUFFER_MASK       0x00007F00u
#define STG_IBF_STATUS_ECC_ERROR         (1u << 16)

/* OBF_CMD */
#define STG_OBF_CMD_BUFFER_SHIFT         0u
#define STG_OBF_CMD_BUFFER_MASK          0x0000007Fu
#define STG_OBF_CMD_READ_HEADER          (1u << 8)
#define STG_OBF_CMD_READ_DATA            (1u << 9)
#define STG_OBF_CMD_FIFO_POP             (1u << 10)

/* OBF_STATUS */
#define STG_OBF_STATUS_BUSY              (1u << 0)
#define STG_OBF_STATUS_BUFFER_SHIFT      8u
#define STG_OBF_STATUS_BUFFER_MASK       0x00007F00u
#define STG_OBF_STATUS_FIFO_EMPTY        (1u << 15)
#define STG_OBF_STATUS_ECC_ERROR         (1u << 16)

/* GD_CTRL */
#define STG_GD_CTRL_ARM                  (1u << 0)
#define STG_GD_CTRL_CLEAR_BABBLE_A       (1u << 8)
#define STG_GD_CTRL_CLEAR_BABBLE_B       (1u << 9)
#define STG_GD_CTRL_CLEAR_STUCK_A        (1u << 10)
#define STG_GD_CTRL_CLEAR_STUCK_B        (1u << 11)

/* GD_STATUS */
#define STG_GD_STATUS_STATE_SHIFT        0u
#define STG_GD_STATUS_STATE_MASK         0x00000007u
#define STG_GD_STATUS_STUCK_A            (1u << 8)
#define STG_GD_STATUS_STUCK_B            (1u << 9)
#define STG_GD_STATUS_BABBLE_A           (1u << 10)
#define STG_GD_STATUS_BABBLE_B           (1u << 11)
#define STG_GD_STATUS_STARTUP_WINDOW     (1u << 12)
#define STG_GD_STATUS_RATE_KNOWN         (1u << 13)
#define STG_GD_STATUS_VIOLATIONS_SHIFT   16u
#define STG_GD_STATUS_VIOLATIONS_MASK    0xFFFF0000u

/* GD_MEASURED and GD_RATE */
#define STG_GD_TICKS_SHIFT               0u
#define STG_GD_TICKS_MASK                0x001FFFFFu

/* GD_LINE_CFG */
#define STG_GD_LINE_CFG_RATE_SHIFT       0u
#define STG_GD_LINE_CFG_RATE_MASK        0x00000003u
#define STG_GD_LINE_CFG_TSS_LEN_SHIFT    4u
#define STG_GD_LINE_CFG_TSS_LEN_MASK     0x000000F0u
#define STG_GD_LINE_CFG_TICKS_PER_MT_SHIFT 8u
#define STG_GD_LINE_CFG_TICKS_PER_MT_MASK 0x00007F00u

/* GD_CYCLE_CFG */
#define STG_GD_CYCLE_CFG_CYCLE_LEN_SHIFT 0u
#define STG_GD_CYCLE_CFG_CYCLE_LEN_MASK  0x00003FFFu
#define STG_GD_CYCLE_CFG_STATIC_SLOTS_SHIFT 16u
#define STG_GD_CYCLE_CFG_STATIC_SLOTS_MASK 0x03FF0000u

/* GD_STATIC_CFG */
#define STG_GD_STATIC_CFG_SLOT_LEN_SHIFT 0u
#define STG_GD_STATIC_CFG_SLOT_LEN_MASK  0x000007FFu
#define STG_GD_STATIC_CFG_ACTION_POINT_SHIFT 16u
#define STG_GD_STATIC_CFG_ACTION_POINT_MASK 0x003F0000u
#define STG_GD_STATIC_CFG_SHADOW_DELAY_SHIFT 24u
#define STG_GD_STATIC_CFG_SHADOW_DELAY_MASK 0xFF000000u

/* GD_SEG_CFG */
#define STG_GD_SEG_CFG_DYNAMIC_SHIFT     0u
#define STG_GD_SEG_CFG_DYNAMIC_MASK      0x00003FFFu
#define STG_GD_SEG_CFG_SYMBOL_SHIFT      16u
#define STG_GD_SEG_CFG_SYMBOL_MASK       0x00FF0000u
#define STG_GD_SEG_CFG_DYNAMIC_A         (1u << 24)
#define STG_GD_SEG_CFG_DYNAMIC_B         (1u << 25)
#define STG_GD_SEG_CFG_SYMBOL_A          (1u << 26)
#define STG_GD_SEG_CFG_SYMBOL_B          (1u << 27)

/* GD_WINDOW_CFG */
#define STG_GD_WINDOW_CFG_MARGIN_SHIFT   0u
#define STG_GD_WINDOW_CFG_MARGIN_MASK    0x00001FFFu
#define STG_GD_WINDOW_CFG_KEY_SLOT_SHIFT 16u
#define STG_GD_WINDOW_CFG_KEY_SLOT_MASK  0x03FF0000u

/* GD_LISTEN_CFG */
#define STG_GD_LISTEN_CFG_LISTEN_SHIFT   0u
#define STG_GD_LISTEN_CFG_LISTEN_MASK    0x0000FFFFu
#define STG_GD_LISTEN_CFG_STUCK_SHIFT    16u
#define STG_GD_LISTEN_CFG_STUCK_MASK     0xFFFF0000u

/* GD_LIMIT_CFG */
#define STG_GD_LIMIT_CFG_BABBLE_SHIFT    0u
#define STG_GD_LIMIT_CFG_BABBLE_MASK     0x0000FFFFu
#define STG_GD_LIMIT_CFG_TOLERANCE_SHIFT 16u
#define STG_GD_LIMIT_CFG_TOLERANCE_MASK  0xFFFF0000u

/* GD_RATE_CFG */
#define STG_GD_RATE_CFG_BOUND_SHIFT      0u
#define STG_GD_RATE_CFG_BOUND_MASK       0x0000FFFFu

/* GD_SLOT_TABLE, slot s in word (s - 1) / 8 at nibble (s - 1) % 8 */
#define STG_GD_SLOT_WORD(slot)           (((unsigned)(slot) - 1u) >> 3)
#define STG_GD_SLOT_SHIFT_A(slot)        ((((unsigned)(slot) - 1u) & 7u) * 4u)
#define STG_GD_SLOT_SHIFT_B(slot)        (STG_GD_SLOT_SHIFT_A(slot) + 2u)

/* Buffer word 0, configuration */
#define STG_BUF_CFG_SLOT_ID_SHIFT        0u
#define STG_BUF_CFG_SLOT_ID_MASK         0x000007FFu
#define STG_BUF_CFG_CYCLE_BASE_SHIFT     11u
#define STG_BUF_CFG_CYCLE_BASE_MASK      0x0001F800u
#define STG_BUF_CFG_REPETITION_SHIFT     17u
#define STG_BUF_CFG_REPETITION_MASK      0x000E0000u
#define STG_BUF_CFG_CHANNEL_A            (1u << 20)
#define STG_BUF_CFG_CHANNEL_B            (1u << 21)
#define STG_BUF_CFG_TRANSMIT             (1u << 22)
#define STG_BUF_CFG_CONTINUOUS           (1u << 23)
#define STG_BUF_CFG_FIFO                 (1u << 24)
#define STG_BUF_CFG_IRQ_ENABLE           (1u << 25)
#define STG_BUF_CFG_ENABLE               (1u << 31)

/* Buffer word 1, length and data pointer */
#define STG_BUF_PTR_LENGTH_SHIFT         0u
#define STG_BUF_PTR_LENGTH_MASK          0x0000007Fu
#define STG_BUF_PTR_POINTER_SHIFT        10u
#define STG_BUF_PTR_POINTER_MASK         0x001FFC00u

/* Buffer word 2, received header */
#define STG_RX_HDR_SLOT_ID_SHIFT         0u
#define STG_RX_HDR_SLOT_ID_MASK          0x000007FFu
#define STG_RX_HDR_CYCLE_SHIFT           11u
#define STG_RX_HDR_CYCLE_MASK            0x0001F800u
#define STG_RX_HDR_LENGTH_SHIFT          17u
#define STG_RX_HDR_LENGTH_MASK           0x00FE0000u
#define STG_RX_HDR_NODE_ID_SHIFT         24u
#define STG_RX_HDR_NODE_ID_MASK          0x3F000000u
#define STG_RX_HDR_SYNC                  (1u << 30)
#define STG_RX_HDR_STARTUP               (1u << 31)

/* Buffer word 3, slot status */
#define STG_BUF_STATUS_STATUS_A_SHIFT    0u
#define STG_BUF_STATUS_STATUS_A_MASK     0x0000003Fu
#define STG_BUF_STATUS_STATUS_B_SHIFT    6u
#define STG_BUF_STATUS_STATUS_B_MASK     0x00000FC0u
#define STG_BUF_STATUS_NULL_FRAME        (1u << 12)
#define STG_BUF_STATUS_MEMBERSHIP        (1u << 13)
#define STG_BUF_STATUS_CHANNEL           (1u << 14)
#define STG_BUF_STATUS_CYCLE_SHIFT       15u
#define STG_BUF_STATUS_CYCLE_MASK        0x001F8000u
#define STG_BUF_STATUS_LENGTH_MISMATCH   (1u << 21)
#define STG_BUF_STATUS_TX_PENDING        (1u << 30)
#define STG_BUF_STATUS_NEW_DATA          (1u << 31)

/* Protocol operation control state */
enum stg_poc_state {
  STG_POC_CONFIG = 0,
  STG_POC_READY = 1,
  STG_POC_WAKEUP = 2,
  STG_POC_STARTUP = 3,
  STG_POC_NORMAL_ACTIVE = 4,
  STG_POC_NORMAL_PASSIVE = 5,
  STG_POC_HALT = 6
};

/* Startup sub-state */
enum stg_startup_state {
  STG_SU_IDLE = 0,
  STG_SU_LISTEN = 1,
  STG_SU_COLDSTART_CAS = 2,
  STG_SU_COLLISION_RES = 3,
  STG_SU_CONSISTENCY_CHECK = 4,
  STG_SU_INTEGRATION_LISTEN = 5,
  STG_SU_INTEGRATION_CHECK = 6,
  STG_SU_JOIN = 7,
  STG_SU_INTEGRATION_CONSISTENCY = 8
};

/* Host command */
enum stg_poc_cmd {
  STG_CMD_NOP = 0,
  STG_CMD_CONFIG = 1,
  STG_CMD_READY = 2,
  STG_CMD_WAKEUP = 3,
  STG_CMD_RUN = 4,
  STG_CMD_ALLOW_COLDSTART = 5,
  STG_CMD_HALT = 6,
  STG_CMD_FREEZE = 7
};

/* Line rate */
enum stg_rate {
  STG_RATE_10M = 0,
  STG_RATE_5M = 1,
  STG_RATE_2M5 = 2
};

/* Wakeup outcome */
enum stg_wakeup_result {
  STG_WAKEUP_NONE = 0,
  STG_WAKEUP_SENT = 1,
  STG_WAKEUP_TRAFFIC = 2,
  STG_WAKEUP_COLLISION = 3
};

/* Message RAM client in the ECC error records */
enum stg_ecc_client {
  STG_ECC_CLIENT_FETCH = 0,
  STG_ECC_CLIENT_HEADER = 1,
  STG_ECC_CLIENT_HOST = 2,
  STG_ECC_CLIENT_COMMIT = 3,
  STG_ECC_CLIENT_SCRUB = 4
};

/* Guardian state */
enum stg_gd_state {
  STG_GD_UNARMED = 0,
  STG_GD_UNSYNC = 1,
  STG_GD_PROVISIONAL = 2,
  STG_GD_SYNC = 3,
  STG_GD_BLOCKED = 4
};

/* Guardian permission of one slot and channel */
enum stg_gd_slot {
  STG_GD_SLOT_CLOSED = 0,
  STG_GD_SLOT_OWNER = 1,
  STG_GD_SLOT_SHADOW = 2
};

/* Cycle segment */
enum stg_segment {
  STG_SEG_STATIC = 0,
  STG_SEG_DYNAMIC = 1,
  STG_SEG_SYMBOL = 2,
  STG_SEG_NIT = 3
};

#endif /* STG_TTCC_REGS_H */
