#include "bench.h"

#include "check.h"
#include "ingress_watch.h"
#include "ted_watch.h"

namespace mkb {

void ResetDriver::drive(uint64_t cycle) {
  auto& top = dut_.top();
  if (remaining_ > 0) {
    top.rst_ni = 0;
    --remaining_;
    return;
  }
  if (!top.rst_ni) {
    top.rst_ni = 1;
    released_at_ = cycle;
    if (listener_) listener_(cycle);
  }
}

// agents are attached in construction order, so rst_ni is set before the APB
// driver decides whether a transfer may start
Bench::Bench(const RunOptions& options, const ChannelConfig& channel, uint64_t cycle_limit)
    : dut(options.rand_reset, static_cast<int>(options.init_seed & 0x7fffffff), options.argc, options.argv),
      initial_word(dut.top().pll_freq_word_o),
      reset(dut),
      adc(dut, channel),
      apb(dut),
      sink(dut, options.seed * 0x9e3779b97f4a7c15ULL + 5),
      score(adc),
      slips(dut, adc),
      cycle_limit_(cycle_limit) {
  adc.pll().set_lag(options.pll_lag);
  if (options.pll_lag > 0.0) checks().info(format("sampling PLL lag %.2f clocks", options.pll_lag));
  dut.top().rst_ni = 0;
  dut.top().eval();
  reset.pulse(kResetCycles);
  sink.set_modulation(channel.modulation);
  sink.on_beat([this](const OutputBeat& beat) { score.add(beat); });
  apb.on_complete([](const ApbTransfer& transfer) {
    ingress_register_access(transfer);
    ted_register_access(transfer);
  });
  reset.on_release([this](uint64_t) {
    adc.restart_tags();
    sink.expect_discontinuity();
  });
}

Bench::~Bench() {
  checks().info(format("%llu cycles, %llu output beats, %llu superframes, %llu aborted",
                       static_cast<unsigned long long>(dut.cycle()), static_cast<unsigned long long>(sink.beats()),
                       static_cast<unsigned long long>(sink.frames()),
                       static_cast<unsigned long long>(sink.aborted_frames())));
}

void Bench::stop(const std::string& why) {
  if (stopped_) return;
  checks().fail(dut.cycle(), "watchdog", why);
  stopped_ = true;
}

void Bench::step() {
  if (stopped_) return;
  dut.step();
  if (dut.context().gotError()) stop("the RTL reported an error or a failed assertion (message above)");
  if (dut.cycle() >= cycle_limit_) stop(format("cycle limit of %llu reached", static_cast<unsigned long long>(cycle_limit_)));
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !stopped_; ++i) step();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t budget, const std::string& what) {
  for (uint64_t i = 0; i < budget && !stopped_; ++i) {
    if (done()) return true;
    step();
  }
  if (!stopped_ && done()) return true;
  stop(what);
  return false;
}

bool Bench::complete(const std::shared_ptr<ApbTransfer>& transfer) {
  return run_until([&] { return transfer->done; }, 4 * ApbDriver::kWaitLimit + 64,
                   format("APB transfer to 0x%03x never completed", transfer->address));
}

}  // namespace mkb
