// Transmitter register map for the benches

#pragma once

#include <cstddef>
#include <cstdint>

#include "../../sw/al_uwb_tx_regs.h"

namespace txreg {

// Offsets
constexpr uint32_t kId = AL_ID_OFFSET;
constexpr uint32_t kVersion = AL_VERSION_OFFSET;
constexpr uint32_t kCtrl = AL_CTRL_OFFSET;
constexpr uint32_t kStatus = AL_STATUS_OFFSET;
constexpr uint32_t kIrqStatus = AL_IRQ_STATUS_OFFSET;
constexpr uint32_t kIrqEnable = AL_IRQ_ENABLE_OFFSET;
constexpr uint32_t kError = AL_ERROR_OFFSET;
constexpr uint32_t kSystimeLo = AL_SYSTIME_LO_OFFSET;
constexpr uint32_t kSystimeHi = AL_SYSTIME_HI_OFFSET;
constexpr uint32_t kTimeLoadLo = AL_TIME_LOAD_LO_OFFSET;
constexpr uint32_t kTimeLoadHi = AL_TIME_LOAD_HI_OFFSET;
constexpr uint32_t kTimeLoad = AL_TIME_LOAD_OFFSET;
constexpr uint32_t kSeqNext = AL_SEQ_NEXT_OFFSET;
constexpr uint32_t kSlotCtrl = AL_SLOT_CTRL_OFFSET;
constexpr uint32_t kSlotStartLo = AL_SLOT_START_LO_OFFSET;
constexpr uint32_t kSlotStartHi = AL_SLOT_START_HI_OFFSET;
constexpr uint32_t kSlotPeriod = AL_SLOT_PERIOD_OFFSET;
constexpr uint32_t kSlotCorr = AL_SLOT_CORR_OFFSET;
constexpr uint32_t kSlotJitterSeed = AL_SLOT_JITTER_SEED_OFFSET;
constexpr uint32_t kSlotNextLo = AL_SLOT_NEXT_LO_OFFSET;
constexpr uint32_t kSlotNextHi = AL_SLOT_NEXT_HI_OFFSET;
constexpr uint32_t kTestCtrl = AL_TEST_CTRL_OFFSET;
constexpr uint32_t kTestCw = AL_TEST_CW_OFFSET;
constexpr uint32_t kTestPn = AL_TEST_PN_OFFSET;
constexpr uint32_t kTestRepeat = AL_TEST_REPEAT_OFFSET;
constexpr uint32_t kDTiming = AL_D_TIMING_OFFSET;
constexpr uint32_t kDTimeLo = AL_D_TIME_LO_OFFSET;
constexpr uint32_t kDTimeHi = AL_D_TIME_HI_OFFSET;
constexpr uint32_t kDSlotOffset = AL_D_SLOT_OFFSET_OFFSET;
constexpr uint32_t kDFrame = AL_D_FRAME_OFFSET;
constexpr uint32_t kDPhy = AL_D_PHY_OFFSET;
constexpr uint32_t kDPreamble = AL_D_PREAMBLE_OFFSET;
constexpr uint32_t kDSts = AL_D_STS_OFFSET;
constexpr uint32_t kDStsKey0 = AL_D_STS_KEY_OFFSET(0);
constexpr uint32_t kDStsKey3 = AL_D_STS_KEY_OFFSET(3);
constexpr uint32_t kDStsIv0 = AL_D_STS_IV_OFFSET(0);
constexpr uint32_t kDStsIv2 = AL_D_STS_IV_OFFSET(2);
constexpr uint32_t kDShape = AL_D_SHAPE_OFFSET;
constexpr uint32_t kDAntd = AL_D_ANTD_OFFSET;
constexpr uint32_t kDTag = AL_D_TAG_OFFSET;
constexpr uint32_t kDScrambler = AL_D_SCRAMBLER_OFFSET;
constexpr uint32_t kDTxEn = AL_D_TX_EN_OFFSET;
constexpr uint32_t kDPaEn = AL_D_PA_EN_OFFSET;
constexpr uint32_t kDLoEn = AL_D_LO_EN_OFFSET;
constexpr uint32_t kDResponse = AL_D_RESPONSE_OFFSET;
constexpr uint32_t kDescPush = AL_DESC_PUSH_OFFSET;
constexpr uint32_t kQueueStatus = AL_QUEUE_STATUS_OFFSET;
constexpr uint32_t kRecStatus = AL_REC_STATUS_OFFSET;
constexpr uint32_t kRecTsLo = AL_REC_TS_LO_OFFSET;
constexpr uint32_t kRecTsHi = AL_REC_TS_HI_OFFSET;
constexpr uint32_t kRecPop = AL_REC_POP_OFFSET;
constexpr uint32_t kTxBuf0 = AL_TXBUF_OFFSET(0);
constexpr uint32_t kTxBuf1 = AL_TXBUF_OFFSET(1);

// Identification
constexpr uint32_t kIdValue = AL_ID_VALUE;
constexpr uint32_t kVersionValue = AL_VERSION_VALUE;

// STATUS
constexpr uint32_t kStatusBusy = AL_STATUS_BUSY;
constexpr uint32_t kStatusBuf0 = AL_STATUS_BUF_OWNED(0);
constexpr uint32_t kStatusBuf1 = AL_STATUS_BUF_OWNED(1);
constexpr uint32_t kStatusSlotOn = AL_STATUS_SLOT_ON;
constexpr uint32_t kStatusTestActive = AL_STATUS_TEST_ACTIVE;
constexpr uint32_t kStatusResponse = AL_STATUS_RESPONSE;

// SLOT_CTRL and TEST_CTRL
constexpr uint32_t kSlotEnable = AL_SLOT_CTRL_ENABLE;
constexpr uint32_t kSlotJitter = AL_SLOT_CTRL_JITTER;
constexpr uint32_t kTestActive = AL_TEST_CTRL_ACTIVE;
constexpr int kModeOff = AL_TEST_OFF;
constexpr int kModeCw = AL_TEST_CW;
constexpr int kModePn = AL_TEST_PN;
constexpr int kModeRepeat = AL_TEST_REPEAT;
constexpr int kTimingResponse = AL_TIMING_RESPONSE;

// IRQ_STATUS and IRQ_ENABLE
constexpr uint32_t kIrqDone = AL_IRQ_DONE;
constexpr uint32_t kIrqLate = AL_IRQ_LATE;
constexpr uint32_t kIrqError = AL_IRQ_ERROR;
constexpr uint32_t kIrqAll = kIrqDone | kIrqLate | kIrqError;

// ERROR
constexpr uint32_t kErrPushInvalid = AL_ERROR_PUSH_INVALID;
constexpr uint32_t kErrPushFull = AL_ERROR_PUSH_FULL;
constexpr uint32_t kErrTimeLoadBusy = AL_ERROR_TIME_LOAD_BUSY;
constexpr uint32_t kErrBufOwned = AL_ERROR_BUF_OWNED;
constexpr uint32_t kErrBadAccess = AL_ERROR_BAD_ACCESS;
constexpr uint32_t kErrRecordOvf = AL_ERROR_RECORD_OVF;
constexpr uint32_t kErrUnderrun = AL_ERROR_UNDERRUN;
constexpr uint32_t kErrSlotRefused = AL_ERROR_SLOT_REFUSED;
constexpr uint32_t kErrModeRefused = AL_ERROR_MODE_REFUSED;
constexpr uint32_t kErrResponseBusy = AL_ERROR_RESPONSE_BUSY;
constexpr uint32_t kErrAll = kErrPushInvalid | kErrPushFull | kErrTimeLoadBusy | kErrBufOwned | kErrBadAccess |
                             kErrRecordOvf | kErrUnderrun | kErrSlotRefused | kErrModeRefused | kErrResponseBusy;

// Access kinds, and the bits of each register that keep a written value
enum class Access { kReadOnly, kReadWrite, kWriteOnly, kClearOnWrite };

struct Register {
  uint32_t address;
  const char* name;
  Access access;
  uint32_t mask;
};

constexpr uint32_t kEnMask = AL_D_EN_LEAD_MASK | AL_D_EN_LAG_MASK;

// Register table
inline constexpr Register kRegisters[] = {
    {kId, "ID", Access::kReadOnly, 0},
    {kVersion, "VERSION", Access::kReadOnly, 0},
    {kCtrl, "CTRL", Access::kWriteOnly, 0},
    {kStatus, "STATUS", Access::kReadOnly, 0},
    {kIrqStatus, "IRQ_STATUS", Access::kClearOnWrite, kIrqAll},
    {kIrqEnable, "IRQ_ENABLE", Access::kReadWrite, kIrqAll},
    {kError, "ERROR", Access::kClearOnWrite, kErrAll},
    {kSystimeLo, "SYSTIME_LO", Access::kReadOnly, 0},
    {kSystimeHi, "SYSTIME_HI", Access::kReadOnly, 0},
    {kTimeLoadLo, "TIME_LOAD_LO", Access::kReadWrite, AL_TIME_LOAD_LO_MASK},
    {kTimeLoadHi, "TIME_LOAD_HI", Access::kReadWrite, AL_TIME_LOAD_HI_MASK},
    {kTimeLoad, "TIME_LOAD", Access::kWriteOnly, 0},
    {kSeqNext, "SEQ_NEXT", Access::kReadWrite, AL_SEQ_NEXT_MASK},
    {kSlotCtrl, "SLOT_CTRL", Access::kReadWrite, AL_SLOT_CTRL_ENABLE | AL_SLOT_CTRL_JITTER | AL_SLOT_CTRL_WIDTH_MASK},
    {kSlotStartLo, "SLOT_START_LO", Access::kReadWrite, 0xFFFFFFFFu},
    {kSlotStartHi, "SLOT_START_HI", Access::kReadWrite, AL_SLOT_START_HI_MASK},
    {kSlotPeriod, "SLOT_PERIOD", Access::kReadWrite, 0xFFFFFFFFu},
    {kSlotCorr, "SLOT_CORR", Access::kReadWrite, 0xFFFFFFFFu},
    {kSlotJitterSeed, "SLOT_JITTER_SEED", Access::kReadWrite, AL_SLOT_JITTER_SEED_MASK},
    {kSlotNextLo, "SLOT_NEXT_LO", Access::kReadOnly, 0},
    {kSlotNextHi, "SLOT_NEXT_HI", Access::kReadOnly, 0},
    {kTestCtrl, "TEST_CTRL", Access::kReadWrite, AL_TEST_CTRL_MODE_MASK},
    {kTestCw, "TEST_CW", Access::kReadWrite, AL_TEST_CW_MASK},
    {kTestPn, "TEST_PN", Access::kReadWrite, AL_TEST_PN_SEED_MASK | AL_TEST_PN_SHAPE | AL_TEST_PN_GAIN_MASK},
    {kTestRepeat, "TEST_REPEAT", Access::kReadWrite, 0xFFFFFFFFu},
    {kDTiming, "D_TIMING", Access::kReadWrite, AL_D_TIMING_MODE_MASK},
    {kDTimeLo, "D_TIME_LO", Access::kReadWrite, 0xFFFFFFFFu},
    {kDTimeHi, "D_TIME_HI", Access::kReadWrite, AL_D_TIME_HI_MASK},
    {kDSlotOffset, "D_SLOT_OFFSET", Access::kReadWrite, 0xFFFFFFFFu},
    {kDFrame, "D_FRAME", Access::kReadWrite, AL_D_FRAME_PSDU_LEN_MASK | AL_D_FRAME_BUFFER_MASK | AL_D_FRAME_AUTOHDR},
    {kDPhy, "D_PHY", Access::kReadWrite, AL_D_PHY_SYMLEN_MASK | AL_D_PHY_BURST | AL_D_PHY_CODE_MASK | AL_D_PHY_SFD_MASK},
    {kDPreamble, "D_PREAMBLE", Access::kReadWrite, AL_D_PREAMBLE_MASK},
    {kDSts, "D_STS", Access::kReadWrite, AL_D_STS_MODE_MASK | AL_D_STS_SEGMENTS_MASK},
    {kDStsKey0, "D_STS_KEY0", Access::kWriteOnly, 0xFFFFFFFFu},
    {kDStsKey0 + 4, "D_STS_KEY1", Access::kWriteOnly, 0xFFFFFFFFu},
    {kDStsKey0 + 8, "D_STS_KEY2", Access::kWriteOnly, 0xFFFFFFFFu},
    {kDStsKey3, "D_STS_KEY3", Access::kWriteOnly, 0xFFFFFFFFu},
    {kDStsIv0, "D_STS_IV0", Access::kReadWrite, 0xFFFFFFFFu},
    {kDStsIv0 + 4, "D_STS_IV1", Access::kReadWrite, 0xFFFFFFFFu},
    {kDStsIv2, "D_STS_IV2", Access::kReadWrite, 0xFFFFFFFFu},
    {kDShape, "D_SHAPE", Access::kReadWrite, AL_D_SHAPE_SHAPE | AL_D_SHAPE_GAIN_MASK},
    {kDAntd, "D_ANTD", Access::kReadWrite, AL_D_ANTD_MASK},
    {kDTag, "D_TAG", Access::kReadWrite, AL_D_TAG_MASK},
    {kDScrambler, "D_SCRAMBLER", Access::kReadWrite, AL_D_SCRAMBLER_MASK},
    {kDTxEn, "D_TX_EN", Access::kReadWrite, kEnMask},
    {kDPaEn, "D_PA_EN", Access::kReadWrite, kEnMask},
    {kDLoEn, "D_LO_EN", Access::kReadWrite, kEnMask},
    {kDResponse, "D_RESPONSE", Access::kReadWrite, AL_D_RESPONSE_ENABLE | AL_D_RESPONSE_OFFSET_MASK},
    {kDescPush, "DESC_PUSH", Access::kWriteOnly, 0},
    {kQueueStatus, "QUEUE_STATUS", Access::kReadOnly, 0},
    {kRecStatus, "REC_STATUS", Access::kReadOnly, 0},
    {kRecTsLo, "REC_TS_LO", Access::kReadOnly, 0},
    {kRecTsHi, "REC_TS_HI", Access::kReadOnly, 0},
    {kRecPop, "REC_POP", Access::kWriteOnly, 0},
};
constexpr size_t kRegisterCount = sizeof(kRegisters) / sizeof(kRegisters[0]);

constexpr const Register* find_register(uint32_t address) {
  for (const Register& r : kRegisters)
    if (r.address == address) return &r;
  return nullptr;
}

// Staging registers, the first to the last word that DESC_PUSH latches
constexpr uint32_t kStagingFirst = kDTiming;
constexpr uint32_t kStagingLast = kDResponse;
constexpr size_t kStagingCount = (kStagingLast - kStagingFirst) / 4 + 1;

constexpr bool is_staging(uint32_t address) { return address >= kStagingFirst && address <= kStagingLast; }

// Record status codes and FIFO depths
constexpr int kRecLate = AL_REC_LATE;
constexpr int kRecAborted = AL_REC_ABORTED;
constexpr int kRecFlushed = AL_REC_FLUSHED;
constexpr int kRecNoPoll = AL_REC_NO_POLL;
constexpr int kQueueDepth = AL_QUEUE_DEPTH;
constexpr int kRecordDepth = AL_RECORD_DEPTH;

}  // namespace txreg
