// RS decoder unit test: jobs from the reference encoder, checked against the injected errors

#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "Vlrx_rs_decoder.h"
#include "gf256.h"
#include "verilated.h"

namespace {

enum class Expect { kExact, kMustFail, kFailOrValid };

struct Job {
  int channel = 0;
  int half = 0;
  int final_codeword = 0;
  std::vector<uint8_t> received;
  std::map<int, uint8_t> errors;  // position -> value, for kExact
  Expect expect = Expect::kExact;
  std::string label;
};

struct Stats {
  int checked = 0;
  int corrected = 0;
  int failed_as_expected = 0;
  int beyond_failed = 0;
  int beyond_miscorrected = 0;
  int errors = 0;
};

std::mt19937_64 rng(0x5eed0001u);

int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

std::vector<uint8_t> random_bytes(int count) {
  std::vector<uint8_t> v(count);
  for (auto& b : v) b = static_cast<uint8_t>(rand_int(0, 255));
  return v;
}

Job make_job(int n, int error_count, Expect expect, const std::string& label) {
  Job job;
  job.received = gf256::encode(random_bytes(n - gf256::kParity));
  std::set<int> positions;
  while (static_cast<int>(positions.size()) < error_count) positions.insert(rand_int(0, n - 1));
  for (int p : positions) {
    uint8_t v = static_cast<uint8_t>(rand_int(1, 255));
    job.received[p] ^= v;
    job.errors[p] = v;
  }
  job.expect = expect;
  job.label = label;
  return job;
}

// Four errors whose values make S3 = S4 = S5 = 0
bool make_four_error_job(int n, Job& job) {
  const gf256::Field& f = gf256::field();
  std::set<int> chosen;
  while (chosen.size() < 4) chosen.insert(rand_int(0, n - 1));
  std::vector<int> pos(chosen.begin(), chosen.end());
  std::vector<uint8_t> x(4);
  for (int i = 0; i < 4; i++) x[i] = f.pow_alpha(n - 1 - pos[i]);
  uint8_t y0 = static_cast<uint8_t>(rand_int(1, 255));
  std::vector<std::vector<uint8_t>> m(3, std::vector<uint8_t>(4));
  for (int row = 0; row < 3; row++) {
    int j = row + 3;
    for (int c = 0; c < 3; c++) m[row][c] = f.pow_alpha(f.log[x[c + 1]] * j);
    m[row][3] = f.mul(y0, f.pow_alpha(f.log[x[0]] * j));
  }
  std::vector<uint8_t> y;
  if (!gf256::solve(m, y)) return false;
  if (y[0] == 0 || y[1] == 0 || y[2] == 0) return false;
  job.received = gf256::encode(random_bytes(n - gf256::kParity));
  job.received[pos[0]] ^= y0;
  for (int i = 0; i < 3; i++) job.received[pos[i + 1]] ^= y[i];
  std::vector<uint8_t> s = gf256::syndromes(job.received);
  if (s[3] || s[4] || s[5]) return false;
  job.expect = Expect::kMustFail;
  job.label = "four errors, S3 = S4 = S5 = 0";
  return true;
}

std::vector<Job> load_vectors(const std::string& path, Stats& stats) {
  std::vector<Job> jobs;
  std::ifstream in(path);
  if (!in) {
    std::printf("FAIL: cannot open %s\n", path.c_str());
    std::exit(1);
  }
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    int n = 0;
    int count = 0;
    std::string hex;
    fields >> n >> count >> hex;
    Job job;
    for (int i = 0; i < n; i++) job.received.push_back(static_cast<uint8_t>(std::stoi(hex.substr(2 * i, 2), nullptr, 16)));
    // Cross-check of our encoder against the independent one
    std::vector<uint8_t> data(job.received.begin(), job.received.end() - gf256::kParity);
    if (gf256::encode(data) != job.received) {
      std::printf("ERROR: reference encoder differs from the vector file at n = %d\n", n);
      stats.errors++;
    }
    for (int e = 0; e < count; e++) {
      std::string pair;
      fields >> pair;
      int p = std::stoi(pair.substr(0, pair.find(':')));
      int v = std::stoi(pair.substr(pair.find(':') + 1));
      job.received[p] ^= static_cast<uint8_t>(v);
      job.errors[p] = static_cast<uint8_t>(v);
    }
    job.expect = Expect::kExact;
    job.label = "reedsolo vector";
    jobs.push_back(job);
  }
  return jobs;
}

uint64_t pack_job(const Job& job) {
  std::vector<uint8_t> s = gf256::syndromes(job.received);
  uint64_t word = 0;
  word |= static_cast<uint64_t>(job.channel & 0xF) << 58;
  word |= static_cast<uint64_t>(job.half & 1) << 57;
  word |= static_cast<uint64_t>(job.final_codeword & 1) << 56;
  word |= static_cast<uint64_t>(job.received.size() & 0xFF) << 48;
  for (int j = 0; j < gf256::kParity; j++) word |= static_cast<uint64_t>(s[j]) << (8 * j);
  return word;
}

struct Result {
  int channel, half, final_codeword, failed, count;
  int position[3];
  int value[3];
};

Result unpack_result(uint64_t word) {
  Result r{};
  r.channel = (word >> 53) & 0xF;
  r.half = (word >> 52) & 1;
  r.final_codeword = (word >> 51) & 1;
  r.failed = (word >> 50) & 1;
  r.count = (word >> 48) & 3;
  for (int s = 0; s < 3; s++) {
    r.position[s] = (word >> (24 + 8 * s)) & 0xFF;
    r.value[s] = (word >> (8 * s)) & 0xFF;
  }
  return r;
}

void check_result(const Job& job, const Result& r, Stats& stats) {
  stats.checked++;
  auto fail = [&](const char* what) {
    stats.errors++;
    if (stats.errors <= 20)
      std::printf("ERROR: %s (%s, n = %zu, %zu errors): failed %d count %d pos %d %d %d val %d %d %d\n", what,
                  job.label.c_str(), job.received.size(), job.errors.size(), r.failed, r.count, r.position[0],
                  r.position[1], r.position[2], r.value[0], r.value[1], r.value[2]);
  };
  if (r.channel != job.channel || r.half != job.half || r.final_codeword != job.final_codeword) {
    fail("tags out of order");
    return;
  }
  for (int s = r.failed ? 0 : r.count; s < 3; s++) {
    if (r.position[s] || r.value[s]) fail("unused slot not zero");
  }
  if (r.failed && r.count) fail("failed result with corrections");
  // Slots in decreasing byte index
  for (int s = 1; s < r.count; s++) {
    if (r.position[s] >= r.position[s - 1]) fail("slots not in decreasing position");
  }
  switch (job.expect) {
    case Expect::kExact: {
      if (r.failed) {
        fail("correctable word reported failed");
        return;
      }
      std::map<int, uint8_t> got;
      for (int s = 0; s < r.count; s++) got[r.position[s]] = static_cast<uint8_t>(r.value[s]);
      if (got != job.errors) {
        fail("corrections differ from the injected errors");
        return;
      }
      stats.corrected++;
      break;
    }
    case Expect::kMustFail:
      if (!r.failed) {
        fail("pattern that must fail was not flagged");
        return;
      }
      stats.failed_as_expected++;
      break;
    case Expect::kFailOrValid: {
      if (r.failed) {
        stats.beyond_failed++;
        break;
      }
      std::vector<uint8_t> word = job.received;
      for (int s = 0; s < r.count; s++) {
        if (r.position[s] >= static_cast<int>(word.size())) {
          fail("correction outside the codeword");
          return;
        }
        word[r.position[s]] ^= static_cast<uint8_t>(r.value[s]);
      }
      for (uint8_t s : gf256::syndromes(word)) {
        if (s) {
          fail("reported good but the corrected word is not a codeword");
          return;
        }
      }
      if (r.count == 0) fail("nonzero syndromes reported good without corrections");
      stats.beyond_miscorrected++;
      break;
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vlrx_rs_decoder>(context.get());
  Stats stats;

  const char* vectors = "dv/tests/cases/rs_vectors.txt";
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+vectors=", 0) == 0) vectors = argv[i] + 9;
  }

  // Job list, phases of traffic
  std::vector<Job> jobs = load_vectors(vectors, stats);
  for (int i = 0; i < 600; i++) jobs.push_back(make_job(rand_int(7, 255), rand_int(0, 3), Expect::kExact, "random 0..3"));
  for (int i = 0; i < 100; i++) jobs.push_back(make_job(rand_int(7, 30), 3, Expect::kExact, "short, three errors"));
  for (int i = 0; i < 100; i++) jobs.push_back(make_job(rand_int(7, 30), 4, Expect::kFailOrValid, "short, four errors"));
  int four_made = 0;
  while (four_made < 200) {
    Job job;
    if (make_four_error_job(rand_int(7, 255), job)) {
      jobs.push_back(job);
      four_made++;
    }
  }
  for (int i = 0; i < 600; i++) jobs.push_back(make_job(rand_int(7, 255), rand_int(4, 6), Expect::kFailOrValid, "random 4..6"));
  std::shuffle(jobs.begin() + 64, jobs.end(), rng);
  for (size_t i = 0; i < jobs.size(); i++) {
    jobs[i].channel = rand_int(0, 15);
    jobs[i].half = rand_int(0, 1);
    jobs[i].final_codeword = rand_int(0, 1);
  }

  // Clock and handshake driver
  uint64_t cycle = 0;
  const uint64_t watchdog = 2000000;
  size_t next_job = 0;
  std::deque<size_t> in_flight;
  bool job_valid = false;
  int mode = 0;  // 0 full rate, 1 random gaps and backpressure, 2 long result stalls
  bool reset_done_midway = false;
  size_t reset_at = jobs.size() / 2;

  auto tick = [&]() {
    dut->i_clk = 1;
    dut->eval();
    dut->i_clk = 0;
    dut->eval();
    cycle++;
  };

  dut->i_clk = 0;
  dut->i_rst_n = 0;
  dut->i_job_valid = 0;
  dut->i_result_ready = 0;
  dut->eval();
  for (int i = 0; i < 5; i++) tick();
  dut->i_rst_n = 1;

  while (next_job < jobs.size() || !in_flight.empty() || job_valid) {
    if (cycle > watchdog) {
      std::printf("FAIL: watchdog at cycle %llu\n", static_cast<unsigned long long>(cycle));
      return 1;
    }
    mode = (next_job * 3 / jobs.size()) % 3;

    // Reset in mid traffic: the jobs in flight are dropped
    if (!reset_done_midway && next_job >= reset_at && rand_int(0, 99) < 30) {
      reset_done_midway = true;
      dut->i_rst_n = 0;
      dut->i_job_valid = 0;
      dut->eval();
      for (int i = 0; i < 3; i++) tick();
      dut->i_rst_n = 1;
      in_flight.clear();
      job_valid = false;
    }

    if (!job_valid && next_job < jobs.size()) {
      job_valid = (mode == 0) || rand_int(0, 3) == 0;
    }
    dut->i_job_valid = job_valid;
    if (job_valid) dut->i_job = pack_job(jobs[next_job]);
    bool ready = mode == 0 || (mode == 1 && rand_int(0, 2) != 0) || (mode == 2 && rand_int(0, 40) == 0);
    dut->i_result_ready = ready;
    dut->eval();

    bool job_fire = job_valid && dut->o_job_ready;
    bool result_fire = dut->o_result_valid && ready;
    if (result_fire) {
      if (in_flight.empty()) {
        std::printf("FAIL: result with no job in flight\n");
        return 1;
      }
      check_result(jobs[in_flight.front()], unpack_result(dut->o_result), stats);
      in_flight.pop_front();
    }
    if (job_fire) {
      in_flight.push_back(next_job);
      next_job++;
      job_valid = false;
    }
    tick();
  }

  // Latency and spacing with the decoder idle and the result taken at once
  auto single_job = [&](Job job) {
    dut->i_job_valid = 1;
    dut->i_job = pack_job(job);
    dut->i_result_ready = 1;
    dut->eval();
    if (!dut->o_job_ready) return -1;
    tick();
    dut->i_job_valid = 0;
    int latency = 1;
    while (true) {
      dut->eval();
      if (dut->o_result_valid) break;
      tick();
      if (++latency > 1000) return -1;
    }
    check_result(job, unpack_result(dut->o_result), stats);
    tick();
    for (int i = 0; i < 5; i++) tick();
    return latency;
  };
  auto single = [&](int n, int errors, Expect expect) { return single_job(make_job(n, errors, expect, "latency")); };
  int latency_zero = single(255, 0, Expect::kExact);
  Job four_error;
  while (!make_four_error_job(255, four_error)) {
  }
  int latency_failed = single_job(four_error);
  int latency_255 = single(255, 3, Expect::kExact);
  int latency_7 = single(7, 1, Expect::kExact);
  int latency_100 = single(100, 2, Expect::kExact);

  // Back-to-back full-length jobs
  std::vector<uint64_t> accept_cycles;
  {
    std::deque<Job> pending;
    int sent = 0;
    Job current = make_job(255, 3, Expect::kExact, "spacing");
    while (sent < 6 || !pending.empty()) {
      dut->i_job_valid = sent < 6;
      dut->i_job = pack_job(current);
      dut->i_result_ready = 1;
      dut->eval();
      if (dut->o_result_valid) {
        check_result(pending.front(), unpack_result(dut->o_result), stats);
        pending.pop_front();
      }
      if (sent < 6 && dut->o_job_ready) {
        accept_cycles.push_back(cycle);
        pending.push_back(current);
        sent++;
        current = make_job(255, 3, Expect::kExact, "spacing");
      }
      tick();
      if (cycle > watchdog) {
        std::printf("FAIL: watchdog in the spacing run\n");
        return 1;
      }
    }
  }
  uint64_t spacing = accept_cycles[5] - accept_cycles[4];

  std::printf("jobs checked %d: exact corrections %d, four-error S3=S4=S5=0 failed %d, beyond t: failed %d, "
              "miscorrected to a valid codeword %d\n",
              stats.checked, stats.corrected, stats.failed_as_expected, stats.beyond_failed,
              stats.beyond_miscorrected);
  std::printf("latency accept to result valid: failed in BM %d, zero syndromes %d, n=255 %d, n=100 %d, n=7 %d; spacing n=255 %llu\n",
              latency_failed, latency_zero, latency_255, latency_100, latency_7, static_cast<unsigned long long>(spacing));

  // Figures stated in the design document
  auto expect_eq = [&](const char* what, long got, long want) {
    if (got != want) {
      std::printf("ERROR: %s is %ld, documented %ld\n", what, got, want);
      stats.errors++;
    }
  };
  expect_eq("latency with zero syndromes", latency_zero, 3);
  expect_eq("latency n=255", latency_255, (255 + 3) / 4 + 21);
  expect_eq("latency n=100", latency_100, (100 + 3) / 4 + 21);
  expect_eq("latency n=7", latency_7, (7 + 3) / 4 + 21);
  expect_eq("job spacing n=255", static_cast<long>(spacing), (255 + 3) / 4 + 7);
  expect_eq("latency of a Berlekamp-Massey failure", latency_failed, 16);
  if (!reset_done_midway) {
    std::printf("ERROR: the mid-traffic reset never happened\n");
    stats.errors++;
  }
  if (stats.failed_as_expected < 200 || stats.corrected < 700) {
    std::printf("ERROR: too few checks of a kind\n");
    stats.errors++;
  }

  dut->final();
  if (stats.errors) {
    std::printf("FAIL: %d errors\n", stats.errors);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
