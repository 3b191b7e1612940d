// Matched-filter testbench: lrx_matched_filter against the reference model

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vlrx_matched_filter.h"
#include "table_reader.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr int kChannels = 16;
constexpr int kTaps = 33;
constexpr int kHistory = 64;
constexpr int kLatency = 41;
constexpr int kSpacing = 40;
constexpr int kShift = 14;

struct Sample {
    int channel;
    int period;
    int exponent;
    int i;
    int q;
};

struct Expected {
    uint64_t cycle;
    Sample sample;
};

// Reference written from the design specification
class MfModel {
  public:
    std::deque<Expected> expected;
    uint64_t clears_applied = 0;

    explicit MfModel(const std::vector<long>& coef) : coef_(coef) { reset(); }

    void reset() {
        for (int c = 0; c < kChannels; c++) {
            wptr_[c] = fill_[c] = 0;
            clear_[c] = false;
            previous_[c] = false;
        }
        expected.clear();
    }

    void cycle(uint64_t now, bool rst_n, uint16_t enable, bool valid, const Sample& in) {
        if (!rst_n) {
            reset();
            return;
        }
        for (int c = 0; c < kChannels; c++) {
            bool en = (enable >> c) & 1;
            if (en && !previous_[c]) clear_[c] = true;
            previous_[c] = en;
        }
        if (valid) filter(now, in);
    }

  private:
    std::vector<long> coef_;
    int wptr_[kChannels], fill_[kChannels];
    bool clear_[kChannels], previous_[kChannels];
    Sample hist_[kChannels][kHistory];

    void filter(uint64_t now, const Sample& in) {
        int c = in.channel;
        if (clear_[c]) {
            if (fill_[c] > 0) clears_applied++;
            fill_[c] = 0;
            clear_[c] = false;
        }
        int pos = wptr_[c];
        hist_[c][pos] = in;
        wptr_[c] = (pos + 1) % kHistory;
        fill_[c] = std::min(fill_[c] + 1, kTaps);

        int emax = 0;
        for (int k = 0; k < fill_[c]; k++) {
            emax = std::max(emax, hist_[c][(pos - k + kHistory) % kHistory].exponent);
        }
        long acc[2] = {0, 0};
        for (int k = 0; k < fill_[c]; k++) {
            const Sample& tap = hist_[c][(pos - k + kHistory) % kHistory];
            int shift = emax - tap.exponent;
            int mant[2] = {tap.i, tap.q};
            for (int part = 0; part < 2; part++) {
                long a = shift == 0 ? mant[part] : (mant[part] + (1l << (shift - 1))) >> shift;
                acc[part] += coef_[k] * a;
            }
        }
        Sample out;
        out.channel = c;
        out.period = in.period;
        out.exponent = emax;
        int value[2];
        for (int part = 0; part < 2; part++) {
            long r = (acc[part] + (1l << (kShift - 1))) >> kShift;
            value[part] = static_cast<int>(std::min(32767l, std::max(-32768l, r)));
        }
        out.i = value[0];
        out.q = value[1];
        expected.push_back({now + kLatency - 1, out});
    }
};

class Bench {
  public:
    explicit Bench(const std::string& tables)
        : coef_(read_table(tables, "MF_COEF")), model_(coef_), random_(20417) {
        context_ = std::make_unique<VerilatedContext>();
        top_ = std::make_unique<Vlrx_matched_filter>(context_.get());
    }

    int run(int argc, char** argv) {
        context_->commandArgs(argc, argv);
        top_->i_clk = 0;
        top_->i_rst_n = 0;
        top_->i_valid = 0;
        top_->i_enable = 0;
        top_->eval();
        for (int k = 0; k < 3; k++) step(false, 0, false, {});

        enable_ = 0xffff;
        for (int c = 0; c < kChannels; c++) exponent_[c] = random_() % 8;

        // Random traffic with block exponents, a power step and full-scale runs
        traffic(300, 0xffff, false);
        power_step();
        full_scale();
        // One channel only: the same channel at the minimum spacing
        traffic(120, 0x0008, true);
        toggles();
        // Reset in mid-traffic with an input in the first cycle after reset
        traffic(40, 0xffff, false);
        reset_in_traffic();
        traffic(200, 0xffff, false);

        for (int k = 0; k < 200 && !failed_; k++) step(true, enable_, false, {});
        if (!failed_ && !model_.expected.empty()) {
            fail("%zu expected outputs never came", model_.expected.size());
        }
        if (!failed_) final_checks();
        top_->final();
#if VM_COVERAGE
        context_->coveragep()->write();
#endif
        if (failed_) return 1;
        std::printf("PASS: %llu outputs compared, peak |out| %d, %llu history clears, max exponent %d\n",
                    static_cast<unsigned long long>(compared_), peak_,
                    static_cast<unsigned long long>(model_.clears_applied), max_exponent_);
        return 0;
    }

  private:
    std::vector<long> coef_;
    MfModel model_;
    std::mt19937 random_;
    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vlrx_matched_filter> top_;
    uint64_t cycle_ = 0;
    bool failed_ = false;
    uint16_t enable_ = 0;
    int period_ = 0;
    int exponent_[kChannels] = {};
    int step_channel_ = -1;
    int full_scale_channel_ = -1;
    int full_scale_index_ = 0;
    uint64_t compared_ = 0;
    int peak_ = 0;
    int max_exponent_ = 0;
    bool saw_exponent_change_in_span_ = false;
    int last_exponent_[kChannels] = {};
    int since_change_[kChannels] = {};

    template <typename... Args>
    void fail(const char* format, Args... args) {
        if (failed_) return;
        failed_ = true;
        std::printf("FAIL: cycle %llu: ", static_cast<unsigned long long>(cycle_));
        std::printf(format, args...);
        std::printf("\n");
    }

    void step(bool rst_n, uint16_t enable, bool valid, const Sample& in) {
        top_->i_rst_n = rst_n;
        top_->i_enable = enable;
        top_->i_valid = valid;
        uint64_t word = (uint64_t(in.channel & 0xf) << 35) | (uint64_t(in.period & 0xff) << 27) |
                        (uint64_t(in.exponent & 7) << 24) | (uint64_t(in.i & 0xfff) << 12) |
                        uint64_t(in.q & 0xfff);
        top_->i_sample = word;
        model_.cycle(cycle_, rst_n, enable, valid, in);

        top_->i_clk = 0;
        top_->eval();
        top_->i_clk = 1;
        top_->eval();
        context_->timeInc(1);
        if (context_->gotFinish()) fail("simulation stopped (assertion)");

        if (rst_n && top_->o_valid) check(top_->o_sample);
        if (rst_n && !model_.expected.empty() && model_.expected.front().cycle < cycle_) {
            fail("output due in cycle %llu missing", static_cast<unsigned long long>(model_.expected.front().cycle));
        }
        cycle_++;
        if (cycle_ > 2000000) fail("watchdog");
    }

    void check(uint64_t word) {
        Sample got;
        got.channel = (word >> 43) & 0xf;
        got.period = (word >> 35) & 0xff;
        got.exponent = (word >> 32) & 7;
        got.i = static_cast<int16_t>((word >> 16) & 0xffff);
        got.q = static_cast<int16_t>(word & 0xffff);
        if (model_.expected.empty()) {
            fail("unexpected output channel %d", got.channel);
            return;
        }
        Expected want = model_.expected.front();
        model_.expected.pop_front();
        const Sample& w = want.sample;
        if (want.cycle != cycle_) {
            fail("output in cycle %llu, expected in %llu", static_cast<unsigned long long>(cycle_),
                 static_cast<unsigned long long>(want.cycle));
        }
        if (got.channel != w.channel || got.period != w.period || got.exponent != w.exponent ||
            got.i != w.i || got.q != w.q) {
            fail("output %llu: got ch %d per %d exp %d %d %d, expected ch %d per %d exp %d %d %d",
                 static_cast<unsigned long long>(compared_), got.channel, got.period, got.exponent,
                 got.i, got.q, w.channel, w.period, w.exponent, w.i, w.q);
        }
        compared_++;
        peak_ = std::max({peak_, std::abs(got.i), std::abs(got.q)});
        max_exponent_ = std::max(max_exponent_, got.exponent);
    }

    int mantissa(int channel) {
        if (channel == full_scale_channel_) {
            // Sign pattern that drives the accumulator to its largest magnitude
            int k = full_scale_index_ % kTaps;
            return coef_[kTaps - 1 - k] >= 0 ? 2047 : -2048;
        }
        int range = (random_() % 4 == 0) ? 2048 : 1 << (random_() % 11 + 1);
        return static_cast<int>(random_() % (2 * range)) - range;
    }

    Sample make(int channel) {
        Sample s;
        s.channel = channel;
        s.period = period_ & 0xff;
        s.exponent = exponent_[channel];
        s.i = mantissa(channel);
        s.q = channel == full_scale_channel_ ? s.i : mantissa(channel);
        if (s.exponent != last_exponent_[channel]) {
            if (since_change_[channel] < kTaps) saw_exponent_change_in_span_ = true;
            since_change_[channel] = 0;
        }
        last_exponent_[channel] = s.exponent;
        since_change_[channel]++;
        return s;
    }

    void idle(int cycles) {
        for (int k = 0; k < cycles && !failed_; k++) step(true, enable_, false, {});
    }

    void send(const Sample& s, bool minimum) {
        step(true, enable_, true, s);
        idle((minimum || random_() % 2) ? kSpacing - 1 : kSpacing - 1 + random_() % 30);
    }

    // Periods of samples, increasing channels, block exponents every 16 periods
    void traffic(int periods, uint16_t channels, bool minimum) {
        for (int p = 0; p < periods && !failed_; p++, period_++) {
            if ((period_ % 16) == 0) {
                for (int c = 0; c < kChannels; c++) {
                    if (c != step_channel_) exponent_[c] = random_() % 8;
                }
            }
            for (int c = 0; c < kChannels; c++) {
                if (!((channels >> c) & 1) || !((enable_ >> c) & 1)) continue;
                if (!minimum && channels == 0xffff && random_() % 8 == 0) continue;
                send(make(c), minimum);
                if (c == full_scale_channel_) full_scale_index_++;
            }
        }
    }

    void power_step() {
        step_channel_ = 6;
        exponent_[6] = 1;
        traffic(40, 0x0040, true);
        // Step inside the span, not on a block boundary of the other channels
        exponent_[6] = 6;
        traffic(40, 0x0040, true);
        step_channel_ = -1;
    }

    void full_scale() {
        full_scale_channel_ = 5;
        exponent_[5] = 0;
        full_scale_index_ = 0;
        step_channel_ = 5;
        traffic(80, 0x0020, true);
        full_scale_channel_ = -1;
        step_channel_ = -1;
    }

    void toggles() {
        // Rising enables at, before and after a sample of the channel
        for (int round = 0; round < 24 && !failed_; round++) {
            int c = random_() % kChannels;
            enable_ &= ~(1u << c);
            idle(3 + random_() % 20);
            int where = static_cast<int>(random_() % 3) - 1;
            if (where < 0) {
                enable_ |= 1u << c;
                idle(1 + random_() % 5);
                send(make(c), true);
            } else if (where == 0) {
                enable_ |= 1u << c;
                step(true, enable_, true, make(c));
                idle(kSpacing - 1);
            } else {
                step(true, enable_, true, make(c));
                enable_ |= 1u << c;
                idle(kSpacing - 1);
            }
            traffic(4, 1u << c, true);
            traffic(3, 0xffff, false);
        }
        enable_ = 0xffff;
    }

    void reset_in_traffic() {
        // Mid-job: the sample is still in the MAC when reset comes
        send(make(2), true);
        step(true, enable_, true, make(3));
        idle(11);
        for (int k = 0; k < 4; k++) step(false, enable_, k == 1, make(4));
        step(true, enable_, true, make(7));
        idle(kSpacing - 1);
    }

    void final_checks() {
        if (compared_ < 5000) fail("only %llu outputs compared", static_cast<unsigned long long>(compared_));
        if (peak_ < 18000) fail("full-scale run peaked at %d only", peak_);
        if (peak_ >= 32767) fail("output saturated (%d)", peak_);
        if (max_exponent_ != 7) fail("exponent 7 never seen");
        if (!saw_exponent_change_in_span_) fail("no exponent change inside a span");
        if (model_.clears_applied < 10) {
            fail("only %llu history clears", static_cast<unsigned long long>(model_.clears_applied));
        }
    }
};

}  // namespace

int main(int argc, char** argv) {
    std::string tables = "rtl/pkg/lrx_tables_pkg.sv";
    for (int k = 1; k < argc; k++) {
        if (std::strncmp(argv[k], "+tables=", 8) == 0) tables = argv[k] + 8;
    }
    Bench bench(tables);
    return bench.run(argc, argv);
}
