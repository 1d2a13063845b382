#include <memory>
#include <string>
#include <vector>

#include "../model/eq_adapt_model.h"
#include "../model/mimo_eq_model.h"
#include "check.h"
#include "tap_bits.h"

namespace mkb {

namespace {

static_assert(eq::kLanes == kLanes, "the equalizer model is built for another lane count");

constexpr int kSampleBits = 10;
constexpr int kSymbolBits = 12;
constexpr int kCoefBits = 10;
constexpr int kPhasorBits = 12;
constexpr int kDecisionBits = 4;

// complex element of a packed [outer][inner] array with im in the low half
eq::Cplx complex_at(const svBitVecVal* vector, int index, int width) {
  const int base = index * 2 * width;
  return {tap_signed(vector, base + width, width), tap_signed(vector, base, width)};
}

eq::InBeat input_beat(const svBitVecVal* meta_bits, const svBitVecVal* samples) {
  const BeatMeta meta = tap_meta(meta_bits);
  eq::InBeat beat;
  beat.valid = meta.valid;
  beat.restart = meta.restart;
  beat.tag = meta.tag;
  for (int pol = 0; pol < eq::kPols; ++pol)
    for (int s = 0; s < eq::kSamples; ++s) beat.sample[pol][s] = complex_at(samples, pol * eq::kSamples + s, kSampleBits);
  return beat;
}

eq::Bank bank_of(const svBitVecVal* coef) {
  eq::Bank bank{};
  for (int filter = 0; filter < 4; ++filter)
    for (int tap = 0; tap < eq::kNtaps; ++tap) bank[filter][tap] = complex_at(coef, filter * eq::kNtaps + tap, kCoefBits);
  return bank;
}

std::string complex_text(const eq::Cplx& value) {
  return format("(%lld, %lld)", static_cast<long long>(value.re), static_cast<long long>(value.im));
}

struct EqualizerPorts {
  bool reset = false;
  bool srst = false;
  eq::InBeat in;
  bool load = false;
  eq::Bank coef{};
  bool bank_swap = false;
  bool block_start = false;
  BeatMeta out;
  eq::Cplx sym[eq::kPols][eq::kLanes];
};

struct AdaptationPorts {
  bool reset = false;
  bool srst = false;
  eq::InBeat in;
  bool eq_out_qam16 = false;
  eq::CprBeat cpr;
  eq::Controls controls;
  int64_t error_power = 0;
  bool singular_event = false;
  int best_orientation = 0;
};

// The equalizer and adaptation models run in a closed loop on the observed
// equalizer input, carrier recovery output and controls, and the model's own
// coefficient loads drive the model equalizer. Each unit's bind delivers its
// half of a clock, and the clock is evaluated once both halves are in.
class EqTap {
 public:
  void equalizer(const EqualizerPorts& ports) {
    if (have_equalizer_) out_of_step();
    equalizer_ = ports;
    have_equalizer_ = true;
    if (have_adaptation_) cycle();
  }

  void adaptation(const AdaptationPorts& ports) {
    if (have_adaptation_) out_of_step();
    if (adapt_ && !ports.reset) count_commands(ports.controls);
    adaptation_ = ports;
    have_adaptation_ = true;
    if (have_equalizer_) cycle();
  }

  void summary() const {
    require_compared(cycles_, "eq tap", input_beats_, beats_);
    checks().info(format("eq tap: %llu beats compared, %llu differ, %llu bank swaps, %llu coefficient loads "
                         "(%llu differ), %llu blocks adapted (%llu DD)",
                         static_cast<unsigned long long>(beats_), static_cast<unsigned long long>(differ_),
                         static_cast<unsigned long long>(swaps_), static_cast<unsigned long long>(loads_),
                         static_cast<unsigned long long>(load_differ_),
                         static_cast<unsigned long long>(adapt_ ? adapt_->blocks_done() : 0),
                         static_cast<unsigned long long>(adapt_ ? adapt_->dd_blocks_done() : 0)));
    checks().info(format("eq tap: commands seen: %llu mode changes, %llu reseeds, %llu shifted seeds, %llu row swaps, "
                         "%llu bypass and %llu freeze rises",
                         static_cast<unsigned long long>(mode_changes_), static_cast<unsigned long long>(reseeds_),
                         static_cast<unsigned long long>(shifted_seeds_),
                         static_cast<unsigned long long>(row_swaps_), static_cast<unsigned long long>(bypasses_),
                         static_cast<unsigned long long>(freezes_)));
    if (adapt_ && !adapt_->seed_orientations().empty()) {
      std::string taken;
      for (int orientation : adapt_->seed_orientations()) taken += format(" %d", orientation);
      checks().info("eq tap: shifted seed orientations (0 diagonal, 1 real, 2 complex):" + taken);
    }
  }

  std::vector<int> seed_orientations() const {
    return adapt_ ? adapt_->seed_orientations() : std::vector<int>{};
  }

 private:
  void out_of_step() {
    if (!halves_failed_) checks().fail(cycles_, "eq tap", "the equalizer and adaptation binds are out of step");
    halves_failed_ = true;
  }

  void cycle() {
    have_equalizer_ = have_adaptation_ = false;
    ++cycles_;
    if (equalizer_.reset || adaptation_.reset) {
      equalizer_model_ = std::make_unique<eq::MimoEqModel>();
      adapt_ = std::make_unique<eq::EqAdaptModel>();
      return;
    }
    input_beats_ += equalizer_.in.valid;
    if (!adapt_) return;
    if (equalizer_.srst != adaptation_.srst) note("srst_i differs between the equalizer and the adaptation");

    compare_output();
    compare_coefficients();

    const eq::EqOutput& expected = equalizer_model_->output();
    eq::OutBeat out;
    out.valid = expected.valid;
    out.restart = expected.restart;
    out.qam16 = adaptation_.eq_out_qam16;
    out.tag = expected.tag;
    out.bank_swap = expected.bank_swap;
    for (int pol = 0; pol < eq::kPols; ++pol)
      for (int lane = 0; lane < eq::kLanes; ++lane) out.sym[pol][lane] = expected.sym[pol][lane];
    const bool load = adapt_->load();
    const eq::Bank coef = adapt_->coef();
    adapt_->clock(adaptation_.in, out, adaptation_.cpr, adaptation_.controls, adaptation_.srst);
    equalizer_model_->clock(equalizer_.in, load, coef, equalizer_.srst);
    if (adapt_->missing_input_) note("the adaptation model read a sample that the equalizer input never carried");
  }

  void compare_output() {
    const eq::EqOutput& expected = equalizer_model_->output();
    const BeatMeta& got = equalizer_.out;
    std::string what;
    if (got.valid != expected.valid)
      what = format("valid %d, model %d", got.valid, expected.valid);
    else if (got.valid && got.tag != expected.tag)
      what = format("tag %u, model %u", got.tag, expected.tag);
    else if (equalizer_.bank_swap != expected.bank_swap)
      what = format("bank_swap_o %d, model %d", equalizer_.bank_swap, expected.bank_swap);
    else if (equalizer_.block_start != expected.block_start)
      what = format("block_o %d, model %d", equalizer_.block_start, expected.block_start);
    for (int pol = 0; pol < eq::kPols && what.empty() && got.valid; ++pol)
      for (int lane = 0; lane < eq::kLanes && what.empty(); ++lane) {
        const eq::Cplx& e = expected.sym[pol][lane];
        const eq::Cplx& g = equalizer_.sym[pol][lane];
        if (e.re != g.re || e.im != g.im)
          what = format("pol %d lane %d is %s, model %s", pol, lane, complex_text(g).c_str(), complex_text(e).c_str());
      }
    if (got.valid) ++beats_;
    swaps_ += equalizer_.bank_swap;
    // the load reaches the output at a block start at least LATENCY + 1 clocks later
    if (equalizer_.bank_swap && swapped_bank_pending_ && cycles_ > swap_load_cycle_ + 9) {
      if (trace_level() > 0)
        trace(cycles_, "eq tap", format("first output beat with the swapped rows, tag %u", got.tag));
      swapped_bank_pending_ = false;
    }
    if (what.empty()) return;
    if (differ_ == 0)
      checks().fail(cycles_, "eq tap", format("output beat at tag %u: ", got.tag) + what);
    ++differ_;
  }

  // the adaptation's loads, seen at the equalizer's coefficient port
  void compare_coefficients() {
    std::string what;
    if (equalizer_.load != adapt_->load()) {
      what = format("coef_load %d, model %d", equalizer_.load, adapt_->load());
    } else if (equalizer_.load) {
      ++loads_;
      // the swapped rows are written one clock after the command is registered
      // and loaded two clocks later, so earlier loads still hold the old rows
      if (row_swap_pending_ && cycles_ >= row_swap_cycle_ + 3) {
        if (trace_level() > 0) trace(cycles_, "eq tap", "load of the swapped rows");
        row_swap_pending_ = false;
        swapped_bank_pending_ = true;
        swap_load_cycle_ = cycles_;
      }
      for (int filter = 0; filter < 4 && what.empty(); ++filter)
        for (int tap = 0; tap < eq::kNtaps && what.empty(); ++tap) {
          const eq::Cplx& e = adapt_->coef()[filter][tap];
          const eq::Cplx& g = equalizer_.coef[filter][tap];
          if (e.re != g.re || e.im != g.im)
            what = format("filter %d tap %d is %s, model %s", filter, tap, complex_text(g).c_str(), complex_text(e).c_str());
        }
    }
    if (what.empty() && adaptation_.error_power != adapt_->power())
      what = format("error_power %lld, model %lld", static_cast<long long>(adaptation_.error_power),
                    static_cast<long long>(adapt_->power()));
    if (what.empty() && adaptation_.singular_event != adapt_->singular())
      what = format("singular_event %d, model %d", adaptation_.singular_event, adapt_->singular());
    if (what.empty() && adaptation_.best_orientation != adapt_->best_orientation())
      what = format("seed orientation of the smallest sum %d, model %d", adaptation_.best_orientation,
                    adapt_->best_orientation());
    if (what.empty()) return;
    if (load_differ_ == 0) checks().fail(cycles_, "eq tap", "adaptation: " + what);
    ++load_differ_;
  }

  void count_commands(const eq::Controls& now) {
    const eq::Controls& before = adaptation_.controls;
    mode_changes_ += now.mode != before.mode;
    reseeds_ += now.reseed && !before.reseed;
    shifted_seeds_ += now.shift_seed && !before.shift_seed;
    row_swaps_ += now.swap_rows && !before.swap_rows;
    if (now.swap_rows && !before.swap_rows) {
      if (trace_level() > 0) trace(cycles_ + 1, "eq tap", "row swap rises at the adaptation");
      row_swap_pending_ = true;
      row_swap_cycle_ = cycles_ + 1;
    }
    bypasses_ += now.bypass && !before.bypass;
    freezes_ += now.freeze && !before.freeze;
  }

  void note(const std::string& what) {
    if (noted_) return;
    checks().fail(cycles_, "eq tap", what);
    noted_ = true;
  }

  std::unique_ptr<eq::MimoEqModel> equalizer_model_;
  std::unique_ptr<eq::EqAdaptModel> adapt_;
  EqualizerPorts equalizer_;
  AdaptationPorts adaptation_;
  bool have_equalizer_ = false;
  bool have_adaptation_ = false;
  bool halves_failed_ = false;
  bool noted_ = false;
  bool row_swap_pending_ = false;
  uint64_t row_swap_cycle_ = 0;
  bool swapped_bank_pending_ = false;
  uint64_t swap_load_cycle_ = 0;
  uint64_t cycles_ = 0;
  uint64_t input_beats_ = 0;
  uint64_t beats_ = 0;
  uint64_t differ_ = 0;
  uint64_t swaps_ = 0;
  uint64_t loads_ = 0;
  uint64_t load_differ_ = 0;
  uint64_t mode_changes_ = 0;
  uint64_t reseeds_ = 0;
  uint64_t shifted_seeds_ = 0;
  uint64_t row_swaps_ = 0;
  uint64_t bypasses_ = 0;
  uint64_t freezes_ = 0;
};

EqTap& tap() {
  static EqTap instance;
  return instance;
}

}  // namespace

void report_eq_tap() { tap().summary(); }

std::vector<int> eq_seed_orientations() { return tap().seed_orientations(); }

}  // namespace mkb

extern "C" void mkb_eq_tap(svBit in_reset, svBit in_srst, const svBitVecVal* in_meta, const svBitVecVal* in_sample,
                           svBit coef_load, const svBitVecVal* coef, svBit bank_swap, svBit block_start,
                           const svBitVecVal* out_meta, const svBitVecVal* out_sym) {
  namespace m = mkb;
  m::EqualizerPorts ports;
  ports.reset = in_reset;
  ports.srst = in_srst;
  ports.in = m::input_beat(in_meta, in_sample);
  ports.load = coef_load;
  ports.coef = m::bank_of(coef);
  ports.bank_swap = bank_swap;
  ports.block_start = block_start;
  ports.out = m::tap_meta(out_meta);
  for (int pol = 0; pol < m::eq::kPols; ++pol)
    for (int lane = 0; lane < m::eq::kLanes; ++lane)
      ports.sym[pol][lane] = m::complex_at(out_sym, pol * m::eq::kLanes + lane, m::kSymbolBits);
  m::tap().equalizer(ports);
}

extern "C" void mkb_eq_adapt_tap(svBit in_reset, svBit in_srst, const svBitVecVal* in_meta,
                                 const svBitVecVal* in_sample, const svBitVecVal* cpr_meta, const svBitVecVal* cpr_z,
                                 const svBitVecVal* cpr_decision, const svBitVecVal* cpr_phasor, unsigned mode,
                                 svBit eq_out_qam16, unsigned cma_radius, unsigned radius_inner, unsigned radius_middle,
                                 unsigned radius_outer, unsigned mu, unsigned mu_dd, unsigned leak_shift, svBit freeze,
                                 svBit reseed, svBit shift_seed, unsigned orientation, svBit seed_estimate, svBit seed_restart,
                                 svBit swap_rows, svBit bypass, svBit singular_enable,
                                 unsigned singular_threshold, unsigned error_power, svBit singular_event,
                                 unsigned best) {
  namespace m = mkb;
  m::AdaptationPorts ports;
  ports.reset = in_reset;
  ports.srst = in_srst;
  ports.in = m::input_beat(in_meta, in_sample);
  ports.eq_out_qam16 = eq_out_qam16;

  const m::BeatMeta meta = m::tap_meta(cpr_meta);
  m::eq::CprBeat& cpr = ports.cpr;
  cpr.valid = meta.valid;
  cpr.restart = meta.restart;
  cpr.qam16 = meta.qam16;
  cpr.tag = meta.tag;
  cpr.quadrant[0] = meta.quadrant[0];
  cpr.quadrant[1] = meta.quadrant[1];
  cpr.nco_step = static_cast<uint32_t>(m::tap_bits(cpr_meta, m::kNcoStepLsb, m::kNcoBits));
  cpr.nco_phase = static_cast<uint32_t>(m::tap_bits(cpr_meta, m::kNcoPhaseLsb, m::kNcoBits));
  for (int pol = 0; pol < m::eq::kPols; ++pol)
    for (int lane = 0; lane < m::eq::kLanes; ++lane) {
      const int index = pol * m::eq::kLanes + lane;
      cpr.z[pol][lane] = m::complex_at(cpr_z, index, m::kSymbolBits);
      cpr.phasor[pol][lane] = m::complex_at(cpr_phasor, index, m::kPhasorBits);
      cpr.decision[pol][lane] = static_cast<int>(m::tap_bits(cpr_decision, index * m::kDecisionBits, m::kDecisionBits));
    }

  m::eq::Controls& controls = ports.controls;
  controls.mode = static_cast<int>(mode);
  controls.cma_radius = cma_radius;
  controls.inner = radius_inner;
  controls.middle = radius_middle;
  controls.outer = radius_outer;
  controls.mu = mu;
  controls.mu_dd = mu_dd;
  controls.leak_shift = static_cast<int>(leak_shift);
  controls.freeze = freeze;
  controls.reseed = reseed;
  controls.shift_seed = shift_seed;
  controls.seed_orientation = static_cast<int>(orientation);
  controls.seed_estimate = seed_estimate;
  controls.seed_restart = seed_restart;
  controls.swap_rows = swap_rows;
  controls.bypass = bypass;
  controls.singular_enable = singular_enable;
  controls.singular_threshold = singular_threshold;

  ports.error_power = error_power;
  ports.singular_event = singular_event;
  ports.best_orientation = static_cast<int>(best);
  m::tap().adaptation(ports);
}
