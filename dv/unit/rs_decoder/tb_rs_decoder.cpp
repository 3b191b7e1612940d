// RS decoder unit test: errors-only and errata jobs, every result field checked against the bit-true model

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <regex>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "Vlrx_rs_decoder.h"
#include "gf256.h"
#include "lrx_model.h"
#include "verilated.h"

namespace {

// Bit fields of rs_job_t and rs_result_t, least significant first
constexpr int kJobPosition = 0;
constexpr int kJobCount = 40;
constexpr int kJobEnable = 43;
constexpr int kJobSyndrome = 44;
constexpr int kJobLength = 92;
constexpr int kJobFinal = 100;
constexpr int kJobHalf = 101;
constexpr int kJobChannel = 102;
constexpr int kResultValue = 0;
constexpr int kResultPosition = 40;
constexpr int kResultCount = 80;
constexpr int kResultConflict = 83;
constexpr int kResultErrata = 84;
constexpr int kResultFailed = 85;
constexpr int kResultFinal = 86;
constexpr int kResultHalf = 87;
constexpr int kResultChannel = 88;
constexpr int kSlots = lrx::CORRECTIONS_MAX;

// What a directed job must come to, checked on the model before the decoder is compared with it
enum class Intent { kAny, kPlain, kErrata, kConflict, kFailed, kSent };

struct Job {
  int channel = 0;
  int half = 0;
  int final_codeword = 0;
  std::vector<uint8_t> received;
  std::vector<uint8_t> sent;  // for kSent and kErrata
  bool enable = false;
  std::vector<int> candidates;
  Intent intent = Intent::kAny;
  std::string reedsolo;  // outcome written by reedsolo, when the job is a vector
  std::string label;
};

struct Stats {
  int checked = 0;
  int errors = 0;
  std::map<std::string, int> outcomes;
  std::map<std::string, int> labels;
};

std::mt19937_64 rng(0x5eed0002u);
bool erasure_jobs = true;

int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

std::vector<uint8_t> random_bytes(int count) {
  std::vector<uint8_t> v(count);
  for (auto& b : v) b = static_cast<uint8_t>(rand_int(0, 255));
  return v;
}

std::vector<int> distinct_positions(int n, int count, const std::vector<int>& avoid = {}) {
  std::vector<int> out;
  while (static_cast<int>(out.size()) < count) {
    int p = rand_int(0, n - 1);
    if (std::find(out.begin(), out.end(), p) == out.end() && std::find(avoid.begin(), avoid.end(), p) == avoid.end())
      out.push_back(p);
  }
  return out;
}

Job make_job(int n, const std::vector<int>& errors, const std::vector<int>& candidates, Intent intent,
             const std::string& label) {
  Job job;
  job.sent = gf256::encode(random_bytes(n - gf256::kParity));
  job.received = job.sent;
  for (int p : errors) job.received[p] ^= static_cast<uint8_t>(rand_int(1, 255));
  job.enable = true;
  job.candidates = candidates;
  job.intent = intent;
  job.label = label;
  return job;
}

// Codeword of length n nonzero exactly on the seven positions
std::vector<uint8_t> weight_seven(int n, const std::vector<int>& positions) {
  const gf256::Field& f = gf256::field();
  std::vector<std::vector<uint8_t>> m(6, std::vector<uint8_t>(7));
  for (int j = 0; j < 6; j++) {
    for (int k = 0; k < 6; k++) m[j][k] = f.pow_alpha((n - 1 - positions[k + 1]) * j);
    m[j][6] = f.pow_alpha((n - 1 - positions[0]) * j);
  }
  std::vector<uint8_t> y;
  std::vector<uint8_t> word(n, 0);
  if (!gf256::solve(m, y)) return {};
  word[positions[0]] = 1;
  for (int k = 0; k < 6; k++) word[positions[k + 1]] = y[k];
  return word;
}

// Four errors whose values make S3 = S4 = S5 = 0, so the errors-only locator collapses
bool make_four_error_job(int n, Job& job) {
  const gf256::Field& f = gf256::field();
  std::vector<int> pos = distinct_positions(n, 4);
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
  job = Job{};
  job.received = gf256::encode(random_bytes(n - gf256::kParity));
  job.received[pos[0]] ^= y0;
  for (int i = 0; i < 3; i++) job.received[pos[i + 1]] ^= y[i];
  std::vector<uint8_t> s = gf256::syndromes(job.received);
  if (s[3] || s[4] || s[5]) return false;
  job.intent = Intent::kFailed;
  job.label = "four errors, S3 = S4 = S5 = 0";
  return true;
}

// E1: errors on reliable bytes and right candidates that together span a weight-7 codeword
Job make_split_job(int n, int candidates) {
  std::vector<int> positions = distinct_positions(n, 7);
  std::vector<uint8_t> shape = weight_seven(n, positions);
  Job job = make_job(n, {}, std::vector<int>(positions.begin() + 7 - candidates, positions.end()), Intent::kConflict,
                     "weight-7 split");
  for (int k = 0; k < 7 - candidates; k++) job.received[positions[k]] ^= shape[positions[k]];
  for (int p = 0; p < n; p++) {
    bool on = std::find(positions.begin(), positions.end(), p) != positions.end();
    if ((shape[p] != 0) != on) job.label = "weight-7 construction broken";
  }
  for (uint8_t s : gf256::syndromes(shape))
    if (s) job.label = "weight-7 construction broken";
  return job;
}

lrx::RsJob model_job(const Job& job) {
  lrx::RsJob m;
  m.channel = job.channel;
  m.half = job.half;
  m.final_codeword = job.final_codeword;
  m.length = static_cast<int>(job.received.size());
  std::vector<uint8_t> s = gf256::syndromes(job.received);
  for (int j = 0; j < gf256::kParity; j++) m.syndrome[j] = s[j];
  m.erasure_enable = job.enable;
  m.erasure_count = static_cast<int>(job.candidates.size());
  for (size_t k = 0; k < job.candidates.size(); k++) m.erasure_position[k] = static_cast<uint8_t>(job.candidates[k]);
  return m;
}

std::string outcome_of(bool failed, bool errata, bool conflict, int count) {
  if (conflict) return "conflict";
  if (failed) return "failed";
  if (errata) return "errata";
  return count ? "errors-only" : "zero syndromes";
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
    std::vector<uint8_t> data(job.received.begin(), job.received.end() - gf256::kParity);
    if (gf256::encode(data) != job.received) {
      std::printf("ERROR: reference encoder differs from the vector file at n = %d\n", n);
      stats.errors++;
    }
    job.sent = job.received;
    for (int e = 0; e < count; e++) {
      std::string pair;
      fields >> pair;
      int p = std::stoi(pair.substr(0, pair.find(':')));
      int v = std::stoi(pair.substr(pair.find(':') + 1));
      job.received[p] ^= static_cast<uint8_t>(v);
    }
    job.intent = Intent::kSent;
    job.label = "reedsolo errors vector";
    jobs.push_back(job);
  }
  return jobs;
}

// Lines: label n enable received candidates outcome corrected, written by reedsolo
std::vector<Job> load_erasure_vectors(const std::string& path) {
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
    std::string label, hex, listed, outcome, corrected;
    int n = 0, enable = 0;
    fields >> label >> n >> enable >> hex >> listed >> outcome >> corrected;
    Job job;
    for (int i = 0; i < n; i++) job.received.push_back(static_cast<uint8_t>(std::stoi(hex.substr(2 * i, 2), nullptr, 16)));
    if (corrected != "-")
      for (int i = 0; i < n; i++) job.sent.push_back(static_cast<uint8_t>(std::stoi(corrected.substr(2 * i, 2), nullptr, 16)));
    std::stringstream list(listed == "-" ? "" : listed);
    std::string item;
    while (std::getline(list, item, ',')) job.candidates.push_back(std::stoi(item));
    job.enable = enable != 0;
    job.reedsolo = outcome == "plain" ? "errors-only" : outcome == "zero" ? "zero syndromes" : outcome;
    job.label = "reedsolo " + label;
    jobs.push_back(job);
  }
  return jobs;
}

void set_bits(uint32_t* words, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1)
      words[bit / 32] |= mask;
    else
      words[bit / 32] &= ~mask;
  }
}

uint32_t get_bits(const uint32_t* words, int lsb, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; b++) value |= ((words[(lsb + b) / 32] >> ((lsb + b) % 32)) & 1u) << b;
  return value;
}

void pack_job(const Job& job, uint32_t* words, int count) {
  for (int w = 0; w < count; w++) words[w] = 0;
  std::vector<uint8_t> s = gf256::syndromes(job.received);
  for (int j = 0; j < gf256::kParity; j++) set_bits(words, kJobSyndrome + 8 * j, 8, s[j]);
  for (size_t k = 0; k < job.candidates.size() && k < lrx::ERASURE_MAX; k++)
    set_bits(words, kJobPosition + 8 * static_cast<int>(k), 8, static_cast<uint32_t>(job.candidates[k]));
  set_bits(words, kJobCount, 3, static_cast<uint32_t>(job.candidates.size()));
  set_bits(words, kJobEnable, 1, job.enable);
  set_bits(words, kJobLength, 8, static_cast<uint32_t>(job.received.size()));
  set_bits(words, kJobFinal, 1, static_cast<uint32_t>(job.final_codeword));
  set_bits(words, kJobHalf, 1, static_cast<uint32_t>(job.half));
  set_bits(words, kJobChannel, 4, static_cast<uint32_t>(job.channel));
}

lrx::RsResult unpack_result(const uint32_t* words) {
  lrx::RsResult r;
  r.channel = static_cast<int>(get_bits(words, kResultChannel, 4));
  r.half = static_cast<int>(get_bits(words, kResultHalf, 1));
  r.final_codeword = get_bits(words, kResultFinal, 1);
  r.failed = get_bits(words, kResultFailed, 1);
  r.errata = get_bits(words, kResultErrata, 1);
  r.conflict = get_bits(words, kResultConflict, 1);
  r.count = static_cast<int>(get_bits(words, kResultCount, 3));
  for (int s = 0; s < kSlots; s++) {
    r.position[s] = static_cast<uint8_t>(get_bits(words, kResultPosition + 8 * s, 8));
    r.value[s] = static_cast<uint8_t>(get_bits(words, kResultValue + 8 * s, 8));
  }
  return r;
}

std::string describe(const lrx::RsResult& r) {
  char text[160];
  std::snprintf(text, sizeof text, "failed %d errata %d conflict %d count %d pos %d %d %d %d %d val %d %d %d %d %d",
                r.failed, r.errata, r.conflict, r.count, r.position[0], r.position[1], r.position[2], r.position[3],
                r.position[4], r.value[0], r.value[1], r.value[2], r.value[3], r.value[4]);
  return text;
}

std::string describe(const Job& job) {
  std::string text = job.label + ", n = " + std::to_string(job.received.size()) + ", enable " +
                     std::to_string(job.enable) + ", candidates";
  for (int c : job.candidates) text += " " + std::to_string(c);
  std::vector<uint8_t> s = gf256::syndromes(job.received);
  char syndromes[40];
  std::snprintf(syndromes, sizeof syndromes, ", S %02x %02x %02x %02x %02x %02x", s[0], s[1], s[2], s[3], s[4], s[5]);
  return text + syndromes;
}

// The model's result must be what the directed job was built for
void check_intent(const Job& job, const lrx::RsResult& want, Stats& stats) {
  auto corrected = [&]() {
    std::vector<uint8_t> word = job.received;
    for (int s = 0; s < want.count; s++) word[want.position[s]] ^= want.value[s];
    return word;
  };
  // Beyond three errors the errors-only decode can land on another codeword (about one word in six at n = 255),
  // and then it conflicts with the errata decode that found the sent word
  Job bare = job;
  bare.enable = false;
  lrx::RsResult plain = lrx::rs_decode(model_job(bare));
  std::vector<uint8_t> plain_word = job.received;
  for (int s = 0; s < plain.count; s++) plain_word[plain.position[s]] ^= plain.value[s];
  bool miscorrected = want.conflict && !plain.failed && plain_word != job.sent;
  bool met = true;
  switch (job.intent) {
    case Intent::kAny: break;
    case Intent::kPlain: met = !want.failed && !want.errata && corrected() == job.sent; break;
    case Intent::kErrata: met = (!want.failed && want.errata && corrected() == job.sent) || miscorrected; break;
    case Intent::kConflict: met = want.failed && want.conflict; break;
    case Intent::kFailed: met = want.failed && !want.conflict; break;
    case Intent::kSent: met = (!want.failed && corrected() == job.sent) || miscorrected; break;
  }
  if (miscorrected && job.intent != Intent::kAny && job.intent != Intent::kConflict) stats.labels["(conflict by an errors-only miscorrection)"]++;
  std::string outcome = outcome_of(want.failed, want.errata, want.conflict, want.count);
  if (!job.reedsolo.empty()) {
    met = met && outcome == job.reedsolo;
    if (!job.sent.empty()) met = met && corrected() == job.sent;
  }
  if (!met) {
    stats.errors++;
    std::printf("ERROR: model result does not meet the case (%s): %s\n", describe(job).c_str(), describe(want).c_str());
  }
}

void check_result(const Job& job, const lrx::RsResult& got, Stats& stats) {
  stats.checked++;
  lrx::RsResult want = lrx::rs_decode(model_job(job));
  check_intent(job, want, stats);
  if (!job.enable) {
    // erasure_enable clear gives the errors-only result whatever the candidates
    Job bare = job;
    bare.candidates.clear();
    lrx::RsResult plain = lrx::rs_decode(model_job(bare));
    if (plain.failed != want.failed || plain.count != want.count || plain.position != want.position ||
        plain.value != want.value || want.errata || want.conflict) {
      stats.errors++;
      std::printf("ERROR: model result with the enable clear depends on the candidates (%s)\n", describe(job).c_str());
    }
  }
  bool same = got.channel == job.channel && got.half == job.half && got.final_codeword == (job.final_codeword != 0) &&
              got.failed == want.failed && got.errata == want.errata && got.conflict == want.conflict &&
              got.count == want.count && got.position == want.position && got.value == want.value;
  if (!same) {
    stats.errors++;
    if (stats.errors <= 25)
      std::printf("ERROR: %s\n  expected %s\n  seen     %s (channel %d half %d final %d, sent %d %d %d)\n",
                  describe(job).c_str(), describe(want).c_str(), describe(got).c_str(), got.channel, got.half,
                  int(got.final_codeword), job.channel, job.half, job.final_codeword);
  }
  stats.outcomes[outcome_of(got.failed, got.errata, got.conflict, got.count)]++;
  stats.labels[job.label]++;
}

// Figures of the Timing table in the RS decoder section of the Design specification
struct Figures {
  bool found = false;
  long zero = 0, failed = 0, searched = 0, spacing = 0;
  bool errata_found = false;
  long errata_searched = 0, errata_spacing = 0;
};

Figures read_figures(const std::string& path) {
  Figures figures;
  std::ifstream in(path);
  if (!in) return figures;
  std::string line;
  int seen = 0;
  std::smatch match;
  const std::regex plain_row("^(Job taken to result valid, all-zero syndromes|Job taken to result valid, failed in "
                             "Berlekamp-Massey)\\s+(\\d+)\\s*$");
  const std::regex formula_row("^(Job taken to result valid, searched, length ``n``|Spacing of back-to-back searched "
                               "jobs of length ``n``)\\s+``ceil\\(n/4\\) \\+ (\\d+)``\\s*$");
  const std::regex errata_row("^(Errata correction, job taken to result valid, length ``n``|Spacing of back-to-back "
                              "errata corrections of length ``n``)\\s+``ceil\\(n/4\\) \\+ (\\d+)``\\s*$");
  int errata_seen = 0;
  while (std::getline(in, line)) {
    if (std::regex_match(line, match, errata_row)) {
      (match[1].str().find("Spacing") == 0 ? figures.errata_spacing : figures.errata_searched) = std::stol(match[2]);
      errata_seen++;
    } else if (std::regex_match(line, match, plain_row)) {
      (match[1].str().find("zero") != std::string::npos ? figures.zero : figures.failed) = std::stol(match[2]);
      seen++;
    } else if (std::regex_match(line, match, formula_row)) {
      (match[1].str().find("Spacing") == 0 ? figures.spacing : figures.searched) = std::stol(match[2]);
      seen++;
    }
  }
  figures.found = seen == 4;
  figures.errata_found = errata_seen == 2;
  return figures;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vlrx_rs_decoder>(context.get());
  Stats stats;

  std::string vectors = "dv/tests/cases/rs_vectors.txt";
  std::string erasure_vectors = "dv/tests/cases/rs_vectors_erasure.txt";
  std::string design = "doc/design/rs_decoder.rst";
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+vectors=", 0) == 0) vectors = arg.substr(9);
    if (arg.rfind("+erasure_vectors=", 0) == 0) erasure_vectors = arg.substr(17);
    if (arg.rfind("+design=", 0) == 0) design = arg.substr(8);
    // every job with erasure_enable clear, for a decoder without the errata decode
    if (arg == "+no_erasure") erasure_jobs = false;
  }

  // Directed jobs
  std::vector<Job> jobs = load_vectors(vectors, stats);
  for (Job& job : load_erasure_vectors(erasure_vectors)) jobs.push_back(job);
  const int lengths[] = {7, 8, 11, 12, 13, 14, 40, 73, 74, 75, 76, 128, 254, 255};
  for (int n : {75, 76, 100, 200, 254, 255}) {
    for (int errors = 4; errors <= 5; errors++) {
      for (int i = 0; i < 6; i++) {
        std::vector<int> positions = distinct_positions(n, errors);
        jobs.push_back(make_job(n, positions, positions, Intent::kErrata, "errors on the candidates"));
        std::vector<int> listed = positions;
        std::shuffle(listed.begin(), listed.end(), rng);
        if (errors == 4) listed.push_back(distinct_positions(n, 1, positions)[0]);
        jobs.push_back(make_job(n, positions, listed, Intent::kErrata, "errors on the candidates, one right"));
      }
    }
  }
  for (int n : lengths) {
    int budget = gf256::kParity - lrx::check_syndromes(n);
    for (int i = 0; i < 8; i++) {
      std::vector<int> errors = distinct_positions(n, rand_int(1, 3));
      std::vector<int> elsewhere = distinct_positions(n, rand_int(1, std::min(5, n - 3)), errors);
      jobs.push_back(make_job(n, errors, elsewhere, Intent::kAny, "errors with candidates elsewhere"));
      // the errata decode then lands on the sent word too, or fails
      int used = std::min(static_cast<int>(elsewhere.size()), budget);
      if (2 * static_cast<int>(errors.size()) + used <= budget) jobs.back().intent = Intent::kPlain;
      std::vector<int> erased = distinct_positions(n, budget);
      std::vector<int> wrong(erased.begin(), erased.begin() + rand_int(0, budget));
      jobs.push_back(make_job(n, wrong, erased, Intent::kSent, "erasures, some right"));
      std::vector<int> parity;
      for (int p = n - gf256::kParity; p < n && static_cast<int>(parity.size()) < budget; p++) parity.push_back(p);
      jobs.push_back(make_job(n, parity, parity, Intent::kSent, "erasures on parity"));
      jobs.push_back(make_job(n, {parity[0]}, parity, Intent::kSent, "erasures on parity, one wrong"));
      std::vector<int> many = distinct_positions(n, 5);
      std::vector<int> taken(many.begin(), many.begin() + budget);
      jobs.push_back(make_job(n, taken, many, Intent::kSent, "more candidates than 6 - M(n)"));
      jobs.push_back(make_job(n, {many[budget - 1]}, many, Intent::kSent, "more candidates, error on the last taken"));
      if (budget < 5) jobs.push_back(make_job(n, {many[4], many[0]}, many, Intent::kAny, "error on a candidate not taken"));
      jobs.push_back(make_job(n, distinct_positions(n, rand_int(0, 3)), {}, Intent::kSent, "no candidates"));
      Job off = make_job(n, distinct_positions(n, rand_int(0, 5)), distinct_positions(n, rand_int(1, 5)), Intent::kAny,
                         "enable clear with candidates");
      off.enable = false;
      jobs.push_back(off);
      Job word;
      word.received = random_bytes(n);
      word.enable = true;
      word.candidates = distinct_positions(n, rand_int(0, 5));
      word.label = "random word, band edge";
      jobs.push_back(word);
      if (n >= 13) jobs.push_back(make_split_job(n, budget));
    }
  }
  for (int n = 7; n <= 255; n++) {
    Job word;
    word.received = random_bytes(n);
    word.enable = true;
    word.candidates = distinct_positions(n, rand_int(0, std::min(5, n)));
    word.label = "random word";
    jobs.push_back(word);
  }

  for (int made = 0; made < 100;) {
    Job job;
    if (!make_four_error_job(rand_int(7, 255), job)) continue;
    job.enable = made % 2;
    job.candidates = distinct_positions(static_cast<int>(job.received.size()), rand_int(0, 2));
    job.intent = Intent::kAny;
    jobs.push_back(job);
    made++;
  }

  // Random jobs
  for (int i = 0; i < 5000; i++) {
    int n = rand_int(7, 255);
    std::vector<int> errors = distinct_positions(n, rand_int(0, 6));
    std::vector<int> listed;
    for (int p : errors)
      if (rand_int(0, 2) && listed.size() < 5) listed.push_back(p);
    for (int p : distinct_positions(n, rand_int(0, 2), errors))
      if (listed.size() < 5) listed.push_back(p);
    std::shuffle(listed.begin(), listed.end(), rng);
    Job job = make_job(n, errors, listed, Intent::kAny, "random codeword");
    job.enable = rand_int(0, 7) != 0;
    jobs.push_back(job);
  }

  for (Job& job : jobs) {
    if (erasure_jobs) break;
    job.enable = false;
    if (!job.reedsolo.empty()) {
      job.reedsolo.clear();
      job.intent = Intent::kAny;
    }
    if (job.intent == Intent::kErrata || job.intent == Intent::kConflict) job.intent = Intent::kAny;
    // without the errata decode only words within three errors come back as sent
    int differing = 0;
    for (size_t i = 0; i < job.sent.size(); i++) differing += job.received[i] != job.sent[i];
    if (job.intent == Intent::kSent && differing > 3) job.intent = Intent::kAny;
  }
  std::shuffle(jobs.begin() + 64, jobs.end(), rng);
  for (Job& job : jobs) {
    job.channel = rand_int(0, 15);
    job.half = rand_int(0, 1);
    job.final_codeword = rand_int(0, 1);
  }

  // Clock and handshake driver
  uint64_t cycle = 0;
  const uint64_t watchdog = 4000000;
  size_t next_job = 0;
  std::deque<size_t> in_flight;
  bool job_valid = false;
  int mode = 0;  // 0 full rate, 1 random gaps and backpressure, 2 long result stalls
  bool reset_done_midway = false;
  size_t reset_at = jobs.size() / 2;
  uint32_t* job_words = dut->i_job.data();
  const int job_word_count = static_cast<int>(sizeof(dut->i_job) / sizeof(uint32_t));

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
    mode = static_cast<int>((next_job * 3 / jobs.size()) % 3);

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

    if (!job_valid && next_job < jobs.size()) job_valid = (mode == 0) || rand_int(0, 3) == 0;
    dut->i_job_valid = job_valid;
    if (job_valid) pack_job(jobs[next_job], job_words, job_word_count);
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
      check_result(jobs[in_flight.front()], unpack_result(dut->o_result.data()), stats);
      in_flight.pop_front();
    }
    if (job_fire) {
      in_flight.push_back(next_job);
      next_job++;
      job_valid = false;
    }
    tick();
  }

  // Latency with the decoder idle and the result taken at once
  auto single_job = [&](const Job& job) {
    dut->i_job_valid = 1;
    pack_job(job, job_words, job_word_count);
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
    check_result(job, unpack_result(dut->o_result.data()), stats);
    tick();
    for (int i = 0; i < 5; i++) tick();
    return latency;
  };
  auto plain_job = [&](int n, int errors) {
    Job job = make_job(n, distinct_positions(n, errors), {}, Intent::kSent, "latency");
    job.enable = false;
    return job;
  };
  int latency_zero = single_job(plain_job(255, 0));
  Job collapsed;
  while (!make_four_error_job(255, collapsed)) {
  }
  int latency_failed = single_job(collapsed);
  Job four;
  four.received = random_bytes(255);
  four.label = "latency, random word";
  int latency_random = single_job(four);
  int latency_255 = single_job(plain_job(255, 3));
  int latency_7 = single_job(plain_job(7, 1));
  int latency_100 = single_job(plain_job(100, 2));
  // jobs the model corrects by the errata decode, the errors-only decode failing
  auto errata_job = [&](int n) {
    while (true) {
      int budget = gf256::kParity - lrx::check_syndromes(n);
      std::vector<int> p = distinct_positions(n, budget);
      Job job = make_job(n, p, p, Intent::kErrata, "errata timing");
      lrx::RsResult r = lrx::rs_decode(model_job(job));
      if (r.errata) return job;
    }
  };
  int latency_errata = erasure_jobs ? single_job(errata_job(255)) : 0;
  // with the enable set, jobs that end in an errors-only correction, a conflict or a failure keep their figures
  int latency_enabled_plain = 0, latency_conflict = 0, latency_enabled_failed = 0;
  if (erasure_jobs) {
    Job plain = make_job(255, distinct_positions(255, 2), {}, Intent::kPlain, "latency, enabled");
    plain.candidates = distinct_positions(255, 3, {});
    for (int p = 0; p < 255; p++)
      if (plain.received[p] != plain.sent[p]) plain.candidates[0] = p;
    latency_enabled_plain = single_job(plain);
    Job conflict = make_split_job(255, 5);
    conflict.label = "latency, conflict";
    latency_conflict = single_job(conflict);
    collapsed.enable = true;
    collapsed.label = "latency, enabled, four errors, S3 = S4 = S5 = 0";
    latency_enabled_failed = single_job(collapsed);
  }
  int latency_errata_13 = erasure_jobs ? single_job(errata_job(13)) : 0;

  // Back-to-back full-length jobs, errors-only and errata
  auto spacing_run = [&](bool errata) {
    std::vector<uint64_t> accept_cycles;
    std::deque<Job> pending;
    int sent = 0;
    auto next = [&]() {
      if (errata) return errata_job(255);
      Job job = make_job(255, distinct_positions(255, 3), {}, Intent::kSent, "spacing");
      job.enable = false;
      return job;
    };
    Job current = next();
    while (sent < 6 || !pending.empty()) {
      dut->i_job_valid = sent < 6;
      pack_job(current, job_words, job_word_count);
      dut->i_result_ready = 1;
      dut->eval();
      if (dut->o_result_valid) {
        check_result(pending.front(), unpack_result(dut->o_result.data()), stats);
        pending.pop_front();
      }
      if (sent < 6 && dut->o_job_ready) {
        accept_cycles.push_back(cycle);
        pending.push_back(current);
        sent++;
        current = next();
      }
      tick();
      if (cycle > watchdog) return -1L;
    }
    return static_cast<long>(accept_cycles[5] - accept_cycles[4]);
  };
  long spacing = spacing_run(false);
  long spacing_errata = erasure_jobs ? spacing_run(true) : 0;

  std::printf("jobs checked %d against the model\n", stats.checked);
  std::printf("latency with the enable set: errors-only n=255 %d, conflict n=255 %d, failed in BM %d\n",
              latency_enabled_plain, latency_conflict, latency_enabled_failed);
  std::printf("outcomes:");
  for (const auto& [name, count] : stats.outcomes) std::printf(" %s %d,", name.c_str(), count);
  std::printf("\njobs by case:\n");
  for (const auto& [name, count] : stats.labels) std::printf("  %-44s %d\n", name.c_str(), count);
  std::printf("latency accept to result valid: failed in BM %d, zero syndromes %d, random word %d, n=255 %d, n=100 %d, n=7 %d, "
              "errata n=255 %d, errata n=13 %d; spacing n=255 %ld, errata n=255 %ld\n",
              latency_failed, latency_zero, latency_random, latency_255, latency_100, latency_7, latency_errata, latency_errata_13,
              spacing, spacing_errata);

  // Figures stated in the design document
  auto expect_eq = [&](const char* what, long got, long want) {
    if (got != want) {
      std::printf("ERROR: %s is %ld, documented %ld\n", what, got, want);
      stats.errors++;
    }
  };
  Figures figures = read_figures(design);
  if (!figures.found) {
    std::printf("ERROR: the decoder's timing figures were not found in %s\n", design.c_str());
    stats.errors++;
  } else {
    expect_eq("latency with zero syndromes", latency_zero, figures.zero);
    expect_eq("latency of a Berlekamp-Massey failure", latency_failed, figures.failed);
    expect_eq("latency n=255", latency_255, (255 + 3) / 4 + figures.searched);
    expect_eq("latency n=100", latency_100, (100 + 3) / 4 + figures.searched);
    expect_eq("latency n=7", latency_7, (7 + 3) / 4 + figures.searched);
    expect_eq("job spacing n=255", spacing, (255 + 3) / 4 + figures.spacing);
  }
  if (erasure_jobs && !figures.errata_found) {
    std::printf("ERROR: the decoder's errata timing figures were not found in %s\n", design.c_str());
    stats.errors++;
  } else if (erasure_jobs) {
    expect_eq("errata latency n=255", latency_errata, (255 + 3) / 4 + figures.errata_searched);
    expect_eq("errata latency n=13", latency_errata_13, (13 + 3) / 4 + figures.errata_searched);
    expect_eq("errata job spacing n=255", spacing_errata, (255 + 3) / 4 + figures.errata_spacing);
    expect_eq("latency n=255, enabled, errors-only", latency_enabled_plain, (255 + 3) / 4 + figures.searched);
    expect_eq("latency n=255, conflict", latency_conflict, (255 + 3) / 4 + figures.searched);
    expect_eq("latency of a Berlekamp-Massey failure, enabled", latency_enabled_failed, figures.failed);
  }
  if (latency_errata < 0 || latency_errata_13 < 0 || spacing < 0 || spacing_errata < 0) {
    std::printf("ERROR: a latency job was not taken or timed out\n");
    stats.errors++;
  }
  if (!reset_done_midway) {
    std::printf("ERROR: the mid-traffic reset never happened\n");
    stats.errors++;
  }
  std::vector<std::string> needed = {"zero syndromes", "errors-only", "failed"};
  if (erasure_jobs) {
    needed.push_back("errata");
    needed.push_back("conflict");
  }
  for (const std::string& name : needed) {
    if (stats.outcomes[name] < 20) {
      std::printf("ERROR: outcome %s taken by only %d jobs\n", name.c_str(), stats.outcomes[name]);
      stats.errors++;
    }
  }

  dut->final();
  if (stats.errors) {
    std::printf("FAIL: %d errors\n", stats.errors);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
