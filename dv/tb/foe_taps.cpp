#include <functional>
#include <memory>
#include <string>

#include "../model/foe_model.h"
#include "check.h"
#include "foe_watch.h"
#include "tap_bits.h"

namespace mkb {

namespace {

constexpr int kSymbolBits = 12;

int64_t nco_signed(uint64_t value) {
  const int64_t sign = int64_t{1} << (kNcoBits - 1);
  return (static_cast<int64_t>(value & ((1u << kNcoBits) - 1)) ^ sign) - sign;
}

std::array<std::vector<Complex64>, 2> symbols_of(const svBitVecVal* vector) {
  std::array<std::vector<Complex64>, 2> symbols;
  for (int pol = 0; pol < 2; ++pol) {
    symbols[pol].resize(kLanes);
    for (int lane = 0; lane < kLanes; ++lane) {
      const int base = (pol * kLanes + lane) * 2 * kSymbolBits;
      symbols[pol][lane] = {tap_signed(vector, base + kSymbolBits, kSymbolBits), tap_signed(vector, base, kSymbolBits)};
    }
  }
  return symbols;
}

// The model runs clock for clock beside the unit, so the estimator delay,
// the settings register, freeze and the average restart are checked along
// with the arithmetic.
class FoeTap {
 public:
  void cycle(bool reset, const FoeInput& input, const FoeOutput& observed, int64_t observed_step) {
    ++cycles_;
    if (reset) {
      model_ = std::make_unique<FoeModel>(kLanes);
      return;
    }
    input_beats_ += input.valid;
    if (!model_) return;
    compare(model_->output(), observed, observed_step);
    model_->clock(input);
  }

  void summary() const {
    require_compared(cycles_, "foe tap", input_beats_, beats_);
    checks().info(format("foe tap: %llu beats compared, %llu differ, %llu estimates, %llu pairs used, step %lld",
                         static_cast<unsigned long long>(beats_), static_cast<unsigned long long>(differ_),
                         static_cast<unsigned long long>(model_ ? model_->estimates() : 0),
                         static_cast<unsigned long long>(model_ ? model_->used_pairs() : 0),
                         static_cast<long long>(model_ ? model_->step() : 0)));
  }

 private:
  void compare(const FoeOutput& expected, const FoeOutput& got, int64_t got_step) {
    std::string what;
    if (got.valid != expected.valid || got.restart != expected.restart || got.stop != expected.stop)
      what = format("valid/restart/stop %d/%d/%d, model %d/%d/%d", got.valid, got.restart, got.stop, expected.valid,
                    expected.restart, expected.stop);
    else if (got_step != model_->step())
      what = format("status step %lld, model %lld", static_cast<long long>(got_step),
                    static_cast<long long>(model_->step()));
    else if (got.valid && got.tag != expected.tag)
      what = format("tag %u, model %u", got.tag, expected.tag);
    else if (got.valid && (got.nco_phase != expected.nco_phase || got.nco_step != expected.nco_step))
      what = format("nco phase/step 0x%05x/%lld, model 0x%05x/%lld", got.nco_phase, static_cast<long long>(got.nco_step),
                    expected.nco_phase, static_cast<long long>(expected.nco_step));
    for (int pol = 0; pol < 2 && what.empty() && got.valid; ++pol)
      for (int lane = 0; lane < kLanes && what.empty(); ++lane) {
        const Complex64& e = expected.symbol[pol][lane];
        const Complex64& g = got.symbol[pol][lane];
        if (e != g)
          what = format("pol %d lane %d is (%lld, %lld), model (%lld, %lld)", pol, lane, static_cast<long long>(g.re),
                        static_cast<long long>(g.im), static_cast<long long>(e.re), static_cast<long long>(e.im));
      }
    if (got.valid) ++beats_;
    if (what.empty()) return;
    if (differ_ == 0) checks().fail(cycles_, "foe tap", format("beat at tag %u: ", got.tag) + what);
    ++differ_;
  }

  std::unique_ptr<FoeModel> model_;
  uint64_t cycles_ = 0;
  uint64_t input_beats_ = 0;
  uint64_t beats_ = 0;
  uint64_t differ_ = 0;
};

FoeTap& tap() {
  static FoeTap instance;
  return instance;
}

std::function<void(const FoeBeat&)> input_listener;
std::function<void(const FoeBeat&)> output_listener;

}  // namespace

void report_foe_tap() { tap().summary(); }

void on_foe_beats(std::function<void(const FoeBeat&)> input, std::function<void(const FoeBeat&)> output) {
  input_listener = std::move(input);
  output_listener = std::move(output);
}

}  // namespace mkb

extern "C" void mkb_foe_tap(svBit in_reset, svBit in_srst, const svBitVecVal* in_meta, const svBitVecVal* in_sym,
                            unsigned leak_shift, unsigned ring_inner_low, unsigned ring_inner_high,
                            unsigned ring_outer_low, unsigned ring_outer_high, svBit step_override,
                            unsigned step_value, svBit freeze, svBit average_restart,
                            const svBitVecVal* out_meta, const svBitVecVal* out_sym, unsigned status_step) {
  using namespace mkb;
  const BeatMeta in_fields = tap_meta(in_meta);
  FoeInput input;
  input.valid = in_fields.valid;
  input.restart = in_fields.restart;
  input.stop = in_fields.stop;
  input.tag = in_fields.tag;
  input.qam16 = in_fields.qam16;
  input.symbol = symbols_of(in_sym);
  input.settings.leak_shift = static_cast<int>(leak_shift);
  input.settings.ring_inner_low = ring_inner_low;
  input.settings.ring_inner_high = ring_inner_high;
  input.settings.ring_outer_low = ring_outer_low;
  input.settings.ring_outer_high = ring_outer_high;
  input.settings.step_override = step_override;
  input.settings.step_value = nco_signed(step_value);
  input.freeze = freeze;
  input.average_restart = average_restart;
  input.srst = in_srst;

  const BeatMeta out_fields = tap_meta(out_meta);
  FoeOutput observed;
  observed.valid = out_fields.valid;
  observed.restart = out_fields.restart;
  observed.stop = out_fields.stop;
  observed.tag = out_fields.tag;
  observed.nco_step = nco_signed(tap_bits(out_meta, kNcoStepLsb, kNcoBits));
  observed.nco_phase = static_cast<uint32_t>(tap_bits(out_meta, kNcoPhaseLsb, kNcoBits));
  observed.symbol = symbols_of(out_sym);
  tap().cycle(in_reset, input, observed, nco_signed(status_step));

  if (input_listener && input.valid && !in_reset && !in_srst)
    input_listener({input.tag, 0, 0, input.symbol});
  if (output_listener && observed.valid && !in_reset && !in_srst)
    output_listener({observed.tag, observed.nco_phase, observed.nco_step, observed.symbol});
}
