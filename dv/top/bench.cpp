#include "bench.h"

#include <cstdio>
#include <cstdlib>
#include <cstring>

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

Bench::Bench(int argc, char **argv, const std::string &name, uint64_t watchdog_cycles)
    : context_(std::make_unique<VerilatedContext>()),
      name_(name),
      watchdog_cycles_(watchdog_cycles) {
  // Plusargs such as +verilator+rand+reset+2 and +verilator+seed+N must reach
  // the context before the model is built, because the model draws its
  // random initial state in its constructor.
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  seed_ = uint32_t(context_->randSeed());
  if (const char *match = context_->commandArgsPlusMatch("seed+")) {
    if (std::strncmp(match, "+seed+", 6) == 0) seed_ = uint32_t(std::strtoul(match + 6, nullptr, 0));
  }
  rng_.seed(seed_);
  top_ = std::make_unique<Vlrx_top>(context_.get(), "top");

  top_->i_clk = 0;
  top_->i_rst_n = 0;
  top_->i_adc_valid = 0;
  top_->i_adc_i = 0;
  top_->i_adc_q = 0;
  top_->i_adc_b_i = 0;
  top_->i_adc_b_q = 0;
  top_->i_station_time = station_time();
  top_->i_psel = 0;
  top_->i_penable = 0;
  top_->i_pwrite = 0;
  top_->i_paddr = 0;
  top_->i_pwdata = 0;
  top_->i_pstrb = 0;
  top_->i_pprot = 0;
  top_->i_awready = 0;
  top_->i_wready = 0;
  top_->i_bid = 0;
  top_->i_bresp = 0;
  top_->i_bvalid = 0;
  top_->eval();
  std::printf("%s: seed %u, random reset %d, watchdog %llu cycles\n", name_.c_str(), seed_,
              context_->randReset(), (unsigned long long)watchdog_cycles_);
}

Bench::~Bench() {
  if (!finished_) top_->final();
}

void Bench::step(uint64_t count) {
  for (uint64_t n = 0; n < count; n++) {
    if (cycle_ >= watchdog_cycles_) {
      abort_run("watchdog: no end after " + std::to_string(watchdog_cycles_) + " cycles");
    }

    reset_prev_ = reset_now_;
    reset_now_ = reset_request_;
    if (reset_now_ && !reset_prev_) reset_count_++;
    top_->i_rst_n = reset_now_ ? 0 : 1;
    top_->i_station_time = station_time();
    for (Agent *agent : agents_) agent->drive(*this);

    top_->i_clk = 0;
    top_->eval();
    context_->timeInc(1);
    for (Agent *agent : agents_) agent->sample(*this);
    if (reset_low()) check(!top_->o_irq, "o_irq is high during reset");

    top_->i_clk = 1;
    top_->eval();
    context_->timeInc(1);
    if (context_->gotFinish() || context_->gotError()) {
      abort_run("the RTL stopped the simulation (assertion or $stop/$fatal), see above");
    }
    // With +verilator+error+limit+N above 1 the run goes on past a failed
    // assertion, which still counts as an error here
    if (context_->errorCount() > rtl_errors_) {
      if (rtl_errors_ == 0) error("RTL assertion failed, see above");
      rtl_errors_ = context_->errorCount();
    }
    cycle_++;
  }
}

void Bench::vprint_error(const char *format, va_list args) {
  char text[1024];
  std::vsnprintf(text, sizeof text, format, args);
  error_count_++;
  if (first_error_.empty()) first_error_ = text;
  std::printf("ERROR [cycle %llu]: %s\n", (unsigned long long)cycle_, text);
  std::fflush(stdout);
}

void Bench::error(const char *format, ...) {
  va_list args;
  va_start(args, format);
  vprint_error(format, args);
  va_end(args);
  if (error_count_ >= kMaxErrors) abort_run("too many errors");
}

void Bench::check(bool condition, const char *format, ...) {
  if (condition) return;
  va_list args;
  va_start(args, format);
  vprint_error(format, args);
  va_end(args);
  if (error_count_ >= kMaxErrors) abort_run("too many errors");
}

void Bench::note(const char *format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("[cycle %llu] %s\n", (unsigned long long)cycle_, text);
  std::fflush(stdout);
}

void Bench::not_run(const std::string &what) {
  std::printf("NOT RUN [cycle %llu]: %s\n", (unsigned long long)cycle_, what.c_str());
  not_run_.push_back(what);
}

int Bench::finish() {
  if (finished_) return error_count_ || !not_run_.empty() ? 1 : 0;
  finished_ = true;
  top_->final();
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
  std::printf("%s: %llu cycles, %d errors, %d RTL assertion failures, %zu checks not run\n", name_.c_str(),
              (unsigned long long)cycle_, error_count_, rtl_errors_, not_run_.size());
  if (error_count_ == 0 && not_run_.empty()) {
    std::printf("PASS\n");
    std::fflush(stdout);
    return 0;
  }
  if (error_count_) {
    std::printf("FAIL: %s (%d errors)\n", first_error_.c_str(), error_count_);
  } else {
    std::printf("FAIL: not run: %s\n", not_run_.front().c_str());
  }
  std::fflush(stdout);
  return 1;
}

void Bench::abort_run(const std::string &reason) {
  if (first_error_.empty()) first_error_ = reason;
  error_count_++;
  std::printf("ERROR [cycle %llu]: %s\n", (unsigned long long)cycle_, reason.c_str());
  finish();
  std::exit(1);
}
