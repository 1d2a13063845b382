#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <vector>

namespace mkb {

// ted_cfg_t as presented at the unit
struct TedSettings {
  int kp_shift = 0;
  int ki_shift = 0;
  int64_t lock_error_limit = 0;
  int64_t lock_drift_limit = 0;
  int64_t lock_window = 0;
};

// acquisition rules of the timing error detector chapter, kept together so
// that a change of the rules is an edit here
struct TedAcquisition {
  static constexpr int64_t kBeats = 1024;      // valid beats with the wide gains
  static constexpr int kPropBoost = 1;         // extra left shift of prop
  static constexpr int kIncBoost = 2;          // extra left shift of inc
  static constexpr int64_t kSlipStep = int64_t{1} << 23;
  static constexpr int64_t kHangBeats = 16;    // beats near the edge before a pulse
  static constexpr int kPulseShift = 22;       // word step of the pulse
  static constexpr int kPulseSpan = 10;        // pulse beats are 2^(kPulseSpan - n)
};

// one clock at the unit's inputs; re and im are [pol][sample]
struct TedInput {
  bool srst = false;
  bool enable = false;
  bool valid = false;
  bool restart = false;
  std::array<std::vector<int>, 2> re;
  std::array<std::vector<int>, 2> im;
  TedSettings settings;
};

// one clock at the unit's outputs
struct TedOutput {
  int64_t freq_word = 0;
  bool locked = false;
};

// bit- and cycle-exact model of the timing error detector: Gardner error and
// eye contrast, PI loop with the acquisition gains, slip step and hang-up
// pulse, and the windowed lock detector
class TedModel {
 public:
  static constexpr int kWordBits = 24;
  static constexpr int kFilterBits = 32;

  explicit TedModel(int lanes);

  // rst_ni
  void reset();

  // values in the current clock
  TedOutput output() const { return {word_, locked_}; }

  // inputs presented in the current clock, then the edge that ends it
  void clock(const TedInput& input);

  // integrator, filtered error and contrast in the current clock
  int64_t integrator() const { return integrator_; }
  int64_t filtered_error() const { return filtered_error_; }
  int64_t filtered_contrast() const { return filtered_contrast_; }

  // true once a filter or the contrast sum left the width the chapter gives
  bool overflowed() const { return overflowed_; }

  uint64_t beats() const { return beats_; }
  uint64_t acquiring_beats() const { return acquiring_beats_; }
  uint64_t slip_steps() const { return slip_steps_; }
  uint64_t pulses() const { return pulses_; }
  uint64_t windows_set() const { return windows_set_; }
  uint64_t windows_failed() const { return windows_failed_; }

 private:
  // one beat from the unit's input to its integrator update
  struct Flight {
    bool restart = false;
    int64_t error = 0;
    int64_t contrast = 0;
    int64_t prop = 0;
    int64_t inc = 0;
    int64_t error_before = 0;  // F before the beat's update
    bool out_of_limits = false;  // by F and C, in the clock after the update
    int64_t integrator = 0;      // in that clock
  };

  // the outcome of a beat at the lock stage
  enum class LockAction { kNone, kSet, kClear };

  int64_t stage_filter() const { return 3 + log_samples_; }
  int64_t stage_update() const { return 4 + log_samples_; }
  int64_t stage_word() const { return 5 + log_samples_; }
  int64_t stage_window() const { return 6 + log_samples_; }
  int64_t stage_lock() const { return 8 + log_samples_; }

  void soft_reset();
  void clear_loop();
  void detect(const TedInput& input, Flight& beat);
  bool acquiring() const { return !locked_ && passed_ < TedAcquisition::kBeats; }
  void update(Flight& beat);
  int slip_of(const Flight& beat, bool pulse_start) const;
  int64_t contrast_floor(const TedSettings& settings) const;
  bool near_edge(const TedSettings& settings) const;
  void check(Flight& beat, const TedSettings& settings, bool held) const;
  LockAction close_window(const Flight& beat, const TedSettings& settings);

  int lanes_;
  int samples_;
  int log_samples_;
  int64_t cycle_ = 0;

  // last two samples of the previous valid beat, [pol][0 older, 1 newer]
  std::array<std::array<int, 2>, 2> last_re_{};
  std::array<std::array<int, 2>, 2> last_im_{};
  std::map<int64_t, Flight> flights_;       // by the clock the beat was on the input
  std::map<int64_t, LockAction> actions_;   // by the clock of the lock stage

  // loop
  int64_t integrator_ = 0;
  int64_t word_ = 0;
  int64_t filtered_error_ = 0;
  int64_t filtered_contrast_ = 0;
  int slip_ = 0;
  int64_t passed_ = 0;
  bool sign_known_ = false;  // a valid beat has passed the word stage since the enable

  // hang-up detector
  int64_t hang_count_ = 0;
  int64_t pulse_beats_ = 0;  // pulse beats still to come
  bool pulse_down_ = false;
  bool hold_ = false;

  // lock detector
  bool locked_ = false;
  bool fresh_ = true;        // the next beat opens a window after a reset or the enable
  bool window_open_ = false;
  bool opening_window_ = false;
  int64_t window_beats_ = 0;
  int64_t window_start_ = 0;

  bool overflowed_ = false;
  uint64_t beats_ = 0;
  uint64_t acquiring_beats_ = 0;
  uint64_t slip_steps_ = 0;
  uint64_t pulses_ = 0;
  uint64_t windows_set_ = 0;
  uint64_t windows_failed_ = 0;
};

}  // namespace mkb
