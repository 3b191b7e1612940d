// Register map for the tests: addresses and masks from the C header, reset
// values and access types typed in from the register description. The
// erasure decoding and interference canceller registers are typed in whole
// from the Interface specification, and the header must agree with them.
#pragma once

#include <cstdint>
#include <vector>

#include "lrx_regs.h"

enum class Access { kReadOnly, kReadWrite, kWriteOneToClear, kReadToClear };

struct RegisterSpec {
  const char *name;
  uint32_t offset;
  uint32_t stride;
  int count;
  Access access;
  uint32_t mask;   // every defined field
  uint32_t reset;  // reset value of the defined fields
  uint32_t clear;  // write-one-to-clear bits, for kWriteOneToClear
};

// Erasure decoding registers
constexpr uint32_t kErasureCtrl = 0x04Cu;
constexpr uint32_t kErasureEnable = 0x001u;
constexpr uint32_t kErasureThreshold = 0x0F0u;
constexpr uint32_t kErasureMax = 0x700u;
constexpr int kErasureThresholdShift = 4;
constexpr int kErasureMaxShift = 8;
constexpr uint32_t kErasureCtrlReset = (2u << kErasureThresholdShift) | (4u << kErasureMaxShift);
constexpr uint32_t kCntErrataCw = 0x428u;
constexpr uint32_t kCntConflict = 0x42Cu;
constexpr uint32_t kCounterStride = 0x40u;
static_assert(LRX_ERASURE_CTRL == kErasureCtrl && LRX_ERASURE_CTRL_ENABLE_MASK == kErasureEnable &&
                  LRX_ERASURE_CTRL_THRESHOLD_MASK == kErasureThreshold && LRX_ERASURE_CTRL_MAX_MASK == kErasureMax,
              "ERASURE_CTRL in the C header differs from the Interface specification");
static_assert(LRX_CNT_ERRATA_CW(1) == kCntErrataCw + kCounterStride &&
                  LRX_CNT_CONFLICT(1) == kCntConflict + kCounterStride,
              "the erasure decoding counters in the C header differ from the Interface specification");

// Interference canceller registers
constexpr uint32_t kCancelStep = 0x050u;
constexpr uint32_t kCancelFast = 0x01Fu;
constexpr uint32_t kCancelSlow = 0x1F00u;
constexpr int kCancelSlowShift = 8;
constexpr uint32_t kCancelStepReset = 4u | (10u << kCancelSlowShift);
constexpr uint32_t kCancelStatus = 0x054u;
constexpr uint32_t kCancelSaturated = 0xFFFFu;
constexpr uint32_t kCancelCtrl = 0x140u;
constexpr uint32_t kCancelCtrlStride = 0x4u;
constexpr uint32_t kCancelEnable = 0x01u;
constexpr uint32_t kCancelSource = 0xF0u;
constexpr int kCancelSourceShift = 4;
static_assert(LRX_CANCEL_STEP == kCancelStep && LRX_CANCEL_STEP_FAST_MASK == kCancelFast &&
                  LRX_CANCEL_STEP_SLOW_MASK == kCancelSlow && LRX_CANCEL_STATUS == kCancelStatus &&
                  LRX_CANCEL_STATUS_SATURATED_MASK == kCancelSaturated,
              "CANCEL_STEP or CANCEL_STATUS in the C header differs from the Interface specification");
static_assert(LRX_CANCEL_CTRL(0) == kCancelCtrl && LRX_CANCEL_CTRL(1) == kCancelCtrl + kCancelCtrlStride &&
                  LRX_CANCEL_CTRL_ENABLE_MASK == kCancelEnable && LRX_CANCEL_CTRL_SOURCE_MASK == kCancelSource,
              "CANCEL_CTRL in the C header differs from the Interface specification");

// MAX as stored: a written 0 becomes 1 and anything above 5 becomes 5
inline uint32_t erasure_max_stored(uint32_t written) {
  const uint32_t max = (written & kErasureMax) >> kErasureMaxShift;
  const uint32_t stored = max == 0 ? 1 : (max > 5 ? 5 : max);
  return (written & ~kErasureMax) | (stored << kErasureMaxShift);
}

inline const std::vector<RegisterSpec> &register_map() {
  static const std::vector<RegisterSpec> map = {
      {"ID", LRX_ID, 0, 1, Access::kReadOnly, LRX_ID_VALUE_MASK, 0x4C525804u, 0},
      {"CHAN_ENABLE", LRX_CHAN_ENABLE, 0, 1, Access::kReadWrite, LRX_CHAN_ENABLE_ENABLE_MASK, 0, 0},
      {"DMA_CTRL", LRX_DMA_CTRL, 0, 1, Access::kReadWrite, LRX_DMA_CTRL_ENABLE_MASK, 0, 0},
      {"DMA_STATUS", LRX_DMA_STATUS, 0, 1, Access::kReadOnly, LRX_DMA_STATUS_IDLE_MASK, 0x1u, 0},
      {"RAMP_DELTA", LRX_RAMP_DELTA, 0, 1, Access::kReadWrite, LRX_RAMP_DELTA_VALUE_MASK, 0x4C0u, 0},
      {"SQUELCH_OPEN", LRX_SQUELCH_OPEN, 0, 1, Access::kReadWrite, LRX_SQUELCH_OPEN_VALUE_MASK, 0x1000u, 0},
      {"SQUELCH_CLOSE", LRX_SQUELCH_CLOSE, 0, 1, Access::kReadWrite, LRX_SQUELCH_CLOSE_VALUE_MASK, 0xE00u, 0},
      {"SQUELCH_HANG", LRX_SQUELCH_HANG, 0, 1, Access::kReadWrite, LRX_SQUELCH_HANG_SAMPLES_MASK, 0x10u, 0},
      {"BRIDGE_TIME", LRX_BRIDGE_TIME, 0, 1, Access::kReadWrite, LRX_BRIDGE_TIME_SAMPLES_MASK, 0x100u, 0},
      {"NOISE_SHIFT", LRX_NOISE_SHIFT, 0, 1, Access::kReadWrite, LRX_NOISE_SHIFT_SHIFT_MASK, 0x8u, 0},
      {"SYNC_THRESHOLD", LRX_SYNC_THRESHOLD, 0, 1, Access::kReadWrite, LRX_SYNC_THRESHOLD_VALUE_MASK, 0xC0u, 0},
      {"SEARCH_LENGTH", LRX_SEARCH_LENGTH, 0, 1, Access::kReadWrite, LRX_SEARCH_LENGTH_SYMBOLS_MASK, 0x40u, 0},
      {"IRQ_STATUS", LRX_IRQ_STATUS, 0, 1, Access::kWriteOneToClear,
       LRX_IRQ_STATUS_RECORDS_MASK | LRX_IRQ_STATUS_HEADER_ERROR_MASK | LRX_IRQ_STATUS_BUS_ERROR_MASK |
           LRX_IRQ_STATUS_INPUT_OVERRUN_MASK,
       0, 0xFu},
      {"IRQ_ENABLE", LRX_IRQ_ENABLE, 0, 1, Access::kReadWrite, LRX_IRQ_ENABLE_MASK_MASK, 0, 0},
      {"IRQ_COUNT", LRX_IRQ_COUNT, 0, 1, Access::kReadWrite, LRX_IRQ_COUNT_RECORDS_MASK, 0x1u, 0},
      {"IRQ_TIMEOUT", LRX_IRQ_TIMEOUT, 0, 1, Access::kReadWrite, LRX_IRQ_TIMEOUT_CYCLES_MASK, 0, 0},
      {"HDR_ERR", LRX_HDR_ERR, 0, 1, Access::kWriteOneToClear,
       LRX_HDR_ERR_VALID_MASK | LRX_HDR_ERR_CHANNEL_MASK | LRX_HDR_ERR_INDEX_MASK, 0, LRX_HDR_ERR_VALID_MASK},
      {"HDR_ERR_SEQ", LRX_HDR_ERR_SEQ, 0, 1, Access::kReadOnly, LRX_HDR_ERR_SEQ_SEQUENCE_MASK, 0, 0},
      {"ANT_ENABLE", LRX_ANT_ENABLE, 0, 1, Access::kReadWrite, LRX_ANT_ENABLE_A_MASK | LRX_ANT_ENABLE_B_MASK,
       0x0000FFFFu, 0},
      {"ERASURE_CTRL", kErasureCtrl, 0, 1, Access::kReadWrite, kErasureEnable | kErasureThreshold | kErasureMax,
       kErasureCtrlReset, 0},
      {"CANCEL_STEP", kCancelStep, 0, 1, Access::kReadWrite, kCancelFast | kCancelSlow, kCancelStepReset, 0},
      {"CANCEL_STATUS", kCancelStatus, 0, 1, Access::kWriteOneToClear, kCancelSaturated, 0, kCancelSaturated},
      {"PHASE_INC", LRX_PHASE_INC(0), LRX_PHASE_INC(1) - LRX_PHASE_INC(0), 16, Access::kReadWrite,
       LRX_PHASE_INC_VALUE_MASK, 0, 0},
      {"CANCEL_CTRL", kCancelCtrl, kCancelCtrlStride, 16, Access::kReadWrite, kCancelEnable | kCancelSource, 0, 0},
      {"RING_BASE", LRX_RING_BASE(0), LRX_RING_BASE(1) - LRX_RING_BASE(0), 16, Access::kReadWrite,
       LRX_RING_BASE_ADDRESS_MASK, 0, 0},
      {"RING_SIZE", LRX_RING_SIZE(0), LRX_RING_SIZE(1) - LRX_RING_SIZE(0), 16, Access::kReadWrite,
       LRX_RING_SIZE_LOG2_SLOTS_MASK, 0, 0},
      {"RING_FREE", LRX_RING_FREE(0), LRX_RING_FREE(1) - LRX_RING_FREE(0), 16, Access::kReadWrite,
       LRX_RING_FREE_INDEX_MASK, 0, 0},
      {"RING_ALLOC", LRX_RING_ALLOC(0), LRX_RING_ALLOC(1) - LRX_RING_ALLOC(0), 16, Access::kReadOnly,
       LRX_RING_ALLOC_INDEX_MASK, 0, 0},
      {"RING_DONE", LRX_RING_DONE(0), LRX_RING_DONE(1) - LRX_RING_DONE(0), 16, Access::kReadOnly,
       LRX_RING_DONE_INDEX_MASK, 0, 0},
      {"CNT_BURSTS", LRX_CNT_BURSTS(0), LRX_CNT_BURSTS(1) - LRX_CNT_BURSTS(0), 16, Access::kReadToClear,
       LRX_CNT_BURSTS_COUNT_MASK, 0, 0},
      {"CNT_LOCKS", LRX_CNT_LOCKS(0), LRX_CNT_LOCKS(1) - LRX_CNT_LOCKS(0), 16, Access::kReadToClear,
       LRX_CNT_LOCKS_COUNT_MASK, 0, 0},
      {"CNT_RECORDS", LRX_CNT_RECORDS(0), LRX_CNT_RECORDS(1) - LRX_CNT_RECORDS(0), 16, Access::kReadToClear,
       LRX_CNT_RECORDS_COUNT_MASK, 0, 0},
      {"CNT_CRC_FAIL", LRX_CNT_CRC_FAIL(0), LRX_CNT_CRC_FAIL(1) - LRX_CNT_CRC_FAIL(0), 16, Access::kReadToClear,
       LRX_CNT_CRC_FAIL_COUNT_MASK, 0, 0},
      {"CNT_CAND_OVERFLOW", LRX_CNT_CAND_OVERFLOW(0), LRX_CNT_CAND_OVERFLOW(1) - LRX_CNT_CAND_OVERFLOW(0), 16,
       Access::kReadToClear, LRX_CNT_CAND_OVERFLOW_COUNT_MASK, 0, 0},
      {"CNT_RING_FULL", LRX_CNT_RING_FULL(0), LRX_CNT_RING_FULL(1) - LRX_CNT_RING_FULL(0), 16,
       Access::kReadToClear, LRX_CNT_RING_FULL_COUNT_MASK, 0, 0},
      {"CNT_OVERRUN", LRX_CNT_OVERRUN(0), LRX_CNT_OVERRUN(1) - LRX_CNT_OVERRUN(0), 16, Access::kReadToClear,
       LRX_CNT_OVERRUN_COUNT_MASK, 0, 0},
      {"CNT_ABORTED", LRX_CNT_ABORTED(0), LRX_CNT_ABORTED(1) - LRX_CNT_ABORTED(0), 16, Access::kReadToClear,
       LRX_CNT_ABORTED_COUNT_MASK, 0, 0},
      {"CNT_FAILED_CW", LRX_CNT_FAILED_CW(0), LRX_CNT_FAILED_CW(1) - LRX_CNT_FAILED_CW(0), 16,
       Access::kReadToClear, LRX_CNT_FAILED_CW_COUNT_MASK, 0, 0},
      {"CNT_BUS_ERROR", LRX_CNT_BUS_ERROR(0), LRX_CNT_BUS_ERROR(1) - LRX_CNT_BUS_ERROR(0), 16,
       Access::kReadToClear, LRX_CNT_BUS_ERROR_COUNT_MASK, 0, 0},
      {"CNT_ERRATA_CW", kCntErrataCw, kCounterStride, 16, Access::kReadToClear, 0xFFFFFFFFu, 0, 0},
      {"CNT_CONFLICT", kCntConflict, kCounterStride, 16, Access::kReadToClear, 0xFFFFFFFFu, 0, 0},
  };
  return map;
}

inline uint32_t register_address(const RegisterSpec &spec, int copy) { return spec.offset + uint32_t(copy) * spec.stride; }

inline const RegisterSpec *find_register(uint32_t address, int *copy = nullptr) {
  for (const RegisterSpec &spec : register_map()) {
    for (int n = 0; n < spec.count; n++) {
      if (register_address(spec, n) == address) {
        if (copy) *copy = n;
        return &spec;
      }
    }
  }
  return nullptr;
}

// Byte lanes selected by an APB strobe
inline uint32_t strobe_mask(uint8_t strobe) {
  uint32_t mask = 0;
  for (int lane = 0; lane < 4; lane++) {
    if (strobe >> lane & 1) mask |= 0xFFu << (8 * lane);
  }
  return mask;
}
