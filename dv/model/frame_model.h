#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>

#include "back_beat.h"

namespace mkb {

struct FrameSettings {
  int detect_threshold = 48;
  int check_threshold = 33;
  int miss_limit = 2;
};

// inputs of one clock of the frame unit
struct FrameInput {
  SymbolBeat beat;
  bool cpr_in_valid = false;
  uint32_t cpr_in_tag = 0;
  bool eq_valid = false;  // the beat at the equalizer output
  uint32_t eq_tag = 0;
  bool qam16 = false;     // the applied MODULATION setting
  FrameSettings settings;
  bool search = false;
};

struct FrameStatus {
  bool locked = false;
  bool swap_detected = false;
  bool preamble_miss = false;
  bool sf_boundary = false;
  std::array<int, 2> quadrant{};
};

// outputs of the same clock
struct FrameOutput {
  SymbolBeat beat;
  uint64_t cpr_sf_start = 0;
  bool cpr_framed = false;
  uint64_t eq_sf_start = 0;  // predicted start mask at the equalizer output
  bool eq_qam16 = false;     // modulation of the beat at the equalizer output
  bool quadrant_valid = false;
  std::array<int, 2> quadrant{};
  FrameStatus status;
};

// cycle-accurate model of the frame unit: step() takes the inputs of one
// clock and returns the outputs seen in that clock
class FrameModel {
 public:
  explicit FrameModel(int lanes);

  int window_beats() const { return window_beats_; }
  int latency() const { return window_beats_ + 7; }

  void reset();
  FrameOutput step(const FrameInput& input);

  // a clock with the software reset set, after which the equalizer output's
  // modulation is the setting
  void software_reset(bool qam16);
  bool eq_qam16() const { return eq_qam16_; }

  // best count and hypothesis of polarization pol against preamble ref for
  // the candidate at lane of the oldest beat in beats[0..window_beats)
  struct Match {
    int best = 0;
    int k = 0;
  };
  struct LaneResult {
    bool continuous = false;
    bool direct = false;
    bool swap = false;
    bool check = false;
    std::array<int, 2> quadrant{};  // k(X/PX), k(Y/PY)
    std::array<int, 4> best{};      // X/PX, X/PY, Y/PX, Y/PY
  };
  LaneResult evaluate(size_t oldest, int lane, const FrameSettings& settings) const;

  // the strongest lane of the last evaluation, for the testbench's trace
  struct Probe {
    bool evaluated = false;
    bool search = false;  // a search, not a check at the lock lane
    int lane = 0;
    uint32_t tag = 0;     // of the oldest beat in the window
    LaneResult result;
  };
  const Probe& probe() const { return probe_; }

 private:
  enum class State { idle, search, confirm, locked, swapped };

  // superframe start predicted at a point ahead of the controller
  struct Predictor {
    bool framed = false;  // the predictions are on
    uint64_t pending = 0;
    uint32_t next_start = 0;
    bool raised = false;  // N rose in the previous cycle
  };

  // the start mask of the beat there in this clock, then the registers of the next
  uint64_t predict(Predictor& predictor, bool valid, uint32_t tag) const;

  void search_beat(size_t index, const FrameSettings& settings);
  void annotate(FrameOutput& out, int position) const;

  int lanes_;
  int window_beats_;
  std::array<std::array<int, 64>, 2> reference_{};  // P_X(n), P_Y(n)

  std::deque<SymbolBeat> history_;  // newest last, at least latency() + 1 beats
  std::deque<FrameOutput> pipe_;    // controller results, two cycles to the output

  State state_ = State::idle;
  int candidate_lane_ = 0;
  uint32_t candidate_tag_ = 0;
  int position_ = 0;
  int misses_ = 0;
  std::array<int, 2> quadrant_{};
  Probe probe_;

  // superframe starts at the carrier recovery input and the equalizer output
  bool tracking_ = false;
  Predictor cpr_;
  Predictor eq_;

  // modulation register M
  bool eq_qam16_ = false;
};

}  // namespace mkb
