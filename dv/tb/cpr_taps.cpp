#include <algorithm>
#include <deque>
#include <functional>
#include <memory>
#include <vector>

#include "cpr_record.h"

#include "../model/cpr_model.h"
#include "check.h"
#include "cpr_vtap.h"
#include "dut.h"
#include "svdpi.h"

namespace mkb {

namespace {

constexpr int kSymbolBits = 12;
constexpr int kPhasorBits = 12;
constexpr int kDecisionBits = 4;
constexpr int kVsumBits = 24;
constexpr int kNcoBits = 20;

uint64_t bits(const svBitVecVal* vector, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= static_cast<uint64_t>((vector[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

int64_t signed_bits(const svBitVecVal* vector, int lsb, int width) {
  const uint64_t value = bits(vector, lsb, width);
  const uint64_t sign = 1ULL << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

// complex lanes of a beat: [pol][lane] with im in the low half
Complex64 complex_at(const svBitVecVal* vector, int pol, int lane, int width) {
  const int base = (pol * kLanes + lane) * 2 * width;
  return {signed_bits(vector, base + width, width), signed_bits(vector, base, width)};
}

// cycles from the input port to the V(k) taps and to the output port, from
// the carrier recovery chapter's latency table
constexpr int kVtapStage = kLanes == 4 ? 54 : kLanes == 16 ? 61 : 69;
constexpr int kLatency = kLanes == 4 ? 77 : kLanes == 16 ? 84 : 92;
static_assert(kLanes == 4 || kLanes == 16 || kLanes == 64, "no latency figures for this lane count");

struct Expected {
  uint64_t cycle;
  CprOutput out;
};

// Compares the carrier recovery's outputs and V(k) taps with the model, beat
// by beat in order. The unit never drops a beat, so a beat of either side
// without a partner fails, and so does a model beat that is not matched
// within the latency.
class CprTap {
 public:
  void cycle(bool reset, const CprInput& input, const CprOutput& observed) {
    ++cycles_;
    if (recording_ && observed.valid) recorded_.push_back({cycles_, observed.z});
    if (reset) {
      model_.reset();
      expected_.clear();
      observed_.clear();
      estimates_.clear();
      return;
    }
    if (input.valid) {
      ++input_beats_;
      for (const auto& lanes : input.symbol)
        for (const Complex64& symbol : lanes) nonzero_ += symbol.re != 0 || symbol.im != 0;
    }
    for (CprOutput& out : model_.push(input)) {
      if (!out.valid) continue;
      estimates_.push_back({cycles_, out.tag, out.estimate, out.joint_estimate, out.window_restart, out.joint_lane});
      expected_.push_back({cycles_, std::move(out)});
    }
    if (observed.valid) observed_.push_back(observed);

    if (!model_.unsupported().empty() && !stopped_) {
      checks().fail(cycles_, "cpr tap", "comparison stopped: " + model_.unsupported());
      stopped_ = true;
    }
    while (!expected_.empty() && !observed_.empty()) {
      if (!stopped_) compare(expected_.front().out, observed_.front());
      expected_.pop_front();
      observed_.pop_front();
    }

    // the model gives a beat its output at most two cycles after the input,
    // so an output beat left over here has no model beat
    if (!observed_.empty()) {
      if (!stopped_) unmatched("cpr tap", format("output beat at tag %u without a model beat", observed_.front().tag));
      observed_.clear();
    }

    // unmatched model beats
    while (!expected_.empty() && cycles_ - expected_.front().cycle > static_cast<uint64_t>(kLatency)) {
      if (!stopped_)
        unmatched("cpr tap",
                  format("the model's output beat at tag %u never left the unit", expected_.front().out.tag));
      expected_.pop_front();
    }
    while (!estimates_.empty() && cycles_ - estimates_.front().cycle > static_cast<uint64_t>(kVtapStage)) {
      if (!stopped_)
        unmatched("cpr V tap", format("the model's V(k) at tag %u never reached the taps", estimates_.front().tag));
      estimates_.pop_front();
    }
  }

  // V(k) at the normalization input against the model's estimates, in order
  void estimate(const VTap& got) {
    if (estimates_.empty()) {
      if (!stopped_) unmatched("cpr V tap", format("V(k) beat at tag %u without a model estimate", got.tag));
      return;
    }
    if (estimates_.front().tag != got.tag) {
      if (!stopped_)
        unmatched("cpr V tap", format("V(k) beat at tag %u, the model's next estimate is at tag %u", got.tag,
                                      estimates_.front().tag));
      // go on from the model estimate with this tag, or take the beat as an extra one
      const auto match = std::find_if(estimates_.begin(), estimates_.end(),
                                      [&](const Estimate& estimate) { return estimate.tag == got.tag; });
      if (match == estimates_.end()) return;
      estimates_.erase(estimates_.begin(), match);
    }
    const Estimate expected = std::move(estimates_.front());
    estimates_.pop_front();
    if (stopped_) return;
    ++v_beats_;
    std::string what;
    for (int lane = 0; lane < kLanes && what.empty(); ++lane) {
      for (int pol = 0; pol < 2 && what.empty(); ++pol)
        if (expected.v[pol][lane] != got.v[pol][lane])
          what = format("V pol %d lane %d is (%lld, %lld), model (%lld, %lld)", pol, lane,
                        static_cast<long long>(got.v[pol][lane].re), static_cast<long long>(got.v[pol][lane].im),
                        static_cast<long long>(expected.v[pol][lane].re),
                        static_cast<long long>(expected.v[pol][lane].im));
      // V_J is formed in every mode, joint or not
      if (what.empty() && expected.joint[lane] != got.joint[lane])
        what = format("V_J lane %d is (%lld, %lld), model (%lld, %lld)", lane,
                      static_cast<long long>(got.joint[lane].re), static_cast<long long>(got.joint[lane].im),
                      static_cast<long long>(expected.joint[lane].re), static_cast<long long>(expected.joint[lane].im));
      if (what.empty() && expected.restart[lane] != (((got.restart >> lane) & 1) != 0))
        what = format("window restart of lane %d differs from the model", lane);
      if (what.empty() && expected.joint_lane[lane] != (((got.joint_lanes >> lane) & 1) != 0))
        what = format("joint mode of lane %d differs from the model", lane);
    }
    if (what.empty()) return;
    if (v_mismatches_ == 0) checks().fail(cycles_, "cpr V tap", format("beat at tag %u: ", got.tag) + what);
    ++v_mismatches_;
  }
  uint64_t calls() const { return cycles_; }
  void record(bool on) {
    recording_ = on;
    if (on) recorded_.clear();
  }
  const std::vector<CprTapBeat>& recorded() const { return recorded_; }

  void summary() const {
    checks().info(format("cpr tap: %llu beats compared, %llu differ, %llu nonzero input symbols",
                         static_cast<unsigned long long>(beats_), static_cast<unsigned long long>(mismatches_),
                         static_cast<unsigned long long>(nonzero_)));
    checks().info(format("cpr V tap: %llu beats compared, %llu differ", static_cast<unsigned long long>(v_beats_),
                         static_cast<unsigned long long>(v_mismatches_)));
    if (unmatched_ > 0)
      checks().info(format("cpr tap: %llu beats without a partner", static_cast<unsigned long long>(unmatched_)));
    if (stopped_) return;
    require_compared(cycles_, "cpr tap", input_beats_, beats_);
    require_compared(cycles_, "cpr V tap", input_beats_, v_beats_);
  }

 private:
  void compare(const CprOutput& expected, const CprOutput& got) {
    ++beats_;
    std::string what;
    if (expected.tag != got.tag) what = format("tag %u, model %u", got.tag, expected.tag);
    for (int pol = 0; pol < 2 && what.empty(); ++pol) {
      if (expected.quadrant[pol] != got.quadrant[pol])
        what = format("quadrant of pol %d is %d, model %d", pol, got.quadrant[pol], expected.quadrant[pol]);
      for (int lane = 0; lane < kLanes && what.empty(); ++lane) {
        const auto where = format("pol %d lane %d", pol, lane);
        if (expected.tentative[pol][lane] != got.tentative[pol][lane])
          what = format("tentative decision %s is 0x%x, model 0x%x", where.c_str(), got.tentative[pol][lane],
                        expected.tentative[pol][lane]);
        else if (expected.phasor[pol][lane] != got.phasor[pol][lane])
          what = format("phasor %s is (%lld, %lld), model (%lld, %lld)", where.c_str(),
                        static_cast<long long>(got.phasor[pol][lane].re), static_cast<long long>(got.phasor[pol][lane].im),
                        static_cast<long long>(expected.phasor[pol][lane].re),
                        static_cast<long long>(expected.phasor[pol][lane].im));
        else if (expected.z[pol][lane] != got.z[pol][lane])
          what = format("z %s is (%lld, %lld), model (%lld, %lld)", where.c_str(),
                        static_cast<long long>(got.z[pol][lane].re), static_cast<long long>(got.z[pol][lane].im),
                        static_cast<long long>(expected.z[pol][lane].re), static_cast<long long>(expected.z[pol][lane].im));
        else if (expected.decision[pol][lane] != got.decision[pol][lane])
          what = format("decision %s is 0x%x, model 0x%x", where.c_str(), got.decision[pol][lane],
                        expected.decision[pol][lane]);
      }
    }
    if (what.empty()) return;
    if (mismatches_ == 0) checks().fail(cycles_, "cpr tap", format("beat at tag %u: ", got.tag) + what);
    ++mismatches_;
  }

  void unmatched(const char* where, const std::string& what) {
    if (unmatched_ == 0) checks().fail(cycles_, where, what);
    ++unmatched_;
  }

  struct Estimate {
    uint64_t cycle;
    uint32_t tag;
    std::array<std::vector<Complex64>, 2> v;
    std::vector<Complex64> joint;
    std::vector<bool> restart;
    std::vector<bool> joint_lane;
  };

  CprModel model_{kLanes};
  std::deque<Estimate> estimates_;
  uint64_t v_beats_ = 0;
  uint64_t v_mismatches_ = 0;
  uint64_t unmatched_ = 0;
  std::deque<Expected> expected_;
  std::deque<CprOutput> observed_;
  uint64_t cycles_ = 0;
  uint64_t beats_ = 0;
  uint64_t mismatches_ = 0;
  uint64_t nonzero_ = 0;
  uint64_t input_beats_ = 0;
  bool stopped_ = false;
  bool recording_ = false;
  std::vector<CprTapBeat> recorded_;
};

CprTap& tap() {
  static CprTap instance;
  return instance;
}

std::function<void(const CprEntry&)>& entry_listener() {
  static std::function<void(const CprEntry&)> listener;
  return listener;
}

std::function<void(const VTap&)>& vtap_listener() {
  static std::function<void(const VTap&)> listener;
  return listener;
}

std::function<void(const CprInput&)>& input_listener() {
  static std::function<void(const CprInput&)> listener;
  return listener;
}

std::function<void(bool, const CprInput&)>& cycle_listener() {
  static std::function<void(bool, const CprInput&)> listener;
  return listener;
}

}  // namespace

void report_taps() { tap().summary(); }

void on_cpr_entry(std::function<void(const CprEntry&)> listener) { entry_listener() = std::move(listener); }

void on_vtap(std::function<void(const VTap&)> listener) { vtap_listener() = std::move(listener); }

void on_cpr_input(std::function<void(const CprInput&)> listener) { input_listener() = std::move(listener); }
void on_cpr_cycle(std::function<void(bool, const CprInput&)> listener) { cycle_listener() = std::move(listener); }
uint64_t cpr_tap_calls() { return tap().calls(); }
void cpr_tap_record(bool on) { tap().record(on); }
const std::vector<CprTapBeat>& cpr_tap_recorded() { return tap().recorded(); }

}  // namespace mkb

extern "C" void mkb_cpr_tap(svBit in_reset, svBit in_valid, svBit in_restart, unsigned in_tag,
                            const svBitVecVal* in_quadrant, const svBitVecVal* in_symbols, svBit in_qam16,
                            svBit in_joint_allowed, unsigned in_alpha, unsigned in_window, svBit in_joint,
                            unsigned in_floor, unsigned in_leak_shift, svBit in_framed, uint64_t in_sf_start,
                            svBit out_valid, unsigned out_tag, const svBitVecVal* out_quadrant,
                            const svBitVecVal* out_z, const svBitVecVal* out_decision,
                            const svBitVecVal* out_tentative, const svBitVecVal* out_phasor) {
  using namespace mkb;
  CprInput input;
  input.valid = in_valid;
  input.restart = in_restart;
  input.tag = in_tag;
  input.qam16 = in_qam16;
  input.joint_allowed = in_joint_allowed;
  input.alpha = in_alpha;
  input.window = static_cast<int>(in_window);
  input.joint = in_joint;
  input.magnitude_floor = in_floor;
  input.relative_leak_shift = in_leak_shift;
  input.framed = in_framed;
  input.sf_start = in_sf_start;
  for (int pol = 0; pol < 2; ++pol) {
    input.quadrant[pol] = static_cast<int>(bits(in_quadrant, 2 * pol, 2));
    input.symbol[pol].resize(kLanes);
    for (int lane = 0; lane < kLanes; ++lane) input.symbol[pol][lane] = complex_at(in_symbols, pol, lane, kSymbolBits);
  }

  CprOutput observed;
  observed.valid = out_valid;
  observed.tag = out_tag;
  for (int pol = 0; pol < 2; ++pol) {
    observed.quadrant[pol] = static_cast<int>(bits(out_quadrant, 2 * pol, 2));
    observed.z[pol].resize(kLanes);
    observed.decision[pol].resize(kLanes);
    observed.tentative[pol].resize(kLanes);
    observed.phasor[pol].resize(kLanes);
    for (int lane = 0; lane < kLanes; ++lane) {
      const int index = pol * kLanes + lane;
      observed.z[pol][lane] = complex_at(out_z, pol, lane, kSymbolBits);
      observed.phasor[pol][lane] = complex_at(out_phasor, pol, lane, kPhasorBits);
      observed.decision[pol][lane] = static_cast<unsigned>(bits(out_decision, kDecisionBits * index, kDecisionBits));
      observed.tentative[pol][lane] = static_cast<unsigned>(bits(out_tentative, kDecisionBits * index, kDecisionBits));
    }
  }
  if (!in_reset && input.valid && input_listener()) input_listener()(input);
  if (cycle_listener()) cycle_listener()(in_reset, input);
  tap().cycle(in_reset, input, observed);
}

extern "C" void mkb_cpr_vtap(svBit in_reset, svBit in_valid, unsigned in_tag, unsigned in_nco_phase,
                             unsigned in_nco_step, svBit in_framed, uint64_t in_sf_start, svBit v_valid,
                             unsigned v_tag, uint64_t v_restart, uint64_t v_joint_lanes, const svBitVecVal* v_x,
                             const svBitVecVal* v_y, const svBitVecVal* v_joint) {
  using namespace mkb;
  if (in_reset) return;
  if (in_valid && entry_listener()) {
    CprEntry entry;
    entry.tag = in_tag;
    entry.nco_phase = in_nco_phase;
    const uint32_t sign = 1u << (kNcoBits - 1);
    entry.nco_step = static_cast<int32_t>((in_nco_step ^ sign) - sign);
    entry.framed = in_framed;
    entry.sf_start = in_sf_start;
    entry_listener()(entry);
  }
  if (!v_valid) return;
  VTap beat;
  beat.tag = v_tag;
  beat.restart = v_restart;
  beat.joint_lanes = v_joint_lanes;
  for (int pol = 0; pol < 2; ++pol) beat.v[pol].resize(kLanes);
  beat.joint.resize(kLanes);
  for (int lane = 0; lane < kLanes; ++lane) {
    beat.v[0][lane] = complex_at(v_x, 0, lane, kVsumBits);
    beat.v[1][lane] = complex_at(v_y, 0, lane, kVsumBits);
    beat.joint[lane] = complex_at(v_joint, 0, lane, kVsumBits);
  }
  tap().estimate(beat);
  if (vtap_listener()) vtap_listener()(beat);
}
