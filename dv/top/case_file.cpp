#include "case_file.h"

#include <fstream>
#include <sstream>

namespace {

std::vector<uint8_t> from_hex(const std::string &text) {
  std::vector<uint8_t> bytes;
  for (size_t n = 0; n + 1 < text.size(); n += 2) bytes.push_back(uint8_t(std::stoul(text.substr(n, 2), nullptr, 16)));
  return bytes;
}

// The words after the key of a line, as name/value pairs
std::map<std::string, std::string> pairs(std::istringstream &line) {
  std::map<std::string, std::string> values;
  std::string name;
  std::string value;
  while (line >> name >> value) values[name] = value;
  return values;
}

}  // namespace

std::string CaseFile::load(const std::string &path) {
  std::ifstream file(path);
  if (!file) return "cannot open " + path;
  std::string text;
  int number = 0;
  try {
    while (std::getline(file, text)) {
      number++;
      if (text.empty() || text[0] == '#') continue;
      std::istringstream line(text);
      std::string key;
      line >> key;
      if (key == "case") {
        line >> name;
      } else if (key == "adc_sha256") {
        line >> adc_sha256;
      } else if (key == "adc_b_sha256") {
        line >> adc_b_sha256;
      } else if (key == "reference") {
        std::string what;
        line >> what;
        if (what != "antenna_a" && what != "antenna_a_frames") {
          return path + ":" + std::to_string(number) + ": unknown reference " + what;
        }
        reference_antenna_a = what == "antenna_a";
        reference_frames = what == "antenna_a_frames";
      } else if (key == "adc_words") {
        line >> adc_words;
      } else if (key == "reset_word") {
        uint64_t word = 0;
        line >> word;
        if (word) reset_words.push_back(word);
      } else if (key == "reset_cycles") {
        line >> reset_cycles;
      } else if (key == "enable_word") {
        line >> enable_word;
      } else if (key == "drain_cycles") {
        line >> drain_cycles;
      } else if (key == "channel") {
        CaseChannel channel;
        line >> channel.number;
        auto values = pairs(line);
        channel.raster = std::stoi(values.at("raster"));
        channel.phase_increment = uint32_t(std::stoul(values.at("phase_inc"), nullptr, 16));
        channel.ring_log2 = std::stoi(values.at("ring_log2"));
        channels.push_back(channel);
      } else if (key == "frame") {
        CaseFrame frame;
        line >> frame.id;
        auto values = pairs(line);
        frame.phase = std::stoi(values.at("phase"));
        frame.channel = std::stoi(values.at("channel"));
        frame.start_word = std::stoull(values.at("start_word"));
        frame.end_word = std::stoull(values.at("end_word"));
        frame.sync_word = std::stod(values.at("sync_word"));
        frame.length = std::stoi(values.at("length"));
        frame.frame_type = std::stoi(values.at("type"));
        frame.sequence = std::stoi(values.at("sequence"));
        frame.offset_hz = std::stod(values.at("offset_hz"));
        frame.expect = values.at("expect");
        frame.expect_delivered = frame.expect == "delivered" || frame.expect == "aborted" ||
                                 frame.expect == "garbled" || frame.expect == "faded";
        frame.error = values.at("error");
        frame.failed_mask = uint16_t(std::stoul(values.at("failed_mask")));
        if (values.count("errata_mask")) frame.errata_mask = uint16_t(std::stoul(values.at("errata_mask")));
        if (values.count("conflict_mask")) frame.conflict_mask = uint16_t(std::stoul(values.at("conflict_mask")));
        if (values.count("corrected")) frame.corrected = std::stoi(values.at("corrected"));
        if (values.count("late_samples")) frame.late_samples = std::stoi(values.at("late_samples"));
        if (values.count("gap_in_frame")) {
          const std::string &gap = values.at("gap_in_frame");
          frame.gap_first = std::stoi(gap.substr(0, gap.find(':')));
          frame.gap_symbols = std::stoi(gap.substr(gap.find(':') + 1));
        }
        frame.rise = values.count("rise") != 0;
        if (values.count("cancel")) {
          frame.cancel = values.at("cancel");
          if (frame.cancel != "cancelled" && frame.cancel != "uncancelled") {
            return path + ":" + std::to_string(number) + ": unknown cancel " + frame.cancel;
          }
        }
        if (values.count("needs_cancel")) frame.needs_cancel = values.at("needs_cancel") == "1";
        if (values.count("mask")) {
          frame.mask = std::stoi(values.at("mask"));
          frame.power_zero[0] = values.at("power_a_zero") == "1";
          frame.power_zero[1] = values.at("power_b_zero") == "1";
          frame.has_power_difference = values.at("power_difference") != "none";
          if (frame.has_power_difference) frame.power_difference = std::stoi(values.at("power_difference"));
          frame.like_antenna_a = values.at("like_antenna_a") == "1";
          if (values.count("shifted")) {
            const std::string &shift = values.at("shift");
            frame.shifted = values.at("shifted") == "B" ? 1 : 0;
            frame.shift_low = std::stoi(shift.substr(0, shift.find(':')));
            frame.shift_high = std::stoi(shift.substr(shift.find(':') + 1));
          }
          if (values.count("floor_difference")) {
            frame.has_floor_difference = true;
            frame.floor_difference = std::stoi(values.at("floor_difference"));
          }
        } else {
          // Antenna B left disabled at its reset value
          frame.mask = 1;
          frame.power_zero[1] = true;
        }
        frames.push_back(frame);
      } else if (key == "victim") {
        CaseVictim victim;
        line >> victim.channel;
        auto values = pairs(line);
        victim.source = std::stoi(values.at("source"));
        if (values.count("phases")) {
          victim.phases = 0;
          std::istringstream list(values.at("phases"));
          std::string phase;
          while (std::getline(list, phase, ',')) victim.phases |= 1u << std::stoi(phase);
        }
        victims.push_back(victim);
      } else if (key == "register") {
        std::string register_name;
        std::string value;
        line >> register_name >> value;
        registers.emplace_back(register_name, uint32_t(std::stoul(value, nullptr, 0)));
      } else if (key == "event") {
        CaseEvent event;
        line >> event.word >> event.action >> event.channel;
        auto values = pairs(line);
        if (values.count("phase_inc")) event.phase_increment = uint32_t(std::stoul(values.at("phase_inc"), nullptr, 16));
        if (values.count("value")) event.value = uint32_t(std::stoul(values.at("value"), nullptr, 16));
        events.push_back(event);
      } else if (key == "payload" || key == "received") {
        int id = 0;
        std::string hex;
        line >> id >> hex;
        for (CaseFrame &frame : frames) {
          if (frame.id != id) continue;
          (key == "payload" ? frame.payload : frame.received) = from_hex(hex);
        }
      } else if (key != "seed" && key != "adc_peak" && key != "adc_b_peak" && key != "corrupted") {
        return path + ":" + std::to_string(number) + ": unknown key " + key;
      }
    }
  } catch (const std::exception &error) {
    return path + ":" + std::to_string(number) + ": " + error.what();
  }
  if (channels.empty() || frames.empty() || adc_words == 0) return path + ": no channels, frames or words";
  for (const CaseFrame &frame : frames) {
    if (int(frame.payload.size()) != frame.length || frame.received.size() != frame.payload.size()) {
      return path + ": frame " + std::to_string(frame.id) + " payload does not match its length";
    }
  }
  return "";
}
