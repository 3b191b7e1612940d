// Channel-filter testbench: lrx_chan_filter driven with CIC bursts over the full
// 19-bit range, against the channel-filter part of the front-end model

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
            if (max_exponent_ != 7) fail("exponent 7 never seen");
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
                    "exponents 0..%d\n",
                    kBursts, static_cast<unsigned long long>(compared_), clamped_, max_exponent_);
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
    int max_exponent_ = 0;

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
            top_->i_i[lane] = 0;
            top_->i_q[lane] = 0;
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

    // Value of a channel in burst b: random, small, or the coefficient sign
    // pattern that drives the FIR to the clamp at burst 399 or 403
    long value(int c, int b, int part) {
        int target = (c == 3) ? 399 : (c == 12 ? 403 : -1);
        if (target >= 0 && b <= target && b > target - 96) {
            long sign = coef_[target - b] >= 0 ? 1 : -1;
            if (c == 12) sign = -sign;
            return sign > 0 ? kInMax : kInMin;
        }
        switch ((c + b / 64) % 4) {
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
            token.value[0] = value(c, b, 0);
            token.value[1] = value(c, b, 1);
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
                top_->i_i[lane] = static_cast<uint32_t>(token.value[0]) & 0x7ffff;
                top_->i_q[lane] = static_cast<uint32_t>(token.value[1]) & 0x7ffff;
            }
            top_->i_valid = valid;
            top_->i_restart = restart;
            step(true);
        }
        top_->i_burst_end = 1;
        step(true);
        for (int k = 9; k < kBurstSpacing && !failed_; k++) step(true);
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
        max_exponent_ = std::max(max_exponent_, exponent);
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
