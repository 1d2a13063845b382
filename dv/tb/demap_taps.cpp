#include <deque>

#include "../model/demap_model.h"
#include "check.h"
#include "demap_watch.h"
#include "dut.h"
#include "svdpi.h"

namespace mkb {

namespace {

constexpr int kSymbolBits = 12;
constexpr int kDecisionBits = 4;

int64_t field(const svBitVecVal* vector, int lsb, int width, bool is_signed) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    value |= static_cast<uint64_t>((vector[bit / 32] >> (bit % 32)) & 1) << i;
  }
  if (!is_signed) return static_cast<int64_t>(value);
  const uint64_t sign = 1ULL << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

struct Expected {
  bool valid = false;
  uint32_t tag = 0;
  LlrBeat llr;
};

// The demapper has a fixed latency, so each output cycle is compared with the
// model of the input four cycles before.
class DemapTap {
 public:
  DemapTap() : pipeline_(DemapModel::kLatency) {}

  void cycle(bool reset, const Expected& input, bool out_valid, uint32_t out_tag, const LlrBeat& out_llr) {
    ++cycles_;
    const Expected expected = pipeline_.front();
    pipeline_.pop_front();
    // the reset is asynchronous, so the output is already cleared in the
    // first clock that samples it
    if (reset) {
      for (auto& stage : pipeline_) stage.valid = false;
    } else {
      input_beats_ += input.valid;
      compare(expected, out_valid, out_tag, out_llr);
    }
    pipeline_.push_back(reset ? Expected{} : input);
  }

  void summary() const {
    checks().info(format("demap tap: %llu beats compared, %llu differ", static_cast<unsigned long long>(beats_),
                         static_cast<unsigned long long>(mismatches_)));
    require_compared(cycles_, "demap tap", input_beats_, beats_);
  }

 private:
  void compare(const Expected& expected, bool valid, uint32_t tag, const LlrBeat& llr) {
    std::string what;
    if (expected.valid != valid) {
      what = format("output valid %d four cycles after an input valid %d", valid ? 1 : 0, expected.valid ? 1 : 0);
    } else if (valid) {
      ++beats_;
      if (expected.tag != tag) what = format("tag %u, model %u", tag, expected.tag);
      for (int pol = 0; pol < 2 && what.empty(); ++pol)
        for (size_t i = 0; i < llr[pol].size() && what.empty(); ++i)
          if (expected.llr[pol][i] != llr[pol][i])
            what = format("LLR %zu of lane %zu, pol %d is %d, model %d", i % DemapModel::kBits, i / DemapModel::kBits,
                          pol, llr[pol][i], expected.llr[pol][i]);
    }
    if (what.empty()) return;
    if (mismatches_ == 0) checks().fail(cycles_, "demap tap", format("beat at tag %u: ", tag) + what);
    ++mismatches_;
  }

  std::deque<Expected> pipeline_;
  uint64_t cycles_ = 0;
  uint64_t input_beats_ = 0;
  uint64_t beats_ = 0;
  uint64_t mismatches_ = 0;
};

DemapTap& tap() {
  static DemapTap instance;
  return instance;
}

std::function<void(uint32_t, const DemapDecisions&)>& input_listener() {
  static std::function<void(uint32_t, const DemapDecisions&)> listener;
  return listener;
}

}  // namespace

void report_demap_tap() { tap().summary(); }

void on_demap_input(std::function<void(uint32_t, const DemapDecisions&)> listener) {
  input_listener() = std::move(listener);
}

}  // namespace mkb

extern "C" void mkb_demap_tap(svBit in_reset, svBit in_valid, unsigned in_tag, const svBitVecVal* in_z,
                              const svBitVecVal* in_decision, svBit in_qam16, svBit in_override, unsigned in_scale_x,
                              unsigned in_scale_y, unsigned in_monitor_x, unsigned in_monitor_y, svBit out_valid,
                              unsigned out_tag, const svBitVecVal* out_llr) {
  using namespace mkb;
  DemapSettings settings;
  settings.qam16 = in_qam16;
  settings.scale_override = in_override;
  settings.programmed_scale = {in_scale_x, in_scale_y};
  settings.monitor_scale = {in_monitor_x, in_monitor_y};

  std::array<std::vector<Complex64>, 2> z;
  std::array<std::vector<unsigned>, 2> decision;
  LlrBeat observed;
  for (int pol = 0; pol < 2; ++pol) {
    z[pol].resize(kLanes);
    decision[pol].resize(kLanes);
    observed[pol].resize(kLanes * DemapModel::kBits);
    for (int lane = 0; lane < kLanes; ++lane) {
      const int index = pol * kLanes + lane;
      z[pol][lane] = {field(in_z, 2 * kSymbolBits * index + kSymbolBits, kSymbolBits, true),
                      field(in_z, 2 * kSymbolBits * index, kSymbolBits, true)};
      decision[pol][lane] = static_cast<unsigned>(field(in_decision, kDecisionBits * index, kDecisionBits, false));
      for (int bit = 0; bit < DemapModel::kBits; ++bit)
        observed[pol][lane * DemapModel::kBits + bit] =
            static_cast<int>(field(out_llr, kLlrBits * (index * DemapModel::kBits + bit), kLlrBits, true));
    }
  }

  if (in_valid && !in_reset && input_listener()) input_listener()(in_tag, decision);

  Expected input;
  input.valid = in_valid;
  input.tag = in_tag;
  if (in_valid) input.llr = DemapModel::beat(z, decision, settings);
  tap().cycle(in_reset, input, out_valid, out_tag, observed);
}
