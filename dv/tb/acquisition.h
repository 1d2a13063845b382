#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "bench.h"

namespace mkb {

// settings a top-level case makes before the ADC starts
struct CaseSettings {
  Modulation modulation = Modulation::qpsk;
  uint32_t dd_blocks = 0;
  bool joint = false;
  // ADAPT_SINGULAR written before the start, the reset value when negative
  int64_t adapt_singular = -1;
};

// programs the modulation, the deskew for the channel's rail skew and the
// case settings; false when a transfer hung
bool program_case(Bench& bench, const ChannelConfig& channel, const CaseSettings& settings);

// program_case, the settle time and the ADC start
bool start_case(Bench& bench, const ChannelConfig& channel, const CaseSettings& settings);

// STATUS events seen through irq_o with only the awaited bits enabled
class StatusWatch {
 public:
  explicit StatusWatch(Bench& bench) : bench_(bench) {}

  // runs until one of the bits is set, then reads STATUS and clears what it
  // read. The cycle is the first with irq_o high. Without what, running out
  // of budget is not a failure.
  bool await(uint32_t bits, uint64_t budget, const std::string& what);
  bool poll(uint32_t bits, uint64_t budget) { return await(bits, budget, ""); }

  uint64_t cycle() const { return cycle_; }
  uint32_t status() const { return status_; }

  // the STATUS read that followed irq_o
  const ApbTransfer& read() const { return read_; }

 private:
  Bench& bench_;
  uint32_t enabled_ = 0xffffffff;
  uint64_t cycle_ = 0;
  uint32_t status_ = 0;
  ApbTransfer read_;
};

// one read to completion; false when it hung
bool read_register(Bench& bench, uint32_t address, uint32_t& value);

// one write to completion; false when it hung or was refused
bool write_register(Bench& bench, uint32_t address, uint32_t value);

// output superframes as the sink delivered them
struct OutputFrame {
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
  int64_t tag = 0;
  bool lock_lost = false;  // on its final beat
  bool complete = false;   // ended with tlast, not a closing beat
};

class FrameLog {
 public:
  // takes over the sink's beat listener and keeps feeding the scoreboard
  explicit FrameLog(Bench& bench);

  const std::vector<OutputFrame>& frames() const { return frames_; }

 private:
  std::vector<OutputFrame> frames_;
  OutputFrame current_;
  bool open_ = false;
};

// lock time in symbols from the first ADC beat, or -1 without lock
int64_t await_lock(Bench& bench, StatusWatch& watch, uint64_t budget);

// 4,096 symbol times of the equalizer output through the capture buffer,
// X then Y, 1.0 being 1
bool capture_equalizer(Bench& bench, std::vector<std::array<cplx, kPols>>& symbols);

// largest normalized cross-correlation of the two outputs over small delays
double output_correlation(const std::vector<std::array<cplx, kPols>>& symbols);

// runs until the acquisition state reads as wanted, polling STATE
bool await_state(Bench& bench, uint32_t state, uint64_t budget);

double median(std::vector<double> values);

// orientation of every shifted seed the adaptation model wrote, in order
std::vector<int> eq_seed_orientations();

// power split of transmitted X in output X for each seed orientation, from
// the channel's Jones matrix, the orientation that splits furthest from one
// half, and the orientations the seeds took
std::string seed_orientation_text(const Channel& channel);

}  // namespace mkb
