// Receiver status and phase names

#pragma once

#include "../../sw/al_uwb_rx_regs.h"

namespace rxreg {

// Name a record status
inline const char* status_name(int status) {
  switch (status & 7) {
    case AL_RX_OK: return "OK";
    case AL_RX_TIMEOUT: return "TIMEOUT";
    case AL_RX_SFD_TIMEOUT: return "SFD_TIMEOUT";
    case AL_RX_PHR_ERROR: return "PHR_ERROR";
    case AL_RX_CRC_ERROR: return "CRC_ERROR";
    case AL_RX_BLOCKED: return "BLOCKED";
    case AL_RX_ABORTED: return "ABORTED";
    default: return "?7";
  }
}

// Name a window phase of STATUS
inline const char* phase_name(int phase) {
  switch (phase & AL_RX_STATUS_PHASE_MASK) {
    case AL_RX_PHASE_IDLE: return "IDLE";
    case AL_RX_PHASE_PENDING: return "PENDING";
    case AL_RX_PHASE_LEAD: return "LEAD";
    case AL_RX_PHASE_SEARCH: return "SEARCH";
    case AL_RX_PHASE_SFD: return "SFD";
    case AL_RX_PHASE_DATA: return "DATA";
    case AL_RX_PHASE_DECODE: return "DECODE";
    default: return "?7";
  }
}

}  // namespace rxreg
