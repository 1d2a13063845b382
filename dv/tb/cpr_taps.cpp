#include <deque>
#include <memory>

#include "../model/cpr_model.h"
#include "check.h"
#include "dut.h"
#include "svdpi.h"

namespace mkb {

namespace {

constexpr int kSymbolBits = 12;
constexpr int kPhasorBits = 12;
constexpr int kDecisionBits = 4;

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

// compares the carrier recovery's outputs with the model, beat by beat in
// order, whatever the unit's latency.
class CprTap {
 public:
  void cycle(bool reset, const CprInput& input, const CprOutput& observed) {
    ++cycles_;
    if (reset) {
      model_.reset();
      expected_.clear();
      observed_.clear();
      return;
    }
    if (input.valid)
      for (const auto& lanes : input.symbol)
        for (const Complex64& symbol : lanes) nonzero_ += symbol.re != 0 || symbol.im != 0;
    for (CprOutput& out : model_.push(input))
      if (out.valid) expected_.push_back(std::move(out));
    if (observed.valid) observed_.push_back(observed);

    if (!model_.unsupported().empty() && !stopped_) {
      checks().fail(cycles_, "cpr tap", "comparison stopped: " + model_.unsupported());
      stopped_ = true;
    }
    while (!expected_.empty() && !observed_.empty()) {
      if (!stopped_) compare(expected_.front(), observed_.front());
      expected_.pop_front();
      observed_.pop_front();
    }
  }

  void summary() const {
    if (beats_ > 0 || mismatches_ > 0)
      checks().info(format("cpr tap: %llu beats compared, %llu differ, %llu nonzero input symbols",
                           static_cast<unsigned long long>(beats_), static_cast<unsigned long long>(mismatches_),
                           static_cast<unsigned long long>(nonzero_)));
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

  CprModel model_{kLanes};
  std::deque<CprOutput> expected_;
  std::deque<CprOutput> observed_;
  uint64_t cycles_ = 0;
  uint64_t beats_ = 0;
  uint64_t mismatches_ = 0;
  uint64_t nonzero_ = 0;
  bool stopped_ = false;
};

CprTap& tap() {
  static CprTap instance;
  return instance;
}

}  // namespace

void report_taps() { tap().summary(); }

}  // namespace mkb

extern "C" void mkb_cpr_tap(svBit in_reset, svBit in_valid, svBit in_restart, unsigned in_tag,
                            const svBitVecVal* in_quadrant, const svBitVecVal* in_symbols, svBit in_qam16,
                            svBit in_joint_allowed, unsigned in_alpha, unsigned in_window, svBit in_joint,
                            unsigned in_floor, svBit in_framed, unsigned in_sf_start, svBit out_valid,
                            unsigned out_tag, const svBitVecVal* out_quadrant, const svBitVecVal* out_z,
                            const svBitVecVal* out_decision, const svBitVecVal* out_tentative,
                            const svBitVecVal* out_phasor) {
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
  tap().cycle(in_reset, input, observed);
}
