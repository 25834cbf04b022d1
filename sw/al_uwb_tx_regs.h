/* Alloa-UWB transmit baseband registers */

#ifndef AL_UWB_TX_REGS_H
#define AL_UWB_TX_REGS_H

/* Register offsets from the block base */
#define AL_ID_OFFSET                 0x000u
#define AL_VERSION_OFFSET            0x004u
#define AL_CTRL_OFFSET               0x008u
#define AL_STATUS_OFFSET             0x00Cu
#define AL_IRQ_STATUS_OFFSET         0x010u
#define AL_IRQ_ENABLE_OFFSET         0x014u
#define AL_ERROR_OFFSET              0x018u
#define AL_SYSTIME_LO_OFFSET         0x020u
#define AL_SYSTIME_HI_OFFSET         0x024u
#define AL_TIME_LOAD_LO_OFFSET       0x028u
#define AL_TIME_LOAD_HI_OFFSET       0x02Cu
#define AL_TIME_LOAD_OFFSET          0x030u
#define AL_SEQ_NEXT_OFFSET           0x034u
#define AL_SLOT_CTRL_OFFSET          0x040u
#define AL_SLOT_START_LO_OFFSET      0x044u
#define AL_SLOT_START_HI_OFFSET      0x048u
#define AL_SLOT_PERIOD_OFFSET        0x04Cu
#define AL_SLOT_CORR_OFFSET          0x050u
#define AL_SLOT_JITTER_SEED_OFFSET   0x054u
#define AL_SLOT_NEXT_LO_OFFSET       0x058u
#define AL_SLOT_NEXT_HI_OFFSET       0x05Cu
#define AL_TEST_CTRL_OFFSET          0x060u
#define AL_TEST_CW_OFFSET            0x064u
#define AL_TEST_PN_OFFSET            0x068u
#define AL_TEST_REPEAT_OFFSET        0x06Cu
#define AL_D_TIMING_OFFSET           0x100u
#define AL_D_TIME_LO_OFFSET          0x104u
#define AL_D_TIME_HI_OFFSET          0x108u
#define AL_D_SLOT_OFFSET_OFFSET      0x10Cu
#define AL_D_FRAME_OFFSET            0x110u
#define AL_D_PHY_OFFSET              0x114u
#define AL_D_PREAMBLE_OFFSET         0x118u
#define AL_D_STS_OFFSET              0x11Cu
#define AL_D_STS_KEY_OFFSET(n)       (0x120u + 4u * (n)) /* n = 0..3, KEY0 holds bits 31:0, write-only */
#define AL_D_STS_IV_OFFSET(n)        (0x130u + 4u * (n)) /* n = 0..2, IV0 holds bits 31:0 */
#define AL_D_SHAPE_OFFSET            0x140u
#define AL_D_ANTD_OFFSET             0x144u
#define AL_D_TAG_OFFSET              0x148u
#define AL_D_SCRAMBLER_OFFSET        0x14Cu
#define AL_D_TX_EN_OFFSET            0x150u
#define AL_D_PA_EN_OFFSET            0x154u
#define AL_D_LO_EN_OFFSET            0x158u
#define AL_D_RESPONSE_OFFSET         0x15Cu
#define AL_DESC_PUSH_OFFSET          0x160u
#define AL_QUEUE_STATUS_OFFSET       0x164u
#define AL_REC_STATUS_OFFSET         0x180u
#define AL_REC_TS_LO_OFFSET          0x184u
#define AL_REC_TS_HI_OFFSET          0x188u
#define AL_REC_POP_OFFSET            0x18Cu
#define AL_TXBUF_OFFSET(n)           (0x800u + 0x400u * (n)) /* n = 0, 1 */
#define AL_TXBUF_BYTES               1024u

/* Identification */
#define AL_ID_VALUE                  0x414C5558u
#define AL_VERSION_VALUE             0x00010004u
#define AL_VERSION_MINOR_MASK        0x0000FFFFu
#define AL_VERSION_MINOR_SHIFT       0
#define AL_VERSION_MAJOR_MASK        0xFFFF0000u
#define AL_VERSION_MAJOR_SHIFT       16

/* CTRL */
#define AL_CTRL_ABORT                (1u << 0)
#define AL_CTRL_FLUSH                (1u << 1)

/* STATUS */
#define AL_STATUS_BUSY               (1u << 0)
#define AL_STATUS_QUEUE_MASK         0x0000000Eu
#define AL_STATUS_QUEUE_SHIFT        1
#define AL_STATUS_RECORDS_MASK       0x000000F0u
#define AL_STATUS_RECORDS_SHIFT      4
#define AL_STATUS_TX_EN              (1u << 8)
#define AL_STATUS_PA_EN              (1u << 9)
#define AL_STATUS_LO_EN              (1u << 10)
#define AL_STATUS_BUF_OWNED(n)       (1u << (11 + (n)))
#define AL_STATUS_SLOT_ON            (1u << 13)
#define AL_STATUS_TEST_ACTIVE        (1u << 14)
#define AL_STATUS_RESPONSE           (1u << 15)

/* IRQ_STATUS and IRQ_ENABLE */
#define AL_IRQ_DONE                  (1u << 0)
#define AL_IRQ_LATE                  (1u << 1)
#define AL_IRQ_ERROR                 (1u << 2)

/* ERROR */
#define AL_ERROR_PUSH_INVALID        (1u << 0)
#define AL_ERROR_PUSH_FULL           (1u << 1)
#define AL_ERROR_TIME_LOAD_BUSY      (1u << 2)
#define AL_ERROR_BUF_OWNED           (1u << 3)
#define AL_ERROR_BAD_ACCESS          (1u << 4)
#define AL_ERROR_RECORD_OVF          (1u << 5)
#define AL_ERROR_UNDERRUN            (1u << 6)
#define AL_ERROR_SLOT_REFUSED        (1u << 7)
#define AL_ERROR_MODE_REFUSED        (1u << 8)
#define AL_ERROR_RESPONSE_BUSY       (1u << 9)

/* System time and its load, 40 bits in units of 1/16 sample */
#define AL_SYSTIME_HI_MASK           0x000000FFu
#define AL_TIME_LOAD_LO_MASK         0xFFFFFFF0u
#define AL_TIME_LOAD_HI_MASK         0x000000FFu
#define AL_SEQ_NEXT_MASK             0x000000FFu

/* SLOT_CTRL; the slot registers are read-only while ENABLE is set */
#define AL_SLOT_CTRL_ENABLE          (1u << 0)
#define AL_SLOT_CTRL_JITTER          (1u << 1)
#define AL_SLOT_CTRL_WIDTH_MASK      0x00001F00u
#define AL_SLOT_CTRL_WIDTH_SHIFT     8
#define AL_SLOT_JITTER_WIDTH_MAX     16u

/* Slot start, period and correction; the start must lie this far ahead of the enabling write */
#define AL_SLOT_START_HI_MASK        0x000000FFu
#define AL_SLOT_PERIOD_MIN           65536u
#define AL_SLOT_ENABLE_LEAD_UNITS    (64u * 80u)
#define AL_SLOT_JITTER_SEED_MASK     0x0000FFFFu

/* SLOT_NEXT_HI, as copied by the last SLOT_NEXT_LO read */
#define AL_SLOT_NEXT_HI_TIME_MASK    0x000000FFu
#define AL_SLOT_NEXT_HI_COUNT_MASK   0xFFFFFF00u
#define AL_SLOT_NEXT_HI_COUNT_SHIFT  8

/* TEST_CTRL */
#define AL_TEST_CTRL_MODE_MASK       0x00000003u
#define AL_TEST_CTRL_MODE_SHIFT      0
#define AL_TEST_OFF                  0u
#define AL_TEST_CW                   1u
#define AL_TEST_PN                   2u
#define AL_TEST_REPEAT               3u
#define AL_TEST_CTRL_ACTIVE          (1u << 4)

/* TEST_CW, TEST_PN and TEST_REPEAT, taken when a mode is entered */
#define AL_TEST_CW_MASK              0x000000FFu
#define AL_TEST_PN_SEED_MASK         0x00007FFFu
#define AL_TEST_PN_SEED_SHIFT        0
#define AL_TEST_PN_SHAPE             (1u << 16)
#define AL_TEST_PN_GAIN_MASK         0x3F000000u
#define AL_TEST_PN_GAIN_SHIFT        24

/* D_TIMING */
#define AL_D_TIMING_MODE_MASK        0x00000003u
#define AL_D_TIMING_MODE_SHIFT       0
#define AL_TIMING_IMMEDIATE          0u
#define AL_TIMING_AT_TIME            1u
#define AL_TIMING_AT_SLOT            2u
#define AL_TIMING_RESPONSE           3u /* D_TIME holds the reply delay */
#define AL_D_TIME_HI_MASK            0x000000FFu

/* D_RESPONSE; the 12-byte block is T_p, T_r (5 bytes each) and the carrier estimate (2 bytes), LSB first */
#define AL_D_RESPONSE_ENABLE         (1u << 0)
#define AL_D_RESPONSE_OFFSET_MASK    0x03FF0000u
#define AL_D_RESPONSE_OFFSET_SHIFT   16
#define AL_RESPONSE_BLOCK_BYTES      12u
#define AL_RESPONSE_TP_BYTE          0u
#define AL_RESPONSE_TR_BYTE          5u
#define AL_RESPONSE_CFO_BYTE         10u

/* D_FRAME */
#define AL_D_FRAME_PSDU_LEN_MASK     0x000003FFu
#define AL_D_FRAME_PSDU_LEN_SHIFT    0
#define AL_D_FRAME_BUFFER_MASK       0x00001000u
#define AL_D_FRAME_BUFFER_SHIFT      12
#define AL_D_FRAME_AUTOHDR           (1u << 16)

/* D_PHY */
#define AL_D_PHY_SYMLEN_MASK         0x00000003u
#define AL_D_PHY_SYMLEN_SHIFT        0
#define AL_SYMLEN_512                0u
#define AL_SYMLEN_128                1u
#define AL_SYMLEN_32                 2u
#define AL_D_PHY_BURST               (1u << 4) /* 0: 62.4 MHz, 1: 124.8 MHz */
#define AL_D_PHY_CODE_MASK           0x00001F00u
#define AL_D_PHY_CODE_SHIFT          8
#define AL_D_PHY_SFD_MASK            0x00FF0000u
#define AL_D_PHY_SFD_SHIFT           16

/* D_PREAMBLE */
#define AL_D_PREAMBLE_MASK           0x000007FFu
#define AL_PREAMBLE_MIN              16u
#define AL_PREAMBLE_MAX              1024u

/* D_STS */
#define AL_D_STS_MODE_MASK           0x00000003u
#define AL_D_STS_MODE_SHIFT          0
#define AL_STS_OFF                   0u
#define AL_STS_BEFORE_PHR            1u
#define AL_STS_AFTER_PAYLOAD         2u
#define AL_D_STS_SEGMENTS_MASK       0x00000030u
#define AL_D_STS_SEGMENTS_SHIFT      4

/* D_SHAPE */
#define AL_D_SHAPE_SHAPE             (1u << 0)
#define AL_D_SHAPE_GAIN_MASK         0x00003F00u
#define AL_D_SHAPE_GAIN_SHIFT        8

/* D_ANTD, D_TAG and D_SCRAMBLER */
#define AL_D_ANTD_MASK               0x0000FFFFu
#define AL_D_TAG_MASK                0x0000FFFFu
#define AL_D_SCRAMBLER_MASK          0x00007FFFu

/* D_TX_EN, D_PA_EN and D_LO_EN, in cycles */
#define AL_D_EN_LEAD_MASK            0x00000FFFu
#define AL_D_EN_LEAD_SHIFT           0
#define AL_D_EN_LAG_MASK             0x0FFF0000u
#define AL_D_EN_LAG_SHIFT            16

/* QUEUE_STATUS */
#define AL_QUEUE_STATUS_MASK         0x00000007u
#define AL_QUEUE_DEPTH               4u

/* REC_STATUS, REC_TS_LO and REC_TS_HI */
#define AL_REC_VALID                 (1u << 0)
#define AL_REC_STATUS_MASK           0x0000000Eu
#define AL_REC_STATUS_SHIFT          1
#define AL_REC_BUFFER_MASK           0x00000010u
#define AL_REC_BUFFER_SHIFT          4
#define AL_REC_SEQ_MASK              0x0000FF00u
#define AL_REC_SEQ_SHIFT             8
#define AL_REC_TS_HI_MASK            0x000000FFu
#define AL_RECORD_DEPTH              8u

/* Completion status codes */
#define AL_REC_SENT                  0u
#define AL_REC_LATE                  1u
#define AL_REC_ABORTED               2u
#define AL_REC_FLUSHED               3u
#define AL_REC_UNDERRUN              4u
#define AL_REC_NO_POLL               5u

#endif /* AL_UWB_TX_REGS_H */
