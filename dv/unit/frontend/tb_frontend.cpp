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

// One change of configuration or stimulus, applied a number of cycles after a
// word was accepted (10 is after its slots, 1 to 8 inside them)
struct Event {
    std::function<void()> apply;
    int offset = 10;
};

class Bench {
  public:
    Bench(const std::string& scenario, const std::string& tables)
        : scenario_(scenario), model_(read_table(tables, "CF_COEF")), random_(7 + scenario.size()) {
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
        for (int k = 0; k < 4; k++) step(false, false, 0, 0);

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

            int adc_i = 0;
            int adc_q = 0;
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
        for (uint64_t k = 0; k < kDrainCycles && !failed_; k++) step(true, false, 0, 0);
        if (!failed_ && !model_.expected.empty()) {
            fail("%zu expected samples never came out", model_.expected.size());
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
        std::printf("PASS: %s, %llu words, %llu samples compared (%llu nonzero, exponents 0..%d), "
                    "%llu overruns, %d resets, output %llu to %llu cycles after the decimation word\n",
                    scenario_.c_str(), static_cast<unsigned long long>(model_.accepted_words),
                    static_cast<unsigned long long>(compared_),
                    static_cast<unsigned long long>(nonzero_), max_exponent_,
                    static_cast<unsigned long long>(overruns_), resets_,
                    static_cast<unsigned long long>(min_latency_),
                    static_cast<unsigned long long>(max_latency_));
        return 0;
    }

  private:
    std::string scenario_;
    FrontendModel model_;
    std::mt19937 random_;
    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vlrx_frontend> top_;
    uint64_t cycle_ = 0;
    bool failed_ = false;
    uint16_t enable_ = 0;
    uint32_t increment_[16] = {};
    Tone tone_[16] = {};
    double tone_phase_[16] = {};
    int periods_ = 0;
    std::map<uint64_t, std::vector<Event>> plan_;
    std::map<uint64_t, std::vector<Event>> events_at_cycle_;
    std::set<uint64_t> violation_words_;
    std::set<uint64_t> reset_words_;
    uint64_t compared_ = 0;
    uint64_t nonzero_ = 0;
    uint64_t overruns_ = 0;
    uint64_t expected_overruns_ = 0;
    uint64_t last_output_cycle_ = 0;
    uint64_t decimation_cycle_ = 0;
    uint64_t min_latency_ = UINT64_MAX;
    uint64_t max_latency_ = 0;
    uint64_t last_valid_cycle_ = 0;
    bool seen_valid_ = false;
    int max_exponent_ = 0;
    int resets_ = 0;
    std::set<int> channels_seen_;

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
        tone_[c] = {hertz + offset, amplitude};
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
            plan_[34 * kWordsPerPeriod + 250].push_back({[this] { tone_[7].amplitude = 2600; }});
            // ADC spacing violations
            for (uint64_t word : {5000ull, 12345ull, 20001ull, 30150ull}) violation_words_.insert(word);
        } else if (scenario_ == "reset") {
            periods_ = 60;
            enable_ = 0xffff;
            // One strong channel to reach the top exponents
            for (int c = 0; c < 16; c++) tone_[c].amplitude = 100.0;
            tone_[4].amplitude = 30600.0;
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
        } else {
            std::printf("FAIL: unknown scenario %s\n", scenario_.c_str());
            std::exit(1);
        }
    }

    void sample(int& adc_i, int& adc_q) {
        double re = 0.0;
        double im = 0.0;
        for (int c = 0; c < 16; c++) {
            re += tone_[c].amplitude * std::cos(tone_phase_[c]);
            im += tone_[c].amplitude * std::sin(tone_phase_[c]);
            tone_phase_[c] = std::fmod(tone_phase_[c] + 2.0 * M_PI * tone_[c].hertz / kAdcRate,
                                       2.0 * M_PI);
        }
        std::uniform_int_distribution<int> noise(-16, 16);
        adc_i = std::max(-32768, std::min(32767, static_cast<int>(std::lround(re)) + noise(random_)));
        adc_q = std::max(-32768, std::min(32767, static_cast<int>(std::lround(im)) + noise(random_)));
    }

    void drive_cfg() {
        for (int c = 0; c < 16; c++) top_->i_cfg[c] = increment_[c];
        top_->i_cfg[16] = enable_;
    }

    void step(bool rst_n, bool valid, int adc_i, int adc_q) {
        drive_cfg();
        top_->i_rst_n = rst_n;
        top_->i_adc_valid = valid;
        top_->i_adc_i = static_cast<uint16_t>(adc_i);
        top_->i_adc_q = static_cast<uint16_t>(adc_q);
        uint64_t words_before = model_.accepted_words;
        bool dropped = model_.cycle(rst_n, valid, adc_i, adc_q, enable_, increment_);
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

    void check(uint64_t word) {
        int channel = (word >> 35) & 0xf;
        int period = (word >> 27) & 0xff;
        int exponent = (word >> 24) & 0x7;
        int i = static_cast<int>((word >> 12) & 0xfff);
        int q = static_cast<int>(word & 0xfff);
        if (i & 0x800) i -= 0x1000;
        if (q & 0x800) q -= 0x1000;
        if (model_.expected.empty()) {
            fail("unexpected sample channel %d period %d", channel, period);
            return;
        }
        CfSample want = model_.expected.front();
        model_.expected.pop_front();
        if (channel != want.channel || period != want.period || exponent != want.exponent ||
            i != want.i || q != want.q) {
            fail("sample %llu: got ch %d per %d exp %d i %d q %d, expected ch %d per %d exp %d i %d q %d",
                 static_cast<unsigned long long>(compared_), channel, period, exponent, i, q,
                 want.channel, want.period, want.exponent, want.i, want.q);
        }
        compared_++;
        if (i != 0 || q != 0) {
            nonzero_++;
            channels_seen_.insert(channel);
        }
        max_exponent_ = std::max(max_exponent_, exponent);
    }

    void final_checks() {
        if (compared_ < 300) fail("only %llu samples compared", static_cast<unsigned long long>(compared_));
        if (nonzero_ < compared_ / 3) fail("only %llu nonzero samples", static_cast<unsigned long long>(nonzero_));
        if (channels_seen_.size() != 16) fail("signal seen on %zu channels only", channels_seen_.size());
        int want_exponent = scenario_ == "reset" ? 7 : 3;
        if (max_exponent_ < want_exponent) fail("exponent never above %d", max_exponent_);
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
