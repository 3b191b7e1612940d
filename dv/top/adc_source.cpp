#include "adc_source.h"

#include <cstdio>

bool AdcSource::load(const std::string &path) {
  std::FILE *file = std::fopen(path.c_str(), "rb");
  if (!file) return false;
  words_.clear();
  uint8_t bytes[4];
  while (std::fread(bytes, 1, 4, file) == 4) {
    AdcWord word;
    word.i = int16_t(uint16_t(bytes[0] | (bytes[1] << 8)));
    word.q = int16_t(uint16_t(bytes[2] | (bytes[3] << 8)));
    words_.push_back(word);
  }
  std::fclose(file);
  return true;
}

bool AdcSource::load_b(const std::string &path) {
  std::FILE *file = std::fopen(path.c_str(), "rb");
  if (!file) return false;
  words_b_.clear();
  uint8_t bytes[4];
  while (std::fread(bytes, 1, 4, file) == 4) {
    words_b_.emplace_back(int16_t(uint16_t(bytes[0] | (bytes[1] << 8))), int16_t(uint16_t(bytes[2] | (bytes[3] << 8))));
  }
  std::fclose(file);
  return true;
}

int AdcSource::cycles_to_next_word() const {
  int phase = phase_;
  for (int n = 0;; n++) {
    phase += kWordsPerWindow;
    if (phase >= kCyclesPerWindow) return n;
  }
}

void AdcSource::inject_early(int spacing) {
  if (spacing < 1 || spacing >= kMinSpacing) return;
  early_requests_.push_back(spacing);
}

AdcWord AdcSource::next_word() {
  AdcWord word;
  if (generator_) {
    word = generator_(index_);
  } else if (index_ < words_.size()) {
    word = words_[index_];
  }
  if (index_ < words_b_.size()) {
    word.b_i = words_b_[index_].first;
    word.b_q = words_b_[index_].second;
  }
  index_++;
  return word;
}

void AdcSource::drive(Bench &bench) {
  Vlrx_top &top = bench.top();
  paced_now_ = false;
  early_now_ = false;
  if (running_) {
    if (!started_) {
      started_ = true;
      first_cycle_ = bench.cycle();
    }
    phase_ += kWordsPerWindow;
    if (phase_ >= kCyclesPerWindow) {
      phase_ -= kCyclesPerWindow;
      paced_now_ = true;
    }
  }

  if (paced_now_) {
    const AdcWord word = next_word();
    current_ = word;
    top.i_adc_valid = 1;
    top.i_adc_i = uint16_t(word.i);
    top.i_adc_q = uint16_t(word.q);
    top.i_adc_b_i = uint16_t(word.b_i);
    top.i_adc_b_q = uint16_t(word.b_q);
    have_last_ = true;
    last_cycle_ = bench.cycle();
    if (!early_requests_.empty() && early_countdown_ < 0) {
      early_countdown_ = early_requests_.front();
      early_requests_.pop_front();
    }
    return;
  }

  if (early_countdown_ > 0 && bench.cycle() - last_cycle_ == uint64_t(early_countdown_)) {
    // An out-of-place word with a large value, so that a design that wrongly
    // took it would show a spike downstream
    early_now_ = true;
    early_countdown_ = -1;
    current_.i = 20000;
    current_.q = -20000;
    current_.b_i = -20000;
    current_.b_q = 20000;
    top.i_adc_valid = 1;
    top.i_adc_i = uint16_t(current_.i);
    top.i_adc_q = uint16_t(current_.q);
    top.i_adc_b_i = uint16_t(current_.b_i);
    top.i_adc_b_q = uint16_t(current_.b_q);
    return;
  }

  top.i_adc_valid = 0;
  // Words outside valid cycles carry junk, which the design must ignore
  // B takes the upper bits of the same draws, so the bench's random stream
  // is the same as with one antenna
  const uint64_t junk_i = bench.rng()();
  const uint64_t junk_q = bench.rng()();
  top.i_adc_i = uint16_t(junk_i);
  top.i_adc_q = uint16_t(junk_q);
  top.i_adc_b_i = uint16_t(junk_i >> 16);
  top.i_adc_b_q = uint16_t(junk_q >> 16);
}

void AdcSource::sample(Bench &bench) {
  if (!paced_now_ && !early_now_) return;
  if (bench.reset_low()) {
    words_in_reset_++;
  } else if (observer_) {
    observer_(bench.cycle(), current_);
  }
  if (early_now_) {
    early_sent_++;
    early_cycles_.push_back(bench.cycle());
  }
}
