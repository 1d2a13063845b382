#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "back_beat.h"

namespace mkb {

// one clock at the gearbox input; llr is [pol][lane * 4 + bit], packed in
// the modulation of meta
struct GearboxInput {
  BeatMeta meta;
  std::array<std::vector<int>, 2> llr;
  bool locked = false;
  bool software_reset = false;
};

// a beat as it goes to the skid buffer and the stream
struct StreamBeat {
  std::vector<int> llr;  // 8·LANES LLRs, LLR 0 first
  bool last = false;
  uint32_t tag = 0;
  bool abort = false;
  bool lock_lost = false;
  bool close = false;  // takes the reserved entry
};

struct GearboxStatus {
  bool overflow_event = false;
  bool abort_event = false;
  bool sf_dropped = false;
};

struct GearboxOutput {
  bool push = false;
  StreamBeat beat;
  GearboxStatus status;
};

// gearbox and skid buffer, cycle accurate, with the skid buffer's flags
// taken from the model's own buffer
class GearboxModel {
 public:
  static constexpr int kSkidDepth = 8;

  explicit GearboxModel(int lanes);

  void reset();

  // one clock: the gearbox input, tready sampled at the edge; returns the
  // push of this clock and fills the stream outputs seen in this clock
  GearboxOutput step(const GearboxInput& input, bool tready, bool* tvalid, StreamBeat* presented);

  bool full() const { return ordinary_ >= kSkidDepth; }
  bool reserve_free() const { return !closing_; }

 private:
  enum class State { idle, open, drop };

  struct Unit {
    std::array<int, 4> llr;
    uint32_t tag;
  };

  struct Stage {
    bool valid = false;
    BeatMeta meta;
    std::vector<Unit> units;
    bool locked = false;
  };

  Stage compact(const GearboxInput& input) const;
  GearboxOutput output_stage(const Stage& beat, bool software_reset);
  StreamBeat take_beat();

  int lanes_;
  std::deque<Stage> stages_;  // two compaction stages
  State state_ = State::idle;
  std::deque<Unit> held_;
  int beats_ = 0;
  bool lock_lost_ = false;

  std::deque<StreamBeat> skid_;
  int ordinary_ = 0;
  bool closing_ = false;
};

}  // namespace mkb
