// Scenario reader, host memory and stall generator of the back-end testbench

#include "backend_bench.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <sstream>

namespace backend {

const char *const kEventNames[kEventCount] = {
    "sync_lock", "burst_start",  "record_done",    "bus_error",          "failed_codeword",
    "aborted_frame", "overrun", "ring_full_drop", "candidate_overflow", "crc_failure",
    "errata_codeword", "conflict", "cancel_saturation"};

namespace {

std::vector<uint8_t> from_hex(const std::string &hex) {
  std::vector<uint8_t> bytes(hex.size() / 2);
  for (size_t k = 0; k < bytes.size(); k++) bytes[k] = uint8_t(std::stoul(hex.substr(2 * k, 2), nullptr, 16));
  return bytes;
}

}  // namespace

std::string Scenario::text(const std::string &key) const {
  auto found = config.find(key);
  if (found == config.end()) {
    std::fprintf(stderr, "FAIL: scenario has no setting '%s'\n", key.c_str());
    std::exit(1);
  }
  return found->second;
}

long long Scenario::integer(const std::string &key) const { return std::stoll(text(key), nullptr, 0); }

double Scenario::real(const std::string &key) const { return std::stod(text(key)); }

std::vector<long long> Scenario::integers(const std::string &key) const {
  std::istringstream fields(text(key));
  std::vector<long long> values;
  std::string value;
  while (fields >> value) values.push_back(std::stoll(value, nullptr, 0));
  return values;
}

bool Scenario::load(const std::string &folder, std::string &error) {
  // Frame list and settings
  std::ifstream truth(folder + "/truth.txt");
  if (!truth) {
    error = "cannot read " + folder + "/truth.txt";
    return false;
  }
  std::string line;
  while (std::getline(truth, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string kind;
    fields >> kind;
    if (kind == "config") {
      std::string key;
      fields >> key;
      if (key == "ring_log2") {
        int value;
        while (fields >> value) ring_log2.push_back(value);
      } else {
        std::string value;
        std::getline(fields, value);
        value.erase(0, value.find_first_not_of(' '));
        config[key] = value;
      }
    } else if (kind == "burst") {
      Burst burst;
      std::string burst_kind;
      fields >> burst.id >> burst.channel >> burst_kind >> burst.length >> burst.frame_type >> burst.sequence >>
          burst.centre0 >> burst.symbols >> burst.delay >> burst.offset_hz >> burst.injected >> burst.group >>
          burst.es_n0;
      burst.signal = burst_kind == "signal";
      if (!fields || burst.id != int(bursts.size())) {
        error = "bad burst line: " + line;
        return false;
      }
      std::string check;
      if (fields >> burst.drift_ppm >> burst.expect_failed >> burst.expect_status >> check) burst.check = check;
      bursts.push_back(burst);
    } else if (kind == "stretch") {
      Stretch stretch;
      fields >> stretch.first >> stretch.last >> stretch.cycles;
      if (!fields) {
        error = "bad stretch line: " + line;
        return false;
      }
      stretches.push_back(stretch);
    } else if (kind == "hold") {
      Hold hold;
      fields >> hold.first >> hold.last;
      if (!fields) {
        error = "bad hold line: " + line;
        return false;
      }
      holds.push_back(hold);
    } else if (kind == "antenna") {
      AntennaChange change;
      int enable_a, enable_b;
      fields >> change.period >> change.channel >> enable_a >> enable_b;
      if (!fields || change.channel < 0 || change.channel >= kChannels) {
        error = "bad antenna line: " + line;
        return false;
      }
      change.enable = {enable_a != 0, enable_b != 0};
      antenna_changes.push_back(change);
    } else if (kind == "weights" || kind == "power") {
      int id;
      fields >> id;
      if (!fields || id < 0 || id >= int(bursts.size())) {
        error = kind + " of an unknown burst: " + line;
        return false;
      }
      Burst &burst = bursts[id];
      if (kind == "weights") {
        std::string shifted;
        fields >> burst.expect_mask >> shifted >> burst.shift_low >> burst.shift_high;
        burst.expect_shifted = shifted.empty() ? '?' : shifted[0];
        burst.weights_known = true;
      } else {
        for (int antenna = 0; antenna < kAntennas; antenna++) {
          std::string value;
          fields >> value;
          burst.expect_power[antenna] = value == "-" ? -1 : std::stoi(value);
        }
      }
      if (!fields) {
        error = "bad " + kind + " line: " + line;
        return false;
      }
    } else if (kind == "event") {
      SettingChange change;
      std::string value;
      fields >> change.period >> change.channel >> change.kind;
      while (fields >> value) change.values.push_back(std::stoll(value, nullptr, 0));
      const size_t needed = change.kind == "cancel_ctrl" ? 2 : 1;
      const bool known = change.kind == "enable" || change.kind == "phase_inc" || change.kind == "cancel_ctrl";
      if (!known || change.values.size() != needed || change.period < 1 || change.channel < 0 ||
          change.channel >= kChannels) {
        error = "bad event line: " + line;
        return false;
      }
      setting_changes.push_back(change);
    } else if (kind == "bits" || kind == "role") {
      int id;
      fields >> id;
      if (!fields || id < 0 || id >= int(bursts.size())) {
        error = kind + " of an unknown burst: " + line;
        return false;
      }
      if (kind == "bits") fields >> bursts[id].bits;
      if (kind == "role") fields >> bursts[id].role >> bursts[id].level;
      if (!fields) {
        error = "bad " + kind + " line: " + line;
        return false;
      }
    } else if (kind == "payload" || kind == "delivered" || kind == "erasure_delivered") {
      int id;
      std::string hex;
      fields >> id >> hex;
      if (id < 0 || id >= int(bursts.size())) {
        error = kind + " of an unknown burst: " + line;
        return false;
      }
      if (kind == "payload") bursts[id].payload = from_hex(hex);
      if (kind == "delivered") bursts[id].delivered = from_hex(hex);
      if (kind == "erasure_delivered") bursts[id].erasure_delivered = from_hex(hex);
    } else if (kind == "erasure") {
      int id;
      fields >> id;
      if (!fields || id < 0 || id >= int(bursts.size())) {
        error = "erasure outcome of an unknown burst: " + line;
        return false;
      }
      Burst &burst = bursts[id];
      fields >> burst.erasure_failed >> burst.erasure_corrected >> burst.erasure_status;
      if (!fields) {
        error = "bad erasure line: " + line;
        return false;
      }
      burst.erasure_known = true;
    }
  }
  for (const Burst &burst : bursts) {
    by_channel[burst.channel].push_back(burst.id);
    if (burst.signal && int(burst.payload.size()) != burst.length) {
      error = "payload size differs from the length of burst " + std::to_string(burst.id);
      return false;
    }
    if (!burst.delivered.empty() && burst.delivered.size() != burst.payload.size()) {
      error = "delivered data size differs from the length of burst " + std::to_string(burst.id);
      return false;
    }
  }
  if (ring_log2.size() != kChannels) {
    error = "truth.txt needs 16 ring sizes";
    return false;
  }
  if (!has("antenna_enable_a") || !has("antenna_enable_b")) {
    error = "truth.txt has no antenna enables";
    return false;
  }
  antenna_enable = {uint32_t(integer("antenna_enable_a")), uint32_t(integer("antenna_enable_b"))};
  std::stable_sort(antenna_changes.begin(), antenna_changes.end(),
                   [](const AntennaChange &a, const AntennaChange &b) { return a.period < b.period; });
  std::stable_sort(setting_changes.begin(), setting_changes.end(),
                   [](const SettingChange &a, const SettingChange &b) { return a.period < b.period; });

  // Boundary samples
  std::ifstream stim(folder + "/stim.bin", std::ios::binary);
  char magic[4];
  uint32_t header[4];
  if (!stim.read(magic, 4) || std::memcmp(magic, "LRXS", 4) != 0 ||
      !stim.read(reinterpret_cast<char *>(header), sizeof header) || header[0] != 2) {
    error = "cannot read " + folder + "/stim.bin";
    return false;
  }
  periods = int(header[1]);
  enable = header[3];
  for (int channel = 0; channel < kChannels; channel++) {
    if (enable >> channel & 1) enabled.push_back(channel);
  }
  if (int(header[2]) != int(enabled.size())) {
    error = "stim.bin channel count differs from its enable mask";
    return false;
  }
  samples.resize(size_t(periods) * enabled.size() * kSampleWords);
  if (!stim.read(reinterpret_cast<char *>(samples.data()), std::streamsize(samples.size() * sizeof(int16_t)))) {
    error = "stim.bin is shorter than its header says";
    return false;
  }
  return true;
}

uint8_t *Memory::slot(uint32_t slot_address) {
  auto found = slots_.find(slot_address);
  if (found == slots_.end()) {
    // Memory never written reads as a fixed pattern, never as a valid record
    std::array<uint8_t, kSlotBytes> fill;
    uint32_t state = slot_address ^ 0x9E3779B9u;
    for (auto &byte : fill) {
      state = state * 1664525u + 1013904223u;
      byte = uint8_t(state >> 24);
    }
    found = slots_.emplace(slot_address, fill).first;
  }
  return found->second.data();
}

const uint8_t *Memory::find(uint32_t slot_address) const {
  auto found = slots_.find(slot_address);
  return found == slots_.end() ? nullptr : found->second.data();
}

bool Staller::stalled(std::mt19937_64 &rng) {
  if (remaining > 0) {
    remaining--;
    stalled_cycles++;
    return true;
  }
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const double draw = unit(rng);
  int length = 0;
  if (draw < long_probability) {
    length = std::uniform_int_distribution<int>(1, long_max)(rng);
  } else if (draw < long_probability + short_probability) {
    length = std::uniform_int_distribution<int>(1, short_max)(rng);
  }
  if (length == 0) return false;
  longest = std::max(longest, length);
  remaining = length - 1;
  stalled_cycles++;
  return true;
}

}  // namespace backend
