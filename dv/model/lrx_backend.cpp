// Back-end chain at transaction level, from the channel-filter boundary to host memory
#include "lrx_model.h"

namespace lrx {

Backend::Backend(const BackendConfig& config) {
  burst_detect.config = config.burst;
  antenna_enable_ = config.antenna_enable;
  frame_sync.sync_threshold = config.sync_threshold;
  frame_sync.search_length = config.search_length;
  payload.erasure = config.erasure;
  dma.config = config.dma;
  station_time_base_ = config.station_time_base;
  canceller.config = config.cancel;
  enable_ = 0;
  set_enable(config.enable);
}

void Backend::set_enable(uint16_t enable) {
  canceller.set_enable(enable);
  for (int c = 0; c < NUM_CHANNELS; c++) {
    const bool was = (enable_ >> c) & 1;
    const bool now = (enable >> c) & 1;
    if (was == now) continue;
    if (now) {
      matched_filter.clear_channel(c);
      continue;
    }
    frame_tokens_.clear();
    FrameSyncEvents events;
    frame_sync.disable_channel(c, frame_tokens_, events);
    frame_tokens_out(frame_tokens_, events, c);
    burst_detect.clear_channel(c);
    timing.clear_channel(c);
    detector.clear_channel(c);
  }
  enable_ = enable;
  update_antenna_enable();
}

void Backend::set_antenna_enable(const std::array<uint16_t, NUM_ANTENNAS>& enable) {
  antenna_enable_ = enable;
  update_antenna_enable();
}

void Backend::update_antenna_enable() {
  std::array<uint16_t, NUM_ANTENNAS> effective{};
  for (int a = 0; a < NUM_ANTENNAS; a++) effective[a] = uint16_t(enable_ & antenna_enable_[a]);
  burst_detect.set_antenna_enable(effective);
}

void Backend::set_dma_enable(bool enable) {
  if (!enable && dma.config.enable) {
    std::vector<Record> closed;
    dma.disable(closed);
    for (Record& record : closed) {
      counters.records[record.channel]++;
      records.push_back(std::move(record));
    }
  }
  dma.config.enable = enable;
}

void Backend::frame_tokens_out(std::vector<FrameToken>& tokens, const FrameSyncEvents& events, int channel) {
  if (events.lock) counters.locks[channel]++;
  if (events.crc_failure) counters.crc_fail[channel]++;
  if (events.candidate_overflow) counters.cand_overflow[channel]++;
  if (events.aborted) counters.aborted[channel]++;
  if (events.release) burst_detect.release(channel);
  for (const FrameToken& token : tokens) {
    if (trace.keep) trace.frame_tokens.push_back(token);
    record_tokens_.clear();
    PayloadEvents payload_events;
    payload.push(token, record_tokens_, payload_events);
    if (payload_events.overrun) counters.overrun[channel]++;
    counters.failed_cw[channel] += payload_events.failed_codewords;
    counters.errata_cw[channel] += payload_events.errata_codewords;
    counters.conflict[channel] += payload_events.conflict_codewords;
    for (const RecordToken& record_token : record_tokens_) {
      if (trace.keep) trace.record_tokens.push_back(record_token);
      Record record;
      bool dropped = false;
      if (dma.push(record_token, record, dropped)) {
        counters.records[channel]++;
        records.push_back(std::move(record));
      }
      if (dropped) counters.ring_full[channel]++;
    }
  }
}

void Backend::push_frame_token(const FrameToken& token) {
  std::vector<FrameToken> tokens{token};
  frame_tokens_out(tokens, FrameSyncEvents{}, token.channel);
}

void Backend::symbols_out(std::vector<Symbol>& symbols) {
  for (const Symbol& symbol : symbols) {
    if (trace.keep) {
      trace.symbols.push_back(symbol);
      trace.symbol_cycles.push_back(cycle_);
    }
    canceller.push_symbol(symbol);
    const Decision decision = detector.push(symbol);
    if (trace.keep) trace.decisions.push_back(decision);
    frame_tokens_.clear();
    FrameSyncEvents events;
    // the flag of the output sample at the centre of the symbol's matched filter support
    const bool referenced = canceller.reference(decision.channel, (decision.period - SYNC_LEN) & 255);
    frame_sync.delayed = canceller.victims();
    frame_sync.push(decision, frame_tokens_, events, referenced);
    if (frame_sync.frame_open(decision.channel)) burst_detect.frame_open_seen(decision.channel);
    frame_tokens_out(frame_tokens_, events, decision.channel);
  }
}

void Backend::push(const CfSample& sample) { push(sample, station_time_base_ + sample.cycle + MF_LATENCY); }

void Backend::push(const CfSample& sample, uint64_t station_time) {
  // the canceller sees the timing unit and frame sync as the channel's previous sample left them
  uint16_t acquiring = 0, active = 0;
  for (int c = 0; c < NUM_CHANNELS; c++) {
    if (timing.acquiring(c)) acquiring |= uint16_t(1u << c);
    if (frame_sync.frame_active(c)) active |= uint16_t(1u << c);
  }
  cycle_ = sample.cycle;
  if (trace.keep) trace.cancel_input.push_back({sample, acquiring, active});
  const CfSample cancelled = canceller.push(sample, acquiring, active);
  if (trace.keep && canceller.last.computed)
    trace.cancel.push_back({sample.cycle, canceller.last, canceller.stored_output(sample.channel)});

  // the matched filter and the station-time ring take every sample, the later units only enabled channels
  const MfSample mf = matched_filter.push(cancelled);
  frame_sync.station_time(mf.period, station_time);
  if (!((enable_ >> sample.channel) & 1)) return;
  if (trace.keep) trace.mf.push_back(mf);

  // the burst detector sees the frame sync's state from before this sample's symbols
  BurstStart start;
  const bool squelch_before = burst_detect.squelch_open(mf.channel);
  const bool fired =
      burst_detect.push(mf, frame_sync.frame_open(mf.channel), frame_sync.header_due(mf.channel), start);
  if (trace.keep) trace.detector.push_back(burst_detect.last);
  symbols_.clear();
  timing.push(mf, symbols_, squelch_before);
  if (fired) {
    counters.bursts[mf.channel]++;
    if (trace.keep) {
      trace.bursts.push_back(start);
      trace.burst_samples.push_back(samples_[mf.channel]);
      trace.burst_powers.push_back(burst_detect.last.short_term[ANTENNA_A]);
    }
    timing.burst_start(start);
  }
  samples_[mf.channel]++;
  symbols_out(symbols_);
}

}  // namespace lrx
