// Paced ADC source: exactly 7 words in 100 cycles, never stalls
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"

// One word of each antenna, sampled in the same cycle
struct AdcWord {
  int16_t i = 0;
  int16_t q = 0;
  int16_t b_i = 0;
  int16_t b_q = 0;
};

class AdcSource : public Agent {
 public:
  static constexpr int kWordsPerWindow = 7;
  static constexpr int kCyclesPerWindow = 100;
  static constexpr int kMinSpacing = 14;

  // Words come from a file of little-endian int16 pairs (I then Q), from a
  // generator called with the word index, or are zero. Antenna B's words
  // come from a second file of the same form, and are zero without one.
  bool load(const std::string &path);
  bool load_b(const std::string &path);
  uint64_t words_b_total() const { return words_b_.size(); }
  void set_words(std::vector<AdcWord> words) { words_ = std::move(words); }
  void set_generator(std::function<AdcWord(uint64_t)> generator) { generator_ = std::move(generator); }
  // Called for every word sent outside reset, with its cycle
  void set_observer(std::function<void(uint64_t, const AdcWord &)> observer) { observer_ = std::move(observer); }

  // The source runs from the first cycle after start() whatever the reset
  // does, as a real converter would. Words sent while i_rst_n is low are lost.
  void start() { running_ = true; }
  // Cycle of paced word `index`, counted from start(). The pacing never
  // changes, so this holds through resets and early words.
  uint64_t word_cycle(uint64_t index) const { return first_cycle_ + (index * kCyclesPerWindow + kWordsPerWindow - 1) / kWordsPerWindow; }
  bool running() const { return running_; }

  // Cycles until the next paced word, 0 when this cycle (the one about to be
  // driven) carries one
  int cycles_to_next_word() const;

  // Extra word `spacing` cycles after the most recent word (1 to 13). The
  // paced schedule is not moved, so the next paced word is accepted again.
  void inject_early(int spacing);

  uint64_t words_sent() const { return index_; }
  uint64_t words_total() const { return words_.size(); }
  bool exhausted() const { return generator_ == nullptr && index_ >= words_.size(); }
  uint64_t early_words() const { return early_sent_; }
  uint64_t words_in_reset() const { return words_in_reset_; }
  // Cycle of the paced word with this index, once sent
  uint64_t last_word_cycle() const { return last_cycle_; }
  const std::vector<uint64_t> &early_cycles() const { return early_cycles_; }

  void drive(Bench &bench) override;
  void sample(Bench &bench) override;

 private:
  AdcWord next_word();

  std::vector<AdcWord> words_;
  std::vector<std::pair<int16_t, int16_t>> words_b_;
  std::function<AdcWord(uint64_t)> generator_;
  std::function<void(uint64_t, const AdcWord &)> observer_;
  AdcWord current_;
  bool running_ = false;
  bool started_ = false;
  uint64_t first_cycle_ = 0;
  int phase_ = kCyclesPerWindow - kWordsPerWindow;
  uint64_t index_ = 0;
  bool have_last_ = false;
  uint64_t last_cycle_ = 0;
  std::deque<int> early_requests_;
  int early_countdown_ = -1;
  uint64_t early_sent_ = 0;
  uint64_t words_in_reset_ = 0;
  std::vector<uint64_t> early_cycles_;
  bool paced_now_ = false;
  bool early_now_ = false;
};
