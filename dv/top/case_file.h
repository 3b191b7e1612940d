// Reader of the end-to-end case descriptions written by make_cases.py
#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

struct CaseChannel {
  int number = 0;
  int raster = 0;
  uint32_t phase_increment = 0;
  int ring_log2 = 0;
};

struct CaseFrame {
  int id = 0;
  int phase = 1;
  int channel = 0;
  uint64_t start_word = 0;
  uint64_t end_word = 0;
  double sync_word = 0.0;
  int length = 0;
  int frame_type = 0;
  int sequence = 0;
  double offset_hz = 0.0;
  // delivered, lost, aborted, dropped, garbled, faded, unseen or restarted. A
  // faded frame's failed codewords hold what the noise gave, known to the model
  // only. A restarted frame starts a burst on its own rise before its header
  // completes, which drops its candidate, so it never locks.
  std::string expect = "delivered";
  bool expect_delivered = true;      // ends in a record
  std::string error = "none";
  uint16_t failed_mask = 0;
  // Erasure decoding: codewords corrected by the errata decode and failed by
  // a conflict (also in failed_mask), and the record's corrected-byte count
  // where the received bytes are known, -1 where the noise decides
  uint16_t errata_mask = 0;
  uint16_t conflict_mask = 0;
  int corrected = -1;
  // Samples by which the received frame's last symbol must come after the
  // sent one, 0 where it is not checked
  int late_samples = 0;
  // Symbols left out of the payload, counted from the first ramp symbol, 0
  // for none. The model must show the burst that the case was made for.
  int gap_first = 0;
  int gap_symbols = 0;
  // The frame's level rises across the ramp threshold near the end of its header
  bool rise = false;
  std::vector<uint8_t> payload;   // as sent
  std::vector<uint8_t> received;  // as an uncorrected write of the received codewords gives it

  // Two-antenna cases only
  int mask = 0;                  // antennas that must take part, 0 where the noise decides
  bool power_zero[2] = {};       // antenna disabled from before the burst to its last sync symbol
  bool has_power_difference = false;
  int power_difference = 0;      // power A less power B from the gains, at a high Es/N0
  bool like_antenna_a = false;   // the record antenna A alone gives, but for B's power and weight bits
  int shifted = -1;              // noisier antenna, 0 A and 1 B, -1 where the noise decides
  int shift_low = 0;             // weight shift the floors allow, with shifted given
  int shift_high = 0;
  bool has_floor_difference = false;
  int floor_difference = 0;      // B's floor less A's before the firing sample, in the model

  // Interference canceller: "cancelled" on a victim whose source burst is
  // established, "uncancelled" on a channel that is not yet a victim while its
  // source transmits, empty elsewhere
  std::string cancel;
  bool needs_cancel = false;  // must fail in the model without cancellation
};

// A register write or a host action at an ADC word boundary
struct CaseEvent {
  uint64_t word = 0;
  std::string action;  // disable, enable, retune, hold, free, freeze, thaw, antennas, erasure or cancel
  int channel = 0;
  uint32_t phase_increment = 0;
  uint32_t value = 0;  // ANT_ENABLE, ERASURE_CTRL or the channel's CANCEL_CTRL
};

struct CaseVictim {
  int channel = 0;
  int source = 0;
  uint32_t phases = ~0u;  // bit n set: a victim from its enable in phase n
};

struct CaseFile {
  std::string name;
  std::string adc_sha256;
  std::string adc_b_sha256;  // empty when antenna B's words are all zero
  // The records must also be those of a model fed with antenna A alone, all
  // of them or those of the frames marked like_antenna_a
  bool reference_antenna_a = false;
  bool reference_frames = false;
  uint64_t adc_words = 0;
  // Words at which the block is reset, each starting a new phase
  std::vector<uint64_t> reset_words;
  int reset_cycles = 0;
  // First word of each phase with the channels enabled, counted from the
  // phase's first word. At 0 they are enabled once the configuration is written.
  uint64_t enable_word = 0;
  // Cycles run after the last word of the case, zero words on the input
  uint64_t drain_cycles = 200000;
  std::vector<CaseChannel> channels;
  std::vector<CaseFrame> frames;
  std::vector<std::pair<std::string, uint32_t>> registers;
  std::vector<CaseEvent> events;
  // Victims of the canceller and their sources, written to CANCEL_CTRL
  // before the channels are enabled in the phases listed
  std::vector<CaseVictim> victims;

  // Returns an empty string or what was wrong
  std::string load(const std::string &path);
};
