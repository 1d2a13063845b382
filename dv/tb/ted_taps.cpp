#include <memory>
#include <string>
#include <vector>

#include "../../sw/mkb_regs.h"
#include "../model/ted_model.h"
#include "check.h"
#include "regmap.h"
#include "tap_bits.h"
#include "ted_watch.h"

namespace mkb {

namespace {

constexpr int kSampleBits = 10;

int64_t word_signed(uint32_t value) {
  const int64_t sign = int64_t{1} << (TedModel::kWordBits - 1);
  return (static_cast<int64_t>(value & ((1u << TedModel::kWordBits) - 1)) ^ sign) - sign;
}

// The timing loop registers as the harness wrote them. They are not
// shadowed and have no range, so every write takes effect at the edge that
// ends its access phase.
class TedRegisters {
 public:
  void reset() {
    gain_ = reset_value("TED_GAIN").value;
    error_ = reset_value("TED_LOCK_ERROR").value;
    drift_ = reset_value("TED_LOCK_DRIFT").value;
    window_ = reset_value("TED_LOCK_WINDOW").value;
    pending_.clear();
  }

  void access(const ApbTransfer& transfer) {
    if (transfer.write && !transfer.timed_out && word(transfer.address)) pending_.push_back(transfer);
  }

  // the writes completed at this edge; false with what when one was refused
  bool apply(std::string& what) {
    bool same = true;
    for (const ApbTransfer& transfer : pending_) {
      if (transfer.error) {
        if (same) what = format("the write of 0x%08x to 0x%03x got PSLVERR", transfer.data, transfer.address);
        same = false;
        continue;
      }
      uint32_t* target = word(transfer.address);
      *target = transfer.merged(*target) & mask(transfer.address);
    }
    pending_.clear();
    return same;
  }

  TedSettings settings() const {
    TedSettings settings;
    settings.kp_shift = static_cast<int>(gain_ & 0xf);
    settings.ki_shift = static_cast<int>((gain_ >> 8) & 0x1f);
    settings.lock_error_limit = error_ & 0xffff;
    settings.lock_drift_limit = drift_ & 0xffff;
    settings.lock_window = window_ & 0xffff;
    return settings;
  }

 private:
  uint32_t* word(uint32_t address) {
    switch (address) {
      case MKB_TED_GAIN: return &gain_;
      case MKB_TED_LOCK_ERROR: return &error_;
      case MKB_TED_LOCK_DRIFT: return &drift_;
      case MKB_TED_LOCK_WINDOW: return &window_;
      default: return nullptr;
    }
  }

  static uint32_t mask(uint32_t address) { return address == MKB_TED_GAIN ? 0x1f0f : 0xffff; }

  uint32_t gain_ = 0;
  uint32_t error_ = 0;
  uint32_t drift_ = 0;
  uint32_t window_ = 0;
  std::vector<ApbTransfer> pending_;
};

std::string settings_text(const TedSettings& settings) {
  return format("kp %d ki %d error %lld drift %lld window %lld", settings.kp_shift, settings.ki_shift,
                static_cast<long long>(settings.lock_error_limit), static_cast<long long>(settings.lock_drift_limit),
                static_cast<long long>(settings.lock_window));
}

bool same_settings(const TedSettings& a, const TedSettings& b) {
  return a.kp_shift == b.kp_shift && a.ki_shift == b.ki_shift && a.lock_error_limit == b.lock_error_limit &&
         a.lock_drift_limit == b.lock_drift_limit && a.lock_window == b.lock_window;
}

// the unit's outputs in one clock
struct TedObserved {
  int64_t freq_word = 0;
  int64_t status_word = 0;
  bool locked = false;
};

// The model runs clock for clock beside the unit on its input beats, its
// enable and the settings that the harness wrote, and its frequency word and
// lock flag are compared in every clock.
class TedTap {
 public:
  void cycle(bool hw_reset, const TedInput& input, const TedObserved& observed) {
    ++cycles_;
    if (hw_reset) {
      if (!model_) model_ = std::make_unique<TedModel>(kLanes);
      registers_.reset();
      model_->reset();
      return;
    }
    input_beats_ += input.valid;
    if (!model_) return;
    TedInput written = input;
    written.settings = registers_.settings();
    compare_settings(written.settings, input.settings);
    std::string refusal;
    if (!registers_.apply(refusal)) checks().fail(cycles_, "ted tap", refusal);
    compare(model_->output(), observed);
    model_->clock(written);
    if (model_->overflowed() && !overflow_reported_) {
      checks().fail(cycles_, "ted tap",
                    "a beat sum or filter of the model left the width that the timing error detector chapter gives");
      overflow_reported_ = true;
    }
  }

  void access(const ApbTransfer& transfer) { registers_.access(transfer); }

  uint64_t pulses() const { return model_ ? model_->pulses() : 0; }

  void summary() const {
    if (cycles_ > 0 && !model_)
      checks().fail(cycles_, "ted tap", "no reset of the unit was seen, so nothing was compared");
    else
      require_compared(cycles_, "ted tap", input_beats_, compared_);
    if (!model_) return;
    checks().info(format("ted tap: %llu clocks and %llu beats compared, %llu words and %llu lock flags differ, "
                         "%llu settings differ, %llu clocks locked, %llu acquiring beats, %llu slip steps, "
                         "%llu hang-up pulses, %llu windows set lock and %llu ended out of limits",
                         static_cast<unsigned long long>(compared_), static_cast<unsigned long long>(model_->beats()),
                         static_cast<unsigned long long>(word_differ_), static_cast<unsigned long long>(lock_differ_),
                         static_cast<unsigned long long>(settings_differ_),
                         static_cast<unsigned long long>(locked_clocks_),
                         static_cast<unsigned long long>(model_->acquiring_beats()),
                         static_cast<unsigned long long>(model_->slip_steps()),
                         static_cast<unsigned long long>(model_->pulses()),
                         static_cast<unsigned long long>(model_->windows_set()),
                         static_cast<unsigned long long>(model_->windows_failed())));
  }

 private:
  void compare(const TedOutput& expected, const TedObserved& got) {
    ++compared_;
    locked_clocks_ += got.locked;
    std::string what;
    if (got.freq_word != expected.freq_word || got.status_word != expected.freq_word) {
      what = format("frequency word %lld (status %lld), model %lld", static_cast<long long>(got.freq_word),
                    static_cast<long long>(got.status_word), static_cast<long long>(expected.freq_word));
      ++word_differ_;
    }
    if (got.locked != expected.locked) {
      what += std::string(what.empty() ? "" : ", ") + format("locked %d, model %d", got.locked, expected.locked);
      ++lock_differ_;
    }
    if (what.empty()) return;
    if (!reported_)
      checks().fail(cycles_, "ted tap",
                    what + format(" after %llu beats (model integrator %lld, F %lld, C %lld)",
                                  static_cast<unsigned long long>(model_->beats()),
                                  static_cast<long long>(model_->integrator()),
                                  static_cast<long long>(model_->filtered_error()),
                                  static_cast<long long>(model_->filtered_contrast())));
    reported_ = true;
  }

  void compare_settings(const TedSettings& expected, const TedSettings& got) {
    if (same_settings(expected, got)) return;
    if (settings_differ_ == 0)
      checks().fail(cycles_, "ted tap", "settings input " + settings_text(got) + ", written " + settings_text(expected));
    ++settings_differ_;
  }

  TedRegisters registers_;
  std::unique_ptr<TedModel> model_;
  bool reported_ = false;
  bool overflow_reported_ = false;
  uint64_t cycles_ = 0;
  uint64_t input_beats_ = 0;
  uint64_t compared_ = 0;
  uint64_t locked_clocks_ = 0;
  uint64_t word_differ_ = 0;
  uint64_t lock_differ_ = 0;
  uint64_t settings_differ_ = 0;
};

TedTap& tap() {
  static TedTap instance;
  return instance;
}

}  // namespace

void report_ted_tap() { tap().summary(); }

void ted_register_access(const ApbTransfer& transfer) { tap().access(transfer); }

uint64_t ted_hang_up_pulses() { return tap().pulses(); }

}  // namespace mkb

extern "C" void mkb_ted_tap(svBit hw_reset, svBit srst, const svBitVecVal* in_meta, const svBitVecVal* in_sample,
                            unsigned kp_shift, unsigned ki_shift, unsigned lock_error_limit, unsigned lock_drift_limit,
                            unsigned lock_window, svBit enable, unsigned freq_word, unsigned status_word,
                            svBit locked) {
  namespace m = mkb;
  const m::BeatMeta meta = m::tap_meta(in_meta);
  m::TedInput input;
  input.srst = srst;
  input.enable = enable;
  input.valid = meta.valid;
  input.restart = meta.valid && meta.restart;
  for (int pol = 0; pol < 2; ++pol) {
    input.re[pol].resize(m::kSamples);
    input.im[pol].resize(m::kSamples);
    for (int s = 0; s < m::kSamples; ++s) {
      const int base = (pol * m::kSamples + s) * 2 * m::kSampleBits;
      input.re[pol][s] = static_cast<int>(m::tap_signed(in_sample, base + m::kSampleBits, m::kSampleBits));
      input.im[pol][s] = static_cast<int>(m::tap_signed(in_sample, base, m::kSampleBits));
    }
  }
  input.settings.kp_shift = static_cast<int>(kp_shift);
  input.settings.ki_shift = static_cast<int>(ki_shift);
  input.settings.lock_error_limit = lock_error_limit;
  input.settings.lock_drift_limit = lock_drift_limit;
  input.settings.lock_window = lock_window;

  m::TedObserved observed;
  observed.freq_word = m::word_signed(freq_word);
  observed.status_word = m::word_signed(status_word);
  observed.locked = locked;
  m::tap().cycle(hw_reset, input, observed);
}
