#include <algorithm>
#include <array>
#include <cmath>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "../../sw/mkb_regs.h"
#include "../model/ingress_model.h"
#include "check.h"
#include "ingress_watch.h"
#include "regmap.h"
#include "tap_bits.h"

namespace mkb {

namespace {

constexpr int kSampleBits = 10;
constexpr int kAdcBits = 8;
constexpr int kNcoLsb = kNcoStepLsb;

std::function<void(const IngressCycle&)>& listener() {
  static std::function<void(const IngressCycle&)> instance;
  return instance;
}

std::vector<int> rail_of(const svBitVecVal* vector) {
  std::vector<int> samples(kSamples);
  for (int s = 0; s < kSamples; ++s) samples[s] = static_cast<int>(tap_signed(vector, s * kAdcBits, kAdcBits));
  return samples;
}

// fields of meta_t that the ingress leaves at 0
bool other_fields_zero(const svBitVecVal* meta_bits, const BeatMeta& meta) {
  return meta.pilot == 0 && meta.preamble == 0 && meta.sf_start == 0 && meta.sf_pos == 0 && !meta.lock_lost &&
         !meta.framed && meta.quadrant[0] == 0 && meta.quadrant[1] == 0 &&
         tap_bits(meta_bits, kNcoLsb, 2 * kNcoBits) == 0;
}

// The ingress registers as the harness wrote them, after the register
// chapter: a write takes effect at the edge that ends its access phase, and
// one that puts a field outside its range is refused.
class IngressRegisters {
 public:
  void reset() {
    delay_ = reset_value("INGRESS_DELAY").value;
    frac_ = reset_value("INGRESS_FRAC").value;
    loop_ = reset_value("INGRESS_LOOP").value;
    target_ = reset_value("INGRESS_AGC_TARGET").value;
    threshold_ = reset_value("INGRESS_LOS_THRESHOLD").value;
    pending_.clear();
  }

  void access(const ApbTransfer& transfer) {
    if (transfer.write && !transfer.timed_out && word(transfer.address)) pending_.push_back(transfer);
  }

  // the writes completed at this edge; false with what when a refusal differs
  bool apply(std::string& what) {
    bool same = true;
    for (const ApbTransfer& transfer : pending_) {
      uint32_t* target = word(transfer.address);
      const uint32_t merged = transfer.merged(*target) & mask(transfer.address);
      const bool refused = !legal(transfer.address, merged);
      if (refused != transfer.error && same) {
        what = format("the write of 0x%08x to 0x%03x got PSLVERR %d, expected %d", transfer.data, transfer.address,
                      transfer.error, refused);
        same = false;
      }
      if (!refused) *target = merged;
    }
    pending_.clear();
    return same;
  }

  IngressSettings settings() const {
    IngressSettings settings;
    for (int rail = 0; rail < 4; ++rail) {
      settings.int_delay[rail] = static_cast<int>((delay_ >> (8 * rail)) & 0x1f);
      settings.frac[rail] = static_cast<int>((frac_ >> (8 * rail)) & 0xff);
    }
    settings.dc_leak_shift = static_cast<int>(loop_ & 0xf);
    settings.iq_step_shift = static_cast<int>((loop_ >> 8) & 0xf);
    settings.agc_step_shift = static_cast<int>((loop_ >> 16) & 0xf);
    settings.agc_target = target_ & 0xffff;
    settings.los_threshold = threshold_ & 0xffff;
    settings.los_window_shift = static_cast<int>((threshold_ >> 16) & 0xf);
    settings.los_set_windows = static_cast<int>((threshold_ >> 20) & 0xf);
    settings.los_clear_windows = static_cast<int>((threshold_ >> 24) & 0xf);
    return settings;
  }

 private:
  // the Range column of the register chapter
  bool legal(uint32_t address, uint32_t value) const {
    switch (address) {
      case MKB_INGRESS_DELAY:
        for (int rail = 0; rail < 4; ++rail)
          if (((value >> (8 * rail)) & 0x1f) > MKB_DELAY_MAX) return false;
        return true;
      case MKB_INGRESS_LOOP:
        return ((value >> 8) & 0xf) >= MKB_INGRESS_IQ_STEP_MIN && ((value >> 16) & 0xf) >= MKB_INGRESS_AGC_STEP_MIN;
      case MKB_INGRESS_AGC_TARGET:
        return (value & 0xffff) >= MKB_INGRESS_AGC_TARGET_MIN;
      case MKB_INGRESS_LOS_THRESHOLD:
        return ((value >> 20) & 0xf) != 0 && ((value >> 24) & 0xf) != 0;
      default:
        return true;
    }
  }

  uint32_t* word(uint32_t address) {
    switch (address) {
      case MKB_INGRESS_DELAY: return &delay_;
      case MKB_INGRESS_FRAC: return &frac_;
      case MKB_INGRESS_LOOP: return &loop_;
      case MKB_INGRESS_AGC_TARGET: return &target_;
      case MKB_INGRESS_LOS_THRESHOLD: return &threshold_;
      default: return nullptr;
    }
  }

  static uint32_t mask(uint32_t address) {
    switch (address) {
      case MKB_INGRESS_DELAY: return 0x1f1f1f1f;
      case MKB_INGRESS_LOOP: return 0x000f0f0f;
      case MKB_INGRESS_AGC_TARGET: return 0xffff;
      case MKB_INGRESS_LOS_THRESHOLD: return 0x0fffffff;
      default: return 0xffffffff;
    }
  }

  uint32_t delay_ = 0;
  uint32_t frac_ = 0;
  uint32_t loop_ = 0;
  uint32_t target_ = 0;
  uint32_t threshold_ = 0;
  std::vector<ApbTransfer> pending_;
};

std::string settings_text(const IngressSettings& settings) {
  return format("delay %d/%d/%d/%d frac %d/%d/%d/%d shifts %d/%d/%d target %lld threshold %lld window %d/%d/%d",
                settings.int_delay[0],
                settings.int_delay[1], settings.int_delay[2], settings.int_delay[3], settings.frac[0], settings.frac[1],
                settings.frac[2], settings.frac[3], settings.dc_leak_shift, settings.iq_step_shift,
                settings.agc_step_shift, static_cast<long long>(settings.agc_target),
                static_cast<long long>(settings.los_threshold), settings.los_window_shift, settings.los_set_windows,
                settings.los_clear_windows);
}

bool same_settings(const IngressSettings& a, const IngressSettings& b) {
  return a.int_delay == b.int_delay && a.frac == b.frac && a.dc_leak_shift == b.dc_leak_shift &&
         a.iq_step_shift == b.iq_step_shift && a.agc_step_shift == b.agc_step_shift &&
         a.agc_target == b.agc_target && a.los_threshold == b.los_threshold &&
         a.los_window_shift == b.los_window_shift && a.los_set_windows == b.los_set_windows &&
         a.los_clear_windows == b.los_clear_windows;
}

// Spread of the AGC gain and of the correlation coefficient c of the model
// within blocks of output beats. The median over the blocks leaves out those
// of acquisition and relock.
class LoopSpread {
 public:
  static constexpr int kBlockBeats = 4096;

  void restart() {
    count_ = 0;
    sums_ = {};
  }

  void add(const std::array<int64_t, 2>& a_acc, const std::array<int64_t, 2>& c_acc) {
    for (int pol = 0; pol < 2; ++pol) {
      const double gain = std::ldexp(static_cast<double>(a_acc[pol]), -27);
      const double coefficient = std::ldexp(static_cast<double>(c_acc[pol]), -30);
      sums_[pol][0] += gain;
      sums_[pol][1] += gain * gain;
      sums_[pol][2] += coefficient;
      sums_[pol][3] += coefficient * coefficient;
    }
    if (++count_ < kBlockBeats) return;
    for (int pol = 0; pol < 2; ++pol) {
      const double gain = sums_[pol][0] / count_;
      const double coefficient = sums_[pol][2] / count_;
      gain_[pol].push_back(std::sqrt(std::max(0.0, sums_[pol][1] / count_ - gain * gain)) / gain);
      coefficient_[pol].push_back(std::sqrt(std::max(0.0, sums_[pol][3] / count_ - coefficient * coefficient)));
    }
    restart();
  }

  size_t blocks() const { return gain_[0].size(); }
  double gain(int pol) const { return median(gain_[pol]); }
  double coefficient(int pol) const { return median(coefficient_[pol]); }

 private:
  static double median(std::vector<double> values) {
    if (values.empty()) return 0.0;
    std::nth_element(values.begin(), values.begin() + values.size() / 2, values.end());
    return values[values.size() / 2];
  }

  int count_ = 0;
  std::array<std::array<double, 4>, 2> sums_{};
  std::array<std::vector<double>, 2> gain_;
  std::array<std::vector<double>, 2> coefficient_;
};

// The model runs clock for clock beside the unit on the ADC beats and freeze
// commands at the unit's input and on the settings that the harness wrote,
// which the unit's settings input must show from the clock after each write.
class IngressTap {
 public:
  void cycle(bool hw_reset, const IngressInput& input, const IngressCycle& observed, const svBitVecVal* meta_bits) {
    ++cycles_;
    if (hw_reset) {
      if (!model_) model_ = std::make_unique<IngressModel>(kLanes);
      registers_.reset();
      model_->reset(registers_.settings());
      spread_.restart();
      stopped_ = false;
      return;
    }
    input_beats_ += input.valid;
    if (!model_ || stopped_) return;
    if (input.srst) spread_.restart();
    IngressInput written = input;
    written.settings = registers_.settings();
    compare_settings(written.settings, input.settings);
    std::string refusal;
    if (!registers_.apply(refusal)) checks().fail(cycles_, "ingress tap", refusal);
    if (!model_->deskew_defined()) {
      checks().fail(cycles_, "ingress tap",
                    "the deskew settings changed with a beat in the deskew stages, where the ingress chapter leaves "
                    "the result open, so the comparison stops");
      stopped_ = true;
      return;
    }
    compare_beat(model_->output(), observed, meta_bits);
    compare_status(model_->status(), observed);
    model_->clock(written);
    if (observed.valid) spread_.add(model_->a_acc(), model_->c_acc());
    if (observed.valid && trace_level() >= 2 && beats_ % kTraceBeats == 0) trace_loops();
  }

  void access(const ApbTransfer& transfer) { registers_.access(transfer); }

  void summary() const {
    if (cycles_ > 0 && !model_)
      checks().fail(cycles_, "ingress tap", "no reset of the unit was seen, so nothing was compared");
    else if (!stopped_)
      require_compared(cycles_, "ingress tap", input_beats_, beats_);
    checks().info(format("ingress tap: %llu beats compared, %llu differ, %llu status words and %llu settings differ, "
                         "%llu weak beats, %llu low and %llu good loss-of-signal windows",
                         static_cast<unsigned long long>(beats_), static_cast<unsigned long long>(beat_differ_),
                         static_cast<unsigned long long>(status_differ_),
                         static_cast<unsigned long long>(settings_differ_),
                         static_cast<unsigned long long>(model_ ? model_->weak_beats() : 0),
                         static_cast<unsigned long long>(model_ ? model_->low_windows() : 0),
                         static_cast<unsigned long long>(model_ ? model_->good_windows() : 0)));
    if (spread_.blocks() > 0)
      checks().info(format("ingress tap: AGC gain spread %.2f/%.2f %%, c spread %.5f/%.5f RMS, median over %zu "
                           "blocks of %d beats",
                           100.0 * spread_.gain(0), 100.0 * spread_.gain(1), spread_.coefficient(0),
                           spread_.coefficient(1), spread_.blocks(), LoopSpread::kBlockBeats));
  }

 private:
  static constexpr uint64_t kTraceBeats = 64;

  // c and g in Q.30, the AGC gain in Q.27
  void trace_loops() const {
    const auto& c = model_->c_acc();
    const auto& g = model_->g_acc();
    const auto& a = model_->a_acc();
    trace(cycles_, "ingress",
          format("beat %llu, updates %d I/Q and %d AGC, c %+.5f/%+.5f, g %.5f/%.5f, gain %.5f/%.5f",
                 static_cast<unsigned long long>(beats_), model_->iq_updates(), model_->agc_updates(),
                 std::ldexp(static_cast<double>(c[0]), -30), std::ldexp(static_cast<double>(c[1]), -30),
                 std::ldexp(static_cast<double>(g[0]), -30), std::ldexp(static_cast<double>(g[1]), -30),
                 std::ldexp(static_cast<double>(a[0]), -27), std::ldexp(static_cast<double>(a[1]), -27)));
  }

  void compare_beat(const IngressOutput& expected, const IngressCycle& got, const svBitVecVal* meta_bits) {
    const BeatMeta meta = tap_meta(meta_bits);
    std::string what;
    if (meta.valid != expected.valid || meta.restart != expected.restart || meta.stop != expected.stop)
      what = format("valid/restart/stop %d/%d/%d, model %d/%d/%d", meta.valid, meta.restart, meta.stop, expected.valid,
                    expected.restart, expected.stop);
    else if (meta.valid && meta.tag != expected.tag)
      what = format("tag %u, model %u", meta.tag, expected.tag);
    else if (!other_fields_zero(meta_bits, meta))
      what = "a metadata field other than valid, restart, stop and tag is set";
    for (int pol = 0; pol < 2 && what.empty() && meta.valid; ++pol)
      for (int s = 0; s < kSamples && what.empty(); ++s)
        if (got.re[pol][s] != expected.re[pol][s] || got.im[pol][s] != expected.im[pol][s])
          what = format("pol %d sample %d is (%d, %d), model (%d, %d)", pol, s, got.re[pol][s], got.im[pol][s],
                        expected.re[pol][s], expected.im[pol][s]);
    if (meta.valid) ++beats_;
    if (what.empty()) return;
    if (beat_differ_ == 0) checks().fail(cycles_, "ingress tap", format("beat at tag %u: ", meta.tag) + what);
    ++beat_differ_;
  }

  void compare_status(const IngressStatus& expected, const IngressCycle& got) {
    if (got.los == expected.los && got.power_x == expected.power_x && got.power_y == expected.power_y) return;
    if (status_differ_ == 0)
      checks().fail(cycles_, "ingress tap",
                    format("status los/power_x/power_y %d/%u/%u, model %d/%lld/%lld", got.los, got.power_x, got.power_y,
                           expected.los, static_cast<long long>(expected.power_x),
                           static_cast<long long>(expected.power_y)));
    ++status_differ_;
  }

  void compare_settings(const IngressSettings& expected, const IngressSettings& got) {
    if (same_settings(expected, got)) return;
    if (settings_differ_ == 0)
      checks().fail(cycles_, "ingress tap",
                    "settings input " + settings_text(got) + ", written " + settings_text(expected));
    ++settings_differ_;
  }

  IngressRegisters registers_;
  std::unique_ptr<IngressModel> model_;
  LoopSpread spread_;
  bool stopped_ = false;
  uint64_t cycles_ = 0;
  uint64_t input_beats_ = 0;
  uint64_t beats_ = 0;
  uint64_t beat_differ_ = 0;
  uint64_t status_differ_ = 0;
  uint64_t settings_differ_ = 0;
};

IngressTap& tap() {
  static IngressTap instance;
  return instance;
}

}  // namespace

void on_ingress(std::function<void(const IngressCycle&)> function) { listener() = std::move(function); }

void report_ingress_tap() { tap().summary(); }

void ingress_register_access(const ApbTransfer& transfer) { tap().access(transfer); }

}  // namespace mkb

extern "C" void mkb_ingress_tap(svBit hw_reset, svBit srst, svBit adc_valid, const svBitVecVal* adc_xi,
                                const svBitVecVal* adc_xq, const svBitVecVal* adc_yi, const svBitVecVal* adc_yq,
                                unsigned int_delay_xi, unsigned int_delay_xq, unsigned int_delay_yi,
                                unsigned int_delay_yq, unsigned frac_xi, unsigned frac_xq, unsigned frac_yi,
                                unsigned frac_yq, unsigned dc_leak_shift, unsigned iq_step_shift,
                                unsigned agc_step_shift, unsigned agc_target, unsigned los_threshold,
                                unsigned los_window_shift, unsigned los_set_windows, unsigned los_clear_windows,
                                svBit dc_freeze,
                                svBit iq_freeze, svBit agc_freeze, svBit ingress_restart, const svBitVecVal* out_meta,
                                const svBitVecVal* out_sample, svBit los, unsigned power_x, unsigned power_y) {
  namespace m = mkb;
  m::IngressCycle cycle;
  cycle.reset = hw_reset || srst;
  const m::BeatMeta meta = m::tap_meta(out_meta);
  cycle.valid = meta.valid;
  cycle.tag = meta.tag;
  for (int pol = 0; pol < 2; ++pol)
    for (int s = 0; s < m::kSamples; ++s) {
      const int base = (pol * m::kSamples + s) * 2 * m::kSampleBits;
      cycle.re[pol][s] = static_cast<int>(m::tap_signed(out_sample, base + m::kSampleBits, m::kSampleBits));
      cycle.im[pol][s] = static_cast<int>(m::tap_signed(out_sample, base, m::kSampleBits));
    }
  cycle.los = los;
  cycle.power_x = power_x;
  cycle.power_y = power_y;

  m::IngressInput input;
  input.srst = srst;
  input.valid = adc_valid;
  input.rail = {m::rail_of(adc_xi), m::rail_of(adc_xq), m::rail_of(adc_yi), m::rail_of(adc_yq)};
  m::IngressSettings& settings = input.settings;
  settings.int_delay = {static_cast<int>(int_delay_xi), static_cast<int>(int_delay_xq), static_cast<int>(int_delay_yi),
                        static_cast<int>(int_delay_yq)};
  settings.frac = {static_cast<int>(frac_xi), static_cast<int>(frac_xq), static_cast<int>(frac_yi),
                   static_cast<int>(frac_yq)};
  settings.dc_leak_shift = static_cast<int>(dc_leak_shift);
  settings.iq_step_shift = static_cast<int>(iq_step_shift);
  settings.agc_step_shift = static_cast<int>(agc_step_shift);
  settings.agc_target = agc_target;
  settings.los_threshold = los_threshold;
  settings.los_window_shift = static_cast<int>(los_window_shift);
  settings.los_set_windows = static_cast<int>(los_set_windows);
  settings.los_clear_windows = static_cast<int>(los_clear_windows);
  input.dc_freeze = dc_freeze;
  input.iq_freeze = iq_freeze;
  input.agc_freeze = agc_freeze;
  input.restart = ingress_restart;

  m::tap().cycle(hw_reset, input, cycle, out_meta);
  if (m::listener()) m::listener()(cycle);
}
