// Front end and matched filter against the bit-true model, cycle by cycle
#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_lrx_fe_chain.h"
#include "lrx_model.h"
#include "verilated.h"

namespace fe {

// The ADC pacing of the interface: 7 words in every 100 cycles, at least 14 apart
inline constexpr int WORDS_PER_WINDOW = 7;
inline constexpr int CYCLES_PER_WINDOW = 100;
inline constexpr int WORDS_PER_PERIOD = 600;

// Output timing of the design specification
inline constexpr uint64_t CF_FIRST_LATENCY = 133;
inline constexpr uint64_t CF_JOB_CYCLES = 106;
inline constexpr uint64_t MF_LATENCY = 41;

// A missing output is reported once it is this late
inline constexpr uint64_t LATE_LIMIT = 4000;

struct ResetEvent {
  uint64_t cycle = 0;
  uint64_t length = 0;
};

struct EarlyWord {
  uint64_t word = 0;  // paced word it follows
  int spacing = 0;    // cycles after that word
};

struct EnableEvent {
  uint64_t cycle = 0;
  uint16_t enable = 0;
};

// New ANT_ENABLE fields from a cycle on
struct AntennaEvent {
  uint64_t cycle = 0;
  std::array<uint16_t, lrx::NUM_ANTENNAS> enable{};
};

// A test case as written by fe_cases.py
struct Case {
  std::string name;
  uint16_t enable = 0;
  std::array<uint16_t, lrx::NUM_ANTENNAS> antenna_enable{0xFFFF, 0};
  std::array<uint32_t, lrx::NUM_CHANNELS> increment{};
  std::string adc_path;
  std::string adc_b_path;  // antenna B words, zero without it
  std::string dump_path;
  uint64_t initial_reset = 8;
  uint64_t first_word_cycle = 8;
  uint64_t drain_cycles = 12000;
  uint64_t max_cycles = 0;
  bool adc_during_reset = false;
  bool check_restart = false;
  std::vector<ResetEvent> resets;
  std::vector<EarlyWord> early;
  std::vector<EnableEvent> enables;
  std::vector<AntennaEvent> antenna_enables;
};

bool read_case(const std::string& path, Case& spec);

uint64_t word_cycle(const Case& spec, uint64_t word);

struct Expected {
  bool mf = false;
  uint64_t due = 0;
  int channel = 0, period = 0;
  std::array<lrx::Lane, lrx::NUM_ANTENNAS> lane{};
};

class Bench {
 public:
  Bench(int argc, char** argv);
  ~Bench();
  int run(const Case& spec);

 private:
  struct Seen {
    int channel = 0, period = 0;
    std::array<lrx::Lane, lrx::NUM_ANTENNAS> lane{};
  };

  void drive(uint64_t cycle);
  void sample(uint64_t cycle);
  void model_step(uint64_t cycle);
  void compare(bool mf, uint64_t cycle, const Seen& seen);
  void restart_check(bool mf, const Seen& seen);
  void model_reset(uint64_t cycle);
  void error(uint64_t cycle, const char* format, ...) __attribute__((format(printf, 3, 4)));

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_lrx_fe_chain> top_;
  const Case* spec_ = nullptr;
  // A in-phase and quadrature, then B
  std::vector<std::array<int16_t, 4>> words_;
  FILE* dump_ = nullptr;

  lrx::Frontend frontend_;
  lrx::MatchedFilter matched_filter_;
  std::deque<Expected> cf_expected_, mf_expected_;
  uint16_t enable_ = 0;
  std::array<uint16_t, lrx::NUM_ANTENNAS> antenna_enable_{};

  // Inputs of the cycle being driven
  bool reset_low_ = true;
  bool reset_prev_ = false;
  bool valid_ = false;
  std::array<int16_t, 4> adc_{};
  bool dropped_prev_ = false;

  // Restart check: outputs of each channel since the last reset
  std::array<int, lrx::NUM_CHANNELS> cf_since_reset_{}, mf_since_reset_{};
  int last_reset_period_ = 0;

  uint64_t errors_ = 0;
  uint64_t cf_matched_ = 0, mf_matched_ = 0, overruns_ = 0, dropped_ = 0, accepted_ = 0;
  uint64_t timing_errors_ = 0, value_errors_ = 0;
};

}  // namespace fe
