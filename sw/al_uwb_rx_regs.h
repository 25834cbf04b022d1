/* Alloa-UWB beacon receiver registers */

#ifndef AL_UWB_RX_REGS_H
#define AL_UWB_RX_REGS_H

/* Register offsets from the block base */
#define AL_RX_ID_OFFSET              0x000u
#define AL_RX_VERSION_OFFSET         0x004u
#define AL_RX_CTRL_OFFSET            0x008u
#define AL_RX_STATUS_OFFSET          0x00Cu
#define AL_RX_IRQ_STATUS_OFFSET      0x010u
#define AL_RX_IRQ_ENABLE_OFFSET      0x014u
#define AL_RX_ERROR_OFFSET           0x018u
#define AL_RX_W_OPEN_LO_OFFSET       0x100u
#define AL_RX_W_OPEN_HI_OFFSET       0x104u
#define AL_RX_W_TIMEOUT_OFFSET       0x108u
#define AL_RX_W_PHY_OFFSET           0x10Cu
#define AL_RX_W_SCRAMBLER_OFFSET     0x110u
#define AL_RX_W_ANTD_OFFSET          0x114u
#define AL_RX_W_ACQ_OFFSET           0x118u
#define AL_RX_W_CIR_OFFSET           0x11Cu
#define AL_RX_W_LEAD_OFFSET          0x120u
#define AL_RX_W_POLL_OFFSET          0x124u
#define AL_RX_W_POLL_VALUE_OFFSET    0x128u
#define AL_RX_W_POLL_MASK_OFFSET     0x12Cu
#define AL_RX_REC_STATUS_OFFSET      0x180u
#define AL_RX_REC_TS_LO_OFFSET       0x184u
#define AL_RX_REC_TS_HI_OFFSET       0x188u
#define AL_RX_REC_PATH_OFFSET        0x18Cu
#define AL_RX_REC_CFO_OFFSET         0x190u
#define AL_RX_REC_POP_OFFSET         0x194u
#define AL_RX_REC_COUNT_OFFSET       0x198u
#define AL_RX_BUF_OFFSET(n)          (0x800u + 0x400u * (n)) /* n = 0, 1 */
#define AL_RX_BUF_BYTES              1024u

/* Identification, version 0.1 */
#define AL_RX_ID_VALUE               0x414C5552u
#define AL_RX_VERSION_VALUE          0x00010004u
#define AL_RX_VERSION_MINOR_MASK     0x0000FFFFu
#define AL_RX_VERSION_MINOR_SHIFT    0
#define AL_RX_VERSION_MAJOR_MASK     0xFFFF0000u
#define AL_RX_VERSION_MAJOR_SHIFT    16

/* CTRL */
#define AL_RX_CTRL_START             (1u << 0)
#define AL_RX_CTRL_STOP              (1u << 1)
#define AL_RX_CTRL_AT_TIME           (1u << 4)

/* STATUS */
#define AL_RX_STATUS_PHASE_MASK      0x00000007u
#define AL_RX_STATUS_PHASE_SHIFT     0
#define AL_RX_STATUS_RX_EN           (1u << 3)
#define AL_RX_STATUS_OWNED(n)        (1u << (4 + (n)))
#define AL_RX_STATUS_HELD(n)         (1u << (6 + (n)))

/* Window phases in STATUS */
#define AL_RX_PHASE_IDLE             0u
#define AL_RX_PHASE_PENDING          1u
#define AL_RX_PHASE_LEAD             2u
#define AL_RX_PHASE_SEARCH           3u
#define AL_RX_PHASE_SFD              4u
#define AL_RX_PHASE_DATA             5u
#define AL_RX_PHASE_DECODE           6u

/* IRQ_STATUS and IRQ_ENABLE */
#define AL_RX_IRQ_DONE               (1u << 0)
#define AL_RX_IRQ_ERROR              (1u << 1)

/* ERROR */
#define AL_RX_ERROR_START_BUSY       (1u << 0)
#define AL_RX_ERROR_NO_BUFFER        (1u << 1)
#define AL_RX_ERROR_CONFIG_INVALID   (1u << 2)
#define AL_RX_ERROR_BUF_OWNED        (1u << 3)
#define AL_RX_ERROR_BAD_ACCESS       (1u << 4)
#define AL_RX_ERROR_RECORD_OVF       (1u << 5)

/* W_OPEN_LO and W_OPEN_HI, the 40-bit T_open in time units */
#define AL_RX_W_OPEN_HI_MASK         0x000000FFu

/* W_PHY */
#define AL_RX_W_PHY_SYMLEN_MASK      0x00000003u
#define AL_RX_W_PHY_SYMLEN_SHIFT     0
#define AL_RX_SYMLEN_512             0u
#define AL_RX_SYMLEN_128             1u
#define AL_RX_W_PHY_BURST            (1u << 4) /* 0: 62.4 MHz, 1: 124.8 MHz */
#define AL_RX_W_PHY_CODE_MASK        0x00001F00u
#define AL_RX_W_PHY_CODE_SHIFT       8
#define AL_RX_W_PHY_SFD_MASK         0x00FF0000u
#define AL_RX_W_PHY_SFD_SHIFT        16
#define AL_RX_W_PHY_RESET            0x00170000u /* SFD 0x17, a byte of distance 4 */

/* W_SCRAMBLER and W_ANTD */
#define AL_RX_W_SCRAMBLER_MASK       0x00007FFFu
#define AL_RX_W_ANTD_MASK            0x0000FFFFu

/* W_ACQ, the threshold with 4 fractional bits */
#define AL_RX_W_ACQ_THRESHOLD_MASK   0x000000FFu
#define AL_RX_W_ACQ_THRESHOLD_SHIFT  0
#define AL_RX_W_ACQ_SYMBOLS_MASK     0x00003F00u
#define AL_RX_W_ACQ_SYMBOLS_SHIFT    8
#define AL_RX_W_ACQ_VERIFY_MASK      0x003F0000u
#define AL_RX_W_ACQ_VERIFY_SHIFT     16
#define AL_RX_W_ACQ_RESET            0x00081818u

/* W_CIR, the first-path fraction in units of 1/256 and the noise multiple in units of 1/16 */
#define AL_RX_W_CIR_SYMBOLS_MASK     0x0000003Fu
#define AL_RX_W_CIR_SYMBOLS_SHIFT    0
#define AL_RX_W_CIR_FP_MASK          0x0000FF00u
#define AL_RX_W_CIR_FP_SHIFT         8
#define AL_RX_W_CIR_NOISE_MASK       0x00FF0000u
#define AL_RX_W_CIR_NOISE_SHIFT      16
#define AL_RX_W_CIR_RESET            0x00305010u

/* W_LEAD, in cycles */
#define AL_RX_W_LEAD_MASK            0x00000FFFu

/* W_POLL, the PSDU byte offset of the four compared bytes */
#define AL_RX_W_POLL_ENABLE          (1u << 0)
#define AL_RX_W_POLL_OFFSET_MASK     0x03FF0000u
#define AL_RX_W_POLL_OFFSET_SHIFT    16
#define AL_RX_POLL_BYTES             4u

/* REC_STATUS */
#define AL_RX_REC_VALID              (1u << 0)
#define AL_RX_REC_STATUS_MASK        0x0000000Eu
#define AL_RX_REC_STATUS_SHIFT       1
#define AL_RX_REC_BUFFER_MASK        0x00000010u
#define AL_RX_REC_BUFFER_SHIFT       4
#define AL_RX_REC_HELD               (1u << 5)
#define AL_RX_REC_POLL               (1u << 6)
#define AL_RX_REC_LEN_MASK           0x03FF0000u
#define AL_RX_REC_LEN_SHIFT          16

/* REC_TS_HI, REC_PATH and REC_CFO */
#define AL_RX_REC_TS_HI_MASK         0x000000FFu
#define AL_RX_REC_FP_INDEX_MASK      0x0000007Fu
#define AL_RX_REC_FP_INDEX_SHIFT     0
#define AL_RX_REC_PEAK_MASK          0xFFFF0000u
#define AL_RX_REC_PEAK_SHIFT         16
#define AL_RX_REC_CFO_MASK           0x00000FFFu /* signed */
#define AL_RX_REC_CFO_SHIFT          0
#define AL_RX_REC_CORRECTIONS_MASK   0x00FF0000u
#define AL_RX_REC_CORRECTIONS_SHIFT  16

/* REC_COUNT */
#define AL_RX_REC_COUNT_MASK         0x00000007u
#define AL_RX_RECORD_DEPTH           4u

/* Record status codes */
#define AL_RX_OK                     0u
#define AL_RX_TIMEOUT                1u
#define AL_RX_SFD_TIMEOUT            2u
#define AL_RX_PHR_ERROR              3u
#define AL_RX_CRC_ERROR              4u
#define AL_RX_BLOCKED                5u
#define AL_RX_ABORTED                6u

/* Timing, in time units and cycles */
#define AL_RX_TIME_OFFSET_UNITS      80u
#define AL_RX_PULSE_PEAK_UNITS       240u
#define AL_RX_START_LATENCY          5u
#define AL_RX_END_LATENCY            2u
#define AL_RX_RECORD_LATENCY_MAX     2000u
#define AL_RX_PHR_DECISION_MAX       3276u

#endif /* AL_UWB_RX_REGS_H */
