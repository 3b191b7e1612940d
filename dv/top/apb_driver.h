// APB4 requester for the register port of lrx_top
#pragma once

#include <cstdint>
#include <deque>
#include <memory>

#include "bench.h"

struct ApbTransfer {
  bool write = false;
  uint32_t address = 0;
  uint32_t wdata = 0;
  uint8_t strobe = 0xF;

  // Results
  bool done = false;
  bool aborted = false;  // dropped by a reset before it completed
  uint32_t rdata = 0;
  bool slverr = false;
  uint64_t setup_cycle = 0;
  uint64_t complete_cycle = 0;
  int wait_states = 0;
};

class ApbDriver : public Agent {
 public:
  static constexpr int kMaxWaitStates = 16;

  explicit ApbDriver(Bench &bench)
      : bench_(bench), trace_(bench.context().commandArgsPlusMatch("apb_trace")[0] != 0) {}

  // Queued transfers follow each other back to back, the setup cycle of the
  // next one right after the access cycle of the previous one.
  std::shared_ptr<ApbTransfer> submit(bool write, uint32_t address, uint32_t wdata = 0,
                                      uint8_t strobe = 0xF);
  bool idle() const { return !current_ && queue_.empty(); }
  void wait_idle();

  // Blocking forms, stepping the bench until the transfer is over
  uint32_t read(uint32_t address, bool *slverr = nullptr);
  bool write(uint32_t address, uint32_t data, uint8_t strobe = 0xF);
  // Read that must complete without an error
  uint32_t read_ok(uint32_t address);
  void write_ok(uint32_t address, uint32_t data, uint8_t strobe = 0xF);

  // While set, a transfer caught by a reset keeps PSEL and PENABLE high for
  // the whole reset instead of being dropped, to check that nothing completes
  void hold_through_reset(bool hold) { hold_through_reset_ = hold; }

  uint64_t transfers() const { return completed_; }

  void drive(Bench &bench) override;
  void sample(Bench &bench) override;

 private:
  enum class Phase { kIdle, kSetup, kAccess };

  Bench &bench_;
  std::deque<std::shared_ptr<ApbTransfer>> queue_;
  std::shared_ptr<ApbTransfer> current_;
  Phase phase_ = Phase::kIdle;
  bool trace_ = false;
  bool hold_through_reset_ = false;
  bool holding_ = false;
  uint64_t completed_ = 0;
};
