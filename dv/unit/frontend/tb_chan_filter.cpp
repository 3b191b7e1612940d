// Channel-filter testbench: lrx_chan_filter driven with CIC bursts of both
// antennas over the full 19-bit range, against the channel-filter part of the
// front-end model

#include <cstdio>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vlrx_chan_filter.h"
#include "frontend_model.h"
#include "table_reader.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr int kChannels = 16;
constexpr int kBursts = 520;
constexpr int kBurstSpacing = 2100;
constexpr long kInMax = 262143;
constexpr long kInMin = -262144;

class Bench {
  public:
    explicit Bench(const std::string& tables)
        : coef_(read_table(tables, "CF_COEF")), model_(coef_), random_(4242) {
        context_ = std::make_unique<VerilatedContext>();
        top_ = std::make_unique<Vlrx_chan_filter>(context_.get());
    }

    int run(int argc, char** argv) {
        context_->commandArgs(argc, argv);
        top_->i_clk = 0;
        top_->i_rst_n = 0;
        clear_inputs();
        top_->eval();
        for (int k = 0; k < 4; k++) step(false);

        for (int c = 0; c < kChannels; c++) present_[c] = false;
        for (int b = 0; b < kBursts && !failed_; b++) burst(b);
        for (int k = 0; k < kBurstSpacing && !failed_; k++) step(true);
        if (!failed_ && !model_.expected.empty()) {
            fail("%zu expected samples never came out", model_.expected.size());
        }
        clamped_ = static_cast<int>(model_.clamps);
        if (!failed_) {
            if (compared_ < 1500) fail("only %llu samples compared", static_cast<unsigned long long>(compared_));
            if (clamped_ < 2) fail("clamp reached only %d times", clamped_);
            if (max_exponent_[0] != 7 || max_exponent_[1] != 7) fail("exponent 7 not seen on both antennas");
            if (quiet_ == 0) fail("no zero lane beside a live one");
        }
        top_->final();
#if VM_COVERAGE
        std::string file = context_->coverageFilename();
        size_t dot = file.rfind(".dat");
        if (dot != std::string::npos) file.insert(dot, "_chan_filter");
        context_->coveragep()->write(file);
#endif
        if (failed_) return 1;
        std::printf("PASS: chan_filter, %d bursts, %llu samples compared, clamp reached %d times, "
                    "exponents 0..%d on A and 0..%d on B, %llu zero B lanes beside a live A\n",
                    kBursts, static_cast<unsigned long long>(compared_), clamped_, max_exponent_[0],
                    max_exponent_[1], static_cast<unsigned long long>(quiet_));
        return 0;
    }

  private:
    std::vector<long> coef_;
    FrontendModel model_;
    std::mt19937 random_;
    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vlrx_chan_filter> top_;
    uint64_t cycle_ = 0;
    bool failed_ = false;
    bool present_[kChannels] = {};
    uint64_t compared_ = 0;
    int clamped_ = 0;
    int max_exponent_[kAntennas] = {};
    uint64_t quiet_ = 0;

    template <typename... Args>
    void fail(const char* format, Args... args) {
        if (failed_) return;
        failed_ = true;
        std::printf("FAIL: cycle %llu: ", static_cast<unsigned long long>(cycle_));
        std::printf(format, args...);
        std::printf("\n");
    }

    void clear_inputs() {
        top_->i_valid = 0;
        top_->i_restart = 0;
        top_->i_burst_end = 0;
        for (int lane = 0; lane < 2; lane++) {
            top_->i_channel[lane] = 0;
            for (int antenna = 0; antenna < kAntennas; antenna++) {
                top_->i_i[lane][antenna] = 0;
                top_->i_q[lane][antenna] = 0;
            }
        }
    }

    void step(bool rst_n) {
        top_->i_rst_n = rst_n;
        top_->i_clk = 0;
        top_->eval();
        top_->i_clk = 1;
        top_->eval();
        context_->timeInc(1);
        cycle_++;
        if (context_->gotFinish()) fail("simulation stopped (assertion)");
        clear_inputs();
        if (top_->o_valid) check(top_->o_sample);
    }

    // Value of a channel and antenna in burst b: random, small, zero, or the
    // coefficient sign pattern that drives the FIR to the clamp at burst 399
    // or 403 on A and 407 on B
    long value(int c, int antenna, int b, int part) {
        int target = -1;
        if (antenna == 0) target = (c == 3) ? 399 : (c == 12 ? 403 : -1);
        if (antenna == 1) target = (c == 6) ? 407 : -1;
        if (target >= 0 && b <= target && b > target - 96) {
            long sign = coef_[target - b] >= 0 ? 1 : -1;
            if (c == 12) sign = -sign;
            return sign > 0 ? kInMax : kInMin;
        }
        // Antenna B of every fourth channel is silent, and the others run
        // through the patterns out of step with antenna A
        if (antenna == 1 && c % 4 == 0) return 0;
        switch ((c + b / 64 + 2 * antenna) % 4) {
            case 0: return static_cast<long>(random_() % (kInMax - kInMin + 1)) + kInMin;
            case 1: return static_cast<long>(random_() % 4001) - 2000;
            case 2: return part == 0 ? 150000 : -150000;
            default: return static_cast<long>(random_() % 60001) - 30000;
        }
    }

    void burst(int b) {
        std::vector<FrontendModel::CicOut> tokens;
        for (int c = 0; c < kChannels; c++) {
            bool was = present_[c];
            // Channels drop out for a while now and then, and come back restarted
            bool present = !(c % 5 == 1 && (b / 40) % 3 == 1);
            present_[c] = present;
            if (!present) continue;
            FrontendModel::CicOut token;
            token.channel = c;
            token.restart = !was || (random_() % 97 == 0 && c != 3 && c != 12);
            for (int antenna = 0; antenna < kAntennas; antenna++) {
                token.value[antenna][0] = value(c, antenna, b, 0);
                token.value[antenna][1] = value(c, antenna, b, 1);
            }
            tokens.push_back(token);
        }
        model_.burst(tokens);

        // Slot k carries channel k on lane 0 and channel 8+k on lane 1
        for (int k = 0; k < 8 && !failed_; k++) {
            uint8_t valid = 0;
            uint8_t restart = 0;
            for (const auto& token : tokens) {
                if (token.channel % 8 != k) continue;
                int lane = token.channel / 8;
                valid |= 1 << lane;
                if (token.restart) restart |= 1 << lane;
                top_->i_channel[lane] = token.channel;
                for (int antenna = 0; antenna < kAntennas; antenna++) {
                    top_->i_i[lane][antenna] = static_cast<uint32_t>(token.value[antenna][0]) & 0x7ffff;
                    top_->i_q[lane][antenna] = static_cast<uint32_t>(token.value[antenna][1]) & 0x7ffff;
                }
            }
            top_->i_valid = valid;
            top_->i_restart = restart;
            step(true);
        }
        top_->i_burst_end = 1;
        step(true);
        for (int k = 9; k < kBurstSpacing && !failed_; k++) step(true);
    }

    // Bits of the 66-bit o_sample: channel, period, then lane B and lane A
    // with exponent, i and q each
    static int field(const VlWide<3>& word, int low, int width, bool is_signed = false) {
        uint32_t bits = 0;
        for (int k = 0; k < width; k++) {
            int at = low + k;
            bits |= ((word[at / 32] >> (at % 32)) & 1u) << k;
        }
        if (is_signed && (bits >> (width - 1)) & 1u) return static_cast<int>(bits) - (1 << width);
        return static_cast<int>(bits);
    }

    void check(const VlWide<3>& word) {
        const int channel = field(word, 62, 4);
        const int period = field(word, 54, 8);
        CfLane lane[kAntennas];
        for (int a = 0; a < kAntennas; a++) {
            lane[a] = {field(word, 27 * a + 24, 3), field(word, 27 * a + 12, 12, true), field(word, 27 * a, 12, true)};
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
        for (int a = 0; a < kAntennas; a++) max_exponent_[a] = std::max(max_exponent_[a], lane[a].exponent);
        if (channel % 4 == 0 && (lane[0].i != 0 || lane[0].q != 0)) {
            if (lane[1].i != 0 || lane[1].q != 0 || lane[1].exponent != 0) {
                fail("ch %d per %d: silent antenna B carries exp %d (%d, %d)", channel, period, lane[1].exponent,
                     lane[1].i, lane[1].q);
            }
            quiet_++;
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
