#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "Vmkb_top.h"
#include "verilated.h"

#ifndef MKB_LANES
#define MKB_LANES 4
#endif

namespace mkb {

constexpr int kLanes = MKB_LANES;
constexpr int kSamples = 2 * kLanes;
constexpr int kLlrBits = 6;
constexpr int kLlrsPerBeat = 8 * kLanes;
constexpr int kTagBits = 32;
constexpr int kTuserAbort = 32;
constexpr int kTuserLockLost = 33;
constexpr int kApbDataBits = 32;

// something that drives or watches ports. sample() sees the values present at
// the coming rising edge, drive() sets the inputs for the next one.
class Agent {
 public:
  virtual ~Agent() = default;
  virtual void sample(uint64_t cycle) = 0;
  virtual void drive(uint64_t cycle) = 0;
};

class Dut {
 public:
  // rand_reset 2 starts every flop from a random value drawn from seed
  Dut(int rand_reset, int seed, int argc = 0, char** argv = nullptr);
  ~Dut();

  Vmkb_top& top() { return *top_; }
  VerilatedContext& context() { return *context_; }
  uint64_t cycle() const { return cycle_; }

  void attach(Agent* agent) { agents_.push_back(agent); }
  void step();

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmkb_top> top_;
  std::vector<Agent*> agents_;
  uint64_t cycle_ = 0;
  bool primary_ = false;
};

}  // namespace mkb
