#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <string>

#include "adc_driver.h"
#include "apb_driver.h"
#include "axi_sink.h"
#include "dut.h"
#include "scoreboard.h"
#include "slip_log.h"

namespace mkb {

struct RunOptions {
  int argc = 0;
  char** argv = nullptr;
  uint64_t seed = 1;       // stimulus
  uint64_t init_seed = 1;  // random initial state of the flops
  int rand_reset = 2;
  double pll_lag = 0.0;  // time constant of the sampling PLL, clocks
};

// drives rst_ni; a pulse starts on the next clock
class ResetDriver : public Agent {
 public:
  explicit ResetDriver(Dut& dut) : dut_(dut) { dut_.attach(this); }

  void pulse(int cycles) { remaining_ = cycles; }
  void on_release(std::function<void(uint64_t)> listener) { listener_ = std::move(listener); }
  bool active() const { return !dut_.top().rst_ni; }
  uint64_t released_at() const { return released_at_; }

  void sample(uint64_t) override {}
  void drive(uint64_t cycle) override;

 private:
  Dut& dut_;
  int remaining_ = 0;
  uint64_t released_at_ = 0;
  std::function<void(uint64_t)> listener_;
};

// top-level testbench: the DUT with every agent, the scoreboard and a watchdog
class Bench {
 public:
  static constexpr int kResetCycles = 8;

  Bench(const RunOptions& options, const ChannelConfig& channel, uint64_t cycle_limit);
  ~Bench();

  Dut dut;
  uint32_t initial_word;  // frequency word before the first reset, from the random start
  ResetDriver reset;
  AdcDriver adc;
  ApbDriver apb;
  AxiSink sink;
  Scoreboard score;
  SlipLog slips;

  // false once the cycle limit, an RTL assertion or a hang stopped the run
  bool running() const { return !stopped_; }
  void stop(const std::string& why);

  void step();
  void run(uint64_t cycles);

  // runs until done() or the budget is spent, which fails with what
  bool run_until(const std::function<bool()>& done, uint64_t budget, const std::string& what);

  // runs one APB transfer to completion
  bool complete(const std::shared_ptr<ApbTransfer>& transfer);

 private:
  uint64_t cycle_limit_;
  bool stopped_ = false;
};

}  // namespace mkb
