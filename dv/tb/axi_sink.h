#pragma once

#include <cstdint>
#include <functional>
#include <vector>

#include "../model/frame.h"
#include "../model/rng.h"
#include "dut.h"

namespace mkb {

struct OutputBeat {
  uint64_t cycle;
  uint32_t tag;
  bool last;
  bool abort;
  bool lock_lost;
  bool closing;        // tlast with abort, carries no data
  int64_t frame_tag;   // tag of position 0 of its superframe
  int index;           // beat number inside the superframe
  std::vector<int> llr;
  Modulation modulation = Modulation::qam16;  // format the superframe is packed in
};

// tready pattern
struct ReadyPolicy {
  double probability = 1.0;  // per-cycle chance outside bursts and windows
  int burst_min = 0;         // stall bursts of burst_min..burst_max cycles
  int burst_max = 0;
  int gap_min = 0;           // ready cycles between bursts
  int gap_max = 0;
  std::vector<std::pair<uint64_t, uint64_t>> stalls;  // forced low [from, to)
};

class AxiSink : public Agent {
 public:
  AxiSink(Dut& dut, uint64_t seed);

  void set_modulation(Modulation modulation) { modulation_ = modulation; }

  // each superframe's format from the tag of its second beat, for a stream
  // whose modulation changes; its first beat then reaches the listener with
  // the second
  void infer_modulation(bool on) { infer_ = on; }
  Modulation modulation() const { return modulation_; }
  void set_policy(const ReadyPolicy& policy) { policy_ = policy; }
  void on_beat(std::function<void(const OutputBeat&)> listener) { listener_ = std::move(listener); }

  // the next superframe may start anywhere (reset, gap, relock)
  void expect_discontinuity() { discontinuity_ = true; }

  void sample(uint64_t cycle) override;
  void drive(uint64_t cycle) override;

  uint64_t beats() const { return beats_; }
  uint64_t data_beats() const { return data_beats_; }
  uint64_t frames() const { return frames_; }
  uint64_t aborted_frames() const { return aborted_; }
  uint64_t lock_lost_beats() const { return lock_lost_beats_; }
  uint64_t last_accept_cycle() const { return last_accept_; }
  uint64_t first_accept_cycle() const { return first_accept_; }
  bool frame_open() const { return in_frame_ > 0; }
  int64_t frame_tag() const { return frame_tag_; }
  uint32_t last_tag() const { return last_tag_; }
  int frame_beats() const { return in_frame_; }

  int symbols_per_beat() const { return modulation_ == Modulation::qam16 ? kLanes : 2 * kLanes; }
  int beats_per_frame() const { return kPayload / symbols_per_beat(); }

 private:
  struct Snapshot {
    bool valid = false;
    VlWide<(kLlrsPerBeat * kLlrBits + 31) / 32> data{};
    bool last = false;
    uint64_t user = 0;
  };

  Snapshot capture() const;
  bool same(const Snapshot& a, const Snapshot& b) const;
  void accept(uint64_t cycle, const Snapshot& beat);
  void infer(uint64_t cycle, uint32_t tag);
  void deliver(OutputBeat& out);

  Dut& dut_;
  Rng rng_;
  Modulation modulation_ = Modulation::qam16;
  bool infer_ = false;
  bool holding_first_ = false;
  OutputBeat first_beat_{};
  ReadyPolicy policy_;
  std::function<void(const OutputBeat&)> listener_;

  bool ready_ = false;
  int burst_left_ = 0;
  int gap_left_ = 0;

  // protocol state
  int reset_edges_ = 0;
  bool pending_ = false;
  Snapshot held_;

  // superframe state
  int in_frame_ = 0;
  int64_t frame_tag_ = 0;
  bool have_previous_frame_ = false;
  int64_t previous_frame_tag_ = 0;
  bool discontinuity_ = true;
  bool frame_lock_lost_ = false;

  uint64_t beats_ = 0;
  uint64_t data_beats_ = 0;
  uint64_t frames_ = 0;
  uint64_t aborted_ = 0;
  uint64_t lock_lost_beats_ = 0;
  uint64_t last_accept_ = 0;
  uint64_t first_accept_ = 0;
  uint32_t last_tag_ = 0;
};

}  // namespace mkb
