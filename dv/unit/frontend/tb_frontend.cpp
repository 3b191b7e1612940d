// Front-end testbench: lrx_frontend against the reference model, sample by sample

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <utility>

#include "Vlrx_frontend.h"
#include "frontend_model.h"
#include "table_reader.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr double kAdcRate = 25.2e6;
constexpr int kWordsPerPeriod = 600;
constexpr uint64_t kStallLimit = 40000;
constexpr uint64_t kDrainCycles = 12000;
constexpr uint64_t kMaxLatency = 1723;

uint32_t increment_for(double hertz) {
    double turns = hertz / kAdcRate * 4294967296.0;
    long long value = std::llround(turns);
    return static_cast<uint32_t>(static_cast<uint64_t>(value) & 0xffffffffull);
}

struct Tone {
    double hertz;
    double amplitude;
};

// Lane A is antenna A and lane B antenna B
constexpr int kAntennas = 2;
constexpr int kLaneA = 0;
constexpr int kLaneB = 1;

// A lane disabled from a word of period P is exact zeros at the output from
// period P + 41 on (CIC, FIR and normalization delay, Design specification,
// section Front end)
constexpr int kSettlePeriods = 41;

// Its exponent is 0 from period P + 56 on, once a whole block of zero filter
// outputs has ended
constexpr int kExponentSettlePeriods = 56;

// One change of configuration or stimulus, applied a number of cycles after a
// word was accepted (10 is after its slots, 1 to 8 inside them)
struct Event {
    std::function<void()> apply;
    int offset = 10;
};

class Bench {
  public:
    Bench(const std::string& scenario, const std::string& tables)
        : scenario_(scenario),
          model_(read_table(tables, "CF_COEF")),
          alone_(read_table(tables, "CF_COEF")),
          random_(7 + scenario.size()) {
        context_ = std::make_unique<VerilatedContext>();
        top_ = std::make_unique<Vlrx_frontend>(context_.get());
    }

    int run(int argc, char** argv) {
        context_->commandArgs(argc, argv);
        setup();
        top_->i_clk = 0;
        top_->i_rst_n = 0;
        top_->i_adc_valid = 0;
        drive_cfg();
        top_->eval();

        // Reset for a few cycles
        const int zero[kAntennas] = {};
        for (int k = 0; k < 4; k++) step(false, false, zero, zero);

        const uint64_t total_words = static_cast<uint64_t>(periods_) * kWordsPerPeriod;
        uint64_t schedule = 0;
        uint64_t next_valid = cycle_;
        uint64_t extra_valid = UINT64_MAX;
        uint64_t reset_until = 0;
        bool force_after_reset = false;

        while (model_.accepted_words < total_words) {
            if (failed_) break;

            // Scheduled events after a word
            auto due = events_at_cycle_.find(cycle_);
            if (due != events_at_cycle_.end()) {
                for (auto& event : due->second) event.apply();
                events_at_cycle_.erase(due);
            }

            bool rst_n = cycle_ >= reset_until;
            bool valid = false;
            if (!rst_n) {
                // Valids during reset are ignored
                valid = (cycle_ % 3) == 0;
                force_after_reset = true;
            } else if (force_after_reset) {
                valid = true;
                force_after_reset = false;
                next_valid = cycle_;
                schedule = 0;
            } else if (cycle_ == extra_valid) {
                valid = true;
            }
            if (rst_n && cycle_ == next_valid) {
                valid = true;
                schedule++;
                // Exactly 7 words in 100 cycles
                next_valid = cycle_ + (schedule * 100 / 7 - (schedule - 1) * 100 / 7);
            }

            int adc_i[kAntennas] = {};
            int adc_q[kAntennas] = {};
            if (valid) sample(adc_i, adc_q);
            uint64_t before = model_.accepted_words;
            step(rst_n, valid, adc_i, adc_q);

            if (model_.accepted_words != before) {
                uint64_t word = model_.accepted_words;
                auto planned = plan_.find(word);
                if (planned != plan_.end()) {
                    for (auto& event : planned->second) {
                        events_at_cycle_[cycle_ + event.offset - 1].push_back(event);
                    }
                    plan_.erase(planned);
                }
                if (violation_words_.count(word)) {
                    extra_valid = cycle_ + 4 + (word % 9);
                    expected_overruns_++;
                }
                if (reset_words_.count(word)) {
                    reset_until = cycle_ + 40;
                    resets_++;
                }
            }
            if (cycle_ - last_output_cycle_ > kStallLimit && !model_.expected.empty()) {
                fail("watchdog: no output for %llu cycles with outputs expected",
                     static_cast<unsigned long long>(kStallLimit));
            }
        }

        // Drain
        for (uint64_t k = 0; k < kDrainCycles && !failed_; k++) step(true, false, zero, zero);
        if (!failed_ && !model_.expected.empty()) {
            fail("%zu expected samples never came out", model_.expected.size());
        }
        if (!failed_ && check_alone_ && !alone_.expected.empty()) {
            fail("%zu samples of the antenna A run left over", alone_.expected.size());
        }
        if (!failed_) final_checks();
        top_->final();
#if VM_COVERAGE
        // One file per scenario, because all three run from the same test target
        std::string file = context_->coverageFilename();
        size_t dot = file.rfind(".dat");
        if (dot != std::string::npos) file.insert(dot, "_" + scenario_);
        context_->coveragep()->write(file);
#endif
        if (failed_) return 1;
        std::printf("PASS: %s, %llu words, %llu samples compared (%llu nonzero on A, %llu on B, "
                    "exponents 0..%d on A, 0..%d on B), %llu samples of settled lanes checked zero "
                    "(%d of them with a nonzero exponent), %llu settled exponents checked zero, "
                    "%llu A lanes equal to the antenna A run, %llu overruns, %d resets, output %llu to "
                    "%llu cycles after the decimation word\n",
                    scenario_.c_str(), static_cast<unsigned long long>(model_.accepted_words),
                    static_cast<unsigned long long>(compared_),
                    static_cast<unsigned long long>(nonzero_[kLaneA]),
                    static_cast<unsigned long long>(nonzero_[kLaneB]), max_exponent_[kLaneA],
                    max_exponent_[kLaneB], static_cast<unsigned long long>(settled_zero_), drained_exponents(),
                    static_cast<unsigned long long>(settled_exponent_),
                    static_cast<unsigned long long>(alone_compared_),
                    static_cast<unsigned long long>(overruns_), resets_,
                    static_cast<unsigned long long>(min_latency_),
                    static_cast<unsigned long long>(max_latency_));
        return 0;
    }

  private:
    std::string scenario_;
    FrontendModel model_;
    // The same antenna A words with antenna B disabled everywhere
    FrontendModel alone_;
    bool check_alone_ = false;
    std::mt19937 random_;
    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vlrx_frontend> top_;
    uint64_t cycle_ = 0;
    bool failed_ = false;
    uint16_t enable_ = 0;
    uint16_t antenna_enable_[kAntennas] = {0xffff, 0};
    uint32_t increment_[16] = {};
    Tone tone_[kAntennas][16] = {};
    double tone_phase_[kAntennas][16] = {};
    // Period from which a lane of a channel must be exact zeros, or -1
    int settle_period_[kAntennas][16];
    int periods_ = 0;
    std::map<uint64_t, std::vector<Event>> plan_;
    std::map<uint64_t, std::vector<Event>> events_at_cycle_;
    std::set<uint64_t> violation_words_;
    std::set<uint64_t> reset_words_;
    uint64_t compared_ = 0;
    uint64_t nonzero_[kAntennas] = {};
    uint64_t settled_zero_ = 0;
    uint64_t settled_exponent_ = 0;
    // Outputs of a settled lane that still carry the last live block's exponent
    int drained_exponent_[kAntennas][16] = {};
    uint64_t alone_compared_ = 0;
    uint64_t overruns_ = 0;
    uint64_t expected_overruns_ = 0;
    uint64_t last_output_cycle_ = 0;
    uint64_t decimation_cycle_ = 0;
    uint64_t min_latency_ = UINT64_MAX;
    uint64_t max_latency_ = 0;
    uint64_t last_valid_cycle_ = 0;
    bool seen_valid_ = false;
    int max_exponent_[kAntennas] = {};
    int max_exponent_b_[16] = {};
    int max_exponent_a_[16] = {};
    int resets_ = 0;
    std::set<int> channels_seen_[kAntennas];

    template <typename... Args>
    void fail(const char* format, Args... args) {
        if (failed_) return;
        failed_ = true;
        std::printf("FAIL: cycle %llu: ", static_cast<unsigned long long>(cycle_));
        std::printf(format, args...);
        std::printf("\n");
    }

    void set_channel(int c, double hertz, double offset, double amplitude) {
        increment_[c] = increment_for(hertz);
        tone_[kLaneA][c] = {hertz + offset, amplitude};
        // Antenna B: its own offset and level, so the lanes never match by chance
        tone_[kLaneB][c] = {hertz - 0.7 * offset + 150.0, 0.6 * amplitude + 80.0};
    }

    // Lane of channel c disabled in the slots of this word: its samples are
    // exact zeros from kSettlePeriods on, until it is enabled again
    void lane_off(int lane, int c, uint64_t word) {
        antenna_enable_[lane] &= static_cast<uint16_t>(~(1u << c));
        settle_period_[lane][c] = static_cast<int>(word / kWordsPerPeriod) + kSettlePeriods;
    }

    void lane_on(int lane, int c) {
        antenna_enable_[lane] |= static_cast<uint16_t>(1u << c);
        settle_period_[lane][c] = -1;
    }

    void setup() {
        // Band edges, adjacent raster points and a spread of centres
        const double centre[16] = {-12.6e6, 12.575e6, -12.575e6, 12.55e6, 1.0e6,   1.025e6,
                                   1.05e6,  -3.2e6,   -3.175e6, 6.3e6,   -8.125e6, 9.975e6,
                                   0.0,     -0.025e6, 4.4e6,    -6.3e6};
        const double amplitude[16] = {1900, 1500, 1200, 60,  2400, 300, 900,  40,
                                      1700, 150,  2200, 700, 1100, 90,  1300, 500};
        for (int c = 0; c < 16; c++) {
            set_channel(c, centre[c], 400.0 * (c + 1) - 3000.0, amplitude[c]);
            settle_period_[kLaneA][c] = settle_period_[kLaneB][c] = -1;
        }

        if (scenario_ == "traffic") {
            periods_ = 96;
            enable_ = 0x7fff;
            // Channel 15 comes in mid-block
            plan_[10 * kWordsPerPeriod + 77].push_back({[this] { enable_ |= 0x8000; }});
            // Retune two channels, one onto the other band edge
            plan_[22 * kWordsPerPeriod + 301].push_back({[this] {
                set_channel(3, -12.6e6 + 25e3, 1500.0, 800.0);
                set_channel(9, 12.575e6, -2500.0, 1600.0);
            }});
            // Toggle two channels, one of them on a decimation word
            plan_[26 * kWordsPerPeriod + 5].push_back({[this] { enable_ &= ~0x0041; }});
            plan_[29 * kWordsPerPeriod + 149].push_back({[this] { enable_ |= 0x0040; }});
            plan_[31 * kWordsPerPeriod + 404].push_back({[this] { enable_ |= 0x0001; }});
            // Changes that land inside the slots of a word
            plan_[36 * kWordsPerPeriod + 17].push_back(
                {[this] { set_channel(12, 0.05e6, 700.0, 1100.0); }, 2});
            plan_[37 * kWordsPerPeriod + 90].push_back(
                {[this] {
                     set_channel(2, -12.55e6, 300.0, 1200.0);
                     set_channel(13, -0.05e6, -900.0, 90.0);
                     enable_ &= ~0x0800;
                 },
                 6});
            plan_[39 * kWordsPerPeriod + 299].push_back({[this] { enable_ |= 0x0800; }, 4});
            // Power step on channel 7
            plan_[34 * kWordsPerPeriod + 250].push_back({[this] { tone_[kLaneA][7].amplitude = 2600; }});
            // ADC spacing violations
            for (uint64_t word : {5000ull, 12345ull, 20001ull, 30150ull}) violation_words_.insert(word);
        } else if (scenario_ == "reset") {
            periods_ = 60;
            enable_ = 0xffff;
            // One strong channel to reach the top exponents
            for (int c = 0; c < 16; c++) tone_[kLaneA][c].amplitude = 100.0;
            tone_[kLaneA][4].amplitude = 30600.0;
            // Antenna B disabled but full scale, which must not reach any output
            for (int c = 0; c < 16; c++) tone_[kLaneB][c].amplitude = 0.0;
            tone_[kLaneB][9].amplitude = 32000.0;
            // Reset in mid-traffic, in the middle of an output burst
            reset_words_.insert(22 * kWordsPerPeriod + 1);
            violation_words_.insert(9000);
            plan_[40 * kWordsPerPeriod + 33].push_back({[this] { enable_ &= 0xfffe; }});
            plan_[41 * kWordsPerPeriod + 33].push_back({[this] { enable_ |= 0x0001; }});
        } else if (scenario_ == "slots") {
            // Random retunes and enable toggles at every offset around the slots
            periods_ = 48;
            enable_ = 0xffff;
            std::uniform_int_distribution<int> channel(0, 15);
            std::uniform_int_distribution<int> offset(1, 14);
            std::uniform_int_distribution<int> step(-40, 40);
            for (uint64_t word = 3000; word < 26000; word += 97) {
                int c = channel(random_);
                int k = step(random_);
                int at = offset(random_);
                if ((word / 97) % 40 == 0) {
                    // Off for one word, back on in the slots of a later word
                    uint16_t bit = static_cast<uint16_t>(1u << c);
                    plan_[word].push_back({[this, bit] { enable_ &= ~bit; }, at});
                    plan_[word + 1].push_back({[this, bit] { enable_ |= bit; }, offset(random_)});
                } else {
                    plan_[word].push_back(
                        {[this, c, k] { increment_[c] += static_cast<uint32_t>(k * 1704); }, at});
                }
            }
            plan_[26100].push_back({[this] { enable_ = 0xffff; }});
        } else if (scenario_ == "antennas") {
            // Independent signals on both antennas, B on some channels only
            periods_ = 96;
            enable_ = 0xffff;
            antenna_enable_[kLaneB] = 0x0f0f;
            plan_[8 * kWordsPerPeriod + 33].push_back({[this] { lane_on(kLaneB, 4); }});
            plan_[12 * kWordsPerPeriod + 101].push_back(
                {[this] { lane_off(kLaneB, 9, 12 * kWordsPerPeriod + 101); }, 3});
            // A off with B on, then both off on a channel that stays enabled
            plan_[15 * kWordsPerPeriod + 7].push_back({[this] { lane_off(kLaneA, 2, 15 * kWordsPerPeriod + 7); }});
            plan_[20 * kWordsPerPeriod + 149].push_back({[this] { lane_on(kLaneB, 14); }, 5});
            plan_[24 * kWordsPerPeriod + 300].push_back({[this] { enable_ &= ~0x0800; }});
            plan_[27 * kWordsPerPeriod + 300].push_back({[this] { enable_ |= 0x0800; }, 7});
            plan_[30 * kWordsPerPeriod + 450].push_back({[this] {
                lane_off(kLaneA, 3, 30 * kWordsPerPeriod + 450);
                lane_off(kLaneB, 3, 30 * kWordsPerPeriod + 450);
            }});
            plan_[45 * kWordsPerPeriod].push_back({[this] { lane_off(kLaneB, 0, 45 * kWordsPerPeriod); }, 1});
            plan_[70 * kWordsPerPeriod + 10].push_back({[this] { lane_on(kLaneB, 9); }, 6});
            plan_[72 * kWordsPerPeriod + 10].push_back({[this] { lane_on(kLaneA, 2); }});
        } else if (scenario_ == "strong_b") {
            // A full-scale tone on B beside a weak signal on A, which must
            // come out exactly as in a run with antenna B disabled
            periods_ = 64;
            enable_ = 0xffff;
            antenna_enable_[kLaneB] = 0x8001;
            check_alone_ = true;
            for (int c = 0; c < 16; c++) tone_[kLaneB][c].amplitude = 0.0;
            tone_[kLaneA][5].amplitude = 40.0;
            tone_[kLaneB][5] = {tone_[kLaneA][5].hertz + 2300.0, 31000.0};
            tone_[kLaneB][0].amplitude = 500.0;
            tone_[kLaneB][15].amplitude = 300.0;
            plan_[6 * kWordsPerPeriod + 200].push_back({[this] { lane_on(kLaneB, 5); }, 4});
            plan_[12 * kWordsPerPeriod + 77].push_back({[this] { lane_off(kLaneB, 15, 12 * kWordsPerPeriod + 77); }});
        } else if (scenario_ == "late_drain") {
            // Strong tones on B disabled early in a block, so that their
            // filter output dies out late in the next one and that block
            // gets a nonzero exponent. The drained lane then leaves zero
            // mantissas with that exponent up to the next block boundary.
            periods_ = 80;
            enable_ = 0xffff;
            antenna_enable_[kLaneB] = 0x12fb;
            check_alone_ = true;
            for (int c = 0; c < 16; c++) {
                if (!((antenna_enable_[kLaneB] >> c) & 1)) tone_[kLaneB][c].amplitude = 0.0;
            }
            tone_[kLaneB][3].amplitude = 9000.0;
            tone_[kLaneB][9].amplitude = 16000.0;
            tone_[kLaneB][12].amplitude = 5000.0;
            for (const auto& [c, word] : kLateDrains) {
                plan_[word].push_back({[this, c = c, word = word] { lane_off(kLaneB, c, word); }});
            }
        } else {
            std::printf("FAIL: unknown scenario %s\n", scenario_.c_str());
            std::exit(1);
        }
    }

    // Channel and disable word of each strong lane of late_drain, at block
    // positions 3, 5 and 6
    static constexpr std::pair<int, uint64_t> kLateDrains[] = {
        {3, 19 * kWordsPerPeriod + 500}, {9, 21 * kWordsPerPeriod + 300}, {12, 22 * kWordsPerPeriod + 40}};

    void sample(int* adc_i, int* adc_q) {
        std::uniform_int_distribution<int> noise(-16, 16);
        for (int lane = 0; lane < kAntennas; lane++) {
            double re = 0.0;
            double im = 0.0;
            for (int c = 0; c < 16; c++) {
                const Tone& tone = tone_[lane][c];
                double& phase = tone_phase_[lane][c];
                re += tone.amplitude * std::cos(phase);
                im += tone.amplitude * std::sin(phase);
                phase = std::fmod(phase + 2.0 * M_PI * tone.hertz / kAdcRate, 2.0 * M_PI);
            }
            adc_i[lane] = std::max(-32768, std::min(32767, static_cast<int>(std::lround(re)) + noise(random_)));
            adc_q[lane] = std::max(-32768, std::min(32767, static_cast<int>(std::lround(im)) + noise(random_)));
        }
    }

    // Effective antenna enables, as the register block forms them
    uint16_t effective(int lane) const { return enable_ & antenna_enable_[lane]; }

    // i_cfg: 16 increments, then the effective enables of A and B, then the channel enables
    void drive_cfg() {
        for (int c = 0; c < 16; c++) top_->i_cfg[c] = increment_[c];
        top_->i_cfg[16] = static_cast<uint32_t>(effective(kLaneA)) | (static_cast<uint32_t>(effective(kLaneB)) << 16);
        top_->i_cfg[17] = enable_;
    }

    static uint32_t pack(const int* words) {
        return static_cast<uint32_t>(static_cast<uint16_t>(words[kLaneA])) |
               (static_cast<uint32_t>(static_cast<uint16_t>(words[kLaneB])) << 16);
    }

    void step(bool rst_n, bool valid, const int* adc_i, const int* adc_q) {
        drive_cfg();
        top_->i_rst_n = rst_n;
        top_->i_adc_valid = valid;
        top_->i_adc_i = pack(adc_i);
        top_->i_adc_q = pack(adc_q);
        uint64_t words_before = model_.accepted_words;
        const uint16_t lanes[kAntennas] = {effective(kLaneA), effective(kLaneB)};
        bool dropped = model_.cycle(rst_n, valid, adc_i, adc_q, enable_, lanes, increment_);
        if (check_alone_) {
            const uint16_t alone_lanes[kAntennas] = {effective(kLaneA), 0};
            alone_.cycle(rst_n, valid, adc_i, adc_q, enable_, alone_lanes, increment_);
        }
        if (model_.accepted_words != words_before && (model_.words_since_reset() % 150) == 0) {
            decimation_cycle_ = cycle_;
        }

        top_->i_clk = 0;
        top_->eval();
        top_->i_clk = 1;
        top_->eval();
        context_->timeInc(1);
        cycle_++;
        if (context_->gotFinish()) fail("simulation stopped (assertion)");

        if (static_cast<bool>(top_->o_input_overrun) != dropped) {
            fail("o_input_overrun %d, expected %d", top_->o_input_overrun, dropped);
        }
        if (top_->o_input_overrun) overruns_++;
        if (!rst_n) return;

        if (top_->o_cf_valid) {
            if (seen_valid_ && cycle_ - last_valid_cycle_ < 40) {
                fail("output spacing %llu below 40",
                     static_cast<unsigned long long>(cycle_ - last_valid_cycle_));
            }
            seen_valid_ = true;
            last_valid_cycle_ = cycle_;
            last_output_cycle_ = cycle_;
            uint64_t latency = cycle_ - decimation_cycle_;
            min_latency_ = std::min(min_latency_, latency);
            max_latency_ = std::max(max_latency_, latency);
            if (latency > kMaxLatency) {
                fail("output %llu cycles after its decimation word",
                     static_cast<unsigned long long>(latency));
            }
            check(top_->o_cf_sample);
        }
    }

    // Bits of the 66-bit o_cf_sample: channel, period, then lane B and lane A
    // with exponent, i and q each
    static uint32_t field(const VlWide<3>& word, int low, int width) {
        uint64_t bits = 0;
        for (int k = 0; k < width; k++) {
            int at = low + k;
            bits |= static_cast<uint64_t>((word[at / 32] >> (at % 32)) & 1u) << k;
        }
        return static_cast<uint32_t>(bits);
    }

    static int mantissa(uint32_t bits) {
        return (bits & 0x800) ? static_cast<int>(bits) - 0x1000 : static_cast<int>(bits);
    }

    void check(const VlWide<3>& word) {
        const int channel = static_cast<int>(field(word, 62, 4));
        const int period = static_cast<int>(field(word, 54, 8));
        CfLane lane[kAntennas];
        for (int a = 0; a < kAntennas; a++) {
            const int low = 27 * a;
            lane[a] = {static_cast<int>(field(word, low + 24, 3)), mantissa(field(word, low + 12, 12)),
                       mantissa(field(word, low, 12))};
        }
        if (model_.expected.empty()) {
            fail("unexpected sample channel %d period %d", channel, period);
            return;
        }
        CfSample want = model_.expected.front();
        model_.expected.pop_front();
        bool same = channel == want.channel && period == want.period;
        for (int a = 0; a < kAntennas; a++) {
            same = same && lane[a].exponent == want.lane[a].exponent && lane[a].i == want.lane[a].i &&
                   lane[a].q == want.lane[a].q;
        }
        if (!same) {
            fail("sample %llu: got ch %d per %d A exp %d (%d, %d) B exp %d (%d, %d), expected ch %d per %d "
                 "A exp %d (%d, %d) B exp %d (%d, %d)",
                 static_cast<unsigned long long>(compared_), channel, period, lane[0].exponent, lane[0].i,
                 lane[0].q, lane[1].exponent, lane[1].i, lane[1].q, want.channel, want.period,
                 want.lane[0].exponent, want.lane[0].i, want.lane[0].q, want.lane[1].exponent, want.lane[1].i,
                 want.lane[1].q);
        }
        compared_++;

        // Antenna A against the run without antenna B
        if (check_alone_) {
            if (alone_.expected.empty()) {
                fail("sample %llu has no counterpart in the antenna A run", static_cast<unsigned long long>(compared_));
                return;
            }
            CfSample alone = alone_.expected.front();
            alone_.expected.pop_front();
            const CfLane& mine = lane[kLaneA];
            const CfLane& theirs = alone.lane[kLaneA];
            if (channel != alone.channel || period != alone.period || mine.exponent != theirs.exponent ||
                mine.i != theirs.i || mine.q != theirs.q) {
                fail("ch %d per %d: antenna A exp %d (%d, %d), in the antenna A run exp %d (%d, %d)", channel,
                     period, mine.exponent, mine.i, mine.q, theirs.exponent, theirs.i, theirs.q);
            }
            alone_compared_++;
        }

        for (int a = 0; a < kAntennas; a++) {
            // A lane disabled long enough is exact zeros
            const int settle = settle_period_[a][channel];
            if (settle >= 0 && period >= settle) {
                if (lane[a].i != 0 || lane[a].q != 0) {
                    fail("ch %d per %d: lane %c disabled since period %d carries (%d, %d)", channel, period,
                         'A' + a, settle - kSettlePeriods, lane[a].i, lane[a].q);
                }
                settled_zero_++;
                if (lane[a].exponent != 0) drained_exponent_[a][channel]++;
            }
            if (settle >= 0 && period >= settle - kSettlePeriods + kExponentSettlePeriods) {
                if (lane[a].exponent != 0) {
                    fail("ch %d per %d: lane %c disabled since period %d has exponent %d", channel, period,
                         'A' + a, settle - kSettlePeriods, lane[a].exponent);
                }
                settled_exponent_++;
            }
            if (lane[a].i != 0 || lane[a].q != 0) {
                nonzero_[a]++;
                channels_seen_[a].insert(channel);
            }
            max_exponent_[a] = std::max(max_exponent_[a], lane[a].exponent);
        }
        max_exponent_a_[channel] = std::max(max_exponent_a_[channel], lane[kLaneA].exponent);
        max_exponent_b_[channel] = std::max(max_exponent_b_[channel], lane[kLaneB].exponent);
    }

    int drained_exponents() const {
        int total = 0;
        for (int a = 0; a < kAntennas; a++) {
            for (int c = 0; c < 16; c++) total += drained_exponent_[a][c];
        }
        return total;
    }

    void final_checks() {
        if (compared_ < 300) fail("only %llu samples compared", static_cast<unsigned long long>(compared_));
        if (nonzero_[kLaneA] < compared_ / 3) {
            fail("only %llu nonzero samples on A", static_cast<unsigned long long>(nonzero_[kLaneA]));
        }
        if (channels_seen_[kLaneA].size() != 16) {
            fail("signal seen on %zu channels only", channels_seen_[kLaneA].size());
        }
        int want_exponent = scenario_ == "reset" ? 7 : 3;
        if (max_exponent_[kLaneA] < want_exponent) fail("exponent never above %d", max_exponent_[kLaneA]);
        if (scenario_ == "traffic" || scenario_ == "reset" || scenario_ == "slots") {
            // Antenna B disabled everywhere, whatever its words carry
            if (nonzero_[kLaneB] != 0) fail("%llu nonzero samples on the disabled antenna B",
                                            static_cast<unsigned long long>(nonzero_[kLaneB]));
        } else if (scenario_ == "antennas") {
            if (channels_seen_[kLaneB].size() != 10) {
                fail("antenna B seen on %zu channels, 10 enabled", channels_seen_[kLaneB].size());
            }
            if (max_exponent_[kLaneB] < 2) fail("antenna B exponent never above %d", max_exponent_[kLaneB]);
            if (settled_zero_ < 50) {
                fail("only %llu settled samples checked", static_cast<unsigned long long>(settled_zero_));
            }
        } else if (scenario_ == "strong_b") {
            if (max_exponent_b_[5] != 7) fail("antenna B of channel 5 reached exponent %d only", max_exponent_b_[5]);
            if (max_exponent_a_[5] != 0) fail("antenna A of channel 5 reached exponent %d", max_exponent_a_[5]);
            if (alone_compared_ != compared_) fail("%llu of %llu samples compared with the antenna A run",
                                                   static_cast<unsigned long long>(alone_compared_),
                                                   static_cast<unsigned long long>(compared_));
        } else if (scenario_ == "late_drain") {
            for (const auto& drain : kLateDrains) {
                const int c = drain.first;
                if (max_exponent_b_[c] < 4) fail("antenna B of channel %d reached exponent %d only", c, max_exponent_b_[c]);
                if (drained_exponent_[kLaneB][c] == 0) {
                    fail("antenna B of channel %d never left a settled sample with a nonzero exponent", c);
                }
            }
            if (settled_exponent_ < 3) {
                fail("only %llu samples of settled exponents checked", static_cast<unsigned long long>(settled_exponent_));
            }
            if (alone_compared_ != compared_) fail("%llu of %llu samples compared with the antenna A run",
                                                   static_cast<unsigned long long>(alone_compared_),
                                                   static_cast<unsigned long long>(compared_));
        }
        if (overruns_ != expected_overruns_) {
            fail("%llu overruns, %llu violations driven", static_cast<unsigned long long>(overruns_),
                 static_cast<unsigned long long>(expected_overruns_));
        }
    }
};

}  // namespace

int main(int argc, char** argv) {
    std::string scenario = "traffic";
    std::string tables = "rtl/pkg/lrx_tables_pkg.sv";
    for (int k = 1; k < argc; k++) {
        if (std::strncmp(argv[k], "+scenario=", 10) == 0) scenario = argv[k] + 10;
        if (std::strncmp(argv[k], "+tables=", 8) == 0) tables = argv[k] + 8;
    }
    Bench bench(scenario, tables);
    return bench.run(argc, argv);
}
