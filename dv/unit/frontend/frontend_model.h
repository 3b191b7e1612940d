// Bit-true front-end reference, written from the design specification
#pragma once

#include <cmath>
#include <cstdint>
#include <deque>
#include <vector>

// Antenna lanes: 0 is antenna A, 1 is antenna B
constexpr int kAntennas = 2;

struct CfLane {
    int exponent;
    int i;
    int q;
};

struct CfSample {
    int channel;
    int period;
    CfLane lane[kAntennas];
};

class FrontendModel {
  public:
    static constexpr int kChannels = 16;
    static constexpr int kStages = 5;
    static constexpr int kDecim = 150;
    static constexpr int kTaps = 96;
    static constexpr int kBlock = 16;
    static constexpr int kSpacing = 14;
    static constexpr int kShift = 20;
    static constexpr long kYMax = 262079;
    static constexpr long kYMin = -262144;

    std::deque<CfSample> expected;
    uint64_t accepted_words = 0;
    uint64_t clamps = 0;

    uint64_t words_since_reset() const { return word_; }

    struct CicOut {
        int channel;
        bool restart;
        int64_t value[kAntennas][2];
    };

    // One CIC burst into the channel filter, channels in increasing order
    void burst(const std::vector<CicOut>& tokens) { channel_filter(tokens); }

    explicit FrontendModel(const std::vector<long>& coef) : coef_(coef) {
        for (int k = 0; k < 1024; k++) {
            table_[k] = std::lround(32767.0 * std::sin(2.0 * M_PI * (k + 0.5) / 4096.0));
        }
        reset();
    }

    void reset() {
        gap_ = kSpacing;
        slot_ = -1;
        word_ = 0;
        bursts_ = 0;
        expected.clear();
        for (int c = 0; c < kChannels; c++) {
            phase_[c] = 0;
            enabled_[c] = false;
            fresh_[c] = true;
            wptr_[c] = fill_[c] = dfill_[c] = 0;
            for (int a = 0; a < kAntennas; a++) exp_[c][a] = bmax_[c][a] = bmin_[c][a] = 0;
        }
    }

    // One clock cycle with the inputs of that cycle; returns true when the valid
    // is dropped (overrun in the next cycle). The word accepted in cycle t is
    // mixed in slots t+1..t+8 with the configuration of each slot cycle.
    // antenna_enable holds the effective enables, bit c of entry a.
    bool cycle(bool rst_n, bool valid, const int* adc_i, const int* adc_q, uint16_t enable,
               const uint16_t* antenna_enable, const uint32_t* increment) {
        if (!rst_n) {
            reset();
            return false;
        }
        if (slot_ >= 0) {
            for (int c : {slot_, slot_ + kChannels / 2}) {
                bool lane_enable[kAntennas];
                for (int a = 0; a < kAntennas; a++) lane_enable[a] = (antenna_enable[a] >> c) & 1;
                channel_slot(c, (enable >> c) & 1, lane_enable, increment[c]);
            }
            if (++slot_ == kChannels / 2) {
                slot_ = -1;
                finish_word();
            }
        }
        bool accept = valid && gap_ == kSpacing;
        if (accept) {
            gap_ = 1;
            start_word(adc_i, adc_q);
        } else if (gap_ != kSpacing) {
            gap_++;
        }
        return valid && !accept;
    }

  private:
    std::vector<long> coef_;
    long table_[1024];
    int gap_;
    int slot_;
    int adc_i_[kAntennas] = {};
    int adc_q_[kAntennas] = {};
    bool decimate_ = false;
    uint64_t word_;
    uint64_t bursts_;
    uint32_t phase_[kChannels];
    bool enabled_[kChannels];
    bool fresh_[kChannels];
    int64_t integ_[kStages][kChannels][kAntennas][2];
    int64_t comb_[kStages][kChannels][kAntennas][2];
    int64_t hist_[kChannels][kTaps][kAntennas][2];
    int64_t dline_[kChannels][kBlock][kAntennas][2];
    int wptr_[kChannels], fill_[kChannels], dfill_[kChannels];
    int exp_[kChannels][kAntennas];
    int64_t bmax_[kChannels][kAntennas], bmin_[kChannels][kAntennas];

    static int64_t wrap52(int64_t value) {
        uint64_t bits = static_cast<uint64_t>(value) & ((1ull << 52) - 1);
        if (bits >> 51) bits |= ~((1ull << 52) - 1);
        return static_cast<int64_t>(bits);
    }

    long full_wave(int m) const {
        int quadrant = (m >> 10) & 3;
        int index = m & 1023;
        switch (quadrant) {
            case 0: return table_[index];
            case 1: return table_[1023 - index];
            case 2: return -table_[index];
            default: return -table_[1023 - index];
        }
    }

    struct SlotOut {
        bool present;
        CicOut out;
    };
    SlotOut slot_out_[kChannels];

    void start_word(const int* adc_i, const int* adc_q) {
        for (int a = 0; a < kAntennas; a++) {
            adc_i_[a] = adc_i[a];
            adc_q_[a] = adc_q[a];
        }
        decimate_ = (word_ % kDecim) == kDecim - 1;
        word_++;
        accepted_words++;
        slot_ = 0;
        for (int c = 0; c < kChannels; c++) slot_out_[c].present = false;
    }

    void finish_word() {
        if (!decimate_) return;
        std::vector<CicOut> burst;
        for (int c = 0; c < kChannels; c++) {
            if (slot_out_[c].present) burst.push_back(slot_out_[c].out);
        }
        channel_filter(burst);
    }

    void channel_slot(int c, bool en, const bool* lane_enable, uint32_t increment) {
        bool restart = en && !enabled_[c];
        uint32_t phi = phase_[c];
        phase_[c] = en ? phi + increment : 0;
        enabled_[c] = en;
        if (!en) return;

        // Mixer, a disabled antenna leaves it as zero
        int m = phi >> 20;
        int64_t s = full_wave(m);
        int64_t co = full_wave((m + 1024) & 4095);
        int64_t v[kAntennas][2];
        for (int a = 0; a < kAntennas; a++) {
            int64_t wi = adc_i_[a];
            int64_t wq = adc_q_[a];
            v[a][0] = lane_enable[a] ? (wi * co + wq * s + 65536) >> 17 : 0;
            v[a][1] = lane_enable[a] ? (wq * co - wi * s + 65536) >> 17 : 0;
        }

        // Integrators
        for (int st = 0; st < kStages; st++) {
            for (int a = 0; a < kAntennas; a++) {
                for (int p = 0; p < 2; p++) {
                    integ_[st][c][a][p] = wrap52((restart ? 0 : integ_[st][c][a][p]) + v[a][p]);
                    v[a][p] = integ_[st][c][a][p];
                }
            }
        }
        if (!decimate_) {
            fresh_[c] = fresh_[c] || restart;
            return;
        }

        // Combs
        bool f = fresh_[c] || restart;
        CicOut& out = slot_out_[c].out;
        for (int a = 0; a < kAntennas; a++) {
            for (int p = 0; p < 2; p++) {
                int64_t u = v[a][p];
                for (int st = 0; st < kStages; st++) {
                    int64_t in = u;
                    u = wrap52(in - (f ? 0 : comb_[st][c][a][p]));
                    comb_[st][c][a][p] = in;
                }
                out.value[a][p] = (u + (1ll << 31)) >> 32;
            }
        }
        fresh_[c] = false;
        slot_out_[c].present = true;
        out.channel = c;
        out.restart = f;
    }

    static bool fits(int64_t high, int64_t low, int e) {
        int64_t h = e == 0 ? 2047 : (1ll << (e + 11)) - (1ll << (e - 1)) - 1;
        int64_t l = e == 0 ? -2048 : -(1ll << (e + 11)) - (1ll << (e - 1));
        return high <= h && low >= l;
    }

    void channel_filter(const std::vector<CicOut>& burst) {
        uint64_t b = bursts_++;
        bool output = (b % 4) == 3;
        int p = static_cast<int>((b / 4) % 256);
        for (const CicOut& token : burst) {
            int c = token.channel;
            if (token.restart) {
                wptr_[c] = fill_[c] = dfill_[c] = 0;
                for (int a = 0; a < kAntennas; a++) exp_[c][a] = bmax_[c][a] = bmin_[c][a] = 0;
            }
            int pos = wptr_[c];
            for (int a = 0; a < kAntennas; a++) {
                hist_[c][pos][a][0] = token.value[a][0];
                hist_[c][pos][a][1] = token.value[a][1];
            }
            wptr_[c] = (wptr_[c] + 1) % kTaps;
            fill_[c] = std::min(fill_[c] + 1, kTaps);
            if (!output) continue;

            int64_t y[kAntennas][2];
            for (int a = 0; a < kAntennas; a++) {
                for (int part = 0; part < 2; part++) {
                    int64_t acc = 0;
                    for (int k = 0; k < kTaps; k++) {
                        int64_t x = k < fill_[c] ? hist_[c][(pos - k + kTaps) % kTaps][a][part] : 0;
                        acc += coef_[k] * x;
                    }
                    int64_t r = (acc + (1ll << (kShift - 1))) >> kShift;
                    y[a][part] = std::min<int64_t>(std::max<int64_t>(r, kYMin), kYMax);
                    if (y[a][part] != r) clamps++;
                }
            }

            // Normalization, every antenna with its own exponent and block peak
            int slot = p % kBlock;
            CfSample out;
            out.channel = c;
            out.period = p;
            for (int a = 0; a < kAntennas; a++) {
                int e = exp_[c][a];
                int mant[2];
                for (int part = 0; part < 2; part++) {
                    int64_t old = dfill_[c] == kBlock ? dline_[c][slot][a][part] : 0;
                    dline_[c][slot][a][part] = y[a][part];
                    mant[part] = static_cast<int>(e == 0 ? old : (old + (1ll << (e - 1))) >> e);
                }
                out.lane[a] = {e, mant[0], mant[1]};
            }
            dfill_[c] = std::min(dfill_[c] + 1, kBlock);
            expected.push_back(out);

            for (int a = 0; a < kAntennas; a++) {
                if (slot == 0) bmax_[c][a] = bmin_[c][a] = 0;
                for (int part = 0; part < 2; part++) {
                    bmax_[c][a] = std::max(bmax_[c][a], y[a][part]);
                    bmin_[c][a] = std::min(bmin_[c][a], y[a][part]);
                }
                if (slot == kBlock - 1) {
                    int chosen = 7;
                    for (int ex = 7; ex >= 0; ex--) {
                        if (fits(bmax_[c][a], bmin_[c][a], ex)) chosen = ex;
                    }
                    exp_[c][a] = chosen;
                }
            }
        }
    }
};
