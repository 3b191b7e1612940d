// Matched-filter testbench: lrx_matched_filter on both antennas against the
// bit-true model and a reference written from the design specification

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vlrx_matched_filter.h"
#include "lrx_model.h"
#include "table_reader.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr int kChannels = 16;
constexpr int kLanes = 2;
constexpr int kTaps = 33;
constexpr int kHistory = 64;
constexpr int kLatency = 41;
constexpr int kSpacing = 40;
constexpr int kShift = 14;
constexpr int kInLaneBits = 27;
constexpr int kOutLaneBits = 35;

struct Lane {
    int exponent = 0;
    int i = 0;
    int q = 0;
};

struct Sample {
    int channel = 0;
    int period = 0;
    Lane lane[kLanes];
};

struct Expected {
    uint64_t cycle;
    Sample sample;
};

using Word = unsigned __int128;

// Reference written from the design specification, both lanes on one history
class MfReference {
  public:
    std::deque<Expected> expected;
    uint64_t clears_applied = 0;

    explicit MfReference(const std::vector<long>& coef) : coef_(coef) { reset(); }

    void reset() {
        for (int c = 0; c < kChannels; c++) {
            wptr_[c] = fill_[c] = 0;
            clear_[c] = false;
            previous_[c] = false;
        }
        expected.clear();
    }

    // Returns the channels whose enable rose in this cycle
    uint16_t cycle(uint64_t now, bool rst_n, uint16_t enable, bool valid, const Sample& in) {
        uint16_t rising = 0;
        if (!rst_n) {
            reset();
            return 0;
        }
        for (int c = 0; c < kChannels; c++) {
            bool en = (enable >> c) & 1;
            if (en && !previous_[c]) {
                clear_[c] = true;
                rising |= 1u << c;
            }
            previous_[c] = en;
        }
        if (valid) filter(now, in);
        return rising;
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

        Sample out;
        out.channel = c;
        out.period = in.period;
        for (int lane = 0; lane < kLanes; lane++) {
            int emax = 0;
            for (int k = 0; k < fill_[c]; k++) {
                emax = std::max(emax, hist_[c][(pos - k + kHistory) % kHistory].lane[lane].exponent);
            }
            long acc[2] = {0, 0};
            for (int k = 0; k < fill_[c]; k++) {
                const Lane& tap = hist_[c][(pos - k + kHistory) % kHistory].lane[lane];
                int shift = emax - tap.exponent;
                int mant[2] = {tap.i, tap.q};
                for (int part = 0; part < 2; part++) {
                    long a = shift == 0 ? mant[part] : (mant[part] + (1l << (shift - 1))) >> shift;
                    acc[part] += coef_[k] * a;
                }
            }
            int value[2];
            for (int part = 0; part < 2; part++) {
                long r = (acc[part] + (1l << (kShift - 1))) >> kShift;
                value[part] = static_cast<int>(std::min(32767l, std::max(-32768l, r)));
            }
            out.lane[lane] = {emax, value[0], value[1]};
        }
        expected.push_back({now + kLatency - 1, out});
    }
};

// Antenna B traffic: the same kind of words as A, silent, or a strong tone
enum class LaneB { Random, Zero, Tone };

class Bench {
  public:
    explicit Bench(const std::string& tables)
        : coef_(read_table(tables, "MF_COEF")), reference_(coef_), random_(20417) {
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
        for (int c = 0; c < kChannels; c++) {
            for (int lane = 0; lane < kLanes; lane++) exponent_[lane][c] = random_() % 8;
        }

        // Antenna B silent everywhere, as in release 1.0
        set_lane_b(LaneB::Zero);
        traffic(150, 0xffff, false);
        // Independent words on both antennas, then mixed per channel
        set_lane_b(LaneB::Random);
        traffic(150, 0xffff, false);
        mixed_lane_b();
        traffic(150, 0xffff, false);
        power_step(0);
        power_step(1);
        full_scale(0);
        full_scale(1);
        // One channel only: the same channel at the minimum spacing
        set_lane_b(LaneB::Random);
        traffic(120, 0x0008, true);
        toggles();
        // Antenna B dropping to zero in mid-stream, as a disabled antenna does
        mixed_lane_b();
        traffic(40, 0xffff, false);
        set_lane_b(LaneB::Zero);
        traffic(60, 0xffff, false);
        // Reset in mid-traffic with an input in the first cycle after reset
        set_lane_b(LaneB::Random);
        traffic(40, 0xffff, false);
        reset_in_traffic();
        traffic(200, 0xffff, false);

        for (int k = 0; k < 200 && !failed_; k++) step(true, enable_, false, {});
        if (!failed_ && !reference_.expected.empty()) {
            fail("%zu expected outputs never came", reference_.expected.size());
        }
        if (!failed_) final_checks();
        top_->final();
#if VM_COVERAGE
        context_->coveragep()->write();
#endif
        if (failed_) return 1;
        std::printf("PASS: %llu outputs compared with the bit-true model and the reference, peak |out| A %d B %d, "
                    "%llu history clears, %llu exact-zero B outputs after live B input\n",
                    static_cast<unsigned long long>(compared_), peak_[0], peak_[1],
                    static_cast<unsigned long long>(reference_.clears_applied),
                    static_cast<unsigned long long>(drained_zeros_));
        return 0;
    }

  private:
    std::vector<long> coef_;
    MfReference reference_;
    lrx::MatchedFilter model_;
    std::deque<lrx::MfSample> model_expected_;
    std::mt19937 random_;
    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vlrx_matched_filter> top_;
    uint64_t cycle_ = 0;
    bool failed_ = false;
    uint16_t enable_ = 0;
    int period_ = 0;
    int exponent_[kLanes][kChannels] = {};
    LaneB lane_b_[kChannels] = {};
    int step_lane_ = -1;
    int step_channel_ = -1;
    int full_scale_lane_ = -1;
    int full_scale_channel_ = -1;
    int full_scale_index_ = 0;
    uint64_t compared_ = 0;
    uint64_t drained_zeros_ = 0;
    int peak_[kLanes] = {};
    int max_exponent_[kLanes] = {};
    bool saw_exponent_change_in_span_[kLanes] = {};
    bool saw_different_exponents_ = false;
    int last_exponent_[kLanes][kChannels] = {};
    int since_change_[kLanes][kChannels] = {};
    bool b_was_live_[kChannels] = {};

    template <typename... Args>
    void fail(const char* format, Args... args) {
        if (failed_) return;
        failed_ = true;
        std::printf("FAIL: cycle %llu: ", static_cast<unsigned long long>(cycle_));
        std::printf(format, args...);
        std::printf("\n");
    }

    static Word pack(const Sample& in) {
        Word word = 0;
        for (int lane = kLanes - 1; lane >= 0; lane--) {
            const Lane& l = in.lane[lane];
            word = (word << kInLaneBits) | (Word(l.exponent & 7) << 24) | (Word(l.i & 0xfff) << 12) |
                   Word(l.q & 0xfff);
        }
        word |= Word(in.period & 0xff) << (kLanes * kInLaneBits);
        word |= Word(in.channel & 0xf) << (kLanes * kInLaneBits + 8);
        return word;
    }

    static Sample unpack(const VlWide<3>& wide) {
        Word word = Word(wide[0]) | (Word(wide[1]) << 32) | (Word(wide[2]) << 64);
        Sample s;
        for (int lane = 0; lane < kLanes; lane++) {
            uint64_t bits = uint64_t(word >> (lane * kOutLaneBits)) & ((uint64_t(1) << kOutLaneBits) - 1);
            s.lane[lane].exponent = (bits >> 32) & 7;
            s.lane[lane].i = static_cast<int16_t>((bits >> 16) & 0xffff);
            s.lane[lane].q = static_cast<int16_t>(bits & 0xffff);
        }
        s.period = int(word >> (kLanes * kOutLaneBits)) & 0xff;
        s.channel = int(word >> (kLanes * kOutLaneBits + 8)) & 0xf;
        return s;
    }

    static lrx::CfSample to_model(const Sample& in) {
        lrx::CfSample s;
        s.channel = in.channel;
        s.period = in.period;
        for (int lane = 0; lane < kLanes; lane++) {
            s.lane[lane].exponent = in.lane[lane].exponent;
            s.lane[lane].i = in.lane[lane].i;
            s.lane[lane].q = in.lane[lane].q;
        }
        return s;
    }

    void step(bool rst_n, uint16_t enable, bool valid, const Sample& in) {
        top_->i_rst_n = rst_n;
        top_->i_enable = enable;
        top_->i_valid = valid;
        Word word = pack(in);
        top_->i_sample[0] = uint32_t(word);
        top_->i_sample[1] = uint32_t(word >> 32);
        top_->i_sample[2] = uint32_t(word >> 64);
        uint16_t rising = reference_.cycle(cycle_, rst_n, enable, valid, in);
        if (!rst_n) {
            model_.reset();
            model_expected_.clear();
        } else {
            for (int c = 0; c < kChannels; c++) {
                if ((rising >> c) & 1) model_.clear_channel(c);
            }
            if (valid) model_expected_.push_back(model_.push(to_model(in)));
        }

        top_->i_clk = 0;
        top_->eval();
        top_->i_clk = 1;
        top_->eval();
        context_->timeInc(1);
        if (context_->gotFinish()) fail("simulation stopped (assertion)");

        if (rst_n && top_->o_valid) check(unpack(top_->o_sample));
        if (rst_n && !reference_.expected.empty() && reference_.expected.front().cycle < cycle_) {
            fail("output due in cycle %llu missing",
                 static_cast<unsigned long long>(reference_.expected.front().cycle));
        }
        cycle_++;
        if (cycle_ > 4000000) fail("watchdog");
    }

    static bool same(const Sample& a, const Sample& b) {
        if (a.channel != b.channel || a.period != b.period) return false;
        for (int lane = 0; lane < kLanes; lane++) {
            if (a.lane[lane].exponent != b.lane[lane].exponent || a.lane[lane].i != b.lane[lane].i ||
                a.lane[lane].q != b.lane[lane].q)
                return false;
        }
        return true;
    }

    void report(const char* what, const Sample& got, const Sample& want) {
        fail("output %llu: %s: got ch %d per %d A(%d %d %d) B(%d %d %d), expected ch %d per %d A(%d %d %d) "
             "B(%d %d %d)",
             static_cast<unsigned long long>(compared_), what, got.channel, got.period, got.lane[0].exponent,
             got.lane[0].i, got.lane[0].q, got.lane[1].exponent, got.lane[1].i, got.lane[1].q, want.channel,
             want.period, want.lane[0].exponent, want.lane[0].i, want.lane[0].q, want.lane[1].exponent,
             want.lane[1].i, want.lane[1].q);
    }

    void check(const Sample& got) {
        if (reference_.expected.empty() || model_expected_.empty()) {
            fail("unexpected output channel %d", got.channel);
            return;
        }
        Expected want = reference_.expected.front();
        reference_.expected.pop_front();
        lrx::MfSample bit_true = model_expected_.front();
        model_expected_.pop_front();
        Sample model_out;
        model_out.channel = bit_true.channel;
        model_out.period = bit_true.period;
        for (int lane = 0; lane < kLanes; lane++) {
            model_out.lane[lane] = {bit_true.lane[lane].exponent, bit_true.lane[lane].i, bit_true.lane[lane].q};
        }
        if (want.cycle != cycle_) {
            fail("output in cycle %llu, expected in %llu", static_cast<unsigned long long>(cycle_),
                 static_cast<unsigned long long>(want.cycle));
        }
        if (!same(got, model_out)) report("RTL against the bit-true model", got, model_out);
        if (!same(want.sample, model_out)) report("reference against the bit-true model", want.sample, model_out);
        compared_++;
        for (int lane = 0; lane < kLanes; lane++) {
            peak_[lane] = std::max({peak_[lane], std::abs(got.lane[lane].i), std::abs(got.lane[lane].q)});
            max_exponent_[lane] = std::max(max_exponent_[lane], got.lane[lane].exponent);
        }
        if (got.lane[0].exponent != got.lane[1].exponent) saw_different_exponents_ = true;
        if (b_was_live_[got.channel] && lane_b_[got.channel] == LaneB::Zero && got.lane[1].i == 0 &&
            got.lane[1].q == 0 && got.lane[0].i != 0)
            drained_zeros_++;
    }

    int mantissa(int lane, int channel) {
        if (lane == full_scale_lane_ && channel == full_scale_channel_) {
            // Sign pattern that drives the accumulator to its largest magnitude
            int k = full_scale_index_ % kTaps;
            return coef_[kTaps - 1 - k] >= 0 ? 2047 : -2048;
        }
        int range = (random_() % 4 == 0) ? 2048 : 1 << (random_() % 11 + 1);
        return static_cast<int>(random_() % (2 * range)) - range;
    }

    Lane make_lane(int lane, int channel) {
        Lane l;
        l.exponent = exponent_[lane][channel];
        bool silent = lane == 1 && lane_b_[channel] == LaneB::Zero && full_scale_lane_ != 1;
        if (silent) return l;
        if (lane == 1 && lane_b_[channel] == LaneB::Tone && full_scale_lane_ != 1) {
            // A strong tone near a quarter of the sample rate
            double phase = 1.5707963 * 1.01 * period_;
            l.i = static_cast<int>(2000.0 * std::cos(phase));
            l.q = static_cast<int>(2000.0 * std::sin(phase));
            return l;
        }
        l.i = mantissa(lane, channel);
        l.q = (lane == full_scale_lane_ && channel == full_scale_channel_) ? l.i : mantissa(lane, channel);
        return l;
    }

    Sample make(int channel) {
        Sample s;
        s.channel = channel;
        s.period = period_ & 0xff;
        for (int lane = 0; lane < kLanes; lane++) {
            s.lane[lane] = make_lane(lane, channel);
            if (s.lane[lane].exponent != last_exponent_[lane][channel]) {
                if (since_change_[lane][channel] < kTaps) saw_exponent_change_in_span_[lane] = true;
                since_change_[lane][channel] = 0;
            }
            last_exponent_[lane][channel] = s.lane[lane].exponent;
            since_change_[lane][channel]++;
        }
        if (s.lane[1].i != 0 || s.lane[1].q != 0) b_was_live_[channel] = true;
        return s;
    }

    void idle(int cycles) {
        for (int k = 0; k < cycles && !failed_; k++) step(true, enable_, false, {});
    }

    void send(const Sample& s, bool minimum) {
        step(true, enable_, true, s);
        idle((minimum || random_() % 2) ? kSpacing - 1 : kSpacing - 1 + random_() % 30);
    }

    void set_lane_b(LaneB mode) {
        for (int c = 0; c < kChannels; c++) lane_b_[c] = mode;
    }

    void mixed_lane_b() {
        for (int c = 0; c < kChannels; c++) lane_b_[c] = static_cast<LaneB>(c % 3);
    }

    // Periods of samples, increasing channels, block exponents every 16 periods,
    // chosen for each antenna on its own
    void traffic(int periods, uint16_t channels, bool minimum) {
        for (int p = 0; p < periods && !failed_; p++, period_++) {
            if ((period_ % 16) == 0) {
                for (int lane = 0; lane < kLanes; lane++) {
                    for (int c = 0; c < kChannels; c++) {
                        if (c != step_channel_ || lane != step_lane_) exponent_[lane][c] = random_() % 8;
                    }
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

    void power_step(int lane) {
        step_lane_ = lane;
        step_channel_ = 6;
        exponent_[lane][6] = 1;
        traffic(40, 0x0040, true);
        // Step inside the span, not on a block boundary of the other channels
        exponent_[lane][6] = 6;
        traffic(40, 0x0040, true);
        step_channel_ = -1;
        step_lane_ = -1;
    }

    void full_scale(int lane) {
        full_scale_lane_ = lane;
        full_scale_channel_ = 5;
        exponent_[lane][5] = 0;
        full_scale_index_ = 0;
        step_lane_ = lane;
        step_channel_ = 5;
        traffic(80, 0x0020, true);
        full_scale_lane_ = -1;
        full_scale_channel_ = -1;
        step_channel_ = -1;
        step_lane_ = -1;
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
        if (compared_ < 8000) fail("only %llu outputs compared", static_cast<unsigned long long>(compared_));
        for (int lane = 0; lane < kLanes; lane++) {
            const char* name = lane == 0 ? "A" : "B";
            if (peak_[lane] < 18000) fail("full-scale run on %s peaked at %d only", name, peak_[lane]);
            if (peak_[lane] >= 32767) fail("output %s saturated (%d)", name, peak_[lane]);
            if (max_exponent_[lane] != 7) fail("exponent 7 never seen on %s", name);
            if (!saw_exponent_change_in_span_[lane]) fail("no exponent change inside a span on %s", name);
        }
        if (!saw_different_exponents_) fail("the two lanes never had different exponents");
        if (drained_zeros_ < 100) {
            fail("only %llu exact-zero B outputs after live input", static_cast<unsigned long long>(drained_zeros_));
        }
        if (reference_.clears_applied < 10) {
            fail("only %llu history clears", static_cast<unsigned long long>(reference_.clears_applied));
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
