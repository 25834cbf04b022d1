// Transmitter register map for the benches

#pragma once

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

// SLOT_CTRL and TEST_CTRL
constexpr uint32_t kSlotEnable = AL_SLOT_CTRL_ENABLE;
constexpr uint32_t kSlotJitter = AL_SLOT_CTRL_JITTER;
constexpr uint32_t kTestActive = AL_TEST_CTRL_ACTIVE;
constexpr int kModeOff = AL_TEST_OFF;
constexpr int kModeCw = AL_TEST_CW;
constexpr int kModePn = AL_TEST_PN;
constexpr int kModeRepeat = AL_TEST_REPEAT;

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
constexpr uint32_t kErrAll = kErrPushInvalid | kErrPushFull | kErrTimeLoadBusy | kErrBufOwned | kErrBadAccess |
                             kErrRecordOvf | kErrUnderrun | kErrSlotRefused | kErrModeRefused;

// Record status codes and FIFO depths
constexpr int kRecLate = AL_REC_LATE;
constexpr int kRecAborted = AL_REC_ABORTED;
constexpr int kRecFlushed = AL_REC_FLUSHED;
constexpr int kQueueDepth = AL_QUEUE_DEPTH;
constexpr int kRecordDepth = AL_RECORD_DEPTH;

}  // namespace txreg
