#include "apb_driver.h"

#include <cstdio>

std::shared_ptr<ApbTransfer> ApbDriver::submit(bool write, uint32_t address, uint32_t wdata,
                                               uint8_t strobe) {
  auto transfer = std::make_shared<ApbTransfer>();
  transfer->write = write;
  transfer->address = address;
  transfer->wdata = wdata;
  transfer->strobe = write ? strobe : 0;
  queue_.push_back(transfer);
  return transfer;
}

void ApbDriver::wait_idle() {
  while (!idle()) bench_.step();
}

uint32_t ApbDriver::read(uint32_t address, bool *slverr) {
  auto transfer = submit(false, address);
  while (!transfer->done) bench_.step();
  if (slverr) *slverr = transfer->slverr;
  return transfer->rdata;
}

bool ApbDriver::write(uint32_t address, uint32_t data, uint8_t strobe) {
  auto transfer = submit(true, address, data, strobe);
  while (!transfer->done) bench_.step();
  return transfer->slverr;
}

uint32_t ApbDriver::read_ok(uint32_t address) {
  bool slverr = false;
  const uint32_t value = read(address, &slverr);
  bench_.check(!slverr, "APB read of 0x%03X returned PSLVERR", address);
  return value;
}

void ApbDriver::write_ok(uint32_t address, uint32_t data, uint8_t strobe) {
  bench_.check(!write(address, data, strobe), "APB write of 0x%08X (strobe 0x%X) to 0x%03X returned PSLVERR",
               data, strobe, address);
}

void ApbDriver::drive(Bench &bench) {
  Vlrx_top &top = bench.top();

  if (bench.reset_low()) {
    if (hold_through_reset_) {
      if (!current_ && !queue_.empty()) {
        current_ = queue_.front();
        queue_.pop_front();
        current_->setup_cycle = bench.cycle();
        phase_ = Phase::kSetup;
      }
      if (current_) {
        holding_ = true;
        top.i_psel = 1;
        top.i_penable = phase_ == Phase::kAccess ? 1 : 0;
        top.i_pwrite = current_->write ? 1 : 0;
        top.i_paddr = current_->address & 0xFFF;
        top.i_pwdata = current_->wdata;
        top.i_pstrb = current_->strobe;
        phase_ = Phase::kAccess;
        return;
      }
    }
    if (current_) {
      current_->aborted = true;
      current_->done = true;
      current_.reset();
    }
    phase_ = Phase::kIdle;
  } else if (holding_) {
    holding_ = false;
    current_->aborted = true;
    current_->done = true;
    current_.reset();
    phase_ = Phase::kIdle;
  }

  if (phase_ == Phase::kIdle && !queue_.empty() && !bench.reset_low()) {
    current_ = queue_.front();
    queue_.pop_front();
    current_->setup_cycle = bench.cycle();
    phase_ = Phase::kSetup;
  }

  std::mt19937_64 &rng = bench.rng();
  if (phase_ == Phase::kIdle) {
    // Outside a transfer everything but PSEL is junk
    top.i_psel = 0;
    top.i_penable = rng() & 1;
    top.i_pwrite = rng() & 1;
    top.i_paddr = rng() & 0xFFF;
    top.i_pwdata = uint32_t(rng());
    top.i_pstrb = rng() & 0xF;
    top.i_pprot = rng() & 7;
    return;
  }

  top.i_psel = 1;
  top.i_penable = phase_ == Phase::kAccess ? 1 : 0;
  top.i_pwrite = current_->write ? 1 : 0;
  top.i_paddr = current_->address & 0xFFF;
  if (phase_ == Phase::kSetup) {
    top.i_pwdata = current_->write ? current_->wdata : uint32_t(rng());
    top.i_pstrb = current_->strobe;
    top.i_pprot = rng() & 7;
  }
}

void ApbDriver::sample(Bench &bench) {
  Vlrx_top &top = bench.top();

  if (bench.reset_low()) {
    bench.check(!top.o_pready, "o_pready is high during reset");
    return;
  }

  if (phase_ == Phase::kSetup) {
    phase_ = Phase::kAccess;
    return;
  }
  if (phase_ != Phase::kAccess) return;

  if (!top.o_pready) {
    current_->wait_states++;
    if (current_->wait_states > kMaxWaitStates) {
      bench.error("APB %s of 0x%03X: no PREADY after %d access cycles", current_->write ? "write" : "read",
                  current_->address, kMaxWaitStates);
      current_->aborted = true;
      current_->done = true;
      current_.reset();
      phase_ = Phase::kIdle;
    }
    return;
  }

  bench.check(current_->wait_states == 0, "APB %s of 0x%03X took %d wait states, the completer has none",
              current_->write ? "write" : "read", current_->address, current_->wait_states);
  current_->rdata = top.o_prdata;
  current_->slverr = top.o_pslverr;
  current_->complete_cycle = bench.cycle();
  current_->done = true;
  if (trace_) {
    std::printf("[cycle %llu] APB %s 0x%03X data 0x%08X strobe 0x%X%s\n", (unsigned long long)bench.cycle(),
                current_->write ? "write" : "read ", current_->address,
                current_->write ? current_->wdata : current_->rdata, current_->strobe,
                current_->slverr ? " PSLVERR" : "");
  }
  current_.reset();
  phase_ = Phase::kIdle;
  completed_++;
}
