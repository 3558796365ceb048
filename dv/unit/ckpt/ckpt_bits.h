// ============================================================================
// ckpt_bits.h : bank states and command and event bits of the checkpoint store
// ============================================================================

#ifndef CKPT_BITS_H
#define CKPT_BITS_H

#include <cstdint>

namespace dk {

constexpr int kBankEmpty   = 0;
constexpr int kBankPending = 1;
constexpr int kBankValid   = 2;

// ckpt_cmd_t bits
constexpr uint8_t kCmdSnapStart  = 1 << 6;
constexpr uint8_t kCmdAbandon    = 1 << 5;
constexpr uint8_t kCmdPromote    = 1 << 4;
constexpr uint8_t kCmdDiscard    = 1 << 3;
constexpr uint8_t kCmdInvalidate = 1 << 2;
constexpr uint8_t kCmdRbStart    = 1 << 1;
constexpr uint8_t kCmdRbStop     = 1 << 0;

// ckpt_evt_t bits
constexpr uint8_t kEvtSnapDone        = 1 << 5;
constexpr uint8_t kEvtSnapAbandon     = 1 << 4;
constexpr uint8_t kEvtRbEmpty         = 1 << 3;
constexpr uint8_t kEvtRbCorrected     = 1 << 2;
constexpr uint8_t kEvtRbUncorrectable = 1 << 1;
constexpr uint8_t kEvtRbDone          = 1 << 0;

}  // namespace dk

#endif
