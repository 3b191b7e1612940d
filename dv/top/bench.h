// Testbench frame around lrx_top, shared by the top-level tests
#pragma once

#include <cstdarg>
#include <cstdint>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vlrx_top.h"
#include "verilated.h"

class Bench;

// Something the bench runs every cycle. drive() sets inputs for the coming
// cycle, sample() sees the settled outputs just before the rising edge.
class Agent {
 public:
  virtual ~Agent() = default;
  virtual void drive(Bench &bench) = 0;
  virtual void sample(Bench &bench) = 0;
};

class Bench {
 public:
  Bench(int argc, char **argv, const std::string &name, uint64_t watchdog_cycles);
  ~Bench();

  Vlrx_top &top() { return *top_; }
  VerilatedContext &context() { return *context_; }
  std::mt19937_64 &rng() { return rng_; }
  uint64_t random() { return rng_(); }
  uint32_t seed() const { return seed_; }
  const std::string &name() const { return name_; }

  // Cycle count from the start, the cycle being driven now
  uint64_t cycle() const { return cycle_; }
  uint64_t station_time() const { return kStationTimeBase + cycle_; }
  static constexpr uint64_t kStationTimeBase = 0x0123456700000000ull;

  void add_agent(Agent *agent) { agents_.push_back(agent); }
  void step(uint64_t count = 1);

  // Reset control. i_rst_n follows the value set here from the next step on.
  void set_reset(bool asserted) { reset_request_ = asserted; }
  // i_rst_n is low in the current cycle
  bool reset_low() const { return reset_now_; }
  // i_rst_n was also low at the previous edge, so the synchronous reset has
  // taken effect in the current cycle
  bool reset_applied() const { return reset_now_ && reset_prev_; }
  // First cycle with i_rst_n high after a reset
  bool first_cycle_after_reset() const { return !reset_now_ && reset_prev_; }
  uint64_t resets() const { return reset_count_; }

  // Failure bookkeeping. Every error is printed with its cycle, and the run
  // stops after kMaxErrors so a broken design does not flood the log.
  void error(const char *format, ...) __attribute__((format(printf, 2, 3)));
  void check(bool condition, const char *format, ...) __attribute__((format(printf, 3, 4)));
  void note(const char *format, ...) __attribute__((format(printf, 2, 3)));
  int errors() const { return error_count_; }

  // A check that could not run. It makes the test fail like an error.
  void not_run(const std::string &what);

  // Print PASS or FAIL, write coverage, return the exit code
  int finish();
  [[noreturn]] void abort_run(const std::string &reason);

 private:
  void vprint_error(const char *format, va_list args);

  static constexpr int kMaxErrors = 40;

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vlrx_top> top_;
  std::vector<Agent *> agents_;
  std::mt19937_64 rng_;
  std::string name_;
  uint32_t seed_ = 1;
  uint64_t watchdog_cycles_;
  uint64_t cycle_ = 0;
  bool reset_request_ = true;
  bool reset_now_ = true;
  bool reset_prev_ = true;
  uint64_t reset_count_ = 0;
  int error_count_ = 0;
  int rtl_errors_ = 0;
  std::string first_error_;
  std::vector<std::string> not_run_;
  bool finished_ = false;
};

// Wide-signal helpers
template <typename Wide>
uint64_t wide_field(const Wide &word, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    const int index = lsb + bit;
    value |= uint64_t((word[index / 32] >> (index % 32)) & 1u) << bit;
  }
  return value;
}
