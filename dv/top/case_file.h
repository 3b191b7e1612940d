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
  std::string expect = "delivered";  // delivered, lost, aborted, dropped or garbled
  bool expect_delivered = true;      // ends in a record
  std::string error = "none";
  uint16_t failed_mask = 0;
  std::vector<uint8_t> payload;   // as sent
  std::vector<uint8_t> received;  // as an uncorrected write of the received codewords gives it
};

// A register write or a host action at an ADC word boundary
struct CaseEvent {
  uint64_t word = 0;
  std::string action;  // disable, enable, retune, hold or free
  int channel = 0;
  uint32_t phase_increment = 0;
};

struct CaseFile {
  std::string name;
  std::string adc_sha256;
  uint64_t adc_words = 0;
  uint64_t reset_word = 0;
  int reset_cycles = 0;
  std::vector<CaseChannel> channels;
  std::vector<CaseFrame> frames;
  std::vector<std::pair<std::string, uint32_t>> registers;
  std::vector<CaseEvent> events;

  // Returns an empty string or what was wrong
  std::string load(const std::string &path);
};
