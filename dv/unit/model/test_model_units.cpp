// Self-test of the bit-true model against the worked examples and rules of the specification
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <fstream>
#include <functional>
#include <map>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "lrx_model.h"

namespace {

int failures = 0;
int checks = 0;

bool check(bool condition, const std::string& message) {
  checks++;
  if (condition) return true;
  failures++;
  if (failures <= 30) std::printf("  not met: %s\n", message.c_str());
  return false;
}

std::vector<uint8_t> bytes_of(const std::string& hex) {
  std::vector<uint8_t> out;
  for (size_t k = 0; k + 1 < hex.size(); k += 2) out.push_back(uint8_t(std::stoi(hex.substr(k, 2), nullptr, 16)));
  return out;
}

// Frame coding
void test_frame_coding() {
  std::printf("frame coding\n");
  const std::string digits = "123456789";
  check(lrx::crc16(reinterpret_cast<const uint8_t*>(digits.data()), 9) == 0x29B1, "CRC check value 0x29B1");
  const uint8_t fields[3] = {0x00, 0x12, 0x35};
  check(lrx::crc16(fields, 3) == 0xCF7B, "worked example header CRC 0xCF7B");
  check(lrx::rs_encode({0xA5}) == bytes_of("a586a5c219bde0"), "worked example codeword a5 86 a5 c2 19 bd e0");
  check(lrx::scrambler_seed(2, 0x35) == 0x4235, "worked example seed 0x4235");
  check(lrx::coded_length(1) == 7 && lrx::coded_length(249) == 255 && lrx::coded_length(2000) == 2054,
        "coded lengths of the frame length table");
  check(lrx::codeword_lengths(2000).size() == 9 && lrx::codeword_lengths(2000).back() == 8, "2000 bytes: 9 codewords, k = 8");
}

// Reed-Solomon
void test_rs_random() {
  std::printf("RS decoder, random codewords\n");
  std::mt19937 rng(4711);
  int failed_beyond = 0, wrong_beyond = 0, total_beyond = 0;
  for (int trial = 0; trial < 6000; trial++) {
    const int n = 7 + int(rng() % 249);
    std::vector<uint8_t> data(n - lrx::RS_PARITY);
    for (auto& b : data) b = uint8_t(rng());
    const std::vector<uint8_t> codeword = lrx::rs_encode(data);
    const auto clean = lrx::rs_syndromes(codeword.data(), n);
    check(std::all_of(clean.begin(), clean.end(), [](uint8_t s) { return s == 0; }), "encoded codeword has zero syndromes");

    const int errors = trial % 7;
    std::vector<int> positions;
    while (int(positions.size()) < errors) {
      const int p = int(rng() % n);
      if (std::find(positions.begin(), positions.end(), p) == positions.end()) positions.push_back(p);
    }
    std::vector<uint8_t> received = codeword;
    std::vector<uint8_t> values;
    for (int p : positions) {
      const uint8_t v = uint8_t(1 + rng() % 255);
      values.push_back(v);
      received[p] ^= v;
    }
    lrx::RsJob job;
    job.length = n;
    job.syndrome = lrx::rs_syndromes(received.data(), n);
    const lrx::RsResult result = lrx::rs_decode(job);
    if (errors <= lrx::RS_T) {
      check(!result.failed && result.count == errors, "up to three errors are corrected");
      std::vector<uint8_t> fixed = received;
      for (int c = 0; c < result.count; c++) fixed[result.position[c]] ^= result.value[c];
      check(fixed == codeword, "corrections restore the codeword");
      for (int c = 1; c < result.count; c++)
        check(result.position[c] < result.position[c - 1], "corrections in decreasing byte index");
      for (int c = result.count; c < lrx::RS_T; c++)
        check(result.position[c] == 0 && result.value[c] == 0, "unused slots are zero");
    } else {
      total_beyond++;
      if (result.failed) {
        failed_beyond++;
        check(result.count == 0, "a failed codeword has no corrections");
      } else {
        // a decoder result beyond t must still land on a codeword
        std::vector<uint8_t> fixed = received;
        for (int c = 0; c < result.count; c++) fixed[result.position[c]] ^= result.value[c];
        const auto s = lrx::rs_syndromes(fixed.data(), n);
        check(std::all_of(s.begin(), s.end(), [](uint8_t v) { return v == 0; }), "a miscorrection lands on a codeword");
        wrong_beyond++;
      }
    }
  }
  std::printf("  beyond t: %d codewords, %d failed, %d miscorrected\n", total_beyond, failed_beyond, wrong_beyond);
  check(failed_beyond > total_beyond * 9 / 10, "most codewords beyond t fail");
}

// Four errors whose values make S3 = S4 = S5 = 0 (design review case 13)
void test_rs_collapsed_locator() {
  std::printf("RS decoder, four errors with S3 = S4 = S5 = 0\n");
  std::mt19937 rng(99);
  int built = 0;
  for (int trial = 0; trial < 400 && built < 100; trial++) {
    const int n = 7 + int(rng() % 249);
    std::vector<int> p;
    while (p.size() < 4) {
      const int v = int(rng() % n);
      if (std::find(p.begin(), p.end(), v) == p.end()) p.push_back(v);
    }
    // solve sum Y_k X_k^j = 0 for j = 3, 4, 5 with Y_3 = 1
    uint8_t m[3][4];
    for (int j = 0; j < 3; j++)
      for (int k = 0; k < 4; k++) m[j][k] = lrx::gf::pow_alpha((n - 1 - p[k]) * (j + 3));
    bool singular = false;
    for (int col = 0; col < 3 && !singular; col++) {
      int pivot = col;
      while (pivot < 3 && m[pivot][col] == 0) pivot++;
      if (pivot == 3) {
        singular = true;
        break;
      }
      std::swap(m[pivot], m[col]);
      const uint8_t inverse = lrx::gf::inv(m[col][col]);
      for (int k = 0; k < 4; k++) m[col][k] = lrx::gf::mul(m[col][k], inverse);
      for (int row = 0; row < 3; row++) {
        if (row == col || m[row][col] == 0) continue;
        const uint8_t factor = m[row][col];
        for (int k = 0; k < 4; k++) m[row][k] ^= lrx::gf::mul(factor, m[col][k]);
      }
    }
    if (singular) continue;
    const uint8_t values[4] = {m[0][3], m[1][3], m[2][3], 1};
    if (!values[0] || !values[1] || !values[2]) continue;
    std::vector<uint8_t> data(n - lrx::RS_PARITY);
    for (auto& b : data) b = uint8_t(rng());
    std::vector<uint8_t> received = lrx::rs_encode(data);
    for (int k = 0; k < 4; k++) received[p[k]] ^= values[k];
    lrx::RsJob job;
    job.length = n;
    job.syndrome = lrx::rs_syndromes(received.data(), n);
    check(job.syndrome[3] == 0 && job.syndrome[4] == 0 && job.syndrome[5] == 0, "pattern has S3 = S4 = S5 = 0");
    check(lrx::rs_decode(job).failed, "collapsed locator fails the codeword");
    built++;
  }
  check(built >= 50, "enough collapsed-locator patterns built");
}

// Vectors of the RS decoder's own test set, position:value of each error
void test_rs_vectors(const std::string& path) {
  std::printf("RS decoder, test vectors\n");
  std::ifstream file(path);
  check(bool(file), "vector file " + path + " opens");
  std::string line;
  int count = 0;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    int n, errors;
    std::string hex;
    fields >> n >> errors >> hex;
    const std::vector<uint8_t> sent = bytes_of(hex);
    std::vector<uint8_t> received = sent;
    std::vector<std::pair<int, int>> expected;
    std::string item;
    while (fields >> item) {
      const auto colon = item.find(':');
      expected.emplace_back(std::stoi(item.substr(0, colon)), std::stoi(item.substr(colon + 1)));
      received[expected.back().first] ^= uint8_t(expected.back().second);
    }
    lrx::RsJob job;
    job.length = n;
    job.syndrome = lrx::rs_syndromes(received.data(), n);
    const lrx::RsResult result = lrx::rs_decode(job);
    if (errors <= lrx::RS_T && int(expected.size()) == errors) {
      bool same = !result.failed && result.count == errors;
      for (const auto& [position, value] : expected) {
        bool found = false;
        for (int c = 0; c < result.count; c++) found |= result.position[c] == position && result.value[c] == value;
        same = same && found;
      }
      check(same, "vector line decodes to its listed errors: " + line.substr(0, 40));
    } else if (!result.failed) {
      // beyond t the decoder may only land on a codeword
      std::vector<uint8_t> fixed = received;
      for (int c = 0; c < result.count; c++) fixed[result.position[c]] ^= result.value[c];
      const auto s = lrx::rs_syndromes(fixed.data(), n);
      check(std::all_of(s.begin(), s.end(), [](uint8_t v) { return v == 0; }), "vector beyond t lands on a codeword");
    }
    count++;
  }
  std::printf("  %d vectors\n", count);
  check(count > 0, "vector file has vectors");
}

// Input check: a word fewer than 14 cycles after the last accepted one is dropped
void test_input_check() {
  std::printf("front-end input check\n");
  lrx::Frontend frontend;
  frontend.reset();
  frontend.config.enable = 1;
  std::vector<lrx::CfSample> out;
  const uint64_t cycles[] = {5, 18, 19, 32, 33, 46, 47, 1000};
  const bool kept[] = {true, false, true, false, true, false, true, true};
  lrx::Tuner tuner;
  tuner.reset();
  for (int k = 0; k < 8; k++) {
    lrx::AdcWord word;
    word.cycle = cycles[k];
    check(tuner.accept(word) == kept[k], "word at cycle " + std::to_string(cycles[k]));
    frontend.push(word, out);
  }
  check(frontend.input_overruns == 3, "three overruns counted");

  // output cycles: the j-th output of a burst leaves 133 + 106 j cycles after its decimation word
  lrx::Frontend timed;
  timed.reset();
  timed.config.enable = 0x8421;
  std::vector<lrx::CfSample> samples;
  for (uint64_t n = 0; n < 600; n++) {
    lrx::AdcWord word;
    word.cycle = 1000 + n * 15;
    timed.push(word, samples);
  }
  const uint64_t decimation = 1000 + 599 * 15;
  check(samples.size() == 4, "one output burst of four channels");
  for (size_t k = 0; k < samples.size(); k++)
    check(samples[k].cycle == decimation + 133 + 106 * k && samples[k].channel == 5 * int(k),
          "output " + std::to_string(k) + " cycle and channel");
  // the spacing of 100/7 cycles of the binary input is never below 14
  for (uint64_t n = 1; n < 1000; n++) check(n * 100 / 7 - (n - 1) * 100 / 7 >= 14, "nominal spacing");
}

// Front end and matched filter with two lanes: the disabled lane is zero at the mixer, and each lane is
// computed on its own words with its own block exponent
struct FrontendRun {
  std::vector<lrx::CfSample> samples;
  std::vector<lrx::MfSample> filtered;
};

FrontendRun run_frontend(const std::vector<lrx::AdcWord>& words, uint16_t enable, std::array<uint16_t, 2> antenna,
                         size_t change_at = SIZE_MAX, std::array<uint16_t, 2> changed = {0xFFFF, 0}) {
  lrx::Frontend frontend;
  frontend.reset();
  frontend.config.enable = enable;
  frontend.config.antenna_enable = antenna;
  frontend.config.phase_increment[1] = 0x01234567;
  frontend.config.phase_increment[5] = 0xF0000000;
  FrontendRun run;
  for (size_t n = 0; n < words.size(); n++) {
    if (n == change_at) frontend.config.antenna_enable = changed;
    frontend.push(words[n], run.samples);
  }
  lrx::MatchedFilter filter;
  for (const auto& sample : run.samples) run.filtered.push_back(filter.push(sample));
  return run;
}

bool same_lane(const lrx::Lane& a, const lrx::Lane& b) { return a.exponent == b.exponent && a.i == b.i && a.q == b.q; }

void test_frontend_two_lanes() {
  std::printf("front end and matched filter with two lanes\n");
  const int A = lrx::ANTENNA_A, B = lrx::ANTENNA_B;
  const uint16_t channels = 0x0022;
  const uint16_t all = 0xFFFF;

  // the tuner: a disabled antenna is zero at the mixer on both parts, and A's arithmetic is unchanged
  {
    lrx::Tuner tuner;
    tuner.reset();
    lrx::FrontendConfig config;
    config.enable = 0x0003;
    config.antenna_enable = {0x0001, 0x0003};
    config.phase_increment[1] = 0x40000000;
    std::array<lrx::TunerToken, lrx::NUM_CHANNELS> tokens;
    lrx::AdcWord word{0, 12000, -7000, -5000, 9000};
    tuner.mix(word, config, tokens);
    // phase 0: sin = T[0] = 25, cos = T[1023] = 32767
    const int32_t re = int32_t((12000LL * 32767 + -7000LL * 25 + 65536) >> 17);
    const int32_t im = int32_t((-7000LL * 32767 - 12000LL * 25 + 65536) >> 17);
    const int32_t re_b = int32_t((-5000LL * 32767 + 9000LL * 25 + 65536) >> 17);
    const int32_t im_b = int32_t((9000LL * 32767 - -5000LL * 25 + 65536) >> 17);
    check(tokens[0].i[A] == re && tokens[0].q[A] == im && tokens[0].i[B] == re_b && tokens[0].q[B] == im_b,
          "channel 0 mixes both antennas with the same oscillator");
    check(tokens[1].i[A] == 0 && tokens[1].q[A] == 0 && tokens[1].i[B] == re_b && tokens[1].q[B] == im_b,
          "channel 1 without antenna A: lane A is zero");
    check(tokens[1].enable && tokens[1].restart, "an antenna enable does not change the channel's restart");
    tuner.mix(word, config, tokens);
    // phase 0x40000000: m = 1024, sin = S(1024) = T[1023], cos = S(2048) = -T[0]
    check(tokens[1].i[B] == int32_t((-5000LL * -25 + 9000LL * 32767 + 65536) >> 17) &&
              tokens[1].q[B] == int32_t((9000LL * -25 - -5000LL * 32767 + 65536) >> 17),
          "antenna B follows the channel's phase");
    check(tokens[2].i[A] == 0 && tokens[2].i[B] == 0 && !tokens[2].enable, "a disabled channel has no antenna");
  }

  std::mt19937 rng(53);
  std::normal_distribution<double> noise(0.0, 1.0);
  std::vector<lrx::AdcWord> words;
  for (int n = 0; n < 600 * 60; n++) {
    lrx::AdcWord word;
    word.cycle = uint64_t(n) * 100 / 7;
    // A strong, B 40 dB weaker and of another shape, so the lanes take different exponents
    // a tone 4 kHz above channel 1's oscillator
    const double phase = (2 * M_PI * 0x01234567 / 4294967296.0 + 0.001) * n;
    word.i = int32_t(std::lround(9000 * std::cos(phase) + 300 * noise(rng)));
    word.q = int32_t(std::lround(9000 * std::sin(phase) + 300 * noise(rng)));
    word.b_i = int32_t(std::lround(90 * noise(rng)));
    word.b_q = int32_t(std::lround(90 * noise(rng)));
    words.push_back(word);
  }
  const FrontendRun single = run_frontend(words, channels, {all, 0});
  const FrontendRun both = run_frontend(words, channels, {all, all});
  check(single.samples.size() == 2 * 60 && both.samples.size() == single.samples.size(), "one sample per channel and period");
  bool b_zero = true, a_same = true, exponents_differ = false, b_live = false;
  for (size_t k = 0; k < single.samples.size(); k++) {
    b_zero &= same_lane(single.samples[k].lane[B], lrx::Lane{}) && same_lane(single.filtered[k].lane[B], lrx::Lane{});
    a_same &= same_lane(single.samples[k].lane[A], both.samples[k].lane[A]) &&
              same_lane(single.filtered[k].lane[A], both.filtered[k].lane[A]);
    exponents_differ |= both.samples[k].lane[A].exponent != both.samples[k].lane[B].exponent;
    b_live |= both.samples[k].lane[B].i != 0;
  }
  check(b_zero, "antenna B disabled: lane B is exactly zero at the boundary and after the matched filter");
  check(a_same, "lane A does not depend on antenna B");
  check(exponents_differ && b_live, "each lane takes its own block exponent");

  // the same words on both antennas give the same lanes
  std::vector<lrx::AdcWord> twins = words;
  for (auto& word : twins) {
    word.b_i = word.i;
    word.b_q = word.q;
  }
  const FrontendRun twin = run_frontend(twins, channels, {all, all});
  bool lanes_equal = true;
  for (size_t k = 0; k < twin.samples.size(); k++)
    lanes_equal &= same_lane(twin.samples[k].lane[A], twin.samples[k].lane[B]) &&
                   same_lane(twin.filtered[k].lane[A], twin.filtered[k].lane[B]) &&
                   same_lane(twin.samples[k].lane[A], single.samples[k].lane[A]);
  check(lanes_equal, "equal words give equal lanes, as release 1.0 gave for antenna A");

  // B on its own equals a single-antenna run of B's words on lane A
  std::vector<lrx::AdcWord> swapped = words;
  for (auto& word : swapped) {
    std::swap(word.i, word.b_i);
    std::swap(word.q, word.b_q);
  }
  const FrontendRun moved = run_frontend(swapped, channels, {all, 0});
  bool b_alone = true;
  for (size_t k = 0; k < moved.samples.size(); k++)
    b_alone &= same_lane(moved.samples[k].lane[A], both.samples[k].lane[B]) &&
               same_lane(moved.filtered[k].lane[A], both.filtered[k].lane[B]);
  check(b_alone, "lane B computes release 1.0 arithmetic on antenna B's words");

  // B disabled after 30 periods: the lane drains like zero input and settles to exact zeros, A is untouched
  const FrontendRun fade = run_frontend(words, channels, {all, all}, 600 * 30, {all, 0});
  bool drained = true, unchanged = true;
  int last_nonzero = -1;
  for (size_t k = 0; k < fade.samples.size(); k++) {
    const int period = int(k / 2);
    unchanged &= same_lane(fade.samples[k].lane[A], both.samples[k].lane[A]);
    if (period < 30) drained &= same_lane(fade.samples[k].lane[B], both.samples[k].lane[B]);
    if (fade.filtered[k].lane[B].i || fade.filtered[k].lane[B].q) last_nonzero = period;
  }
  check(drained && unchanged, "before the disable lane B is unchanged, and lane A never changes");
  std::vector<lrx::AdcWord> zeroed = words;
  for (size_t n = 600 * 30; n < zeroed.size(); n++) zeroed[n].b_i = zeroed[n].b_q = 0;
  const FrontendRun zero = run_frontend(zeroed, channels, {all, all});
  bool like_zero = true;
  for (size_t k = 0; k < fade.samples.size(); k++)
    like_zero &= same_lane(fade.samples[k].lane[B], zero.samples[k].lane[B]) &&
                 same_lane(fade.filtered[k].lane[B], zero.filtered[k].lane[B]);
  check(like_zero, "a disabled antenna has exactly the effect of zero words from that word on");
  // the CIC, the 96-tap filter, the 16-period delay and the 33-tap matched filter: well inside 30 periods
  check(last_nonzero >= 30 && last_nonzero < 30 + 16 + 24 + 9, "the lane settles to exact zeros (last non-zero period " +
                                                                    std::to_string(last_nonzero) + ")");
}

// Station-time ring: the entry of a period is the station time when its first sample leaves the matched filter
void test_station_time() {
  std::printf("station-time ring\n");
  const uint64_t base = 0x0123456700000000ull;
  for (const uint16_t mask : {uint16_t(0x1092), uint16_t(0x0001), uint16_t(0x8000)}) {
    lrx::Frontend frontend;
    frontend.reset();
    frontend.config.enable = mask;
    lrx::BackendConfig config;
    config.enable = mask;
    config.station_time_base = base;
    lrx::Backend backend(config);
    std::vector<lrx::CfSample> samples;
    int bursts = 0;
    for (uint64_t n = 0; n < 1800; n++) {
      lrx::AdcWord word;
      word.cycle = 50 + n * 100 / 7;
      samples.clear();
      frontend.push(word, samples);
      if (samples.empty()) continue;
      for (const lrx::CfSample& sample : samples) backend.push(sample);
      bursts++;
      // the first enabled channel leaves the front end 133 cycles after the word, whichever it is
      const uint64_t expected = base + word.cycle + 133 + 41;
      check(backend.frame_sync.ring_entry(samples[0].period) == expected,
            "mask " + std::to_string(mask) + ": ring entry of period " + std::to_string(samples[0].period) +
                " is 174 cycles after the word that completed it");
    }
    check(bursts == 3, "three output periods in 1,800 words");
  }

  // at the back-end entry the samples bring their own cycles
  lrx::BackendConfig config;
  config.enable = 0x0208;
  config.station_time_base = base;
  lrx::Backend backend(config);
  lrx::CfSample sample;
  const int channels[] = {3, 9, 3, 9};
  const int periods[] = {5, 5, 6, 6};
  const uint64_t cycles[] = {10000, 10050, 12000, 12700};
  for (int k = 0; k < 4; k++) {
    sample.channel = channels[k];
    sample.period = periods[k];
    sample.cycle = cycles[k];
    backend.push(sample);
  }
  check(backend.frame_sync.ring_entry(5) == base + 10041 && backend.frame_sync.ring_entry(6) == base + 12041,
        "boundary samples: the period's first sample cycle plus 41, later samples of the period write nothing");
}

// Burst detector log power example
void test_log_power() {
  std::printf("burst detector log power\n");
  check(lrx::log_power(300, -400, 2) == 5608, "i = 300, q = -400, e = 2 gives 5608");
  check(lrx::log_power(0, 0, 5) == 0, "zero power gives 0");
  check(lrx::log_power(-32768, -32768, 7) == 256 * 45 + 0, "largest power 2**31 at e = 7");
  std::mt19937 rng(3);
  double worst = 0;
  for (int trial = 0; trial < 20000; trial++) {
    const int i = int(rng() % 65536) - 32768, q = int(rng() % 65536) - 32768, e = int(rng() % 8);
    const double power = double(i) * i + double(q) * q;
    if (power == 0) continue;
    const double exact = 256.0 * (std::log2(power) + 2 * e);
    const double error = (lrx::log_power(i, q, e) - exact) / 256.0;
    // the 8-bit floor of the fraction adds up to 1/256 to the stated -0.086
    check(error <= 1e-9 && error >= -0.0861 - 1.0 / 256, "log power within 0 and -0.090 of log2");
    worst = std::min(worst, error);
  }
  std::printf("  worst error %.4f log2 units\n", worst);
}

// Timing unit arithmetic
void test_timing_arithmetic() {
  std::printf("timing unit arithmetic\n");
  std::array<int64_t, 4> h;
  lrx::lagrange_weights(0, h);
  check(h[0] == 0 && h[1] == 65536 && h[2] == 0 && h[3] == 0, "weights at mu = 0 are 0, 65536, 0, 0");
  for (int mu = 0; mu < 16384; mu += 37) {
    lrx::lagrange_weights(mu, h);
    const double m = mu / 16384.0;
    const double exact[4] = {-m * (m - 1) * (m - 2) / 6, (m + 1) * (m - 1) * (m - 2) / 2, -(m + 1) * m * (m - 2) / 2,
                             (m + 1) * m * (m - 1) / 6};
    for (int k = 0; k < 4; k++) check(std::fabs(h[k] / 65536.0 - exact[k]) < 4.0 / 65536, "weights within 4 LSB of Lagrange");
  }
  // sums of the DFT at a known centre: the timing is the centre position in the grid
  for (int c16 = 0; c16 < 64; c16++) {
    const double centre = c16 / 16.0;
    double re = 0, im = 0;
    for (int n = 0; n < 96; n++) {
      const double v = 1e9 * (1.0 + 0.5 * std::cos(2 * M_PI * (n - centre) / 4));
      re += v * std::cos(-2 * M_PI * (n % 4) / 4);
      im += v * std::sin(-2 * M_PI * (n % 4) / 4);
    }
    const int timing = lrx::timing_from_sums(int64_t(std::llround(re)), int64_t(std::llround(im)));
    const int expected = int(std::lround(centre / 4 * 65536)) & 0xFFFF;
    const int difference = ((timing - expected + 32768) & 0xFFFF) - 32768;
    check(std::abs(difference) <= 8, "timing of a centre at " + std::to_string(centre) + " samples");
  }
}

// Shared CORDIC against atan2 and its stated values
void test_cordic() {
  std::printf("CORDIC angle\n");
  std::mt19937 rng(17);
  int worst = 0;
  for (int trial = 0; trial < 100000; trial++) {
    const int x = int(rng() % 262144) - 131072, y = int(rng() % 262144) - 131072;
    if (std::hypot(double(x), double(y)) < 4096) continue;
    const double exact = std::atan2(double(y), double(x)) / (2 * M_PI) * 65536;
    const int angle = lrx::cordic_angle(x, y);
    const int difference = int(std::lround(std::remainder(angle - exact, 65536.0)));
    worst = std::max(worst, std::abs(difference));
  }
  std::printf("  worst error %d LSB\n", worst);
  check(worst <= 1, "angle within 1 LSB of atan2");
  // a zero vector returns the sum of the step angles, each rounded from the 32-bit table
  int64_t sum = 0;
  for (int k = 0; k < 16; k++) sum += (std::llround(std::atan(std::ldexp(1.0, -k)) / (2 * M_PI) * 4294967296.0) + 1024) >> 11;
  check(lrx::cordic_angle(0, 0) == int(lrx::wrap_signed((sum + 16) >> 5, 16)), "zero vector gives the table sum");
  check((536870912 + 1024) >> 11 == 262144, "first step angle 2**18");
  check(lrx::cordic_angle(-131072, 0) == -32768 && lrx::cordic_angle(131071, 0) == 0, "axis angles");
  check(lrx::cordic_angle(0, 131071) == 16384 && lrx::cordic_angle(0, -131072) == -16384, "quarter turns");
}

// Detector and frame sync rules
void test_detector_rules() {
  std::printf("detector and frame sync rules\n");
  check(lrx::unwrap_estimate(3900, -4000) == 4192, "3900 and raw -4000 unwrap to 4192");
  check(lrx::unwrap_estimate(0, -4096) == -4096 && lrx::unwrap_estimate(0, 4095) == 4095, "first estimate is raw");
  check(lrx::fine_phase(31) == 0 && lrx::fine_phase(32) == 1 && lrx::fine_phase(-33) == 1023 &&
            lrx::fine_phase(32767) == 512,
        "10-bit phase rounding");
  check(lrx::sync_direction(7) == 0 && lrx::sync_direction(8) == 1 && lrx::sync_direction(1016) == 0 &&
            lrx::sync_direction(1015) == 63,
        "correlator direction from the 10-bit phase");
  {
    std::array<int, lrx::SYNC_LEN> phases{};
    for (int i = 0; i < lrx::SYNC_LEN; i++) phases[i] = (128 * lrx::SYNC_WORD[i] + (i < 13 ? 58 : 57)) & 1023;
    check(lrx::sync_frequency(phases) == 3700, "residuals 58 and 57 give f_sync 3700");
    for (int i = 0; i < lrx::SYNC_LEN; i++) phases[i] = lrx::fine_phase(int(lrx::wrap_signed(8192 * lrx::SYNC_WORD[i] + 3745, 16)));
    check(lrx::sync_frequency(phases) == 3776, "600 Hz without noise: residuals of 59 steps give f_frame 3776");
    for (int i = 0; i < lrx::SYNC_LEN; i++) phases[i] = (128 * lrx::SYNC_WORD[i] - 512) & 1023;
    check(lrx::sync_frequency(phases) == -32768, "residuals of half a turn give the f_sync limit");
  }
  check(lrx::rotor_cos(0) == 2047 && lrx::rotor_sin(16) == 2047 && lrx::rotor_cos(32) == -2047, "rotor table ends");
  check(lrx::sync_cos(0) == 128 && lrx::sync_sin(16) == 128, "sync table ends");

  // a clean burst of differential phases: the burst_start symbol, then 200 symbols
  lrx::Detector detector;
  std::mt19937 rng(5);
  double phase = 0.3;
  const double step = 2 * M_PI * 500.0 / 10500.0;
  std::vector<int> sent;
  int wrong = 0;
  for (int k = 0; k < 200; k++) {
    const int dphase = k == 0 ? 0 : int(rng() % 8);
    phase += dphase * M_PI / 4 + (k ? step : 0);
    lrx::Symbol symbol;
    symbol.burst_start = k == 0;
    symbol.lane[lrx::ANTENNA_A].i = int32_t(std::lround(20000 * std::cos(phase)));
    symbol.lane[lrx::ANTENNA_A].q = int32_t(std::lround(20000 * std::sin(phase)));
    const lrx::Decision d = detector.push(symbol);
    if (k >= 40 && d.bits != lrx::SECTOR_TO_GRAY[dphase]) wrong++;
    // without noise every rotor index is the same, so the estimate sits on the 128-unit rotor grid
    if (k >= 40) check(std::abs(d.frequency - 3121) <= 64 + 2, "frequency estimate at 500 Hz within half a rotor step");
  }
  check(wrong == 0, "clean symbols at 500 Hz decide without error after the window fills");
}

// Worked example of the frame format through frame sync, payload and DMA
void test_worked_example() {
  std::printf("worked example through frame sync, payload and DMA\n");
  const int data_dphases[32] = {0, 0, 0, 1, 1, 0, 4, 6, 4, 2, 4, 5, 6, 7, 6, 1, 1, 4, 5, 0, 5, 1, 1, 7, 5, 0, 1, 1, 6, 5, 4, 4};
  std::vector<int> dphases = {0, 0, 0};  // ramp symbols 1 to 3
  for (int i = 0; i < lrx::SYNC_LEN; i++) dphases.push_back(lrx::SYNC_WORD[i]);
  for (int d : data_dphases) dphases.push_back(d);

  lrx::BackendConfig config;
  config.sync_threshold = 320;
  lrx::Backend backend(config);
  backend.frame_sync.station_time(17, 123456789);
  backend.trace.keep = true;
  // decisions straight into the frame sync
  std::vector<lrx::FrameToken> tokens;
  lrx::FrameSyncEvents events;
  lrx::Decision first;
  first.burst_start = true;
  first.period = 1;
  backend.frame_sync.push(first, tokens, events);
  for (size_t k = 0; k < dphases.size(); k++) {
    lrx::Decision d;
    d.period = 17 + 0 * int(k);
    d.bits = lrx::SECTOR_TO_GRAY[dphases[k]];
    d.diff_phase = int(lrx::wrap_signed(dphases[k] * 8192, 16));
    d.timing = 1000;
    d.power = {2000, 1500};
    d.weights = lrx::Weights{3, lrx::ANTENNA_B, 5};
    backend.frame_sync.push(d, tokens, events);
  }
  int opens = 0, bits = 0, lasts = 0;
  for (const auto& t : tokens) {
    opens += t.kind == lrx::FrameKind::Open;
    if (t.kind == lrx::FrameKind::Bits) bits += t.bit_count;
    lasts += t.kind == lrx::FrameKind::Bits && t.last;
    if (t.kind == lrx::FrameKind::Open) {
      check(t.header.length == 1 && t.header.frame_type == 2 && t.header.frame_sequence == 0x35, "header fields 1, 2, 0x35");
      check(t.header.time_stamp == 123456789, "time stamp from the ring entry of the candidate's period");
      check(t.header.frequency == 0 && t.header.timing == 1000 && t.header.power[lrx::ANTENNA_A] == 2000 &&
                t.header.power[lrx::ANTENNA_B] == 1500,
            "estimates of the candidate");
      check(t.header.weights == lrx::Weights{3, lrx::ANTENNA_B, 5}, "weights of the candidate");
    }
  }
  check(opens == 1 && bits == 56 && lasts == 1, "one open, 56 payload bits, one last token");
  for (const auto& t : tokens) backend.push_frame_token(t);
  check(backend.records.size() == 1, "one record");
  if (backend.records.empty()) return;
  const lrx::Record& record = backend.records[0];
  const lrx::RecordHeader h = lrx::parse_record_header(record.bytes);
  check(record.bytes.size() == 33 && record.bytes[32] == 0xA5, "payload byte 0xA5");
  check(h.length == 1 && h.frame_type == 2 && h.frame_sequence == 0x35 && h.channel == 0 && h.status == 0,
        "record header fields");
  check(h.corrected_bytes == 0 && h.failed_codewords == 0 && h.payload_bytes == 1 && h.sequence == 1,
        "record counts and sequence 1");
  // type 2 with shift 5 of antenna B, channel 0 with both antennas, powers 0x07D0 and 0x05DC
  check(record.bytes[10] == 0xD2 && record.bytes[12] == 0x30, "weight bytes 0xD2 and 0x30");
  check(record.bytes[14] == 0xD0 && record.bytes[15] == 0x07 && record.bytes[26] == 0xDC && record.bytes[27] == 0x05,
        "power bytes of antennas A and B");
  check(h.power[lrx::ANTENNA_A] == 2000 && h.power[lrx::ANTENNA_B] == 1500 && h.weights == lrx::Weights{3, 1, 5},
        "parsed powers and weights");
}

// Beat layout of codeword 1 (payload section example)
void test_beat_layout() {
  std::printf("payload beat layout\n");
  const int length = 300;
  std::vector<uint8_t> payload(length);
  for (int k = 0; k < length; k++) payload[k] = uint8_t(k * 7 + 3);
  std::vector<uint8_t> coded;
  for (int start = 0; start < length; start += lrx::RS_K) {
    const int k = std::min(lrx::RS_K, length - start);
    const auto cw = lrx::rs_encode(std::vector<uint8_t>(payload.begin() + start, payload.begin() + start + k));
    coded.insert(coded.end(), cw.begin(), cw.end());
  }
  // scramble into frame tokens of three bits
  int state = lrx::scrambler_seed(5, 9);
  std::vector<int> bits;
  for (uint8_t byte : coded) {
    for (int b = 7; b >= 0; b--) {
      const int feedback = ((state >> 14) ^ (state >> 13)) & 1;
      state = ((state << 1) | feedback) & 0x7FFF;
      bits.push_back(((byte >> b) & 1) ^ feedback);
    }
  }
  lrx::Payload unit;
  std::vector<lrx::RecordToken> out;
  lrx::PayloadEvents events;
  lrx::FrameToken open;
  open.kind = lrx::FrameKind::Open;
  open.header.length = length;
  open.header.frame_type = 5;
  open.header.frame_sequence = 9;
  unit.push(open, out, events);
  for (size_t k = 0; k < bits.size(); k += 3) {
    lrx::FrameToken t;
    t.kind = lrx::FrameKind::Bits;
    t.bit_count = int(std::min<size_t>(3, bits.size() - k));
    for (int b = 0; b < t.bit_count; b++) t.bits = (t.bits << 1) | bits[k + b];
    t.last = k + 3 >= bits.size();
    unit.push(t, out, events);
  }
  std::vector<lrx::RecordToken> beats;
  for (const auto& t : out)
    if (t.kind == lrx::RecordKind::Data) beats.push_back(t);
  // codeword 0: base 32, 16 beats; codeword 1: base 281, s = 9, 51 bytes in 4 beats
  check(beats.size() == 16 + 4, "20 beats");
  if (beats.size() != 20) return;
  check(beats[0].offset == 32 && beats[0].strobe == 0xFFFF && beats[0].burst_first, "codeword 0 starts at 32");
  check(beats[15].offset == 272 && beats[15].strobe == 0x01FF && beats[15].burst_last, "codeword 0 ends at 280");
  const auto& first = beats[16];
  check(first.offset == 272 && first.strobe == 0xFE00 && first.burst_first && first.final_codeword, "codeword 1 begins in lane 9");
  bool lanes = true;
  for (int lane = 9; lane < 16; lane++) lanes = lanes && first.data[lane] == payload[249 + lane - 9];
  for (int lane = 0; lane < 9; lane++) lanes = lanes && first.data[lane] == 0;
  check(lanes, "lanes 9 to 15 carry codeword bytes 0 to 6, the rest zero");
  check(out.back().kind == lrx::RecordKind::Close && out.back().status == lrx::STATUS_OK, "record closes OK");
}

// Register reset values the model's defaults must equal
void test_register_defaults(const std::string& path) {
  std::printf("model defaults against the register reset values\n");
  std::ifstream file(path);
  check(bool(file), "register package " + path + " opens");
  std::stringstream text;
  text << file.rdbuf();
  const std::string package = text.str();
  auto reset = [&](const std::string& name) {
    const auto at = package.find(name + "_RESET");
    if (at == std::string::npos) return -1;
    const auto quote = package.find("'h", at);
    return int(std::stol(package.substr(quote + 2), nullptr, 16));
  };
  const lrx::BurstDetectConfig burst;
  const lrx::BackendConfig backend;
  const lrx::FrameSync sync;
  check(burst.ramp_delta == reset("RAMP_DELTA_VALUE"), "RAMP_DELTA default");
  check(burst.squelch_open == reset("SQUELCH_OPEN_VALUE"), "SQUELCH_OPEN default");
  check(burst.squelch_close == reset("SQUELCH_CLOSE_VALUE"), "SQUELCH_CLOSE default");
  check(burst.squelch_hang == reset("SQUELCH_HANG_SAMPLES"), "SQUELCH_HANG default");
  check(burst.bridge_time == reset("BRIDGE_TIME_SAMPLES"), "BRIDGE_TIME default");
  check(burst.noise_shift == reset("NOISE_SHIFT_SHIFT"), "NOISE_SHIFT default");
  check(backend.sync_threshold == reset("SYNC_THRESHOLD_VALUE") && sync.sync_threshold == backend.sync_threshold,
        "SYNC_THRESHOLD default");
  check(backend.search_length == reset("SEARCH_LENGTH_SYMBOLS") && sync.search_length == backend.search_length,
        "SEARCH_LENGTH default");
  const lrx::Payload payload;
  check(int(backend.erasure.enable) == reset("ERASURE_CTRL_ENABLE") && backend.erasure.threshold == reset("ERASURE_CTRL_THRESHOLD") &&
            backend.erasure.max == reset("ERASURE_CTRL_MAX") && payload.erasure.to_register() == backend.erasure.to_register(),
        "ERASURE_CTRL default");
}

// Burst detector warm-up: seed window, warm flag and the earliest start
void test_burst_warm_up() {
  std::printf("burst detector warm-up\n");
  std::mt19937 rng(11);
  // squelch levels out of reach, so only the ramp rule acts
  lrx::BurstDetectConfig config;
  config.squelch_open = 0x3000;
  config.squelch_close = 0x2E00;
  for (int step = 100; step <= 131; step++) {
    lrx::BurstDetect detector;
    detector.config = config;
    std::vector<int> powers;
    std::vector<int> fires;
    bool above_in_warm_up = false, floor_early = false;
    for (int n = 0; n < 400; n++) {
      lrx::MfSample sample;
      sample.channel = 2;
      sample.period = n & 255;
      lrx::Lane& lane = sample.lane[lrx::ANTENNA_A];
      if (n < step) {
        lane.i = 6 + int(rng() % 9);
        lane.q = int(rng() % 7) - 3;
      } else {
        lane.i = 3200;
        lane.exponent = 4;
      }
      lrx::BurstStart start;
      if (detector.push(sample, false, false, start)) fires.push_back(n);
      powers.push_back(detector.last.power[lrx::ANTENNA_A]);
      above_in_warm_up |= n < 128 && detector.last.above_any;
      floor_early |= n < 64 && detector.last.noise[lrx::ANTENNA_A] != 0;
      if (n == 127) {
        int64_t sum = 0;
        for (int k = 64; k < 128; k++) sum += powers[k];
        check(detector.noise_floor(2) == int(sum / 64),
              "floor after sample 128 is the mean log power of samples 65 to 128 (step " + std::to_string(step) + ")");
        check(detector.last.noise[lrx::ANTENNA_A] == uint32_t(sum) << 10, "seed sum is exact");
      }
    }
    check(!above_in_warm_up, "no ramp condition in the warm-up (step " + std::to_string(step) + ")");
    check(!floor_early, "floor 0 until the seed starts");
    // the step fires when it comes after the first arming sample (the 129th), never inside the warm-up
    const std::string where = " (step on sample " + std::to_string(step + 1) + ")";
    if (step >= 129) {
      check(fires.size() == 1 && fires[0] == step, "a step from sample 130 on fires on its first sample" + where);
    } else if (step == 128) {
      check(fires.empty(), "a step on the first arming sample never fires (the channel is armed only after it)" + where);
    }
  }

  // a channel disable clears the count, so the warm-up starts again
  lrx::BurstDetect detector;
  detector.config = config;
  lrx::BurstStart start;
  lrx::MfSample quiet;
  quiet.lane[lrx::ANTENNA_A].i = 10;
  for (int n = 0; n < 300; n++) detector.push(quiet, false, false, start);
  detector.clear_channel(0);
  int fires = 0;
  for (int n = 0; n < 140; n++) {
    lrx::MfSample sample = quiet;
    if (n >= 120) {
      sample.lane[lrx::ANTENNA_A].i = 3200;
      sample.lane[lrx::ANTENNA_A].exponent = 4;
    }
    fires += detector.push(sample, false, false, start);
  }
  check(fires == 0 && detector.noise_floor(0) > 0, "after a disable the warm-up runs again");
}

// Burst detector calm spell: a rise across the threshold fires only after 16 samples at or below half the ramp delta
enum class Release { None, Pulse, FrameThenPulse };

struct CalmRun {
  int count;
  int level;  // i of the sample, q = 0, exponent 0
  bool frame_open = false;
  Release release = Release::None;  // a release pulse before the run
};

std::vector<int> calm_fires(const std::vector<CalmRun>& runs) {
  lrx::BurstDetect detector;
  // squelch out of reach and a floor that hardly moves, so the levels stay put
  detector.config.squelch_open = 0x3000;
  detector.config.squelch_close = 0x2E00;
  detector.config.noise_shift = 15;
  std::vector<int> fires;
  int n = 0;
  for (const CalmRun& run : runs) {
    if (run.release == Release::FrameThenPulse) detector.frame_open_seen(6);
    if (run.release != Release::None) detector.release(6);
    for (int k = 0; k < run.count; k++, n++) {
      lrx::MfSample sample;
      sample.channel = 6;
      sample.period = n & 255;
      sample.lane[lrx::ANTENNA_A].i = run.level;
      lrx::BurstStart start;
      if (detector.push(sample, run.frame_open, false, start)) fires.push_back(n);
    }
  }
  return fires;
}

void test_burst_calm_spell() {
  std::printf("burst detector calm spell\n");
  // p is 1536 for noise (i = 8), 2560 between the levels (i = 32) and 4096 above the threshold (i = 256), so
  // against the floor 1536 the threshold is 2752 and the calm level 2144
  const int noise = 8, middle = 32, high = 256;
  const int lead = 128 + 50;

  // one start per burst, on the burst's second sample, where s first exceeds the threshold
  std::vector<int> fires = calm_fires({{lead, noise}, {60, high}, {40, noise}, {60, high}});
  check(fires.size() == 2 && fires[0] == lead + 1 && fires[1] == lead + 60 + 40 + 1,
        "two bursts with a long gap: one start each, on their second sample");

  // a gap of g noise samples holds g - 3 calm samples, so the rise after it fires only for g >= 19
  for (int gap = 1; gap <= 30; gap++) {
    fires = calm_fires({{lead, noise}, {40, high}, {gap, noise}, {40, high}});
    const bool again = fires.size() == 2 && fires[1] == lead + 40 + gap + 1;
    check(fires.size() >= 1 && fires[0] == lead + 1 && (gap >= 19 ? again : fires.size() == 1),
          "noise gap of " + std::to_string(gap) + " samples inside a burst: " +
              (gap >= 19 ? "starts again" : "no second start"));
  }

  // a dip between the two levels never completes a spell, however long
  int refired = 0;
  for (int dip = 1; dip <= 40; dip++) {
    fires = calm_fires({{lead, noise}, {40, high}, {dip, middle}, {40, high}});
    refired += fires.size() != 1;
  }
  check(refired == 0, "dips between the calm level and the threshold never start a burst again");

  // samples between the levels after a completed spell do not undo it, after a short one they do
  fires = calm_fires({{lead, noise}, {40, high}, {30, noise}, {5, middle}, {40, high}});
  check(fires.size() == 2 && fires[1] == lead + 40 + 30 + 5, "a completed spell survives the band below the threshold");
  fires = calm_fires({{lead, noise}, {40, high}, {10, noise}, {5, middle}, {40, high}});
  check(fires.size() == 1, "a spell cut by the band does not count");

  // the release of a complete frame ends the spell on the first sample not above the threshold, which a gap of
  // three noise samples reaches, while the release after an expired search needs the full spell
  for (int gap = 1; gap <= 24; gap++) {
    const std::string label = " (gap " + std::to_string(gap) + ")";
    const int second = lead + 40 + 10 + gap + 1;
    fires = calm_fires(
        {{lead, noise}, {2, high}, {38, high, true}, {10, high, false, Release::Pulse}, {gap, noise}, {40, high}});
    check(fires.size() == (gap >= 3 ? 2u : 1u) && (gap < 3 || fires[1] == second),
          "release of a frame open at the last sample, then the fading frame and a gap" + label);
    fires = calm_fires(
        {{lead, noise}, {40, high}, {10, high, false, Release::FrameThenPulse}, {gap, noise}, {40, high}});
    check(fires.size() == (gap >= 3 ? 2u : 1u) && (gap < 3 || fires[1] == second),
          "release of a frame open only between two samples" + label);
    fires = calm_fires({{lead, noise}, {40, high}, {10, high, false, Release::Pulse}, {gap, noise}, {40, high}});
    check(fires.size() == (gap >= 19 ? 2u : 1u) && (gap < 19 || fires[1] == second),
          "release after an expired search" + label);
  }

  // a frame release that finds the power already down completes the spell at once
  fires = calm_fires(
      {{lead, noise}, {2, high}, {38, high, true}, {6, noise, true}, {1, noise, false, Release::Pulse}, {40, high}});
  check(fires.size() == 2 && fires[1] == lead + 40 + 6 + 1 + 1, "frame release after the power fell: the next rise fires");
  fires = calm_fires({{lead, noise}, {40, high}, {6, noise}, {1, noise, false, Release::Pulse}, {40, high}});
  check(fires.size() == 1, "search release after the power fell: the spell is still short");
}

// Burst detector bridge: inside a frame only a closed squelch of BRIDGE_TIME samples arms the channel
std::vector<int> bridge_fires(const std::vector<CalmRun>& runs) {
  lrx::BurstDetect detector;
  detector.config.noise_shift = 15;
  std::vector<int> fires;
  int n = 0;
  for (const CalmRun& run : runs) {
    for (int k = 0; k < run.count; k++, n++) {
      lrx::MfSample sample;
      sample.channel = 9;
      sample.period = n & 255;
      sample.lane[lrx::ANTENNA_A].i = run.level;
      lrx::BurstStart start;
      if (detector.push(sample, run.frame_open, false, start)) fires.push_back(n);
    }
  }
  return fires;
}

void test_burst_bridge() {
  std::printf("burst detector bridge\n");
  // p is 1536 for noise and 4608 for the burst, so the ramp fires on the burst's second sample (s = 3072) and
  // the squelch opens on its fourth, and the channel re-arms on the two samples in between
  const int noise = 8, high = 512;
  const int lead = 128 + 50;

  // a fade of 24 samples completes a calm spell and closes the squelch, but the re-arm stays out of the frame
  std::vector<int> fires = bridge_fires({{lead, noise}, {10, high}, {30, high, true}, {24, noise, true}, {40, high, true}});
  check(fires.size() == 1 && fires[0] == lead + 1, "a fade in a frame opened after the ramp starts no burst");

  // the bridge rule arms the frame's channel after BRIDGE_TIME closed samples, and it stays armed
  for (int gap : {200, 300}) {
    fires = bridge_fires({{lead, noise}, {10, high}, {30, high, true}, {gap, noise, true}, {40, high, true}});
    const bool bridged = gap > 256;
    const bool again = fires.size() == 2 && fires[1] == lead + 10 + 30 + gap + 1;
    check(fires.size() >= 1 && fires[0] == lead + 1 && (bridged ? again : fires.size() == 1),
          "gap of " + std::to_string(gap) + " samples in an open frame: " + (bridged ? "starts again" : "no start"));
  }

  // an arming taken with no frame open still holds until the channel fires
  fires = bridge_fires({{lead, noise}, {10, high}, {30, high}, {24, noise}, {40, high}});
  check(fires.size() == 2 && fires[1] == lead + 10 + 30 + 24 + 1, "without a frame the fade starts a burst");
}

// Differential phases of a whole frame: three ramp symbols, the sync word, header and scrambled coded bits
std::vector<int> frame_dphases(int length, int frame_type, int sequence, const std::vector<uint8_t>& payload) {
  std::vector<int> bits;
  const uint32_t fields = uint32_t(length) << 12 | uint32_t(frame_type) << 8 | uint32_t(sequence);
  const uint8_t field_bytes[3] = {uint8_t(fields >> 16), uint8_t(fields >> 8), uint8_t(fields)};
  const uint64_t header = uint64_t(fields) << 16 | lrx::crc16(field_bytes, 3);
  for (int b = 39; b >= 0; b--) bits.push_back(int(header >> b) & 1);
  int state = lrx::scrambler_seed(frame_type, sequence);
  size_t start = 0;
  for (int k : lrx::codeword_lengths(length)) {
    const auto codeword = lrx::rs_encode(std::vector<uint8_t>(payload.begin() + start, payload.begin() + start + k));
    start += k;
    for (uint8_t byte : codeword) {
      for (int b = 7; b >= 0; b--) {
        const int feedback = ((state >> 14) ^ (state >> 13)) & 1;
        state = ((state << 1) | feedback) & 0x7FFF;
        bits.push_back(((byte >> b) & 1) ^ feedback);
      }
    }
  }
  while (bits.size() % 3) bits.push_back(0);
  std::vector<int> dphases = {0, 0, 0};
  for (int i = 0; i < lrx::SYNC_LEN; i++) dphases.push_back(lrx::SYNC_WORD[i]);
  for (size_t k = 0; k < bits.size(); k += 3) dphases.push_back(lrx::GRAY_TO_SECTOR[bits[k] << 2 | bits[k + 1] << 1 | bits[k + 2]]);
  return dphases;
}

// Decision of a symbol sent with `dphase` at `offset` units per symbol, decided against the estimate `estimate`
lrx::Decision decide(int channel, int dphase, int offset, int estimate) {
  lrx::Decision d;
  d.channel = channel;
  d.diff_phase = int(lrx::wrap_signed(dphase * 8192 + offset, 16));
  d.frequency = int(lrx::wrap_signed(estimate, 16));
  const int sector = int(std::floor((dphase * 8192.0 + offset - estimate) / 8192 + 0.5)) & 7;
  d.bits = lrx::SECTOR_TO_GRAY[sector];
  d.timing = 500;
  d.power = {3000, 0};
  return d;
}

// f_frame of the candidate on the last of 16 decisions, the sum of the sync residuals written out in angles
int expected_f_frame(const std::vector<lrx::Decision>& window) {
  int sum = 0;
  for (int i = 0; i < lrx::SYNC_LEN; i++) {
    const int residual = int(lrx::wrap_signed(window[i].diff_phase + 32 - 8192 * lrx::SYNC_WORD[i], 16));
    sum += int(std::floor((residual + 32768.0) / 64.0)) - 512;
  }
  return int(lrx::wrap_signed(4 * sum, 16));
}

// Frame sync: every payload symbol after the lock gets its own correction against the frame frequency
void test_branch_moves() {
  std::printf("frame sync correction after the lock\n");
  check(lrx::sector_error(3776, -4447) == 1 && lrx::sector_error(3776, 3745) == 0 && lrx::sector_error(3776, 11937) == 7,
        "k_sym of the 600 Hz example on three branches");
  check(lrx::sector_error(4096, 0) == 1 && lrx::sector_error(-4096, 0) == 0 && lrx::sector_error(4095, 0) == 0,
        "a difference of exactly 4096 rounds up");

  std::mt19937 rng(21);
  const int length = 300;
  std::vector<uint8_t> payload(length);
  for (auto& byte : payload) byte = uint8_t(rng());
  const std::vector<int> dphases = frame_dphases(length, 3, 0x44, payload);
  const int offset = 3745;  // 600 Hz
  const int header_end = 3 + lrx::SYNC_LEN + 14;
  // the estimate starts a sector low, moves to the right branch, then a sector high, inside the payload
  const int moves[][2] = {{header_end + 30, 3745}, {header_end + 200, 3745 + 8192}, {header_end + 400, 3745 - 8192}};
  for (int variant = 0; variant < 2; variant++) {
    lrx::BackendConfig config;
    config.sync_threshold = 320;
    lrx::Backend backend(config);
    std::vector<lrx::FrameToken> tokens;
    lrx::FrameSyncEvents events;
    lrx::Decision first;
    first.burst_start = true;
    backend.frame_sync.push(first, tokens, events);
    int estimate = -4447;
    int locks = 0, k_sym_changes = 0, previous_k = -1, f_frame = 0;
    std::vector<lrx::Decision> sent;
    for (size_t k = 0; k < dphases.size(); k++) {
      if (variant == 1)
        for (const auto& move : moves)
          if (int(k) == move[0]) estimate = move[1];
      const lrx::Decision d = decide(0, dphases[k], offset + int(rng() % 600) - 300, estimate);
      sent.push_back(d);
      if (int(k) == 3 + lrx::SYNC_LEN - 1) f_frame = expected_f_frame(std::vector<lrx::Decision>(sent.end() - 16, sent.end()));
      events = lrx::FrameSyncEvents{};
      backend.frame_sync.push(d, tokens, events);
      locks += events.lock;
      const int k_sym = lrx::sector_error(f_frame, d.frequency);
      if (int(k) > header_end && k_sym != previous_k) k_sym_changes++;
      previous_k = k_sym;
    }
    for (const auto& t : tokens) backend.push_frame_token(t);
    const std::string label = variant ? " with three branch moves" : " on one branch";
    check(locks == 1, "one lock" + label);
    bool open_frequency = false;
    for (const auto& t : tokens)
      if (t.kind == lrx::FrameKind::Open) open_frequency = t.header.frequency == f_frame;
    check(open_frequency, "FRAME_OPEN carries f_frame " + std::to_string(f_frame) + label);
    check(std::abs(f_frame - 3745) < 200, "f_frame near the sent 3745" + label);
    check(variant == 0 || k_sym_changes == 3, "k_sym changes at every move" + label);
    check(backend.records.size() == 1, "one record" + label);
    if (backend.records.size() != 1) continue;
    const auto& record = backend.records[0];
    const lrx::RecordHeader h = lrx::parse_record_header(record.bytes);
    check(h.status == 0 && h.failed_codewords == 0 && h.corrected_bytes == 0, "clean record" + label);
    check(std::equal(payload.begin(), payload.end(), record.bytes.begin() + 32) && int(record.bytes.size()) == 32 + length,
          "payload as sent" + label);
  }
}

// Header decision restated in the sector domain: every second choice is tried by moving the sector, reading the
// header again and recomputing its CRC, without the column table
struct ReferenceHeader {
  bool crc_pass = false;
  bool lock = false;
  uint64_t header = 0;
  int payload = 0;
  int passing = 0;
  int eligible = 0;
  std::array<int, 4> weakest{};
};

uint64_t read_sectors(const std::array<int, 14>& sector) {
  uint64_t bits = 0;
  for (int s : sector) bits = bits << 3 | lrx::SECTOR_TO_GRAY[s & 7];
  return bits;
}

bool crc_matches(uint64_t header) {
  const uint8_t bytes[3] = {uint8_t(header >> 32), uint8_t(header >> 24), uint8_t(header >> 16)};
  return lrx::crc16(bytes, 3) == (header & 0xFFFF);
}

bool length_valid(uint64_t header) {
  const int length = int(header >> 28) & 0xFFF;
  return length >= 1 && length <= lrx::MAX_FRAME_BYTES;
}

ReferenceHeader reference_header(const std::array<int, 14>& sector, const std::array<bool, 14>& up,
                                 const std::array<int, 14>& distance, bool strong) {
  ReferenceHeader r;
  const uint64_t decided = read_sectors(sector);
  r.payload = int(decided & 3);
  std::array<uint64_t, 14> change{};
  std::vector<int> eligible;
  for (int j = 0; j < 14; j++) {
    std::array<int, 14> moved = sector;
    moved[j] = (sector[j] + (up[j] ? 1 : 7)) & 7;
    change[j] = read_sectors(moved) ^ decided;
    if (change[j] & 3) continue;
    eligible.push_back(j);
    r.eligible |= 1 << j;
  }
  // the four weakest: the smallest distance, then the newest, picked one at a time
  std::vector<int> weakest;
  for (int k = 0; k < 4; k++) {
    int best = -1;
    for (int j : eligible) {
      if (std::find(weakest.begin(), weakest.end(), j) != weakest.end()) continue;
      if (best < 0 || distance[j] < distance[best] || (distance[j] == distance[best] && j > best)) best = j;
    }
    weakest.push_back(best);
  }
  std::copy(weakest.begin(), weakest.end(), r.weakest.begin());
  std::vector<uint64_t> passing;
  if (crc_matches(decided >> 2)) {
    passing.push_back(decided >> 2);
  } else {
    for (size_t a = 0; a < eligible.size(); a++) {
      const uint64_t one = decided ^ change[eligible[a]];
      if (crc_matches(one >> 2)) passing.push_back(one >> 2);
      for (size_t b = a + 1; b < eligible.size(); b++) {
        const uint64_t two = one ^ change[eligible[b]];
        if (crc_matches(two >> 2)) passing.push_back(two >> 2);
      }
    }
    for (int left_out = 0; left_out < 4; left_out++) {
      std::array<int, 14> moved = sector;
      for (int k = 0; k < 4; k++)
        if (k != left_out) moved[weakest[k]] = (sector[weakest[k]] + (up[weakest[k]] ? 1 : 7)) & 7;
      const uint64_t three = read_sectors(moved);
      if (crc_matches(three >> 2)) passing.push_back(three >> 2);
    }
  }
  r.passing = int(passing.size());
  // a candidate that is not strong passes only as decided
  r.crc_pass = passing.size() == 1 && (strong || crc_matches(decided >> 2));
  r.header = r.crc_pass ? passing[0] : decided >> 2;
  r.lock = r.crc_pass && length_valid(r.header);
  return r;
}

// Header bits of a frame, first on air in bit 39
uint64_t header_value(int length, int frame_type, int sequence) {
  const uint32_t fields = uint32_t(length) << 12 | uint32_t(frame_type) << 8 | uint32_t(sequence);
  const uint8_t bytes[3] = {uint8_t(fields >> 16), uint8_t(fields >> 8), uint8_t(fields)};
  return uint64_t(fields) << 16 | lrx::crc16(bytes, 3);
}

// The 14 header sectors of a header and the first two payload bits
std::array<int, 14> header_sectors(uint64_t header, int payload) {
  const uint64_t bits = header << 2 | uint64_t(payload & 3);
  std::array<int, 14> sector{};
  for (int j = 0; j < 14; j++) sector[j] = lrx::GRAY_TO_SECTOR[(bits >> (39 - 3 * j)) & 7];
  return sector;
}

void test_header_columns() {
  std::printf("header syndrome columns against the CRC definition\n");
  std::array<uint16_t, lrx::HEADER_BITS> affine{}, direct{};
  for (int b = 0; b < lrx::HEADER_BITS; b++) {
    const uint64_t single = uint64_t(1) << (39 - b);
    affine[b] = lrx::header_syndrome(single) ^ lrx::header_syndrome(0);
    // zero preset, bit by bit, then the received CRC bits
    uint16_t crc = 0;
    for (int k = 0; k < 24; k++) {
      const int bit = k == b;
      const bool feedback = ((crc >> 15) & 1) ^ bit;
      crc = uint16_t(crc << 1);
      if (feedback) crc ^= 0x1021;
    }
    direct[b] = uint16_t(crc ^ (b >= 24 ? 1 << (39 - b) : 0));
  }
  int mismatches = 0;
  for (int b = 0; b < lrx::HEADER_BITS; b++) mismatches += affine[b] != direct[b] || direct[b] != lrx::HEADER_COLUMN[b];
  check(mismatches == 0, "HEADER_COLUMN equals the single-bit syndromes with a zero preset");
  check(direct[23] == 0x1021 && direct[24] == 0x8000 && direct[39] == 0x0001, "columns of bits 23, 24 and 39");

  // minimum distance 4: no column is zero or the sum of one or two others
  int short_words = 0;
  for (int a = 0; a < 40; a++) {
    short_words += direct[a] == 0;
    for (int b = a + 1; b < 40; b++) {
      short_words += direct[a] == direct[b];
      for (int c = b + 1; c < 40; c++) short_words += (direct[a] ^ direct[b] ^ direct[c]) == 0;
    }
  }
  check(short_words == 0, "no header difference of one to three bits has a zero syndrome");

  std::mt19937_64 rng(404);
  bool affine_ok = true;
  for (int n = 0; n < 2000; n++) {
    const uint64_t word = rng() & ((uint64_t(1) << 40) - 1);
    const int b = int(rng() % 40);
    affine_ok = affine_ok && (lrx::header_syndrome(word ^ (uint64_t(1) << (39 - b))) ^ lrx::header_syndrome(word)) == direct[b];
  }
  check(affine_ok, "a flip of bit b moves any syndrome by its column");
  check(lrx::header_syndrome(header_value(1, 2, 0x35)) == 0, "the worked example header has syndrome 0");
}

// Random headers near a valid one, decided against a random f_frame, against the sector-domain restatement
void test_header_decision_random() {
  std::printf("header decision against its restatement on random headers\n");
  std::mt19937_64 rng(77);
  int mismatches = 0;
  std::array<int, 4> by_passing{};
  int singles = 0, pairs = 0, triples = 0, ineligible = 0, bad_length = 0, weak_refused = 0;
  for (int n = 0; n < 40000; n++) {
    const bool strong = n % 4 != 0;
    const int length = n % 5 == 0 ? int(rng() % 4096) : 1 + int(rng() % 2000);
    const uint64_t truth = header_value(length, int(rng() % 16), int(rng() % 256));
    std::array<int, 14> sector = header_sectors(truth, int(rng() % 4));
    const int f_frame = int(lrx::wrap_signed(int64_t(rng()), 16));
    const int errors = int(rng() % 5);
    std::array<int, 14> position{};
    for (int j = 0; j < 14; j++) position[j] = int(rng() % 8191) - 4095;
    for (int e = 0; e < errors; e++) {
      const int j = int(rng() % 14);
      const int toward = rng() & 1 ? 1 : -1;
      sector[j] = (sector[j] + toward) & 7;
      position[j] = -toward * (4096 - 1 - int(rng() % 1500));
    }
    if (n % 7 == 0)
      for (int j = 0; j < 14; j++) sector[j] = int(rng() % 8);
    std::array<int, 14> phases{};
    std::array<bool, 14> up{};
    std::array<int, 14> distance{};
    for (int j = 0; j < 14; j++) {
      phases[j] = int(std::floor((sector[j] * 8192.0 + position[j] + f_frame) / 64.0 + 0.5)) & 1023;
      // the phase is rounded to 64 units, so read back where it landed
      const double angle = std::fmod(phases[j] * 64.0 - f_frame + 4 * 65536.0, 65536.0);
      const double place = angle / 8192.0 + 0.5;
      const double fraction = place - std::floor(place);
      sector[j] = int(std::floor(place)) & 7;
      up[j] = fraction >= 0.5;
      distance[j] = int(8192 * std::min(fraction, 1 - fraction));
    }
    const ReferenceHeader want = reference_header(sector, up, distance, strong);
    const lrx::HeaderDecision got = lrx::decide_header(phases, f_frame, strong);
    const bool same = got.strong == strong && got.good == want.lock && got.crc_pass == want.crc_pass && got.payload == want.payload &&
                      got.passing == want.passing && got.eligible == want.eligible &&
                      std::equal(want.weakest.begin(), want.weakest.end(), got.weakest.begin()) &&
                      (!want.crc_pass || got.header == want.header) && got.decided == read_sectors(sector) >> 2;
    if (!same && mismatches++ < 5)
      std::printf("  trial %d: model passing %d good %d, restatement passing %d lock %d\n", n, got.passing, got.good,
                  want.passing, want.lock);
    by_passing[std::min(want.passing, 3)]++;
    if (want.crc_pass && got.flips == 1) singles++;
    if (want.crc_pass && got.flips == 2) pairs++;
    if (want.crc_pass && got.flips == 3) triples++;
    ineligible += want.eligible != 0x3FFF;
    bad_length += want.crc_pass && !want.lock;
    weak_refused += want.passing == 1 && !want.crc_pass;
  }
  check(mismatches == 0, "the model's header decision equals the restatement (" + std::to_string(mismatches) + " differ)");
  std::printf("  passing patterns 0: %d, 1: %d, 2: %d, more: %d; singles %d, pairs %d, triples %d, symbol 13 "
              "ineligible %d, refused length %d, refused as not strong %d\n",
              by_passing[0], by_passing[1], by_passing[2], by_passing[3], singles, pairs, triples, ineligible, bad_length,
              weak_refused);
  check(by_passing[0] > 0 && by_passing[1] > 0 && by_passing[2] > 0 && singles > 0 && pairs > 0 && triples > 0 &&
            ineligible > 0 && bad_length > 0 && weak_refused > 0,
        "random headers reach every outcome");
}

// A header symbol as the frame sync decides it: its sector and its place from the sector's centre, -4096 to 4095
struct HeaderSymbol {
  int sector = 0;
  int place = 0;
};

struct FrameRun {
  bool lock = false;
  bool crc_failure = false;
  int length = 0, frame_type = 0, sequence = 0, frequency = 0;
  std::vector<int> bits;
  int64_t magnitude = 0;  // the model's m on the last sync symbol
  std::array<int, 16> sync_phases{};
};

// Ramp, sync word, the 14 header symbols as given and `tail` payload symbols, every other symbol at its sector's
// centre, all rotated by `offset` a symbol and decided by the detector against `offset`. Sync symbol i is turned
// by sync_turn[i] correlator directions (1,024 units each).
FrameRun run_header(const std::array<HeaderSymbol, 14>& header, const std::vector<int>& tail, int offset = 2048,
                    const std::array<int, 16>& sync_turn = {}) {
  std::vector<std::pair<int, int>> symbols = {{0, 0}, {0, 0}, {0, 0}};
  for (int i = 0; i < lrx::SYNC_LEN; i++) symbols.push_back({lrx::SYNC_WORD[i], 1024 * sync_turn[i]});
  for (const auto& h : header) symbols.push_back({h.sector, h.place});
  for (int sector : tail) symbols.push_back({sector, 0});
  for (int k = 0; k < 60; k++) symbols.push_back({(k * 5 + 3) & 7, 0});

  lrx::FrameSync sync;
  sync.sync_threshold = 320;
  std::vector<lrx::FrameToken> tokens;
  lrx::FrameSyncEvents events;
  lrx::Decision first;
  first.burst_start = true;
  sync.push(first, tokens, events);
  FrameRun out;
  for (size_t k = 0; k < symbols.size(); k++) {
    const auto& symbol = symbols[k];
    lrx::Decision d;
    d.diff_phase = int(lrx::wrap_signed(symbol.first * 8192 + symbol.second + offset, 16));
    d.frequency = offset;
    d.bits = lrx::SECTOR_TO_GRAY[((d.diff_phase - d.frequency + 4096) & 0xFFFF) >> 13];
    events = lrx::FrameSyncEvents{};
    sync.push(d, tokens, events);
    if (k >= 3 && k < 3 + 16) out.sync_phases[k - 3] = d.diff_phase;
    if (k == 3 + 15) out.magnitude = sync.last_magnitude;
    out.lock |= events.lock;
    out.crc_failure |= events.crc_failure;
  }
  for (const auto& t : tokens) {
    if (t.kind == lrx::FrameKind::Open) {
      out.length = t.header.length;
      out.frame_type = t.header.frame_type;
      out.sequence = t.header.frame_sequence;
      out.frequency = t.header.frequency;
    }
    if (t.kind == lrx::FrameKind::Bits)
      for (int b = t.bit_count - 1; b >= 0; b--) out.bits.push_back((t.bits >> b) & 1);
  }
  return out;
}

// Clean header symbols, each a little off its centre
std::array<HeaderSymbol, 14> clean_header(uint64_t header, int payload) {
  const std::array<int, 14> sector = header_sectors(header, payload);
  std::array<HeaderSymbol, 14> out{};
  for (int j = 0; j < 14; j++) out[j] = {sector[j], 64 * ((j * 7) % 11 - 5)};
  return out;
}

// Decided one sector towards `toward` of the true one, `margin` past the edge, so its second choice is the truth
HeaderSymbol wrong(int truth, int toward, int margin) { return {(truth + toward) & 7, -toward * (4096 - margin)}; }

// Right, `margin` inside the edge towards `toward`, so its second choice is that neighbour
HeaderSymbol near(int truth, int toward, int margin) { return {truth & 7, toward * (4096 - margin)}; }

// The place lands on the 64-unit step of the phase, since the sector and the offset are whole steps
ReferenceHeader reference_of(const std::array<HeaderSymbol, 14>& header, bool strong = true) {
  std::array<int, 14> sector{}, distance{};
  std::array<bool, 14> up{};
  for (int j = 0; j < 14; j++) {
    const int place = 64 * int(std::floor((header[j].place + 32) / 64.0));
    sector[j] = header[j].sector & 7;
    up[j] = place >= 0;
    distance[j] = 4096 - std::abs(place);
  }
  return reference_header(sector, up, distance, strong);
}

// Bit of symbol j's Gray value that its move towards `toward` changes, 0 for b0 to 2 for b2
int moved_bit(int sector, int toward) {
  const int changed = lrx::SECTOR_TO_GRAY[sector & 7] ^ lrx::SECTOR_TO_GRAY[(sector + toward) & 7];
  return changed == 4 ? 0 : changed == 2 ? 1 : 2;
}

void test_header_decision_frames() {
  std::printf("frame sync header decision on directed headers\n");
  const uint64_t truth = header_value(1, 2, 0x35);
  const std::vector<int> tail = {4, 4, 1, 1, 6, 5, 4, 4, 0, 1, 1, 7, 5, 0, 1, 1, 6, 5};
  const int payload = 0;  // first two payload bits of the worked example
  const std::array<int, 14> sector = header_sectors(truth, payload);
  auto locked_right = [&](const FrameRun& r) {
    return r.lock && !r.crc_failure && r.length == 1 && r.frame_type == 2 && r.sequence == 0x35 && r.bits.size() == 56 &&
           r.frequency == 2048;
  };
  check(locked_right(run_header(clean_header(truth, payload), tail)), "the clean header locks at f_frame 2048");

  // one error at every symbol, both edges
  int singles = 0, ineligible_13 = 0;
  for (int j = 0; j < 14; j++) {
    for (int toward : {1, -1}) {
      std::array<HeaderSymbol, 14> header = clean_header(truth, payload);
      header[j] = wrong(sector[j], toward, 100);
      const ReferenceHeader want = reference_of(header);
      const FrameRun r = run_header(header, tail);
      const std::string where = " (symbol " + std::to_string(j) + ", towards " + std::to_string(toward) + ")";
      const bool payload_only = j == 13 && moved_bit(sector[13], toward) != 0;
      if (payload_only) {
        // the header reads right, and the lock keeps the wrong payload bits of symbol 13
        ineligible_13++;
        check(r.lock && r.length == 1 && want.lock && want.passing == 1 && !((want.eligible >> 13) & 1),
              "a payload-bit error of symbol 13 leaves the header valid" + where);
        const int decided = lrx::SECTOR_TO_GRAY[header[13].sector];
        check(r.bits.size() >= 2 && r.bits[0] == ((decided >> 1) & 1) && r.bits[1] == (decided & 1),
              "the lock keeps symbol 13's decided payload bits" + where);
      } else {
        singles++;
        check(want.lock && want.header == truth, "the restatement repairs a single error" + where);
        check(locked_right(r), "a single second-choice error is repaired" + where);
      }
    }
  }
  check(singles == 27 && ineligible_13 == 1, "27 repairable single errors and one payload-bit error of symbol 13");

  // every pair of errors, sides alternating
  int pairs = 0, pairs_refused = 0, pairs_agree = 0;
  for (int i = 0; i < 13; i++) {
    for (int j = i + 1; j < 13; j++) {
      std::array<HeaderSymbol, 14> header = clean_header(truth, payload);
      header[i] = wrong(sector[i], (i + j) & 1 ? 1 : -1, 200);
      header[j] = wrong(sector[j], (i + j) & 1 ? -1 : 1, 300);
      const ReferenceHeader want = reference_of(header);
      const FrameRun r = run_header(header, tail);
      pairs++;
      pairs_refused += !want.lock;
      pairs_agree += want.lock ? locked_right(r) && want.header == truth : !r.lock && r.crc_failure;
    }
  }
  check(pairs_agree == pairs, "pairs of errors follow the restatement (" + std::to_string(pairs - pairs_agree) + " differ)");
  std::printf("  %d pairs of errors, %d refused as ambiguous\n", pairs, pairs_refused);
  check(pairs_refused < pairs / 10, "nearly every pair of errors is repaired");

  // three errors among the four weakest are repaired, one outside them is not
  int triples = 0, triples_agree = 0, triples_locked = 0, triples_outside = 0, outside_refused = 0;
  for (int i = 0; i < 11; i++) {
    for (bool outside : {false, true}) {
      std::array<HeaderSymbol, 14> header = clean_header(truth, payload);
      const int errors[3] = {i, i + 1, 12};
      for (int k = 0; k < 3; k++) header[errors[k]] = wrong(sector[errors[k]], k == 1 ? -1 : 1, 900 + 300 * k);
      // the fourth weakest is right, or an error is left above four right weaker symbols
      header[(i + 5) % 11] = near(sector[(i + 5) % 11], 1, 1100);
      if (outside)
        for (int j : {(i + 6) % 11, (i + 7) % 11, (i + 8) % 11, 13}) header[j] = near(sector[j], -1, 400);
      const ReferenceHeader want = reference_of(header);
      const FrameRun r = run_header(header, tail);
      triples++;
      triples_locked += r.lock;
      triples_agree += want.lock ? locked_right(r) && want.header == truth : !r.lock && r.crc_failure;
      triples_outside += outside;
      outside_refused += outside && !r.lock;
    }
  }
  check(triples_agree == triples, "three errors follow the restatement (" + std::to_string(triples - triples_agree) +
                                      " differ)");
  check(triples_locked >= 9 && outside_refused >= 9, "three errors among the four weakest are repaired, "
                                                     "with one outside them refused");

  // the tie example: distances 320 at symbols 2, 7 and 12 and 384 at 5 make the weakest 12, 7, 2 and 5
  {
    std::array<HeaderSymbol, 14> header = clean_header(truth, payload);
    std::array<int, 14> phases{};
    for (int j : {2, 7, 12}) header[j] = wrong(sector[j], 1, 320);
    header[5] = near(sector[5], -1, 384);
    for (int j = 0; j < 14; j++) phases[j] = lrx::fine_phase(int(lrx::wrap_signed(header[j].sector * 8192 + header[j].place + 2048, 16)));
    const lrx::HeaderDecision d = lrx::decide_header(phases, 2048, true);
    check(d.weakest == std::array<int, 4>{12, 7, 2, 5}, "the tie example picks symbols 12, 7, 2 and 5");
    check(reference_of(header).weakest == std::array<int, 4>{12, 7, 2, 5}, "restatement of the tie example");
    check(locked_right(run_header(header, tail)), "three errors at the tied symbols are repaired");
    // symbol 13 ineligible and weakest of all is passed over
    const int toward13 = moved_bit(sector[13], 1) != 0 ? 1 : -1;
    header[13] = near(sector[13], toward13, 64);
    for (int j = 0; j < 14; j++) phases[j] = lrx::fine_phase(int(lrx::wrap_signed(header[j].sector * 8192 + header[j].place + 2048, 16)));
    check(lrx::decide_header(phases, 2048, true).weakest == std::array<int, 4>{12, 7, 2, 5},
          "an ineligible symbol 13 is not among the weakest");
  }

  // one error with symbol 13 ineligible: patterns with it would add a second pass, and it is left out
  {
    int toward13 = moved_bit(sector[13], 1) != 0 ? 1 : -1;
    std::array<HeaderSymbol, 14> header = clean_header(truth, payload);
    header[13] = near(sector[13], toward13, 200);
    header[5] = wrong(sector[5], 1, 100);
    const ReferenceHeader want = reference_of(header);
    const FrameRun r = run_header(header, tail);
    check(!((want.eligible >> 13) & 1) && want.passing == 1 && want.lock, "restatement: symbol 13 ineligible, one pass");
    check(locked_right(r), "one error with symbol 13 ineligible is repaired");
    const int gray = lrx::SECTOR_TO_GRAY[sector[13]];
    check(r.bits.size() >= 2 && r.bits[0] == ((gray >> 1) & 1) && r.bits[1] == (gray & 1),
          "symbol 13's payload bits as decided");
  }

  // two pairs with the same syndrome: H2 = H1 + x^s g(x) moves four bits in four symbols, each to a neighbour
  bool found = false;
  for (int sequence = 0; sequence < 256 && !found; sequence++) {
    const uint64_t h1 = header_value(1, 2, sequence);
    for (int shift = 0; shift <= 23 && !found; shift++) {
      const uint64_t difference = uint64_t(0x11021) << shift;
      const std::array<int, 14> frame = header_sectors(h1, payload);
      std::vector<int> symbols, towards;
      for (int v = 0; v < 40; v++) {
        if (!((difference >> v) & 1)) continue;
        const int j = (39 - v) / 3, m = (39 - v) % 3;
        const int other = lrx::GRAY_TO_SECTOR[lrx::SECTOR_TO_GRAY[frame[j]] ^ (4 >> m)];
        const int step = (other - frame[j]) & 7;
        if (step != 1 && step != 7) break;
        if (!symbols.empty() && symbols.back() == j) break;
        symbols.push_back(j);
        towards.push_back(step == 1 ? 1 : -1);
      }
      if (symbols.size() != 4) continue;
      found = true;
      check(crc_matches(h1) && crc_matches(h1 ^ difference) && length_valid(h1 ^ difference),
            "two valid headers four neighbouring moves apart");
      // symbols 0 and 1 decided as in H2, 2 and 3 as in H1 with their second choice towards H2
      std::array<HeaderSymbol, 14> header = clean_header(h1, payload), control{};
      for (int k = 0; k < 2; k++) header[symbols[k]] = wrong(frame[symbols[k]], towards[k], 120 + 40 * k);
      control = header;
      for (int k = 2; k < 4; k++) {
        header[symbols[k]] = near(frame[symbols[k]], towards[k], 120 + 40 * k);
        control[symbols[k]] = near(frame[symbols[k]], -towards[k], 120 + 40 * k);
      }
      const ReferenceHeader want = reference_of(header);
      check(want.passing == 2 && !want.lock, "restatement: two pairs pass, refused");
      const FrameRun r = run_header(header, tail);
      check(!r.lock && r.crc_failure, "two pairs matching one syndrome are refused");
      const FrameRun c = run_header(control, tail);
      check(reference_of(control).passing == 1 && c.lock && !c.crc_failure && c.sequence == sequence,
            "with the second choices of the other pair turned away the header locks");

      // a triple of the weakest and a single: three symbols decided as in H2, the fourth right with its second
      // choice towards H2
      std::array<HeaderSymbol, 14> three = clean_header(h1, payload), three_control{};
      for (int k = 0; k < 3; k++) three[symbols[k]] = wrong(frame[symbols[k]], towards[k], 200 + 100 * k);
      three_control = three;
      three[symbols[3]] = near(frame[symbols[3]], towards[3], 1500);
      three_control[symbols[3]] = near(frame[symbols[3]], -towards[3], 1500);
      const ReferenceHeader want_three = reference_of(three);
      check(want_three.passing == 2 && !want_three.lock, "restatement: a triple and a single pass, refused");
      const FrameRun t = run_header(three, tail);
      check(!t.lock && t.crc_failure, "a triple and a single matching one syndrome are refused");
      const FrameRun tc = run_header(three_control, tail);
      check(reference_of(three_control).passing == 1 && tc.lock && tc.sequence == sequence,
            "with the single turned away the triple locks");
    }
  }
  check(found, "a header pair four neighbouring moves apart exists");

  // the length is checked after the flip
  for (int length : {0, 2001, 4095, 2000}) {
    const uint64_t h = header_value(length, 9, 0x5A);
    std::array<HeaderSymbol, 14> header = clean_header(h, payload);
    header[2] = wrong(header_sectors(h, payload)[2], -1, 90);
    const FrameRun r = run_header(header, tail);
    const bool valid = length >= 1 && length <= 2000;
    check(reference_of(header).crc_pass && reference_of(header).lock == valid, "restatement of length " + std::to_string(length));
    check(valid ? r.lock && r.length == length : !r.lock && r.crc_failure,
          "length " + std::to_string(length) + " after a repaired symbol is " + (valid ? "taken" : "refused"));
  }
}

// m of the 16 sync decisions written out from the correlator's rules: 10-bit phase, 64 directions and the
// unit-vector tables rounded half away from zero
int64_t spec_magnitude(const std::array<int, 16>& diff_phase) {
  int64_t cx = 0, cy = 0;
  for (int i = 0; i < 16; i++) {
    const int p = ((diff_phase[i] + 32) >> 6) & 1023;
    const int u = ((p + 8) >> 4) & 63;
    const int t = (u - 8 * lrx::SYNC_WORD[i]) & 63;
    cx += std::lround(128 * std::cos(2 * M_PI * t / 64));
    cy += std::lround(128 * std::sin(2 * M_PI * t / 64));
  }
  return cx * cx + cy * cy;
}

void test_strong_gate() {
  std::printf("frame sync second choices only for strong candidates\n");
  const uint64_t truth = header_value(1, 2, 0x35);
  const std::vector<int> tail = {4, 4, 1, 1, 6, 5, 4, 4, 0, 1, 1, 7, 5, 0, 1, 1, 6, 5};
  const int payload = 0;
  const std::array<int, 14> sector = header_sectors(truth, payload);
  const int64_t strong_limit = 16 * 384 * 384;
  const int64_t candidate_limit = 16 * 320 * 320;
  auto locked_right = [&](const FrameRun& r) {
    return r.lock && !r.crc_failure && r.length == 1 && r.frame_type == 2 && r.sequence == 0x35 && r.bits.size() == 56 &&
           r.frequency == 0;
  };
  auto refused = [](const FrameRun& r) { return !r.lock && r.crc_failure; };

  const std::array<HeaderSymbol, 14> clean = clean_header(truth, payload);
  std::array<HeaderSymbol, 14> one_wrong = clean;
  one_wrong[5] = wrong(sector[5], 1, 100);
  check(reference_of(one_wrong, true).lock && reference_of(one_wrong, true).passing == 1 &&
            !reference_of(one_wrong, false).lock && reference_of(clean, false).lock,
        "restatement: one wrong symbol passes only when strong, the clean header always");

  // Turns in correlator directions. Every set sums to zero, so f_frame stays 0.
  const std::array<int, 16> no_turn{};
  const std::array<int, 16> weak_turn = {0, 18, 0, 0, 0, 0, -18, 0, 0, 18, 0, 0, 0, 0, -18, 0};
  const std::array<int, 16> limit_turn = {0, 16, 0, 0, 0, 0, -16, 0, 0, 16, 0, 0, 0, 0, -16, 0};
  // m = 16 * 384 * 384 - 1 is 3 mod 4, so no cx, cy reach it, and this set gives 2,359,250
  const std::array<int, 16> below_turn = {-24, 0, 0, -5, 0, 0, 0, -4, 0, 0, 16, 0, 0, 17, 0, 0};

  struct GateCase {
    std::string name;
    const std::array<int, 16>& turn;
    const std::array<HeaderSymbol, 14>& header;
    bool strong;
    int64_t magnitude;  // 0 when only the side of the limit matters
    bool lock;
  };
  const std::vector<GateCase> cases = {
      {"a weak candidate with one wrong header symbol", weak_turn, one_wrong, false, 0, false},
      {"a clean sync word with the same header", no_turn, one_wrong, true, 4194304, true},
      {"a weak candidate with a clean header", weak_turn, clean, false, 0, true},
      {"m exactly 16 * 384 * 384 with one wrong symbol", limit_turn, one_wrong, true, strong_limit, true},
      {"m 46 below the limit with one wrong symbol", below_turn, one_wrong, false, strong_limit - 46, false},
  };
  for (const GateCase& c : cases) {
    const FrameRun r = run_header(c.header, tail, 0, c.turn);
    const int64_t m = spec_magnitude(r.sync_phases);
    check(r.magnitude == m, c.name + ": the model's m " + std::to_string(r.magnitude) + " equals the written-out " +
                                std::to_string(m));
    check(c.magnitude == 0 || m == c.magnitude, c.name + ": m is " + std::to_string(m));
    check(m >= candidate_limit && (m >= strong_limit) == c.strong,
          c.name + ": a candidate at threshold 320 that is " + (c.strong ? "strong" : "not strong"));
    check(c.lock ? locked_right(r) : refused(r), c.name + (c.lock ? " locks" : " is refused as a failed check"));
  }
}

// A burst start drops queued candidates silently, and one release ends two overlapping searches
void test_burst_start_rules() {
  std::printf("frame sync burst start rules\n");
  std::mt19937 rng(31);
  std::vector<uint8_t> payload(40);
  for (auto& byte : payload) byte = uint8_t(rng());
  const std::vector<int> dphases = frame_dphases(40, 1, 2, payload);
  const int last_sync = 3 + lrx::SYNC_LEN - 1;
  for (int cut = 1; cut <= 14; cut++) {
    lrx::FrameSync sync;
    sync.sync_threshold = 320;
    std::vector<lrx::FrameToken> tokens;
    lrx::FrameSyncEvents all;
    auto push = [&](const lrx::Decision& d) {
      lrx::FrameSyncEvents events;
      sync.push(d, tokens, events);
      all.lock |= events.lock;
      all.crc_failure |= events.crc_failure;
      all.candidate_overflow |= events.candidate_overflow;
      all.release |= events.release;
    };
    lrx::Decision start;
    start.burst_start = true;
    push(start);
    for (int k = 0; k < int(dphases.size()); k++) {
      // a burst start `cut` decisions after the candidate, then the rest of the frame goes on
      if (k == last_sync + cut) push(start);
      push(decide(0, dphases[k], 0, 0));
    }
    check(!all.lock && !all.crc_failure && !all.candidate_overflow && tokens.empty(),
          "a candidate queued before a burst start is dropped without an event (cut " + std::to_string(cut) + ")");
  }

  // two burst starts, the second before the first search expires: one release
  lrx::FrameSync sync;
  sync.search_length = 20;
  sync.sync_threshold = 511;
  int releases = 0, release_at = -1;
  std::vector<lrx::FrameToken> tokens;
  for (int k = 0; k < 80; k++) {
    lrx::Decision d = decide(0, int(rng() % 8), int(rng() % 65536), 0);
    d.burst_start = k == 0 || k == 12;
    lrx::FrameSyncEvents events;
    sync.push(d, tokens, events);
    if (events.release) {
      releases++;
      release_at = k;
    }
  }
  check(releases == 1 && release_at == 32,
        "one release, when the second search expires (" + std::to_string(releases) + " at " + std::to_string(release_at) + ")");

  // search length: with threshold 0 every eligible decision is a candidate. With the counter compared
  // after the decision's increment, decisions 16 to 20 of a search of 20 are candidates, and the fifth
  // overflows the queue.
  lrx::FrameSync every;
  every.sync_threshold = 0;
  every.search_length = 20;
  int overflows = 0, crc_failures = 0;
  releases = 0;
  for (int k = 0; k < 60; k++) {
    lrx::Decision d = decide(0, int(rng() % 8), 0, 0);
    d.burst_start = k == 0;
    lrx::FrameSyncEvents events;
    every.push(d, tokens, events);
    overflows += events.candidate_overflow;
    crc_failures += events.crc_failure;
    if (events.release) {
      releases++;
      release_at = k;
    }
  }
  check(overflows == 1 && crc_failures == 4, "candidates up to the search length, four checked, one overflow");
  check(releases == 1 && release_at == 33, "release after the last check empties the queue");
}

std::string counter_list(const std::vector<int>& counters) {
  std::string text;
  for (int n : counters) text += (text.empty() ? "" : " ") + std::to_string(n);
  return "{" + text + "}";
}

// Frame sync header due: high after a decision when the queue head is checked on one of the next two decisions
void test_frame_sync_header_due() {
  std::printf("frame sync header due\n");
  std::mt19937 rng(37);
  std::vector<uint8_t> payload(40);
  for (auto& byte : payload) byte = uint8_t(rng());
  const std::vector<int> dphases = frame_dphases(40, 1, 2, payload);
  lrx::Decision start;
  start.burst_start = true;

  // The sync word ends on counter 19 (3 mod 16), so the check and the lock fall on counter 33 (1 mod 16). The
  // bit rises after counter 31 (15), stays through 32 (0) and the lock clears it.
  {
    lrx::FrameSync sync;
    sync.sync_threshold = 320;
    std::vector<lrx::FrameToken> tokens;
    lrx::FrameSyncEvents events;
    sync.push(start, tokens, events);
    std::vector<int> due;
    int lock_at = -1;
    for (int k = 0; k < int(dphases.size()); k++) {
      events = lrx::FrameSyncEvents{};
      sync.push(decide(0, dphases[k], 0, 0), tokens, events);
      if (events.lock) lock_at = k + 1;
      if (sync.header_due(0)) due.push_back(k + 1);
    }
    check(lock_at == 33, "the frame locks on counter 33 (" + std::to_string(lock_at) + ")");
    check(due == std::vector<int>{31, 32}, "header due after counters 31 and 32 only, cleared by the lock " +
                                               counter_list(due));
  }

  // Constant phases never reach a threshold of 511, so a threshold of 0 on chosen decisions queues exactly
  // those as candidates. Their decided headers fail the CRC. The first is queued on counter 19 and checked on
  // 33. A second queued on 20 or 21 is due on 34 or 35 (2 or 3 mod 16) and keeps the bit up through the first
  // check, while one queued on 22 is due on 36, so the first check clears the bit and it rises again after 34.
  const std::vector<std::pair<int, std::vector<int>>> second_cases = {
      {20, {31, 32, 33}}, {21, {31, 32, 33, 34}}, {22, {31, 32, 34, 35}}};
  for (const auto& [second, expected] : second_cases) {
    lrx::FrameSync sync;
    std::vector<lrx::FrameToken> tokens;
    lrx::FrameSyncEvents events;
    sync.push(start, tokens, events);
    std::vector<int> due, failures;
    for (int n = 1; n <= 48; n++) {
      sync.sync_threshold = n == 19 || n == second ? 0 : 511;
      events = lrx::FrameSyncEvents{};
      sync.push(decide(0, 0, 0, 0), tokens, events);
      if (events.crc_failure) failures.push_back(n);
      if (events.lock) failures.push_back(-n);
      if (sync.header_due(0)) due.push_back(n);
    }
    const std::string label = " (second candidate on counter " + std::to_string(second) + ")";
    check(failures == std::vector<int>{33, second + 14}, "both candidates fail their checks" + label);
    check(due == expected,
          "header due after counters " + counter_list(expected) + label + ", seen " + counter_list(due));
  }

  // a burst start clears the bit with the queue, and the frame behind it never locks
  {
    lrx::FrameSync sync;
    sync.sync_threshold = 320;
    std::vector<lrx::FrameToken> tokens;
    lrx::FrameSyncEvents events;
    sync.push(start, tokens, events);
    std::vector<int> due;
    bool locked = false;
    for (int k = 0; k < int(dphases.size()); k++) {
      events = lrx::FrameSyncEvents{};
      if (k + 1 == 32) {
        sync.push(start, tokens, events);
        check(!sync.header_due(0), "a burst start decision clears the header due");
      }
      sync.push(decide(0, dphases[k], 0, 0), tokens, events);
      locked |= events.lock;
      if (sync.header_due(0)) due.push_back(k + 1);
    }
    check(due == std::vector<int>{31} && !locked, "after the burst start no header is due and none locks " +
                                                      counter_list(due));
  }

  // a disable and a reset clear the bit of their channels only
  {
    lrx::FrameSync sync;
    sync.sync_threshold = 320;
    std::vector<lrx::FrameToken> tokens;
    lrx::FrameSyncEvents events;
    for (int channel : {3, 5}) {
      start.channel = channel;
      sync.push(start, tokens, events);
    }
    for (int k = 0; k < 31; k++)
      for (int channel : {3, 5}) sync.push(decide(channel, dphases[k], 0, 0), tokens, events);
    check(sync.header_due(3) && sync.header_due(5) && !sync.header_due(0),
          "header due on both channels after counter 31");
    sync.disable_channel(3, tokens, events);
    check(!sync.header_due(3) && sync.header_due(5), "a disable clears the header due of its channel only");
    sync.reset();
    check(!sync.header_due(5), "a reset clears the header due");
  }
}

// Record sequence numbers: 1 after reset, in allocation order, 0 skipped on wrap
void test_record_sequence() {
  std::printf("record sequence numbers\n");
  lrx::Dma dma;
  dma.config.ring_log2_slots.fill(2);
  auto record = [&](int channel, bool& completed, bool& dropped) {
    lrx::RecordToken open;
    open.kind = lrx::RecordKind::Open;
    open.channel = channel;
    open.header.length = 1;
    lrx::Record out;
    dma.push(open, out, dropped);
    lrx::RecordToken close;
    close.kind = lrx::RecordKind::Close;
    close.channel = channel;
    bool unused = false;
    completed = dma.push(close, out, unused);
    return completed ? lrx::parse_record_header(out.bytes).sequence : 0u;
  };
  bool completed = false, dropped = false;
  check(record(4, completed, dropped) == 1 && record(4, completed, dropped) == 2, "first records after reset are 1 and 2");
  dma.set_last_sequence(7, 0xFFFFFFFDu);
  std::vector<uint32_t> got;
  for (int k = 0; k < 4; k++) got.push_back(record(7, completed, dropped));
  check(got == std::vector<uint32_t>{0xFFFFFFFEu, 0xFFFFFFFFu, 1, 2}, "0xFFFFFFFF is followed by 1");
  check(record(4, completed, dropped) == 3, "each channel counts its own records");

  // a frame dropped at OPEN takes no number, a record closed by a DMA disable keeps its own
  dma.set_last_sequence(9, 0xFFFFFFFFu);
  dma.config.enable = false;
  const uint32_t none = record(9, completed, dropped);
  check(none == 0 && !completed && dropped, "a drop at OPEN completes nothing");
  dma.config.enable = true;
  lrx::RecordToken open;
  open.kind = lrx::RecordKind::Open;
  open.channel = 9;
  lrx::Record unused;
  dma.push(open, unused, dropped);
  std::vector<lrx::Record> closed;
  dma.disable(closed);
  check(closed.size() == 1 && lrx::parse_record_header(closed[0].bytes).sequence == 1 &&
            lrx::parse_record_header(closed[0].bytes).status == lrx::STATUS_ABORTED,
        "the aborted record after the drop is 1");
  check(closed.size() == 1 && closed[0].bytes[28] == 1 && closed[0].bytes[31] == 0, "sequence word little-endian");
  dma.config.enable = true;
  check(record(9, completed, dropped) == 2, "numbering goes on after a DMA disable");
}

}  // namespace

// Diversity weights from the two floors (Design specification, section Two-antenna diversity, Weights)
lrx::Weights weights_of(int floor_a, int floor_b, bool warm_a = true, bool warm_b = true, bool above_a = true,
                        bool above_b = false) {
  return lrx::decide_weights({warm_a, warm_b}, {floor_a, floor_b}, {above_a, above_b});
}

std::string text(const lrx::Weights& w) {
  return "mask " + std::to_string(w.mask) + " shifted " + std::to_string(w.shifted) + " shift " + std::to_string(w.shift);
}

void test_weight_table() {
  std::printf("diversity weight table\n");
  const int A = lrx::ANTENNA_A, B = lrx::ANTENNA_B;
  // the worked example: |1200 - 2900| = 1700, (1700 + 128) >> 8 = 7, so B is weighted 1/128
  lrx::Weights w = weights_of(1200, 2900);
  check(w == lrx::Weights{3, B, 7}, "N_A 1200, N_B 2900: both, B shifted by 7 (" + text(w) + ")");
  // |1200 - 3100| = 1900 and (1900 + 128) >> 8 = 7 by the formula, still inside the cap
  w = weights_of(1200, 3100);
  check(w == lrx::Weights{3, B, 7}, "N_A 1200, N_B 3100: (1900 + 128) >> 8 = 7, both (" + text(w) + ")");
  // the cap is passed from a difference of 1920: (1920 + 128) >> 8 = 8, so B is left out and A stays alone
  w = weights_of(1200, 3119);
  check(w == lrx::Weights{3, B, 7}, "difference 1919 gives d = 7 (" + text(w) + ")");
  w = weights_of(1200, 3120);
  check(w == lrx::Weights{1, B, 0}, "difference 1920 gives d = 8: B left out (" + text(w) + ")");
  w = weights_of(1200, 3200);
  check(w == lrx::Weights{1, B, 0}, "N_A 1200, N_B 3200: d = 8, B left out (" + text(w) + ")");
  w = weights_of(4000, 1000, true, true, false, true);
  check(w == lrx::Weights{2, A, 0}, "A noisier by 3000: d = 12, A left out and B alone (" + text(w) + ")");

  // beyond the cap a fire on the noisier antenna alone means the quieter one carries no signal
  w = weights_of(283, 2222, true, true, false, true);
  check(w == lrx::Weights{2, B, 0}, "N_A 283, N_B 2222, only B fired: d = 8, B alone (" + text(w) + ")");
  w = weights_of(283, 2222, true, true, true, true);
  check(w == lrx::Weights{1, B, 0}, "N_A 283, N_B 2222, both fired: A alone (" + text(w) + ")");
  w = weights_of(4000, 1000, true, true, true, false);
  check(w == lrx::Weights{1, A, 0}, "A noisier by 3000, only A fired: A alone (" + text(w) + ")");
  w = weights_of(1200, 3119, true, true, false, true);
  check(w == lrx::Weights{3, B, 7}, "d = 7 keeps both whichever ramp fired (" + text(w) + ")");

  // rounding half up: 128 of 256 rounds up to one octave, 127 down to none
  w = weights_of(1000, 1128);
  check(w == lrx::Weights{3, B, 1}, "difference 128 gives d = 1 (" + text(w) + ")");
  w = weights_of(1000, 1127);
  check(w == lrx::Weights{3, B, 0}, "difference 127 gives d = 0 (" + text(w) + ")");
  w = weights_of(1384, 1000);
  check(w == lrx::Weights{3, A, 2}, "A noisier by 384 (1.5 octaves) gives d = 2 on A (" + text(w) + ")");
  w = weights_of(1000, 1000);
  check(w == lrx::Weights{3, B, 0}, "equal floors: both, B is the shifted antenna with shift 0 (" + text(w) + ")");

  // a dead antenna: its floor is below the minimum, so the live one is alone
  w = weights_of(1500, 255);
  check(w == lrx::Weights{1, A, 0}, "B floor 255 is not valid: A alone (" + text(w) + ")");
  w = weights_of(255, 256, true, true, false, true);
  check(w == lrx::Weights{2, A, 0}, "A floor 255 and B floor 256: B alone (" + text(w) + ")");
  w = weights_of(1500, 3000, true, false);
  check(w == lrx::Weights{1, A, 0}, "B not warm: A alone (" + text(w) + ")");
  // no valid floor: the antennas whose ramp fired
  w = weights_of(10, 20, true, true, false, true);
  check(w == lrx::Weights{2, A, 0}, "none valid, B fired: mask B (" + text(w) + ")");
  w = weights_of(10, 20, true, true, true, true);
  check(w == lrx::Weights{3, A, 0}, "none valid, both fired: both, no shift (" + text(w) + ")");
  w = weights_of(3000, 3000, false, false, true, false);
  check(w == lrx::Weights{1, A, 0}, "none warm: mask from the ramp alone (" + text(w) + ")");

  // shift of each antenna
  const lrx::Weights both{3, B, 5};
  check(both.shift_of(A) == 0 && both.shift_of(B) == 5, "B shifted by 5, A unshifted");
  const lrx::Weights alone{1, B, 0};
  check(alone.shift_of(A) == 0 && alone.shift_of(B) < 0, "B left out takes no part");
}

// Burst detector with two antennas: per-antenna floors, the squelch of either and the weights at a fire
struct TwoAntennaRun {
  lrx::BurstDetect detector;
  lrx::BurstStart start;
  int fires = 0;
  int n = 0;
  void push(int level_a, int level_b, int exponent_a = 0, int exponent_b = 0) {
    lrx::MfSample sample;
    sample.channel = 4;
    sample.period = n & 255;
    sample.lane[lrx::ANTENNA_A] = lrx::Lane{exponent_a, level_a, 0};
    sample.lane[lrx::ANTENNA_B] = lrx::Lane{exponent_b, level_b, 0};
    n++;
    lrx::BurstStart fired;
    if (detector.push(sample, false, false, fired)) {
      fires++;
      start = fired;
    }
  }
};

void test_burst_two_antennas() {
  std::printf("burst detector with two antennas\n");
  const int A = lrx::ANTENNA_A, B = lrx::ANTENNA_B;
  const uint16_t both = uint16_t(1 << 4);

  // i = 64 gives p = 3072 and i = 181 gives p = 3839 (P = 32761, k = 14, f = 255). The burst level 16384 with
  // exponent 7 gives p = 256 * (28 + 14) = 10752, so one sample lifts s from 3072 to 4992, above 3072 + 0x4C0.
  check(lrx::log_power(64, 0, 0) == 3072 && lrx::log_power(181, 0, 0) == 3839 && lrx::log_power(16384, 0, 7) == 10752,
        "log powers of the levels used below");
  const int burst = 16384;
  {
    // A at 3072 and B at 3839: after the warm-up the floors are 3072 and 3839, d = (767 + 128) >> 8 = 3 on B
    TwoAntennaRun run;
    run.detector.config.squelch_open = 0x3000;
    run.detector.config.squelch_close = 0x2E00;
    run.detector.set_antenna_enable({both, both});
    for (int k = 0; k < 200; k++) run.push(64, 181);
    const auto& seen = run.detector.last;
    check(seen.floor[A] == 3072 && seen.floor[B] == 3839, "each antenna keeps its own floor");
    check(seen.valid[A] && seen.valid[B] && seen.warm[A] && seen.warm[B], "both floors valid after the warm-up");
    run.push(burst, burst, 7, 7);
    check(run.fires == 1 && run.start.weights == lrx::Weights{3, B, 3},
          "a ramp on both fires with B shifted by 3 (" + text(run.start.weights) + ")");
    check(run.detector.last.fire && run.detector.last.weights == run.start.weights, "the observation shows the fire");
  }
  {
    // a dead antenna B (zero input): its floor stays 0, so A alone takes part, and A alone fires the ramp
    TwoAntennaRun run;
    run.detector.config.squelch_open = 0x3000;
    run.detector.config.squelch_close = 0x2E00;
    run.detector.set_antenna_enable({both, both});
    for (int k = 0; k < 200; k++) run.push(64, 0);
    check(run.detector.last.floor[B] == 0 && run.detector.last.warm[B] && !run.detector.last.valid[B],
          "dead antenna: warm with floor 0, not valid");
    run.push(burst, 0, 7, 0);
    check(run.fires == 1 && run.start.weights == lrx::Weights{1, A, 0}, "dead B: A alone (" + text(run.start.weights) + ")");
  }
  {
    // a dead antenna A: B alone, and B's ramp alone fires the channel
    TwoAntennaRun run;
    run.detector.config.squelch_open = 0x3000;
    run.detector.config.squelch_close = 0x2E00;
    run.detector.set_antenna_enable({both, both});
    for (int k = 0; k < 200; k++) run.push(0, 64);
    run.push(0, burst, 0, 7);
    check(run.fires == 1 && run.start.weights == lrx::Weights{2, A, 0}, "dead A: B alone (" + text(run.start.weights) + ")");
  }
  {
    // both floors below the minimum (i = 1 gives p = 0): the antennas whose ramp fired
    TwoAntennaRun run;
    run.detector.config.squelch_open = 0x3000;
    run.detector.config.squelch_close = 0x2E00;
    run.detector.set_antenna_enable({both, both});
    for (int k = 0; k < 200; k++) run.push(1, 1);
    run.push(1, burst, 0, 7);
    check(run.fires == 1 && run.start.weights == lrx::Weights{2, A, 0},
          "none valid, B's ramp: mask B (" + text(run.start.weights) + ")");
    TwoAntennaRun again;
    again.detector.config = run.detector.config;
    again.detector.set_antenna_enable({both, both});
    for (int k = 0; k < 200; k++) again.push(1, 1);
    again.push(burst, burst, 7, 7);
    check(again.fires == 1 && again.start.weights == lrx::Weights{3, A, 0},
          "none valid, both ramps: both unshifted (" + text(again.start.weights) + ")");
  }
  {
    // the squelch opens on B alone and closes only when both are below the close level
    TwoAntennaRun run;
    run.detector.set_antenna_enable({both, both});
    for (int k = 0; k < 10; k++) run.push(64, 64);
    check(!run.detector.squelch_open(4), "squelch closed at 3072 on both");
    // i = 4096 gives p = 6144 (0x1800), above SQUELCH_OPEN 0x1000 once s passes it
    for (int k = 0; k < 4; k++) run.push(64, 4096);
    check(run.detector.squelch_open(4), "squelch opened by B alone");
    for (int k = 0; k < 40; k++) run.push(4096, 64);
    check(run.detector.squelch_open(4), "squelch held open by A while B is low");
    for (int k = 0; k < 20; k++) run.push(64, 64);
    check(!run.detector.squelch_open(4), "squelch closed after both stay below the close level for the hang time");
  }
  {
    // a disabled B is ignored by the squelch whatever it carries
    TwoAntennaRun run;
    for (int k = 0; k < 10; k++) run.push(64, 4096);
    check(!run.detector.squelch_open(4) && run.detector.last.power[B] == 6144,
          "antenna B disabled by default: its power does not open the squelch");
    check(run.detector.last.noise[B] == 0 && run.detector.last.count[B] == 0, "a disabled antenna's state stays cleared");
  }
  {
    // both antennas disabled: the squelch stays closed and the channel never fires
    TwoAntennaRun run;
    run.detector.set_antenna_enable({0, 0});
    for (int k = 0; k < 300; k++) run.push(k < 250 ? 64 : 4096, 4096);
    check(run.fires == 0 && !run.detector.squelch_open(4) && !run.detector.last.warm_any,
          "both antennas disabled: closed squelch, never warm, no fire");
  }
  {
    // a rising antenna enable restarts its floor: B joins after its own 128 samples
    TwoAntennaRun run;
    run.detector.config.squelch_open = 0x3000;
    run.detector.config.squelch_close = 0x2E00;
    for (int k = 0; k < 200; k++) run.push(64, 181);
    check(run.detector.last.count[B] == 0 && run.detector.noise_floor(4, B) == 0, "B disabled: no floor");
    run.detector.set_antenna_enable({both, both});
    for (int k = 0; k < 127; k++) run.push(64, 181);
    check(run.detector.last.count[B] == 126 && !run.detector.last.warm[B], "B counts from its own enable");
    run.push(burst, burst, 7, 7);
    check(run.fires == 1 && run.start.weights == lrx::Weights{1, A, 0},
          "a fire on B's 128th sample since its enable finds B still warming up (" + text(run.start.weights) + ")");
    // the next burst after B's warm-up takes B as well
    for (int k = 0; k < 40; k++) run.push(64, 181);
    check(run.detector.last.warm[B] && run.detector.last.valid[B], "B warm and valid after its warm-up");
    const int before = run.fires;
    run.push(burst, burst, 7, 7);
    check(run.fires == before + 1 && run.start.weights.mask == 3, "the next burst takes both (" + text(run.start.weights) + ")");
    // an enable that falls and rises again between two samples clears the floor as well
    run.detector.set_antenna_enable({both, 0});
    run.detector.set_antenna_enable({both, both});
    run.push(64, 181);
    check(run.detector.last.count[B] == 0 && run.detector.last.floor[B] == 0, "a short antenna disable restarts the floor");
  }
  {
    // antenna A disabled, B enabled: B drives the channel on its own
    TwoAntennaRun run;
    run.detector.config.squelch_open = 0x3000;
    run.detector.config.squelch_close = 0x2E00;
    run.detector.set_antenna_enable({0, both});
    for (int k = 0; k < 200; k++) run.push(4096, 64);
    run.push(0, burst, 0, 7);
    check(run.fires == 1 && run.start.weights == lrx::Weights{2, A, 0}, "B alone on a channel without A (" +
                                                                           text(run.start.weights) + ")");
  }
}

// Timing estimate: the 49-bit combine against the 48-bit single-antenna normalization
void test_timing_combine() {
  std::printf("timing combine of two antennas\n");
  const int A = lrx::ANTENNA_A, B = lrx::ANTENNA_B;
  std::mt19937_64 rng(41);
  int same = 0, trials = 0;
  for (int k = 0; k < 20000; k++) {
    const int width = 1 + int(rng() % 48);
    auto draw = [&]() { return lrx::wrap_signed(int64_t(rng()), width); };
    const int64_t re = draw(), im = draw();
    const int64_t other_re = draw(), other_im = draw();
    for (int a = 0; a < 2; a++) {
      std::array<int64_t, 2> res{}, ims{};
      res[a] = re;
      ims[a] = im;
      res[1 - a] = other_re;  // the antenna outside the mask adds nothing
      ims[1 - a] = other_im;
      int64_t cre = 0, cim = 0;
      lrx::combine_sums(res, ims, lrx::Weights{1 << a, lrx::ANTENNA_A, 0}, cre, cim);
      trials++;
      same += cre == re && cim == im && lrx::timing_from_combined(cre, cim) == lrx::timing_from_sums(re, im);
    }
  }
  check(same == trials, "one antenna without shift gives the 48-bit result (" + std::to_string(trials - same) + " differ)");

  // shifts round toward minus infinity: -9 >>> 3 = -2, 1000 + (-2) = 998
  int64_t cre = 0, cim = 0;
  lrx::combine_sums({1000, -9}, {77, 100}, lrx::Weights{3, B, 3}, cre, cim);
  check(cre == 1000 + (-9 >> 3) && cre == 998 && cim == 77 + 12, "combine with B shifted by 3: 998 and 89");
  lrx::combine_sums({-9, 1000}, {100, 77}, lrx::Weights{3, A, 3}, cre, cim);
  check(cre == 998 && cim == 12 + 77, "combine with A shifted by 3: 998 and 89");

  // two full-scale sums need the 49th bit: 2 * (2**47 - 1) normalizes with no shift to x = 2**17 - 1
  const int64_t top = (int64_t(1) << 47) - 1;
  lrx::combine_sums({top, top}, {0, 0}, lrx::Weights{3, B, 0}, cre, cim);
  check(cre == 2 * top && lrx::timing_from_combined(cre, cim) == 0, "the combined sum 2**48 - 2 has timing 0");
  check(lrx::timing_from_combined(0, 2 * top) == ((-lrx::cordic_angle(0, 131071)) & 0xFFFF),
        "a full-scale imaginary sum of 49 bits normalizes to y = 131071");
  check(lrx::timing_from_combined(0, -(int64_t(1) << 48)) == ((-lrx::cordic_angle(0, -131072)) & 0xFFFF),
        "-2**48 normalizes to y = -131072");
  // 3 * 2**20 has 26 redundant sign bits in 49 bits and 2**20 has 27, so sh = 26, x = 3 * 2**15 and y = 2**15
  check(lrx::timing_from_combined(3 << 20, 1 << 20) == ((-lrx::cordic_angle(3 << 15, 1 << 15)) & 0xFFFF),
        "small sums are normalized up to the top of 49 bits");
}

// Running symbol power per antenna: v = p << 4 at the burst start, then v += ((p << 4) - v) >>> 2
void test_running_power() {
  std::printf("running symbol power\n");
  check(lrx::running_power_step(12345, 7168, true) == 114688, "burst start: v = p << 4");
  check(lrx::running_power_step(114688, 0, false) == 86016, "a zero symbol takes a quarter off");
  check(lrx::running_power_step(86016, 5120, false) == 84992, "81920 - 86016 = -4096, a quarter of it is -1024");
  check(lrx::running_power_step(100, 0, false) == 75 && lrx::running_power_step(75, 0, false) == 56,
        "-75 >>> 2 is -19");
  int v = 16;
  int steps = 0;
  while (v > 0 && steps < 20) {
    v = lrx::running_power_step(v, 0, false);
    steps++;
  }
  check(v == 0 && steps == 8, "a faded antenna drains to 0 (16, 12, 9, 6, 4, 3, 2, 1, 0)");
  v = 0;
  for (int k = 0; k < 100; k++) v = lrx::running_power_step(v, 11775, k == 0);
  check(v == 11775 << 4, "the average stays within 11775 << 4");
  v = 0;
  for (int k = 0; k < 100; k++) v = lrx::running_power_step(v, 11775, false);
  check(v <= 11775 << 4 && (v >> 4) >= 11774, "rising from 0 the average converges to the top");
}

// Timing unit with two lanes: per-lane symbols, the running power of each and the weights of the burst
void test_timing_two_lanes() {
  std::printf("timing unit with two lanes\n");
  const int A = lrx::ANTENNA_A, B = lrx::ANTENNA_B;
  std::mt19937 rng(43);
  lrx::Timing timing;
  std::vector<lrx::Symbol> symbols;
  std::vector<lrx::MfSample> samples;
  const lrx::Weights weights{3, B, 2};
  for (int n = 0; n < 400; n++) {
    lrx::MfSample sample;
    sample.channel = 9;
    sample.period = n & 255;
    // A is a symbol-rate envelope with exponent 1, B the same at a quarter of the level with its own exponent
    const double envelope = 2000 + 1500 * std::cos(2 * M_PI * (n - 1.3) / 4);
    const double phase = 0.01 * n;
    sample.lane[A] = lrx::Lane{1, int32_t(envelope * std::cos(phase)) + int32_t(rng() % 5),
                               int32_t(envelope * std::sin(phase))};
    sample.lane[B] = lrx::Lane{n < 200 ? 0 : 3, int32_t(envelope / (n < 200 ? 4 : 32) * std::sin(phase)),
                               -int32_t(envelope / (n < 200 ? 4 : 32) * std::cos(phase))};
    samples.push_back(sample);
    timing.push(sample, symbols);
    if (n == 20) {
      lrx::BurstStart start;
      start.channel = 9;
      start.period = n & 255;
      start.weights = weights;
      timing.burst_start(start);
    }
  }
  check(symbols.size() > 60, "symbols come out");
  // the acquisition combined the window sums with the weights of the burst
  const auto& acquisition = timing.last_acquisition(9);
  int64_t re = 0, im = 0;
  lrx::combine_sums(acquisition.re_antenna, acquisition.im_antenna, weights, re, im);
  check(acquisition.weights == weights && acquisition.re == re && acquisition.im == im &&
            acquisition.re == acquisition.re_antenna[A] + (acquisition.re_antenna[B] >> 2),
        "the acquisition sums are A plus B >>> 2");
  check(acquisition.timing == lrx::timing_from_combined(re, im), "acquisition timing from the combined sums");

  // every symbol carries the burst's weights, and its powers follow the recurrence on its own lanes
  std::array<int, 2> average{};
  bool powers_right = true, weights_right = true, lanes_differ = false;
  for (size_t k = 0; k < symbols.size(); k++) {
    const lrx::Symbol& s = symbols[k];
    weights_right &= s.weights == weights;
    for (int a = 0; a < 2; a++) {
      average[a] = lrx::running_power_step(average[a], lrx::log_power(s.lane[a].i, s.lane[a].q, s.lane[a].exponent),
                                           s.burst_start);
      powers_right &= s.power[a] == average[a] >> 4;
    }
    lanes_differ |= s.lane[A].exponent != s.lane[B].exponent;
  }
  check(symbols[0].burst_start, "the first symbol starts the burst");
  check(weights_right, "every symbol carries the weights of its burst");
  check(powers_right, "both running powers follow the recurrence on their own lanes");
  check(lanes_differ, "each lane keeps its own exponent");

  // each lane alone gives the same symbols as a single-lane run of that lane
  for (int a = 0; a < 2; a++) {
    lrx::Timing single;
    std::vector<lrx::Symbol> alone;
    for (size_t n = 0; n < samples.size(); n++) {
      lrx::MfSample sample = samples[n];
      sample.lane[1 - a] = lrx::Lane{};
      single.push(sample, alone);
      if (n == 20) {
        lrx::BurstStart start;
        start.channel = 9;
        start.period = int(n);
        start.weights = weights;
        single.burst_start(start);
      }
    }
    bool same = alone.size() == symbols.size();
    for (size_t k = 0; same && k < alone.size(); k++)
      same = alone[k].lane[a].i == symbols[k].lane[a].i && alone[k].lane[a].q == symbols[k].lane[a].q &&
             alone[k].lane[a].exponent == symbols[k].lane[a].exponent && alone[k].power[a] == symbols[k].power[a] &&
             alone[k].power[1 - a] == 0;
    check(same, std::string("lane ") + "AB"[a] + " does not depend on the other lane's samples");
  }
}

// Detector: per-antenna products, aligned to the largest scale in the mask
void test_detector_combine() {
  std::printf("detector combine of two antennas\n");
  const int A = lrx::ANTENNA_A, B = lrx::ANTENNA_B;
  int64_t zi = 0, zq = 0;
  // A: (1000, 0) e 2 against (2000, 0) e 1, t_A = 3. B: (0, 500) e 0 against (401, 0) e 1 shifted by 2, t_B = -1.
  // zi = 2000000 + (0 >>> 4), zq = 0 + (200500 >>> 4) = 12531
  const std::array<lrx::Lane, 2> symbol{lrx::Lane{2, 1000, 0}, lrx::Lane{0, 0, 500}};
  const std::array<lrx::Lane, 2> reference{lrx::Lane{1, 2000, 0}, lrx::Lane{1, 401, 0}};
  lrx::combine_products(symbol, reference, lrx::Weights{3, B, 2}, zi, zq);
  check(zi == 2000000 && zq == 12531, "worked example 2000000 and 12531");
  // the same with B negative: -200500 >>> 4 = -12532 (toward minus infinity)
  lrx::combine_products({lrx::Lane{2, 1000, 0}, lrx::Lane{0, 0, -500}}, reference, lrx::Weights{3, B, 2}, zi, zq);
  check(zi == 2000000 && zq == -12532, "negative term rounds toward minus infinity");
  // A shifted instead: t_A = 3 - 2 = 1, t_B = 1, T = 1, no alignment
  lrx::combine_products(symbol, reference, lrx::Weights{3, A, 2}, zi, zq);
  check(zi == 2000000 && zq == 200500, "A shifted by 2: both at scale 1, 2000000 and 200500");
  // B larger in scale: A (1000, 0) e 0 against (2000, 0) e 0, t_A = 0, B e 7 and 7, t_B = 14, T = 14
  lrx::combine_products({lrx::Lane{0, 1000, 0}, lrx::Lane{7, 3, 0}}, {lrx::Lane{0, 2000, 0}, lrx::Lane{7, 5, 0}},
                        lrx::Weights{3, B, 0}, zi, zq);
  check(zi == 15 + (2000000 >> 14) && zi == 137 && zq == 0, "A aligned down by 14: 15 + 122 = 137");
  // the antenna outside the mask adds nothing
  lrx::combine_products(symbol, reference, lrx::Weights{1, B, 0}, zi, zq);
  check(zi == 2000000 && zq == 0, "A alone: A's product");
  lrx::combine_products(symbol, reference, lrx::Weights{2, A, 0}, zi, zq);
  check(zi == 0 && zq == 200500, "B alone: B's product");
  // with A alone and no shift the product is release 1.0's, whatever the exponents
  std::mt19937 rng(47);
  bool same = true;
  for (int k = 0; k < 10000; k++) {
    auto lane = [&]() { return lrx::Lane{int(rng() % 8), int32_t(rng() % 65536) - 32768, int32_t(rng() % 65536) - 32768}; };
    const std::array<lrx::Lane, 2> s{lane(), lane()}, r{lane(), lane()};
    lrx::combine_products(s, r, lrx::Weights{1, A, 0}, zi, zq);
    same &= zi == int64_t(s[A].i) * r[A].i + int64_t(s[A].q) * r[A].q && zq == int64_t(s[A].q) * r[A].i - int64_t(s[A].i) * r[A].q;
  }
  check(same, "A alone gives the single-antenna product");

  // through the detector: the burst start symbol takes (16384, 0) with exponent 0 on both lanes, then each
  // antenna's previous symbol, stored also while the antenna is outside the mask
  lrx::Detector detector;
  lrx::Symbol first;
  first.burst_start = true;
  first.channel = 3;
  first.lane = {lrx::Lane{0, 0, 100}, lrx::Lane{1, 300, 0}};
  first.weights = lrx::Weights{1, A, 0};
  first.power = {1111, 2222};
  lrx::Decision d = detector.push(first);
  // zi = 0, zq = 100 * 16384 = 1638400 (22 bits), n = 4: x = 0, y = 102400
  check(d.diff_phase == lrx::cordic_angle(0, 102400), "burst start: A against (16384, 0)");
  check(d.power[A] == 1111 && d.power[B] == 2222 && d.weights == first.weights, "powers and weights pass through");
  lrx::Symbol next;
  next.channel = 3;
  next.lane = {lrx::Lane{1, 0, 100}, lrx::Lane{0, 0, 600}};
  next.weights = lrx::Weights{3, B, 1};
  d = detector.push(next);
  // A: (0, 100) e 1 against (0, 100) e 0: zi = 10000, zq = 0, t_A = 1
  // B: (0, 600) e 0 against (300, 0) e 1: zi = 0, zq = 180000, t_B = 0 + 1 - 1 = 0, aligned by 1: 90000
  // (10000, 90000) is 18 bits wide, n = 0
  check(d.diff_phase == lrx::cordic_angle(10000, 90000), "second symbol: B's stored reference joins with shift 1");

  // maximal-ratio behaviour: symbol errors of A alone, of two equal branches, and of a branch 4 octaves noisier
  // combined with and without its weight
  auto errors = [](double sigma_b, const lrx::Weights& weights) {
    std::mt19937 rng(61);
    std::normal_distribution<double> noise(0.0, 1.0);
    lrx::Detector detector;
    double phase = 0.2;
    int wrong = 0;
    for (int k = 0; k < 20000; k++) {
      const int dphase = k == 0 ? 0 : int(rng() % 8);
      phase += dphase * M_PI / 4;
      lrx::Symbol symbol;
      symbol.burst_start = k == 0;
      symbol.weights = weights;
      const double sigma[2] = {1300.0, sigma_b};
      for (int a = 0; a < 2; a++) {
        symbol.lane[a].i = int32_t(std::lround(8000 * std::cos(phase) + sigma[a] * noise(rng)));
        symbol.lane[a].q = int32_t(std::lround(8000 * std::sin(phase) + sigma[a] * noise(rng)));
      }
      // the sector of the differential angle itself, so that a slip of the frequency estimate does not count
      const lrx::Decision decision = detector.push(symbol);
      if (k > 0 && (((decision.diff_phase + 4096) & 0xFFFF) >> 13) != dphase) wrong++;
    }
    return wrong;
  };
  const int alone = errors(1300.0, lrx::Weights{1, A, 0});
  const int equal = errors(1300.0, lrx::Weights{3, B, 0});
  const int weighted = errors(5200.0, lrx::Weights{3, B, 4});
  const int unweighted = errors(5200.0, lrx::Weights{3, B, 0});
  std::printf("  symbol errors in 19999: A alone %d, two equal branches %d, B 12 dB noisier weighted %d, unweighted %d\n",
              alone, equal, weighted, unweighted);
  check(alone > 200 && equal * 4 < alone, "two equal branches cut the symbol errors by more than 4");
  check(weighted < unweighted && weighted <= alone, "the weight of a noisy branch keeps it from costing errors");
}

// The back end with two identical lanes decides exactly as with antenna A alone: equal floors give d = 0, the
// doubled window sums and products normalize to the same CORDIC inputs, and the record differs only in the
// weight bits and in antenna B's power
struct TwinRun {
  std::vector<lrx::Record> records;
  lrx::Trace trace;
};

TwinRun run_twin(const std::vector<std::array<lrx::Lane, 2>>& lanes, std::array<uint16_t, 2> antenna) {
  lrx::BackendConfig config;
  config.antenna_enable = antenna;
  lrx::Backend backend(config);
  backend.trace.keep = true;
  for (size_t n = 0; n < lanes.size(); n++) {
    lrx::CfSample sample;
    sample.channel = 0;
    sample.period = int(n & 255);
    sample.cycle = 1000 * n;
    sample.lane = lanes[n];
    backend.push(sample);
  }
  return TwinRun{backend.records, backend.trace};
}

void test_chain_twin_lanes() {
  std::printf("back end with two identical lanes\n");
  const int A = lrx::ANTENNA_A, B = lrx::ANTENNA_B;
  std::mt19937 rng(59);
  std::vector<uint8_t> payload(60);
  for (auto& byte : payload) byte = uint8_t(rng());
  const std::vector<int> dphases = frame_dphases(int(payload.size()), 3, 0x42, payload);

  // symbols shaped with the matched filter's own pulse at 4 samples per symbol, after 100 symbols of noise
  const int lead = 400, length = lead + 4 * int(dphases.size()) + 200;
  std::normal_distribution<double> noise(0.0, 8.0);
  std::vector<double> re(length), im(length);
  for (int n = 0; n < length; n++) {
    re[n] = noise(rng);
    im[n] = noise(rng);
  }
  double phase = 0.7;
  for (size_t k = 0; k < dphases.size(); k++) {
    phase += dphases[k] * M_PI / 4;
    for (int t = 0; t < lrx::MF_TAPS; t++) {
      const int n = lead + 4 * int(k) + t;
      re[n] += 600.0 * std::cos(phase) * lrx::MF_COEF[t] / lrx::MF_COEF[16];
      im[n] += 600.0 * std::sin(phase) * lrx::MF_COEF[t] / lrx::MF_COEF[16];
    }
  }
  std::vector<std::array<lrx::Lane, 2>> single(length), twins(length);
  for (int n = 0; n < length; n++) {
    const lrx::Lane lane{0, int32_t(std::clamp(std::lround(re[n]), -2048L, 2047L)),
                         int32_t(std::clamp(std::lround(im[n]), -2048L, 2047L))};
    single[n] = {lane, lrx::Lane{}};
    twins[n] = {lane, lane};
  }
  const TwinRun one = run_twin(single, {0xFFFF, 0});
  const TwinRun two = run_twin(twins, {0xFFFF, 0xFFFF});

  if (!check(one.records.size() == 1 && two.records.size() == 1, "one record from each run")) return;
  const auto& r1 = one.records[0].bytes;
  const auto& r2 = two.records[0].bytes;
  const lrx::RecordHeader h1 = lrx::parse_record_header(r1), h2 = lrx::parse_record_header(r2);
  check(h1.status == 0 && h1.failed_codewords == 0 && h1.length == 60 && h1.frame_type == 3 && h1.frame_sequence == 0x42 &&
            std::equal(payload.begin(), payload.end(), r1.begin() + 32),
        "antenna A alone receives the frame");
  check(r1[12] == 0x10 && r1[10] == 0x03 && h1.power[B] == 0 && h1.power[A] > 0, "A alone: mask A, no shift, power B 0");
  check(r2[12] == 0x30 && r2[10] == 0x83 && h2.weights == lrx::Weights{3, B, 0}, "twins: both, B shifted by 0");
  check(h2.power[A] == h1.power[A] && h2.power[B] == h1.power[A], "twins: both powers are antenna A's");
  bool rest_same = r1.size() == r2.size();
  for (size_t k = 0; rest_same && k < r1.size(); k++)
    if (k != 10 && k != 12 && k != 26 && k != 27) rest_same = r1[k] == r2[k];
  check(rest_same, "twins: every other record byte is the same");

  bool decisions_same = one.trace.decisions.size() == two.trace.decisions.size();
  for (size_t k = 0; decisions_same && k < one.trace.decisions.size(); k++) {
    const lrx::Decision& d1 = one.trace.decisions[k];
    const lrx::Decision& d2 = two.trace.decisions[k];
    decisions_same = d1.diff_phase == d2.diff_phase && d1.frequency == d2.frequency && d1.timing == d2.timing &&
                     d1.bits == d2.bits && d2.power[B] == d1.power[A];
  }
  check(decisions_same, "twins: every decision is antenna A's");
  bool lanes_same = one.trace.symbols.size() == two.trace.symbols.size();
  for (size_t k = 0; lanes_same && k < one.trace.symbols.size(); k++) {
    const lrx::Symbol& s2 = two.trace.symbols[k];
    lanes_same = same_lane(one.trace.symbols[k].lane[A], s2.lane[A]) && same_lane(s2.lane[A], s2.lane[B]) &&
                 same_lane(one.trace.symbols[k].lane[B], lrx::Lane{});
  }
  check(lanes_same, "twins: both symbol lanes are antenna A's, and a disabled B's symbols are zero");
}

// Erasure decoding

// Distance to the nearer sector edge written from the sector centre, as a check of the slicing arithmetic
void test_symbol_margin() {
  std::printf("symbol margin and side\n");
  const lrx::SectorDecision example = lrx::decide_sector(5000);
  check(example.sector == 1 && example.distance == 904 && !example.up && example.margin == 3,
        "c = 5000: sector 1, e = 904, up 0, margin 3");
  bool all = true;
  for (int c = -32768; c < 32768; c++) {
    const int sector = int(std::floor((c + 65536) / 8192.0 + 0.5)) & 7;
    int offset = int(lrx::wrap_signed(c - 8192 * sector, 16));  // -4096 to 4095 from the centre
    const bool up = offset >= 0;
    const int distance = 4096 - std::abs(offset);
    const lrx::SectorDecision d = lrx::decide_sector(c);
    all = all && d.sector == sector && d.up == up && d.distance == distance && d.margin == std::min(15, distance / 256);
  }
  check(all, "every angle: sector, side and margin from the distance to the nearer edge");
  bool weak = true;
  for (int s = 0; s < 8; s++)
    for (int up = 0; up < 2; up++) {
      const int other = lrx::SECTOR_TO_GRAY[(s + (up ? 1 : 7)) & 7];
      weak = weak && (lrx::SECTOR_TO_GRAY[s] ^ other) == 1 << lrx::weak_gray_bit(s, up);
    }
  check(weak, "the weak bit is the single Gray bit that crosses the nearer edge");
  check(lrx::weak_gray_bit(2, true) == 0, "sector 2 towards sector 3: weak bit b2");

  // the detector's decisions carry the margin of the angle that picks their sector
  lrx::Detector detector;
  std::mt19937 rng(77);
  bool carried = true;
  for (int k = 0; k < 4000; k++) {
    lrx::Symbol symbol;
    symbol.channel = k % 3;
    symbol.burst_start = k < 3;
    const double angle = 2.0 * M_PI * (rng() % 65536) / 65536.0;
    symbol.lane[lrx::ANTENNA_A] = lrx::Lane{0, int32_t(std::lround(30000 * std::cos(angle))),
                                            int32_t(std::lround(30000 * std::sin(angle)))};
    const lrx::Decision d = detector.push(symbol);
    const int corrected = int(lrx::wrap_signed(d.diff_phase - d.frequency, 16));
    const int sector = int(std::floor((corrected + 65536) / 8192.0 + 0.5)) & 7;
    const int offset = int(lrx::wrap_signed(corrected - 8192 * sector, 16));
    carried = carried && d.bits == lrx::SECTOR_TO_GRAY[sector] && d.margin_up == (offset >= 0) &&
              d.margin == std::min(15, (4096 - std::abs(offset)) / 256);
  }
  check(carried, "detector decisions carry margin and side of their corrected angle");
}

// Reliability of token bit k: the margin on the weak bit of the final sector, 15 on the others, 0 when unused
std::array<int, 3> expected_reliability(int sector, int margin, bool up, int count) {
  const int neighbour = lrx::SECTOR_TO_GRAY[(sector + (up ? 1 : 7)) & 7];
  const int weak = lrx::SECTOR_TO_GRAY[sector & 7] ^ neighbour;
  std::array<int, 3> reliability{};
  for (int k = 0; k < count; k++) reliability[k] = (weak >> (k + 3 - count)) & 1 ? margin : 15;
  return reliability;
}

void test_frame_sync_reliability() {
  std::printf("frame sync bit reliability\n");
  std::mt19937 rng(31);
  const int length = 260;
  std::vector<uint8_t> payload(length);
  for (auto& byte : payload) byte = uint8_t(rng());
  const std::vector<int> dphases = frame_dphases(length, 2, 0x17, payload);
  const int header_end = 3 + lrx::SYNC_LEN + 14;
  lrx::BackendConfig config;
  config.sync_threshold = 320;
  lrx::Backend backend(config);
  std::vector<lrx::FrameToken> tokens;
  lrx::FrameSyncEvents events;
  lrx::Decision first;
  first.burst_start = true;
  backend.frame_sync.push(first, tokens, events);
  std::vector<lrx::Decision> sent;
  int estimate = 3745 - 8192;
  for (size_t k = 0; k < dphases.size(); k++) {
    if (int(k) == header_end + 50) estimate = 3745;
    if (int(k) == header_end + 300) estimate = 3745 + 8192;
    const int spread = int(k) < header_end ? 600 : 7000;
    lrx::Decision d = decide(0, dphases[k], 3745 + int(rng() % spread) - spread / 2, estimate);
    const lrx::SectorDecision slice = lrx::decide_sector(int(lrx::wrap_signed(d.diff_phase - d.frequency, 16)));
    d.bits = lrx::SECTOR_TO_GRAY[slice.sector];
    d.margin = slice.margin;
    d.margin_up = slice.up;
    sent.push_back(d);
    events = lrx::FrameSyncEvents{};
    const size_t before = tokens.size();
    backend.frame_sync.push(d, tokens, events);
    for (size_t t = before; t < tokens.size(); t++) tokens[t].header.timing = int(k);  // which decision made it
  }
  int opens = 0, checked = 0, f_frame = 0;
  bool lock_ok = false, payload_ok = true, tail_zero = true;
  for (size_t t = 0; t < tokens.size(); t++) {
    const lrx::FrameToken& token = tokens[t];
    if (token.kind == lrx::FrameKind::Open) {
      opens++;
      f_frame = token.header.frequency;
      // the lock token: header symbol 13 decided again against f_frame from its fine phase
      const lrx::FrameToken& lock = tokens[t + 1];
      const lrx::Decision& d = sent[size_t(token.header.timing)];
      const int c = (64 * lrx::fine_phase(d.diff_phase) - f_frame) & 0xFFFF;
      const int o = (c + 4096) & 8191;
      const bool up = o >= 4096;
      const int e = up ? 8192 - o : o;
      const int sector = ((c + 4096) & 0xFFFF) >> 13;
      std::array<int, 3> want = expected_reliability(sector, std::min(15, e >> 8), up, 3);
      want[2] = 0;
      lock_ok = lock.kind == lrx::FrameKind::Bits && lock.bit_count == 2 && lock.reliability == want;
      t++;
      continue;
    }
    if (token.kind != lrx::FrameKind::Bits || !opens) continue;
    const lrx::Decision& d = sent[size_t(token.header.timing)];
    const int sector = (lrx::GRAY_TO_SECTOR[d.bits] - lrx::sector_error(f_frame, d.frequency)) & 7;
    payload_ok = payload_ok && token.reliability == expected_reliability(sector, d.margin, d.margin_up, token.bit_count);
    for (int k = token.bit_count; k < 3; k++) tail_zero = tail_zero && token.reliability[k] == 0;
    checked++;
  }
  check(opens == 1, "the frame locks");
  check(lock_ok, "lock token: symbol 13's re-decision gives the reliability of its two payload bits");
  check(payload_ok && checked > 600, "payload tokens: margin on the weak bit of the final sector, after k_sym moves");
  check(tail_zero, "reliability of unused bits is zero");
  bool weak_seen = false;
  for (const auto& token : tokens)
    for (int k = 0; k < token.bit_count; k++) weak_seen = weak_seen || (token.kind == lrx::FrameKind::Bits && token.reliability[k] < 8);
  check(weak_seen, "some payload bits are weak");

  const std::array<int, 3> example = expected_reliability(2, 5, true, 3);
  check(example == std::array<int, 3>{5, 15, 15}, "sector 2, margin 5, up: reliability {15, 15, 5} of bits 011");
}

// The list keeps the F least reliable bytes below T, earlier first among equals
std::vector<lrx::ErasureCandidate> reference_list(const std::vector<int>& reliability, int threshold, int max) {
  std::vector<std::pair<int, int>> below;
  for (int i = 0; i < int(reliability.size()); i++)
    if (reliability[i] < threshold) below.emplace_back(reliability[i], i);
  std::sort(below.begin(), below.end());
  std::vector<lrx::ErasureCandidate> list;
  for (int k = 0; k < std::min(int(below.size()), max); k++) list.push_back({below[k].second, below[k].first});
  return list;
}

bool same_list(const std::vector<lrx::ErasureCandidate>& a, const std::vector<lrx::ErasureCandidate>& b) {
  if (a.size() != b.size()) return false;
  for (size_t k = 0; k < a.size(); k++)
    if (a[k].index != b[k].index || a[k].reliability != b[k].reliability) return false;
  return true;
}

void test_candidate_list() {
  std::printf("erasure candidate list\n");
  std::vector<lrx::ErasureCandidate> list;
  for (const auto& byte : {lrx::ErasureCandidate{4, 6}, {9, 2}, {17, 6}})
    lrx::insert_candidate(list, byte, 8, 3);
  lrx::insert_candidate(list, {30, 2}, 8, 3);
  check(same_list(list, {{9, 2}, {30, 2}, {4, 6}}), "worked example: (9, 2), (30, 2), (4, 6), byte 17 dropped");
  lrx::insert_candidate(list, {31, 6}, 8, 3);
  check(same_list(list, {{9, 2}, {30, 2}, {4, 6}}), "a byte no less reliable than the last of a full list changes nothing");
  lrx::insert_candidate(list, {32, 8}, 8, 5);
  check(list.size() == 3, "a byte at the threshold is not a candidate");

  std::mt19937 rng(5);
  bool all = true;
  for (int trial = 0; trial < 3000; trial++) {
    const int n = 7 + int(rng() % 249);
    const int threshold = int(rng() % 16);
    const int max = 1 + int(rng() % 5);
    std::vector<int> reliability(n);
    for (auto& r : reliability) r = trial % 3 ? int(rng() % 16) : int(rng() % 3) * 4;
    list.clear();
    for (int i = 0; i < n; i++) lrx::insert_candidate(list, {i, reliability[i]}, threshold, max);
    all = all && same_list(list, reference_list(reliability, threshold, max));
  }
  check(all, "random codewords: the list holds the F least reliable bytes below T, earlier first");

  const lrx::ErasureConfig reset;
  check(reset.to_register() == 0x420 && !reset.enable && reset.threshold == 2 && reset.max == 4, "ERASURE_CTRL resets to 0x420");
  check(lrx::ErasureConfig::from_register(0x0F1).max == 1 && lrx::ErasureConfig::from_register(0x6F1).max == 5 &&
            lrx::ErasureConfig::from_register(0x7F1).max == 5 && lrx::ErasureConfig::from_register(0x3A1).max == 3,
        "MAX written 0 stores 1, above 5 stores 5");
  const lrx::ErasureConfig written = lrx::ErasureConfig::from_register(0x2B1);
  check(written.enable && written.threshold == 11 && written.max == 2, "ENABLE, THRESHOLD and MAX fields");
}

// Syndromes of a word, and the job of a word with its candidates
lrx::RsJob erasure_job(const std::vector<uint8_t>& received, const std::vector<int>& candidates, bool enable) {
  lrx::RsJob job;
  job.length = int(received.size());
  job.syndrome = lrx::rs_syndromes(received.data(), job.length);
  job.erasure_enable = enable;
  job.erasure_count = int(candidates.size());
  for (size_t k = 0; k < candidates.size(); k++) job.erasure_position[k] = uint8_t(candidates[k]);
  return job;
}

// Result fields that hold whatever the outcome
bool result_well_formed(const lrx::RsResult& r, int n) {
  if (r.failed && (r.count || r.errata)) return false;
  if (r.conflict && !r.failed) return false;
  if (r.count > (r.errata ? lrx::RS_PARITY - lrx::check_syndromes(n) : lrx::RS_T)) return false;
  for (int c = 1; c < r.count; c++)
    if (r.position[c] >= r.position[c - 1]) return false;
  for (int c = r.count; c < lrx::CORRECTIONS_MAX; c++)
    if (r.position[c] || r.value[c]) return false;
  for (int c = 0; c < r.count; c++)
    if (r.position[c] >= n || (!r.errata && !r.value[c])) return false;
  return true;
}

std::vector<uint8_t> apply(std::vector<uint8_t> word, const lrx::RsResult& r) {
  for (int c = 0; c < r.count; c++) word[r.position[c]] ^= r.value[c];
  return word;
}

std::vector<int> split_numbers(const std::string& text) {
  std::vector<int> out;
  if (text == "-") return out;
  std::stringstream in(text);
  std::string item;
  while (std::getline(in, item, ',')) out.push_back(std::stoi(item));
  return out;
}

void test_rs_erasure_vectors(const std::string& path) {
  std::printf("RS decoder, erasure vectors decoded by reedsolo\n");
  std::ifstream file(path);
  check(bool(file), "vector file " + path + " opens");
  std::string line;
  std::map<std::string, int> outcomes;
  int count = 0, errata_same = 0;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string label, hex, listed, outcome, corrected;
    int n = 0, enable = 0;
    fields >> label >> n >> enable >> hex >> listed >> outcome >> corrected;
    const std::vector<uint8_t> received = bytes_of(hex);
    const std::vector<int> candidates = split_numbers(listed);
    const lrx::RsResult r = lrx::rs_decode(erasure_job(received, candidates, enable != 0));
    std::string got = r.conflict ? "conflict" : r.failed ? "failed" : r.errata ? "errata" : r.count ? "plain" : "zero";
    bool same = got == outcome && result_well_formed(r, n);
    if (same && corrected != "-") same = apply(received, r) == bytes_of(corrected);
    if (same && outcome == "errata") {
      // every candidate the decoder took is a correction slot, zero when the byte was right
      const int f = std::min(int(candidates.size()), lrx::RS_PARITY - lrx::check_syndromes(n));
      for (int k = 0; k < f; k++) {
        bool listed_slot = false;
        for (int c = 0; c < r.count; c++) listed_slot |= r.position[c] == candidates[k];
        same = same && listed_slot;
      }
      errata_same += same;
    }
    check(same, "vector " + label + " n = " + std::to_string(n) + ": model " + got + ", reedsolo " + outcome);
    outcomes[label + " " + outcome]++;
    count++;
  }
  std::printf("  %d vectors, %d errata corrections equal to reedsolo's\n", count, errata_same);
  for (const auto& [key, number] : outcomes) std::printf("    %-32s %d\n", key.c_str(), number);
  check(count > 1000, "erasure vector file has vectors");
  check(errata_same >= 100, "errata corrections compared");
  for (const char* key : {"weight_seven conflict", "errata_on_candidates errata", "right_erasures plain",
                          "parity_erasures errata", "full_list failed", "disabled plain"})
    check(outcomes[key] > 0, std::string("vector outcome ") + key + " is present");
}

// A word of length n with `values` added on `positions`
std::vector<uint8_t> corrupted(std::mt19937& rng, int n, const std::vector<int>& positions, std::vector<uint8_t>* sent = nullptr) {
  std::vector<uint8_t> data(n - lrx::RS_PARITY);
  for (auto& b : data) b = uint8_t(rng());
  std::vector<uint8_t> word = lrx::rs_encode(data);
  if (sent) *sent = word;
  for (int p : positions) word[p] ^= uint8_t(1 + rng() % 255);
  return word;
}

// Codeword of length n nonzero exactly on seven positions: value 1 on the first, the other six solved from S = 0
std::vector<uint8_t> weight_seven(int n, const std::vector<int>& positions) {
  uint8_t m[6][7];
  for (int j = 0; j < 6; j++) {
    for (int k = 0; k < 6; k++) m[j][k] = lrx::gf::pow_alpha((n - 1 - positions[k + 1]) * j);
    m[j][6] = lrx::gf::pow_alpha((n - 1 - positions[0]) * j);
  }
  for (int col = 0; col < 6; col++) {
    int pivot = col;
    while (m[pivot][col] == 0) pivot++;
    std::swap(m[pivot], m[col]);
    const uint8_t inverse = lrx::gf::inv(m[col][col]);
    for (int k = 0; k < 7; k++) m[col][k] = lrx::gf::mul(m[col][k], inverse);
    for (int row = 0; row < 6; row++) {
      if (row == col || m[row][col] == 0) continue;
      const uint8_t factor = m[row][col];
      for (int k = 0; k < 7; k++) m[row][k] ^= lrx::gf::mul(factor, m[col][k]);
    }
  }
  std::vector<uint8_t> word(n, 0);
  word[positions[0]] = 1;
  for (int k = 0; k < 6; k++) word[positions[k + 1]] = m[k][6];
  return word;
}

void test_rs_errata_directed() {
  std::printf("RS decoder, errata decode directed cases\n");
  std::mt19937 rng(808);
  check(lrx::check_syndromes(7) == 3 && lrx::check_syndromes(12) == 3 && lrx::check_syndromes(13) == 2 &&
            lrx::check_syndromes(74) == 2 && lrx::check_syndromes(75) == 1 && lrx::check_syndromes(255) == 1,
        "M(n) bands 7-12, 13-74, 75-255");

  // four and five errors on the candidates, at M = 1
  for (int errors = 4; errors <= 5; errors++)
    for (int n : {75, 76, 150, 255}) {
      std::vector<int> positions;
      while (int(positions.size()) < errors) {
        const int p = int(rng() % n);
        if (std::find(positions.begin(), positions.end(), p) == positions.end()) positions.push_back(p);
      }
      std::vector<uint8_t> sent;
      const auto received = corrupted(rng, n, positions, &sent);
      const lrx::RsResult plain = lrx::rs_decode(erasure_job(received, positions, false));
      const lrx::RsResult r = lrx::rs_decode(erasure_job(received, positions, true));
      // beyond three errors the errors-only decode can still land on another codeword, and then the two conflict
      if (!plain.failed) {
        check(r.failed && r.conflict, "errors-only miscorrection against the errata decode is a conflict");
        continue;
      }
      check(!r.failed && r.errata && r.count == errors && apply(received, r) == sent && result_well_formed(r, n),
            std::to_string(errors) + " errors on the candidates corrected by the errata decode, n = " + std::to_string(n));
    }

  // the same five at n = 74 take only four candidates and fail; four at n = 74 are corrected
  {
    std::vector<int> positions = {3, 20, 41, 60, 70};
    std::vector<uint8_t> sent;
    auto received = corrupted(rng, 74, positions, &sent);
    check(lrx::rs_decode(erasure_job(received, positions, true)).failed, "n = 74: five errors, four candidates taken, failed");
    positions.pop_back();
    received = corrupted(rng, 74, positions, &sent);
    const lrx::RsResult r = lrx::rs_decode(erasure_job(received, positions, true));
    check(!r.failed && r.errata && apply(received, r) == sent, "n = 74: four errors on four candidates corrected");
    received = corrupted(rng, 12, {1, 5, 9}, &sent);
    const lrx::RsResult s = lrx::rs_decode(erasure_job(received, {1, 5, 9, 10, 11}, true));
    check(!s.failed && s.count == 3 && !s.errata, "n = 12: three errors on the first three candidates, errors-only wins");
    received = corrupted(rng, 13, {1, 5, 9, 12}, &sent);
    const lrx::RsResult t = lrx::rs_decode(erasure_job(received, {1, 5, 9, 12, 0}, true));
    check(!t.failed && t.errata && t.count == 4 && apply(received, t) == sent, "n = 13: four errors on four candidates");
  }

  // E1: two errors on reliable bytes and five right candidates spanning a weight-7 codeword
  int conflicts = 0;
  for (int trial = 0; trial < 40; trial++) {
    const int n = 75 + int(rng() % 181);
    std::vector<int> positions;
    while (positions.size() < 7) {
      const int p = int(rng() % n);
      if (std::find(positions.begin(), positions.end(), p) == positions.end()) positions.push_back(p);
    }
    const std::vector<uint8_t> shape = weight_seven(n, positions);
    const auto zero = lrx::rs_syndromes(shape.data(), n);
    bool weight = std::all_of(zero.begin(), zero.end(), [](uint8_t v) { return v == 0; });
    for (int i = 0; i < n; i++)
      weight = weight && (shape[i] != 0) == (std::find(positions.begin(), positions.end(), i) != positions.end());
    check(weight, "weight-7 codeword on the chosen positions");
    std::vector<uint8_t> sent;
    std::vector<uint8_t> received = corrupted(rng, n, {}, &sent);
    received[positions[0]] ^= shape[positions[0]];
    received[positions[1]] ^= shape[positions[1]];
    const std::vector<int> candidates(positions.begin() + 2, positions.end());
    lrx::RsDecodeDetail detail;
    const lrx::RsResult r = lrx::rs_decode(erasure_job(received, candidates, true), detail);
    check(detail.plain_ok && detail.errata_ok && detail.errata_length == 5, "E1: both decodes succeed");
    check(r.failed && r.conflict && r.count == 0 && !r.errata, "E1: failed with conflict set");
    const lrx::RsResult off = lrx::rs_decode(erasure_job(received, candidates, false));
    check(!off.failed && off.count == 2 && apply(received, off) == sent, "E1 with erasure decoding off: two errors corrected");
    conflicts += r.conflict;
  }
  check(conflicts == 40, "every E1 pattern conflicts");

  // an erased byte that was right, erasures on parity bytes
  {
    std::vector<uint8_t> sent;
    const auto received = corrupted(rng, 200, {10, 20, 30, 40}, &sent);
    const lrx::RsResult r = lrx::rs_decode(erasure_job(received, {10, 20, 30, 40, 100}, true));
    int zero_values = 0;
    for (int c = 0; c < r.count; c++) zero_values += r.value[c] == 0 && r.position[c] == 100;
    check(!r.failed && r.errata && r.count == 5 && zero_values == 1 && apply(received, r) == sent,
          "a right candidate is a zero-valued correction");
    const auto parity = corrupted(rng, 100, {94, 96, 99, 5}, &sent);
    const lrx::RsResult p = lrx::rs_decode(erasure_job(parity, {99, 94, 96}, true));
    check(!p.failed && p.errata && p.count == 4 && apply(parity, p) == sent, "erasures on parity bytes with one error");
  }

  // enable clear: the release 1.1 result, whatever the candidates
  bool same = true;
  for (int trial = 0; trial < 3000; trial++) {
    const int n = 7 + int(rng() % 249);
    std::vector<int> positions;
    const int errors = int(rng() % 6);
    while (int(positions.size()) < errors) {
      const int p = int(rng() % n);
      if (std::find(positions.begin(), positions.end(), p) == positions.end()) positions.push_back(p);
    }
    const auto received = corrupted(rng, n, positions);
    const lrx::RsResult off = lrx::rs_decode(erasure_job(received, positions, false));
    const lrx::RsResult none = lrx::rs_decode(erasure_job(received, {}, false));
    same = same && off.failed == none.failed && off.count == none.count && off.position == none.position &&
           off.value == none.value && !off.errata && !off.conflict && result_well_formed(off, n);
  }
  check(same, "erasure_enable clear ignores the candidates");
}

// A frame as frame tokens with a reliability per bit, bytes of the coded stream damaged and made weak
std::vector<lrx::FrameToken> erasure_frame(int channel, int length, const std::vector<uint8_t>& payload,
                                           const std::map<int, uint8_t>& damage, const std::map<int, int>& weak) {
  std::vector<uint8_t> coded;
  for (size_t start = 0; start < payload.size(); start += lrx::RS_K) {
    const size_t k = std::min<size_t>(lrx::RS_K, payload.size() - start);
    const auto cw = lrx::rs_encode(std::vector<uint8_t>(payload.begin() + start, payload.begin() + start + k));
    coded.insert(coded.end(), cw.begin(), cw.end());
  }
  for (const auto& [index, value] : damage) coded[index] ^= value;
  int state = lrx::scrambler_seed(1, 2);
  std::vector<int> bits, reliability;
  for (size_t i = 0; i < coded.size(); i++) {
    for (int b = 7; b >= 0; b--) {
      const int feedback = ((state >> 14) ^ (state >> 13)) & 1;
      state = ((state << 1) | feedback) & 0x7FFF;
      bits.push_back(((coded[i] >> b) & 1) ^ feedback);
      // one weak bit a byte is enough for the byte
      reliability.push_back(weak.count(int(i)) && b == 3 ? weak.at(int(i)) : 15);
    }
  }
  std::vector<lrx::FrameToken> tokens;
  lrx::FrameToken open;
  open.kind = lrx::FrameKind::Open;
  open.channel = channel;
  open.header.length = length;
  open.header.frame_type = 1;
  open.header.frame_sequence = 2;
  tokens.push_back(open);
  for (size_t k = 0; k < bits.size(); k += 3) {
    lrx::FrameToken t;
    t.kind = lrx::FrameKind::Bits;
    t.channel = channel;
    t.bit_count = int(std::min<size_t>(3, bits.size() - k));
    for (int b = 0; b < t.bit_count; b++) {
      t.bits = (t.bits << 1) | bits[k + b];
      t.reliability[t.bit_count - 1 - b] = reliability[k + b];
    }
    t.last = k + 3 >= bits.size();
    tokens.push_back(t);
  }
  return tokens;
}

void test_payload_erasures() {
  std::printf("payload unit with erasure candidates\n");
  std::mt19937 rng(99);
  const int length = 300;  // codewords of 255 and 57 bytes
  std::vector<uint8_t> payload(length);
  for (auto& b : payload) b = uint8_t(rng());
  // five errors on weak bytes of codeword 0, one weak right byte and a right byte below T in codeword 1
  const std::map<int, uint8_t> damage = {{3, 0x11}, {50, 0x22}, {100, 0x33}, {200, 0x44}, {252, 0x55}};
  std::map<int, int> weak = {{3, 1}, {50, 2}, {100, 2}, {200, 3}, {252, 0}, {120, 6}, {255 + 10, 1}, {255 + 30, 3}};

  auto run = [&](uint32_t erasure_ctrl, const std::vector<lrx::FrameToken>& tokens, lrx::Backend& backend) {
    backend.payload.keep_jobs = true;
    backend.set_erasure(lrx::ErasureConfig::from_register(erasure_ctrl));
    for (const auto& t : tokens) backend.push_frame_token(t);
  };
  const auto tokens = erasure_frame(4, length, payload, damage, weak);

  // disabled: no candidates, errors-only, release 1.1 record
  {
    lrx::Backend backend;
    run(0x540, tokens, backend);
    check(backend.payload.jobs.size() == 2 && !backend.payload.jobs[0].erasure_enable &&
              backend.payload.jobs[0].erasure_count == 0 && backend.payload.jobs[1].erasure_count == 0,
          "disabled: jobs carry no candidates");
    check(backend.records.size() == 1, "disabled: one record");
    if (backend.records.size() == 1) {
      const auto h = lrx::parse_record_header(backend.records[0].bytes);
      check(h.status == 8 && h.failed_codewords == 1 && h.corrected_bytes == 0, "disabled: codeword 0 fails, status 0x08");
    }
    check(backend.counters.errata_cw[4] == 0 && backend.counters.conflict[4] == 0 && backend.counters.failed_cw[4] == 1,
          "disabled: counters");
  }

  // enabled with T = 4 and F = 5
  {
    lrx::Backend backend;
    run(0x541, tokens, backend);
    const auto& jobs = backend.payload.jobs;
    check(jobs.size() == 2, "two jobs");
    if (jobs.size() == 2) {
      const std::array<uint8_t, 5> first = {252, 3, 50, 100, 200};
      check(jobs[0].erasure_enable && jobs[0].erasure_count == 5 && jobs[0].erasure_position == first,
            "codeword 0 candidates by reliability, then index");
      const std::array<uint8_t, 5> second = {10, 30, 0, 0, 0};
      check(jobs[1].erasure_count == 2 && jobs[1].erasure_position == second,
            "codeword 1 starts a new list, byte indices within the codeword");
      check(backend.payload.results[0].errata && backend.payload.results[0].count == 5, "codeword 0: errata correction");
    }
    check(backend.records.size() == 1, "enabled: one record");
    if (backend.records.size() == 1) {
      const auto& bytes = backend.records[0].bytes;
      const auto h = lrx::parse_record_header(bytes);
      check(h.status == 16 && h.failed_codewords == 0 && h.corrected_bytes == 5, "enabled: status 0x10, five corrected");
      check(std::equal(payload.begin(), payload.end(), bytes.begin() + 32), "enabled: payload as sent");
    }
    check(backend.counters.errata_cw[4] == 1 && backend.counters.failed_cw[4] == 0, "enabled: CNT_ERRATA_CW");
  }

  // F = 3 keeps the three least reliable, T = 2 keeps those below 2
  {
    lrx::Backend backend;
    run(0x351, tokens, backend);
    const std::array<uint8_t, 5> three = {252, 3, 50, 0, 0};
    check(backend.payload.jobs.size() == 2 && backend.payload.jobs[0].erasure_count == 3 &&
              backend.payload.jobs[0].erasure_position == three, "F = 3: the first three of the list");
    lrx::Backend low;
    run(0x521, tokens, low);
    const std::array<uint8_t, 5> two = {252, 3, 0, 0, 0};
    check(low.payload.jobs.size() == 2 && low.payload.jobs[0].erasure_count == 2 && low.payload.jobs[0].erasure_position == two &&
              low.payload.jobs[1].erasure_count == 1, "T = 2: bytes of reliability 0 and 1");
  }

  // a right weak byte among four errors: the zero correction is not counted
  {
    const std::map<int, uint8_t> four = {{3, 0x11}, {50, 0x22}, {100, 0x33}, {200, 0x44}};
    lrx::Backend backend;
    run(0x541, erasure_frame(4, length, payload, four, {{3, 1}, {50, 2}, {100, 2}, {200, 3}, {252, 0}}), backend);
    check(backend.records.size() == 1 && backend.payload.results.size() == 2 && backend.payload.results[0].count == 5,
          "right weak byte: five correction slots");
    if (backend.records.size() == 1) {
      const auto h = lrx::parse_record_header(backend.records[0].bytes);
      check(h.status == 16 && h.corrected_bytes == 4, "right weak byte: four bytes counted");
    }
  }

  // E1 in codeword 0: failed with conflict, status bits 3 and 5
  {
    std::vector<int> positions = {7, 77, 17, 27, 37, 47, 57};
    std::vector<uint8_t> coded_shape = weight_seven(255, positions);
    const std::map<int, uint8_t> two = {{7, coded_shape[7]}, {77, coded_shape[77]}};
    std::map<int, int> soft;
    for (int k = 2; k < 7; k++) soft[positions[k]] = 2;
    lrx::Backend backend;
    run(0x541, erasure_frame(4, length, payload, two, soft), backend);
    check(backend.payload.results.size() == 2 && backend.payload.results[0].conflict, "E1 in a frame: conflict");
    if (backend.records.size() == 1) {
      const auto h = lrx::parse_record_header(backend.records[0].bytes);
      check(h.status == (8 | 32) && h.failed_codewords == 1, "E1 in a frame: status 0x28, codeword 0 failed");
    }
    check(backend.counters.conflict[4] == 1 && backend.counters.failed_cw[4] == 1 && backend.counters.errata_cw[4] == 0,
          "E1 in a frame: CNT_CONFLICT and CNT_FAILED_CW");
  }

  // the setting is sampled at FRAME_OPEN, and an abort empties the list
  {
    lrx::Backend backend;
    backend.payload.keep_jobs = true;
    backend.set_erasure(lrx::ErasureConfig::from_register(0x541));
    for (size_t k = 0; k < tokens.size(); k++) {
      if (k == 5) backend.set_erasure(lrx::ErasureConfig::from_register(0x540));
      backend.push_frame_token(tokens[k]);
    }
    check(backend.payload.jobs.size() == 2 && backend.payload.jobs[0].erasure_enable && backend.payload.jobs[1].erasure_count == 2,
          "a write during the frame waits for the next FRAME_OPEN");
    lrx::Backend aborted;
    aborted.payload.keep_jobs = true;
    aborted.set_erasure(lrx::ErasureConfig::from_register(0x541));
    // weak bytes 3 and 50 of a frame cut short, then a clean frame on the same channel
    for (size_t k = 0; k < 200; k++) aborted.push_frame_token(tokens[k]);
    lrx::FrameToken abort;
    abort.kind = lrx::FrameKind::Abort;
    abort.channel = 4;
    aborted.push_frame_token(abort);
    for (const auto& t : erasure_frame(4, 100, std::vector<uint8_t>(payload.begin(), payload.begin() + 100), {}, {{90, 5}}))
      aborted.push_frame_token(t);
    check(aborted.payload.jobs.size() == 1 && aborted.payload.jobs[0].erasure_count == 0,
          "nothing crosses an abort, and a byte at T is no candidate");
    check(aborted.records.size() == 2, "aborted and clean records");
  }
}

// Interference canceller

namespace {

constexpr int VICTIM = 3;
constexpr int SOURCE = 4;

struct CancelRun {
  lrx::Canceller canceller;
  std::vector<lrx::CfSample> outputs;              // by period of the victim sample
  std::vector<lrx::CancelObservation> computes;    // by compute period
  std::vector<std::array<lrx::Lane, 2>> stored;    // output computed for the next period
};

lrx::Symbol ring_symbol(int position, int ready, const lrx::Lane& lane, bool squelch = true, bool start = false) {
  lrx::Symbol symbol;
  symbol.channel = SOURCE;
  symbol.burst_start = start;
  symbol.period = position;
  symbol.slip = 0;
  symbol.ready = ready;
  symbol.squelch = squelch;
  symbol.lane[lrx::ANTENNA_A] = lane;
  return symbol;
}

void victim_sample(CancelRun& run, int period, const lrx::Lane& a, const lrx::Lane& b = {}, uint16_t squelch = 0,
                   uint16_t frame = 0) {
  lrx::CfSample sample;
  sample.channel = VICTIM;
  sample.period = period & 255;
  sample.lane = {a, b};
  run.outputs.push_back(run.canceller.push(sample, squelch, frame));
  run.computes.push_back(run.canceller.last);
  run.stored.push_back(run.canceller.stored_output(VICTIM));
}

void pair_up(CancelRun& run, int step_fast, int source = SOURCE, uint16_t enable = (1 << VICTIM) | (1 << SOURCE)) {
  run.canceller.config.enable = 1 << VICTIM;
  run.canceller.config.source[VICTIM] = source;
  run.canceller.config.step_fast = step_fast;
  run.canceller.config.step_slow = 10;
  run.canceller.set_enable(enable);
}

// Symbol P (q 9, due from 63) is usable only in the compute of period 63, at tap 47, and symbol R (q 13, due
// from 67) meets the same tap in the compute of period 67. The victim input is (1000, 0) at exponent 0.
struct LearnCase {
  int step_fast = 0;
  lrx::Lane r_lane{1, 0, 8192};
  bool r_start = false;
  lrx::Lane input{0, 1000, 0};
  int odd_period = -1;  // a victim sample of this period gets odd_lane
  lrx::Lane odd_lane;
  uint32_t source_increment = 0;
  std::function<void(CancelRun&, int)> before;  // called ahead of the victim sample of each period
};

CancelRun learn(const LearnCase& c, int last = 80) {
  CancelRun run;
  run.canceller.config.phase_increment[SOURCE] = c.source_increment;
  pair_up(run, c.step_fast);
  lrx::Symbol p = ring_symbol(9, 63, lrx::Lane{0, 16384, 0});
  p.replay = true;
  run.canceller.push_symbol(p);
  run.canceller.push_symbol(ring_symbol(13, 67, c.r_lane, true, c.r_start));
  for (int t = 0; t <= last; t++) {
    if (c.before) c.before(run, t);
    victim_sample(run, t, t == c.odd_period ? c.odd_lane : c.input);
  }
  return run;
}

std::string lane_text(const lrx::Lane& lane) {
  return "(" + std::to_string(lane.exponent) + ", " + std::to_string(lane.i) + ", " + std::to_string(lane.q) + ")";
}

bool lane_is(const lrx::Lane& got, const lrx::Lane& expected, const std::string& what) {
  return check(same_lane(got, expected), what + ": " + lane_text(got) + ", expected " + lane_text(expected));
}

void test_canceller_learn() {
  std::printf("canceller, one tap learned and used\n");
  const int A = lrx::ANTENNA_A, B = lrx::ANTENNA_B;
  const lrx::Lane input{0, 1000, 0}, zero{}, half{1, 500, 0};
  const CancelRun run = learn(LearnCase{});

  // delay line: zeros until the sample of period 0 is read in the compute of period 47
  check(same_lane(run.outputs[0].lane[A], zero) && run.outputs[0].period == 0 && run.outputs[0].channel == VICTIM,
        "the first output after the enable is a zero sample of the arriving period");
  lane_is(run.stored[46][A], zero, "output of period 47 reads an unwritten entry");
  lane_is(run.stored[47][A], input, "output of period 48 is the input of period 0, passed");
  check(run.computes[0].cleared && run.computes[0].clear_cause == 1 && !run.computes[1].cleared,
        "the enable clear shows at the first compute only");
  check(run.computes[0].out_period == 1 && run.computes[47].out_period == 48, "a compute makes the next period");

  // compute 63: error (1000, 0) turned back by (32767, 25) gives (1000, -1), times 16384 and 2**6 at step 0
  const lrx::CancelObservation& first = run.computes[63];
  check(run.computes[62].usable == 0 && first.usable == 1 && first.replayed == 1, "P is due in period 63 only");
  check(first.cancelled[A] && first.cancelled[B] && first.referenced && !first.slow && !first.rise,
        "block 64 is cancelled on both antennas at the fast step");
  lane_is(run.stored[63][A], half, "zero taps: (1000, 0) leaves as (500, 0) at exponent 1");
  lane_is(run.stored[63][B], lrx::Lane{1, 0, 0}, "antenna B carries zero at exponent 1");
  for (int c = 64; c <= 66; c++) {
    check(run.computes[c].usable == 0 && run.computes[c].cancelled[A] && !run.computes[c].referenced,
          "computes 64 to 66: no usable symbol, still in the block's headroom mode");
    lane_is(run.stored[c][A], half, "computes 64 to 66 give (500, 0)");
  }

  // compute 67: tap (1048576000, -1048576) >>> 8 times (0, 8192) << 1 is (2**26, 250 * 2**28), so S = (0, 250)
  // and the rotated leakage (0, 250); d = (1000, -250) leaves as (500, -125)
  check(run.computes[67].usable == 1 && run.computes[67].replayed == 0, "R is due in period 67");
  lane_is(run.stored[67][A], lrx::Lane{1, 500, -125}, "the learned tap cancels (0, 250) from R");
  lane_is(run.outputs[68].lane[A], lrx::Lane{1, 500, -125}, "the output leaves with the next sample");
  lane_is(run.stored[67][B], lrx::Lane{1, 0, 0}, "antenna B learned nothing from a zero lane");
  check(run.canceller.saturated == 0, "no saturation");

  // reference flags of the periods that left
  const lrx::Canceller& canceller = run.canceller;
  check(canceller.reference(VICTIM, 64) && !canceller.reference(VICTIM, 65) && canceller.reference(VICTIM, 68) &&
            !canceller.reference(VICTIM, 63) && !canceller.reference(SOURCE, 64),
        "reference flags of periods 64 and 68 only");

  // block 80: no usable symbol at its start, so it passes
  check(!run.computes[79].cancelled[A] && !run.computes[79].cancelled[B], "block 80 is not cancelled");
  lane_is(run.stored[79][A], input, "block 80 passes the delayed sample");

  // step 5 instead: tap (32768000, -32768) gives S = (0, 8), L = (0, 8) and (500, -4)
  LearnCase slow;
  slow.step_fast = 5;
  lane_is(learn(slow).stored[67][A], lrx::Lane{1, 500, -4}, "step 5: output (500, -4)");

  // a phase difference of 28406 words a sample turns phi[31:20] to 1024 at compute 63 and 1089 at compute 67;
  // the error turns back to (-1, -1000), the tap is (-1048576, -1048576000), S = (250, 0), L = (-25, 249)
  LearnCase turned;
  turned.source_increment = 28406;
  lane_is(learn(turned).stored[67][A], lrx::Lane{1, 513, -124}, "rotated leakage, output (513, -124)");

  // a large symbol: S = (64, 63998), L = (15, 63996), Lm = (15, 32767), h = (493, -16383) saturates
  LearnCase large;
  large.r_lane = lrx::Lane{7, 0, 32767};
  const CancelRun saturated = learn(large);
  lane_is(saturated.stored[67][A], lrx::Lane{1, 493, -2048}, "saturated output (493, -2048)");
  check(saturated.computes[67].saturated && saturated.canceller.saturated == (1 << VICTIM) &&
            !saturated.computes[66].saturated,
        "the saturation is flagged in its compute and kept in the sticky bits");
}

void test_canceller_clears() {
  std::printf("canceller clears and ring\n");
  const int A = lrx::ANTENNA_A;
  const lrx::Lane half{1, 500, 0};

  // R is a burst start due in period 67: the taps are cleared ahead of that compute
  LearnCase start;
  start.r_start = true;
  const CancelRun burst = learn(start);
  check(!burst.computes[66].cleared && burst.computes[67].cleared && burst.computes[67].clear_cause == 4,
        "burst-start clear in the compute of its ready period");
  lane_is(burst.stored[67][A], half, "after the burst-start clear R meets a zero tap");
  bool once = true;
  for (int c = 68; c <= 80; c++) once &= !burst.computes[c].cleared;
  check(once, "the burst start clears once");

  // a retune of the source or the victim clears at the next compute, one of another channel does not
  for (const int channel : {SOURCE, VICTIM, 5}) {
    LearnCase retune;
    retune.before = [channel](CancelRun& run, int t) {
      if (t == 65) run.canceller.retune(channel);
    };
    const CancelRun run = learn(retune);
    const bool clears = channel != 5;
    check(run.computes[65].cleared == clears && (!clears || run.computes[65].clear_cause == 2) &&
              !run.computes[66].cleared && !run.computes[64].cleared,
          "retune of channel " + std::to_string(channel) + ": clear at compute 65 only when it is a party");
    lane_is(run.stored[67][A], clears ? half : lrx::Lane{1, 500, -125},
            "retune of channel " + std::to_string(channel) + ": output of period 68");
  }

  // R replaced by a token of its slot (q 77) that is out of the window
  LearnCase replaced;
  replaced.before = [](CancelRun& run, int t) {
    if (t == 60) run.canceller.push_symbol(ring_symbol(77, 0, lrx::Lane{0, 30000, 0}));
  };
  const CancelRun slot = learn(replaced);
  check(slot.computes[67].usable == 0, "slot 3 now holds q 77, out of the window");
  lane_is(slot.stored[67][A], half, "no leakage without R");

  // P replaced by an absent token at its own position: block 64 has nothing to cancel and passes
  LearnCase absent;
  absent.before = [](CancelRun& run, int t) {
    if (t == 60) run.canceller.push_symbol(ring_symbol(9, 63, lrx::Lane{0, 16384, 0}, false));
  };
  const CancelRun quiet = learn(absent);
  check(quiet.computes[63].usable == 0 && !quiet.computes[63].cancelled[A], "an absent symbol is not usable");
  lane_is(quiet.stored[63][A], lrx::Lane{0, 1000, 0}, "block 64 passes");
  lane_is(quiet.stored[67][A], lrx::Lane{0, 1000, 0}, "R alone does not cancel a passed block");
}

void test_canceller_passes() {
  std::printf("canceller bypass and exponent 7\n");
  const int A = lrx::ANTENNA_A, B = lrx::ANTENNA_B;

  // exponent 7 on antenna A: its block passes, antenna B is cancelled
  LearnCase loud;
  loud.input = lrx::Lane{7, 1000, 0};
  const CancelRun run = learn(loud);
  check(!run.computes[63].cancelled[A] && run.computes[63].cancelled[B] && run.computes[63].referenced,
        "exponent 7: A passes, B is cancelled and the output is referenced");
  lane_is(run.stored[63][A], lrx::Lane{7, 1000, 0}, "exponent 7 passes unchanged");
  lane_is(run.stored[67][A], lrx::Lane{7, 1000, 0}, "and learns nothing");

  // one sample at exponent 7 inside a cancelled block (read in compute 65) passes alone
  LearnCase odd;
  odd.odd_period = 18;
  odd.odd_lane = lrx::Lane{7, 1000, 0};
  const CancelRun one = learn(odd);
  check(!one.computes[65].cancelled[A] && one.computes[64].cancelled[A] && one.computes[66].cancelled[A],
        "only the exponent-7 sample leaves the headroom mode");
  lane_is(one.stored[65][A], lrx::Lane{7, 1000, 0}, "the exponent-7 sample passes");
  lane_is(one.stored[67][A], lrx::Lane{1, 500, -125}, "the rest of the block is still cancelled");

  // a victim named as its own source, whose source is disabled or is a victim itself, is a pure delay
  for (int variant = 0; variant < 4; variant++) {
    CancelRun bypass;
    if (variant == 0) pair_up(bypass, 0, VICTIM);
    if (variant == 1) pair_up(bypass, 0, SOURCE, 1 << VICTIM);
    if (variant == 2) {
      bypass.canceller.config.enable = (1 << VICTIM) | (1 << SOURCE);
      bypass.canceller.config.source[VICTIM] = SOURCE;
      bypass.canceller.config.source[SOURCE] = 5;
      bypass.canceller.set_enable((1 << VICTIM) | (1 << SOURCE) | (1 << 5));
    }
    if (variant == 3) pair_up(bypass, 0);
    for (int k = 0; k < 16; k++) {
      lrx::Symbol symbol = ring_symbol(9 + 4 * k, 0, lrx::Lane{0, 16384, 0});
      bypass.canceller.push_symbol(symbol);
      symbol.channel = VICTIM;
      bypass.canceller.push_symbol(symbol);
    }
    // the source of variant 3 goes down at period 50, and block 64 is the first decided without it
    const int from = variant == 3 ? 63 : 0;
    std::vector<std::array<lrx::Lane, 2>> input;
    bool same = true, none = true;
    for (int t = 0; t < 200; t++) {
      if (variant == 3 && t == 50) bypass.canceller.set_enable(1 << VICTIM);
      input.push_back({lrx::Lane{t % 3, 100 + t, -t}, lrx::Lane{(t / 7) % 8, 7 - t, t % 11}});
      victim_sample(bypass, t, input[t][A], input[t][B]);
      const std::array<lrx::Lane, 2> expected = t >= lrx::CANCEL_DELAY ? input[t - lrx::CANCEL_DELAY]
                                                                        : std::array<lrx::Lane, 2>{};
      if (t > from)
        same &= same_lane(bypass.outputs[t].lane[A], expected[A]) && same_lane(bypass.outputs[t].lane[B], expected[B]);
      if (t >= from)
        none &= bypass.computes[t].usable == 0 && !bypass.computes[t].cancelled[A] && !bypass.computes[t].referenced;
    }
    const std::string name[] = {"own source", "disabled source", "source that is a victim", "source disabled later"};
    check(same, name[variant] + ": every output is the input of 48 periods before, zero before that");
    check(none, name[variant] + ": nothing usable, nothing cancelled");
    check(bypass.canceller.victims() == (variant == 2 ? (1 << VICTIM) | (1 << SOURCE) : 1 << VICTIM),
          name[variant] + ": victims mask");
  }

  // a channel that is not a victim passes in the same call and writes no reference flag
  lrx::Canceller canceller;
  lrx::CfSample sample;
  sample.channel = 7;
  sample.period = 12;
  sample.lane = {lrx::Lane{2, 5, -6}, lrx::Lane{1, 3, 4}};
  canceller.set_enable(0xFFFF);
  const lrx::CfSample out = canceller.push(sample, 0xFFFF, 0xFFFF);
  check(!canceller.last.computed && same_lane(out.lane[A], sample.lane[A]) && same_lane(out.lane[B], sample.lane[B]) &&
            out.period == 12 && out.channel == 7 && canceller.victims() == 0,
        "no victim: the sample passes unchanged");

  // the settings are latched at the enable
  CancelRun latched;
  pair_up(latched, 0);
  latched.canceller.config.enable = 0;
  latched.canceller.config.source[VICTIM] = 9;
  victim_sample(latched, 0, lrx::Lane{});
  check(latched.canceller.victims() == (1 << VICTIM) && latched.computes[0].computed,
        "a later CANCEL_CTRL waits for the next enable");
  latched.canceller.set_enable(1 << SOURCE);
  check(latched.canceller.victims() == 0, "a disabled channel is not a victim");
}

void test_canceller_rise() {
  std::printf("canceller rise detector and step\n");
  // after 64 zero samples, a jump to p on one sample: s = 4p and f = 4p >>> 6, so it fires when
  // p >>> 2 > ((4p >>> 6) >>> 4) + 768, which holds for p = 3124 (781 > 780) and not for p = 3120 (780)
  const lrx::Lane below{0, 62, 32}, above{0, 70, 6};
  check(lrx::log_power(62, 32, 0) == 3120 && lrx::log_power(70, 6, 0) == 3124, "log powers 3120 and 3124");
  for (const int jump : {63, 64}) {
    for (const bool high : {false, true}) {
      CancelRun run;
      pair_up(run, 5);
      for (int t = 0; t < 200; t++) victim_sample(run, t, t == jump ? (high ? above : below) : lrx::Lane{});
      int rises = 0, first_rise = -1, slow_from = -1, slow_to = -1;
      for (int t = 0; t < 200; t++) {
        if (run.computes[t].rise && first_rise < 0) first_rise = t;
        rises += run.computes[t].rise;
        if (run.computes[t].slow && slow_from < 0) slow_from = t;
        if (run.computes[t].slow) slow_to = t;
      }
      const std::string name = "jump to " + std::to_string(high ? 3124 : 3120) + " at sample " + std::to_string(jump);
      if (jump == 64 && high) {
        check(rises == 1 && first_rise == 64, name + ": one rise, at the jump");
        check(slow_from == 64 && slow_to == 64 + lrx::CANCEL_RISE_HOLD - 1, name + ": slow step for 80 computes");
      } else {
        check(rises == 0 && slow_from < 0, name + ": no rise");
      }
    }
  }

  // the victim's own acquisition or frame activity selects the slow step, another channel's does not
  CancelRun run;
  pair_up(run, 5);
  victim_sample(run, 0, lrx::Lane{}, lrx::Lane{}, 0xFFFF & ~(1 << VICTIM), 0xFFFF & ~(1 << VICTIM));
  victim_sample(run, 1, lrx::Lane{}, lrx::Lane{}, 0, 1 << VICTIM);
  victim_sample(run, 2, lrx::Lane{}, lrx::Lane{}, 0, 0);
  victim_sample(run, 3, lrx::Lane{}, lrx::Lane{}, 1 << VICTIM, 0);
  // the acquisition holds the slow step for 16 more computes
  for (int k = 4; k < 4 + lrx::CANCEL_ACQUIRE_HOLD + 1; k++) victim_sample(run, k, lrx::Lane{}, lrx::Lane{}, 0, 0);
  bool held = true;
  for (int k = 3; k < 4 + lrx::CANCEL_ACQUIRE_HOLD; k++) held = held && run.computes[k].slow;
  check(!run.computes[0].slow && run.computes[1].slow && !run.computes[2].slow && held &&
            !run.computes[4 + lrx::CANCEL_ACQUIRE_HOLD].slow,
        "acquisition and frame flags, and the acquisition held for 16 computes");
}

void test_timing_canceller_fields() {
  std::printf("timing unit fields for the canceller\n");
  // a symbol rate of 4.01 samples makes the interpolator slip, and the squelch flags follow a pattern
  lrx::Timing timing;
  std::vector<lrx::Symbol> symbols;
  auto squelch_of = [](int64_t n) { return (n / 5) % 3 != 0; };
  std::vector<int64_t> period_of_symbol;
  for (int64_t n = 0; n < 2400; n++) {
    lrx::MfSample sample;
    sample.channel = 6;
    sample.period = int(n & 255);
    const double envelope = 2000 + 1500 * std::cos(2 * M_PI * (n - 0.4) / 4.01);
    sample.lane[lrx::ANTENNA_A] = lrx::Lane{1, int32_t(envelope * std::cos(0.02 * n)), int32_t(envelope * std::sin(0.02 * n))};
    timing.push(sample, symbols, squelch_of(n - 1));
    if (n == 30) {
      lrx::BurstStart start;
      start.channel = 6;
      start.period = int(n & 255);
      timing.burst_start(start);
    }
  }
  if (!check(symbols.size() > 500 && symbols[0].burst_start, "one burst of symbols")) return;

  // positions relative to the burst start P0 = 30, unwrapped from the 8-bit periods
  const int64_t p0 = 30, acquired = p0 + 96;
  int64_t base = p0 + int(lrx::wrap_signed(symbols[0].period - p0, 8));
  int64_t net = 0;
  bool slips_right = true, ready_right = true, squelch_right = true, grid = true, prefix = true;
  int moved = 0, replayed = 0;
  for (size_t k = 0; k < symbols.size(); k++) {
    const lrx::Symbol& s = symbols[k];
    if (k > 0) {
      const int step = (s.period - symbols[k - 1].period) & 255;
      base += step;
      net += step - 4;
      moved += step != 4;
      grid &= ((s.period - s.slip) & 255) == ((symbols[k - 1].period - symbols[k - 1].slip + 4) & 255);
    }
    slips_right &= s.slip == int(lrx::wrap_signed(net, 8));
    const bool replay = base + lrx::CANCEL_READY_LAG < acquired + lrx::CANCEL_REPLAY_WAIT;
    ready_right &= s.replay == replay &&
                   s.ready == int((replay ? acquired + lrx::CANCEL_REPLAY_WAIT : base + lrx::CANCEL_READY_LAG) & 255);
    prefix &= !s.replay || k == 0 || symbols[k - 1].replay;
    replayed += s.replay;
    // the flag stored with the sample of period b + 2 is the state left by the sample before it
    squelch_right &= s.squelch == squelch_of(base + 1);
  }
  check(moved >= 2, "the interpolator slipped or stuffed (" + std::to_string(moved) + " times)");
  check(slips_right, "slip is the wrapped net count of base steps other than 4");
  check(grid, "the nominal position b - slip steps by 4");
  check(ready_right && prefix && replayed > 20 && replayed < 30,
        "ready and replay from A + K = P0 + 104 (" + std::to_string(replayed) + " replayed)");
  check(squelch_right, "squelch of the last support sample");
}

void test_frame_sync_reference() {
  std::printf("frame sync reference flag and victim time stamps\n");
  const int data_dphases[32] = {0, 0, 0, 1, 1, 0, 4, 6, 4, 2, 4, 5, 6, 7, 6, 1, 1, 4, 5, 0, 5, 1, 1, 7, 5, 0, 1, 1, 6, 5, 4, 4};
  std::vector<int> dphases = {0, 0, 0};
  for (int i = 0; i < lrx::SYNC_LEN; i++) dphases.push_back(lrx::SYNC_WORD[i]);
  for (int d : data_dphases) dphases.push_back(d);

  // unreferenced is the index into dphases of the one decision without the flag, -1 for none
  auto run = [&](int unreferenced, bool victim, lrx::Backend& backend) {
    backend.frame_sync.station_time(17, 123456789);
    backend.frame_sync.station_time((17 - lrx::CANCEL_DELAY) & 255, 987654321);
    backend.frame_sync.delayed = victim ? 1 : 0;
    std::vector<lrx::FrameToken> tokens;
    lrx::FrameSyncEvents events;
    lrx::Decision first;
    first.burst_start = true;
    first.period = 1;
    backend.frame_sync.push(first, tokens, events, true);
    for (size_t k = 0; k < dphases.size(); k++) {
      lrx::Decision d;
      d.period = 17;
      d.bits = lrx::SECTOR_TO_GRAY[dphases[k]];
      d.diff_phase = int(lrx::wrap_signed(dphases[k] * 8192, 16));
      backend.frame_sync.push(d, tokens, events, int(k) != unreferenced);
    }
    for (const auto& t : tokens) backend.push_frame_token(t);
    return tokens;
  };
  const struct {
    int unreferenced;
    bool expected;
    const char* name;
  } cases[] = {{-1, true, "every decision referenced"},
               {2, true, "a ramp symbol unreferenced"},
               {3, false, "the first sync symbol unreferenced"},
               {18, false, "the last sync symbol unreferenced"},
               {19, true, "a data symbol unreferenced"}};
  for (const auto& c : cases) {
    lrx::BackendConfig config;
    config.sync_threshold = 320;
    lrx::Backend backend(config);
    const auto tokens = run(c.unreferenced, false, backend);
    bool found = false;
    for (const auto& t : tokens)
      if (t.kind == lrx::FrameKind::Open) found = t.header.reference == c.expected && t.header.time_stamp == 123456789;
    check(found, std::string(c.name) + ": header reference flag");
    check(backend.records.size() == 1 && ((backend.records[0].bytes[13] >> 6) & 1) == int(c.expected),
          std::string(c.name) + ": record status bit 6");
  }
  lrx::BackendConfig config;
  config.sync_threshold = 320;
  lrx::Backend backend(config);
  bool delayed = false;
  for (const auto& t : run(-1, true, backend))
    if (t.kind == lrx::FrameKind::Open) delayed = t.header.time_stamp == 987654321;
  check(delayed, "a victim's time stamp is the ring entry 48 periods before the candidate's");
}

void test_backend_victim_delay() {
  std::printf("back end with a victim that cancels nothing\n");
  // a frame on channel 3; run A has no victim and 48 zero periods ahead of the stream, run B makes channel 3 its
  // own source, which delays the same stream by 48 periods
  std::mt19937 rng(61);
  std::vector<uint8_t> payload(40);
  for (auto& byte : payload) byte = uint8_t(rng());
  const std::vector<int> dphases = frame_dphases(int(payload.size()), 2, 0x21, payload);
  const int lead = 400, length = lead + 4 * int(dphases.size()) + 200;
  std::normal_distribution<double> noise(0.0, 8.0);
  std::vector<double> re(length), im(length);
  for (int n = 0; n < length; n++) {
    re[n] = noise(rng);
    im[n] = noise(rng);
  }
  double phase = 0.3;
  for (size_t k = 0; k < dphases.size(); k++) {
    phase += dphases[k] * M_PI / 4;
    for (int t = 0; t < lrx::MF_TAPS; t++) {
      const int n = lead + 4 * int(k) + t;
      re[n] += 600.0 * std::cos(phase) * lrx::MF_COEF[t] / lrx::MF_COEF[16];
      im[n] += 600.0 * std::sin(phase) * lrx::MF_COEF[t] / lrx::MF_COEF[16];
    }
  }
  std::vector<lrx::Lane> stream(length);
  for (int n = 0; n < length; n++)
    stream[n] = lrx::Lane{0, int32_t(std::clamp(std::lround(re[n]), -2048L, 2047L)),
                          int32_t(std::clamp(std::lround(im[n]), -2048L, 2047L))};

  auto run = [&](bool victim) {
    lrx::BackendConfig config;
    config.enable = 1 << VICTIM;
    if (victim) {
      config.cancel.enable = 1 << VICTIM;
      config.cancel.source[VICTIM] = VICTIM;
    }
    lrx::Backend backend(config);
    for (int n = 0; n < length + lrx::CANCEL_DELAY; n++) {
      lrx::CfSample sample;
      sample.channel = VICTIM;
      sample.period = n & 255;
      sample.cycle = 1000 * uint64_t(n);
      const int index = victim ? n : n - lrx::CANCEL_DELAY;
      if (index >= 0 && index < length) sample.lane[lrx::ANTENNA_A] = stream[index];
      backend.push(sample);
    }
    return backend.records;
  };
  const auto plain = run(false);
  const auto delayed = run(true);
  if (!check(plain.size() == 1 && delayed.size() == 1, "one record from each run")) return;
  const lrx::RecordHeader h1 = lrx::parse_record_header(plain[0].bytes);
  const lrx::RecordHeader h2 = lrx::parse_record_header(delayed[0].bytes);
  check(h1.failed_codewords == 0 && std::equal(payload.begin(), payload.end(), plain[0].bytes.begin() + 32),
        "the frame is received");
  check(h2.time_stamp + 1000 * lrx::CANCEL_DELAY == h1.time_stamp,
        "the victim's time stamp is that of the same air time, 48 periods earlier in the ring");
  bool rest_same = plain[0].bytes.size() == delayed[0].bytes.size();
  for (size_t k = 8; rest_same && k < plain[0].bytes.size(); k++) rest_same = plain[0].bytes[k] == delayed[0].bytes[k];
  check(rest_same && (h2.status & 0x40) == 0, "every other record byte is the same, status bit 6 clear");
}

}  // namespace

int main(int argc, char** argv) {
  const std::string vectors = argc > 1 ? argv[1] : "dv/tests/cases/rs_vectors.txt";
  const std::string registers = argc > 2 ? argv[2] : "rtl/pkg/lrx_regs_pkg.sv";
  const std::string erasure_vectors = argc > 3 ? argv[3] : "dv/tests/cases/rs_vectors_erasure.txt";
  test_frame_coding();
  test_rs_random();
  test_rs_collapsed_locator();
  test_rs_vectors(vectors);
  test_input_check();
  test_frontend_two_lanes();
  test_station_time();
  test_log_power();
  test_timing_arithmetic();
  test_cordic();
  test_detector_rules();
  test_worked_example();
  test_beat_layout();
  test_register_defaults(registers);
  test_burst_warm_up();
  test_burst_calm_spell();
  test_burst_bridge();
  test_branch_moves();
  test_header_columns();
  test_header_decision_random();
  test_header_decision_frames();
  test_strong_gate();
  test_burst_start_rules();
  test_frame_sync_header_due();
  test_record_sequence();
  test_weight_table();
  test_burst_two_antennas();
  test_timing_combine();
  test_running_power();
  test_timing_two_lanes();
  test_detector_combine();
  test_chain_twin_lanes();
  test_symbol_margin();
  test_frame_sync_reliability();
  test_candidate_list();
  test_rs_erasure_vectors(erasure_vectors);
  test_rs_errata_directed();
  test_payload_erasures();
  test_canceller_learn();
  test_canceller_clears();
  test_canceller_passes();
  test_canceller_rise();
  test_timing_canceller_fields();
  test_frame_sync_reference();
  test_backend_victim_delay();
  std::printf("%d checks, %d failed\n", checks, failures);
  if (failures) {
    std::printf("FAIL: %d model unit checks failed\n", failures);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
