#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <vector>

namespace mkb {

// ingress_cfg_t as presented at the unit, rails in the order XI, XQ, YI, YQ
struct IngressSettings {
  std::array<int, 4> int_delay{};
  std::array<int, 4> frac{};
  int dc_leak_shift = 0;
  int iq_step_shift = 0;
  int agc_step_shift = 0;
  int64_t agc_target = 0;
  int64_t los_threshold = 0;
  int los_window_shift = 0;
  int los_set_windows = 0;
  int los_clear_windows = 0;

  bool same_deskew(const IngressSettings& other) const {
    return int_delay == other.int_delay && frac == other.frac;
  }
};

// one clock at the unit's inputs
struct IngressInput {
  bool srst = false;
  bool valid = false;
  std::array<std::vector<int>, 4> rail;  // 2·LANES 8-bit samples, sample 0 the oldest
  IngressSettings settings;
  bool dc_freeze = false;
  bool iq_freeze = false;
  bool agc_freeze = false;
  bool restart = false;
};

// one clock at the unit's outputs; re and im are [pol][sample]
struct IngressOutput {
  bool valid = false;
  bool restart = false;
  bool stop = false;
  uint32_t tag = 0;
  std::array<std::vector<int>, 2> re;
  std::array<std::vector<int>, 2> im;
};

struct IngressStatus {
  bool los = true;
  int64_t power_x = 0;
  int64_t power_y = 0;
};

// bit- and cycle-exact model of the ingress: deskew, DC removal,
// Gram-Schmidt, AGC and loss of signal
class IngressModel {
 public:
  static constexpr int kLatency = 14;
  static constexpr int kHistory = 19;
  // a loop setting presented in cycle t acts from the edge that ends cycle t + 4
  static constexpr int kSettingClocks = 4;
  // the AGC acquires for this many updates after a reset or a frozen beat, with its step shift at most
  // kAgcAcquireShift
  static constexpr int kAgcAcquireUpdates = 1024;
  static constexpr int kAgcAcquireShift = 6;
  // the correlation and balance loops likewise, for their own count of C and G updates, with one more
  // shift each time the count doubles from kIqFirstStage updates on
  static constexpr int kIqAcquireUpdates = 2048;
  static constexpr int kIqAcquireShift = 4;
  static constexpr int kIqFirstStage = 256;

  explicit IngressModel(int lanes);

  // rst_ni: every register, with the settings register loaded from settings
  void reset(const IngressSettings& settings);

  // values in the current clock
  const IngressOutput& output() const;
  const IngressStatus& status() const { return status_; }

  // inputs presented in the current clock, then the edge that ends it
  void clock(const IngressInput& input);

  // false once the deskew settings changed with a beat inside the deskew
  // stages, where the chapter leaves the result open
  bool deskew_defined() const { return deskew_defined_; }

  uint64_t beats() const { return beats_; }
  uint64_t weak_beats() const { return weak_beats_; }
  uint64_t low_windows() const { return low_windows_; }
  uint64_t good_windows() const { return good_windows_; }

  // loop registers, per polarization
  const std::array<int64_t, 2>& c_acc() const { return c_acc_; }
  const std::array<int64_t, 2>& g_acc() const { return g_acc_; }
  const std::array<int64_t, 2>& a_acc() const { return a_acc_; }
  int iq_updates() const { return iq_updates_; }
  int agc_updates() const { return agc_updates_; }

 private:
  // one accepted beat until its loop update
  struct Flight {
    bool restart = false;
    uint32_t tag = 0;
    std::array<std::vector<int64_t>, 4> y;
    std::array<std::vector<int64_t>, 4> d;
    int64_t power_x = 0;
    int64_t power_y = 0;
    bool weak = false;
    std::array<int64_t, 2> a{};
    std::array<int64_t, 2> csum{};
    std::array<int64_t, 2> bsum{};
    std::array<int64_t, 2> psum{};
  };

  int64_t stage_dc_update() const { return 9 + log_samples_; }
  int64_t stage_loop_update() const { return 19 + log_samples_; }
  int64_t stage_weak() const { return 3 + log_samples_; }
  int64_t stage_los() const { return 5 + log_samples_; }
  static constexpr int64_t kStageSubtract = 9;
  static constexpr int64_t kStageScale = 10;
  static constexpr int64_t kStageDeskewEnd = 8;

  std::vector<int64_t> deskew(int rail, const std::vector<int>& samples, bool restart,
                              const IngressSettings& settings);
  void subtract_mean(Flight& beat);
  void scale(Flight& beat, int64_t visible);
  void update_mean(const Flight& beat, bool freeze, const IngressSettings& settings);
  void update_loops(const Flight& beat, const IngressInput& input, const IngressSettings& settings,
                    int iq_shift_cap, bool agc_acquiring);
  static int iq_acquire_shift(int updates);
  void decide_los(const Flight* beat, const IngressSettings& settings);
  void restart_windows();
  void restart_loops();
  void soft_reset();

  int lanes_;
  int samples_;
  int log_samples_;
  int64_t cycle_ = 0;

  IngressSettings settings_q_;
  std::deque<IngressSettings> presented_;  // the last kSettingClocks clocks, oldest first
  bool deskew_defined_ = true;
  bool accepted_before_ = false;
  uint32_t tag_ = 0;
  std::array<std::vector<int64_t>, 4> history_;
  std::map<int64_t, Flight> flights_;           // by the clock of acceptance
  std::map<int64_t, IngressOutput> outputs_;    // by the clock they are visible in
  IngressOutput idle_;

  std::array<int64_t, 4> mean_{};
  std::array<int64_t, 2> c_acc_{};
  std::array<int64_t, 2> g_acc_{};
  std::array<int64_t, 2> a_acc_{};
  std::array<int64_t, 2> c_seen_before_{};  // c_acc_ in the clock before
  int agc_updates_ = 0;
  std::array<int, 2> agc_updates_before_{};  // agc_updates_ two clocks and one clock before
  int iq_updates_ = 0;
  std::array<int, 3> iq_updates_before_{};  // iq_updates_ three, two and one clocks before
  IngressStatus status_;

  // loss-of-signal window
  int64_t window_sum_ = 0;
  int64_t window_beats_ = 0;
  int low_count_ = 0;
  int good_count_ = 0;

  uint64_t beats_ = 0;
  uint64_t weak_beats_ = 0;
  uint64_t low_windows_ = 0;
  uint64_t good_windows_ = 0;
};

}  // namespace mkb
