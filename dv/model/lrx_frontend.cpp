// Front end: input check, tuner, CIC and channel filter with block normalization
#include <algorithm>

#include "lrx_model.h"

namespace lrx {

namespace {

constexpr int CIC_STATE_W = 52;
constexpr int CF_CLAMP_LOW = -262144;
constexpr int CF_CLAMP_HIGH = 262079;
constexpr int CF_FIRST_OUTPUT = 133;   // cycles from the decimation word to the first output
constexpr int CF_JOB_CYCLES = 106;

int64_t wrap52(int64_t value) { return wrap_signed(value, CIC_STATE_W); }

int block_limit_high(int e) { return e == 0 ? 2047 : (1 << (e + 11)) - (1 << (e - 1)) - 1; }
int block_limit_low(int e) { return e == 0 ? -2048 : -(1 << (e + 11)) - (1 << (e - 1)); }

}  // namespace

int tuner_sine(int m) {
  const int quadrant = (m >> 10) & 3;
  const int index = m & 1023;
  switch (quadrant) {
    case 0:
      return TUNER_SINE[index];
    case 1:
      return TUNER_SINE[1023 - index];
    case 2:
      return -TUNER_SINE[index];
    default:
      return -TUNER_SINE[1023 - index];
  }
}

// Tuner
void Tuner::reset() {
  any_accepted_ = false;
  last_cycle_ = 0;
  phase_.fill(0);
  enabled_.fill(false);
}

bool Tuner::accept(const AdcWord& word) {
  if (any_accepted_ && word.cycle - last_cycle_ < uint64_t(ADC_MIN_SPACING)) return false;
  any_accepted_ = true;
  last_cycle_ = word.cycle;
  return true;
}

void Tuner::mix(const AdcWord& word, const FrontendConfig& config, std::array<TunerToken, NUM_CHANNELS>& out) {
  const std::array<int64_t, NUM_ANTENNAS> word_i{word.i, word.b_i};
  const std::array<int64_t, NUM_ANTENNAS> word_q{word.q, word.b_q};
  for (int c = 0; c < NUM_CHANNELS; c++) {
    TunerToken& token = out[c];
    const bool enable = (config.enable >> c) & 1;
    const int m = int(phase_[c] >> 20);
    const int64_t sine = tuner_sine(m);
    const int64_t cosine = tuner_sine((m + 1024) & 4095);
    token.channel = c;
    token.enable = enable;
    token.restart = enable && !enabled_[c];
    for (int a = 0; a < NUM_ANTENNAS; a++) {
      const bool antenna = enable && ((config.antenna_enable[a] >> c) & 1);
      token.i[a] = antenna ? int32_t((word_i[a] * cosine + word_q[a] * sine + (1 << 16)) >> 17) : 0;
      token.q[a] = antenna ? int32_t((word_q[a] * cosine - word_i[a] * sine + (1 << 16)) >> 17) : 0;
    }
    phase_[c] = enable ? phase_[c] + config.phase_increment[c] : 0;
    enabled_[c] = enable;
  }
}

// CIC
void Cic::reset() {
  word_ = 0;
  for (int a = 0; a < NUM_ANTENNAS; a++) {
    for (int c = 0; c < NUM_CHANNELS; c++) {
      integ_i_[a][c].fill(0);
      integ_q_[a][c].fill(0);
      comb_i_[a][c].fill(0);
      comb_q_[a][c].fill(0);
    }
  }
  fresh_.fill(true);
}

bool Cic::push(const std::array<TunerToken, NUM_CHANNELS>& tokens, std::vector<CicToken>& out) {
  const bool decimate = word_ % CIC_DECIM == CIC_DECIM - 1;
  word_++;
  for (int c = 0; c < NUM_CHANNELS; c++) {
    const TunerToken& token = tokens[c];
    if (!token.enable) continue;
    const bool flag = fresh_[c] || token.restart;
    CicToken result;
    result.channel = c;
    result.restart = flag;
    for (int a = 0; a < NUM_ANTENNAS; a++) {
      auto& integ_i = integ_i_[a][c];
      auto& integ_q = integ_q_[a][c];
      int64_t vi = token.i[a], vq = token.q[a];
      for (int s = 0; s < CIC_STAGES; s++) {
        integ_i[s] = wrap52((token.restart ? 0 : integ_i[s]) + vi);
        integ_q[s] = wrap52((token.restart ? 0 : integ_q[s]) + vq);
        vi = integ_i[s];
        vq = integ_q[s];
      }
      if (!decimate) continue;
      auto& comb_i = comb_i_[a][c];
      auto& comb_q = comb_q_[a][c];
      int64_t ui = vi, uq = vq;
      for (int s = 0; s < CIC_STAGES; s++) {
        const int64_t next_i = wrap52(ui - (flag ? 0 : comb_i[s]));
        const int64_t next_q = wrap52(uq - (flag ? 0 : comb_q[s]));
        comb_i[s] = ui;
        comb_q[s] = uq;
        ui = next_i;
        uq = next_q;
      }
      result.i[a] = int32_t((ui + (int64_t(1) << 31)) >> 32);
      result.q[a] = int32_t((uq + (int64_t(1) << 31)) >> 32);
    }
    if (!decimate) {
      fresh_[c] = flag;
      continue;
    }
    fresh_[c] = false;
    out.push_back(result);
  }
  return decimate;
}

// Channel filter
void ChannelFilter::reset() {
  burst_ = 0;
  for (auto& state : state_) state = State{};
}

void ChannelFilter::push_burst(const std::vector<CicToken>& burst, std::vector<CfSample>& out) {
  const bool output = burst_ % CF_DECIM == CF_DECIM - 1;
  const int period = int((burst_ / CF_DECIM) % 256);
  burst_++;
  for (const CicToken& token : burst) {
    State& st = state_[token.channel];
    if (token.restart) {
      // RAM contents survive a restart, the fill counts hide them
      State cleared;
      for (int a = 0; a < NUM_ANTENNAS; a++) {
        cleared.lane[a].hist_i = st.lane[a].hist_i;
        cleared.lane[a].hist_q = st.lane[a].hist_q;
        cleared.lane[a].dline_i = st.lane[a].dline_i;
        cleared.lane[a].dline_q = st.lane[a].dline_q;
      }
      st = cleared;
    }
    const int pos = st.wptr;
    for (int a = 0; a < NUM_ANTENNAS; a++) {
      st.lane[a].hist_i[pos] = token.i[a];
      st.lane[a].hist_q[pos] = token.q[a];
    }
    st.wptr = (st.wptr + 1) % CF_TAPS;
    st.fill = std::min(st.fill + 1, CF_TAPS);
    if (!output) continue;

    const int slot = period % CF_BLOCK;
    const bool delayed = st.dfill == CF_BLOCK;
    st.dfill = std::min(st.dfill + 1, CF_BLOCK);
    CfSample sample;
    sample.channel = token.channel;
    sample.period = period;
    for (int a = 0; a < NUM_ANTENNAS; a++) {
      LaneState& lane = st.lane[a];
      int64_t acc_i = 0, acc_q = 0;
      for (int k = 0; k < st.fill; k++) {
        const int index = (pos - k + CF_TAPS) % CF_TAPS;
        acc_i += int64_t(CF_COEF[k]) * lane.hist_i[index];
        acc_q += int64_t(CF_COEF[k]) * lane.hist_q[index];
      }
      const int32_t yi = int32_t(std::clamp<int64_t>(round_shift(acc_i, CF_SHIFT), CF_CLAMP_LOW, CF_CLAMP_HIGH));
      const int32_t yq = int32_t(std::clamp<int64_t>(round_shift(acc_q, CF_SHIFT), CF_CLAMP_LOW, CF_CLAMP_HIGH));

      // normalization delay line
      const int32_t old_i = delayed ? lane.dline_i[slot] : 0;
      const int32_t old_q = delayed ? lane.dline_q[slot] : 0;
      lane.dline_i[slot] = yi;
      lane.dline_q[slot] = yq;
      sample.lane[a].exponent = lane.exp;
      sample.lane[a].i = int32_t(round_shift(old_i, lane.exp));
      sample.lane[a].q = int32_t(round_shift(old_q, lane.exp));

      // block exponent of this lane alone
      if (slot == 0) {
        lane.bmax = 0;
        lane.bmin = 0;
      }
      lane.bmax = std::max({lane.bmax, yi, yq});
      lane.bmin = std::min({lane.bmin, yi, yq});
      if (slot == CF_BLOCK - 1) {
        int e = 0;
        while (e < 7 && !(lane.bmin >= block_limit_low(e) && lane.bmax <= block_limit_high(e))) e++;
        lane.exp = e;
      }
    }
    out.push_back(sample);
  }
}

// Front end
void Frontend::reset() {
  tuner_.reset();
  cic_.reset();
  filter_.reset();
  input_overruns = 0;
}

void Frontend::push(const AdcWord& word, std::vector<CfSample>& out) {
  if (!tuner_.accept(word)) {
    input_overruns++;
    return;
  }
  tuner_.mix(word, config, tokens_);
  burst_.clear();
  if (!cic_.push(tokens_, burst_)) return;
  const size_t first = out.size();
  filter_.push_burst(burst_, out);
  for (size_t k = first; k < out.size(); k++) out[k].cycle = word.cycle + CF_FIRST_OUTPUT + CF_JOB_CYCLES * (k - first);
}

}  // namespace lrx
