#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmkb_eq_adapt.h"
#include "bits.h"
#include "eq_adapt_model.h"
#include "layout.h"
#include "guard_check.h"
#include "verilated.h"

using namespace mkb::eq;

// Bit-exact check of mkb_eq_adapt against the reference model: random
// equalizer input, equalizer output and carrier recovery beats, gaps,
// commands, modes, settings and software resets in mid-traffic. Every cycle
// the shadow bank, its load strobe, the error power and the swap status are
// compared.

namespace {

struct Stimulus {
  std::mt19937_64 rng;
  explicit Stimulus(uint64_t seed) : rng(seed) {}

  int64_t uniform(int64_t low, int64_t high) {
    return std::uniform_int_distribution<int64_t>(low, high)(rng);
  }
  bool chance(double probability) { return std::bernoulli_distribution(probability)(rng); }

  int64_t sample() {
    if (chance(0.03)) return chance(0.5) ? 511 : -512;
    return uniform(-300, 300);
  }

  Cplx phasor() {
    if (chance(0.05)) return Cplx{uniform(-2048, 2047), uniform(-2048, 2047)};
    const double angle = std::uniform_real_distribution<double>(0, 6.283185307179586)(rng);
    return Cplx{std::lround(1024 * std::cos(angle)) + uniform(-30, 30),
                std::lround(1024 * std::sin(angle)) + uniform(-30, 30)};
  }

  Cplx symbol(bool qam16) {
    Cplx y;
    const double kind = std::uniform_real_distribution<double>(0, 1)(rng);
    if (kind < 0.8) {
      const int64_t level = qam16 ? (chance(0.5) ? 81 : 243) : 181;
      const int64_t level_im = qam16 ? (chance(0.5) ? 81 : 243) : 181;
      y.re = (chance(0.5) ? level : -level) + uniform(-40, 40);
      y.im = (chance(0.5) ? level_im : -level_im) + uniform(-40, 40);
    } else if (kind < 0.97) {
      y.re = uniform(-600, 600);
      y.im = uniform(-600, 600);
    } else {
      y.re = chance(0.5) ? 2047 : -2048;
      y.im = uniform(-2048, 2047);
    }
    return y;
  }
};

void pack_meta(Packed& packed, bool valid, bool restart, bool stop, uint32_t tag) {
  packed.clear();
  packed.set(meta::kValid, 1, valid);
  packed.set(meta::kRestart, 1, restart);
  packed.set(meta::kStop, 1, stop);
  packed.set(meta::kTag, 32, tag);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int64_t cycles = 120000;
  uint64_t seed = 1;
  int out_delay = kEqLatency;
  int cpr_delay = kEqLatency + 7 + 76;
  for (int index = 1; index < argc; ++index) {
    const std::string arg = argv[index];
    if (arg.rfind("+cycles=", 0) == 0) cycles = std::stoll(arg.substr(8));
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+delay=", 0) == 0) out_delay = std::stoi(arg.substr(7));
    if (arg.rfind("+cpr_delay=", 0) == 0) cpr_delay = std::stoi(arg.substr(11));
  }

  auto dut = std::make_unique<Vmkb_eq_adapt>();
  EqAdaptModel model;
  Stimulus stim(seed);
  // a generator of its own keeps the rest of the stimulus as it was
  Stimulus follow(seed ^ 0x5eedULL);

  Packed in_meta(meta::kWidth), out_meta(meta::kWidth), cpr_meta(meta::kWidth);
  Packed in_sample(kSampleBeatW), out_sym(kSymBeatW);
  Packed cfg_bits(cfg::kWidth), cmd_bits(cmd::kWidth);
  Packed coef_bits(kCoefBankW), status_bits(status::kWidth);
  Packed cpr_z(kSymBeatW), cpr_decision(kDecisionBeatW), cpr_phasor(kPhasorBeatW);

  // equalizer output as the input delayed by out_delay clocks
  struct Delayed {
    bool valid = false, restart = false;
    uint32_t tag = 0;
  };
  std::deque<Delayed> eq_pipe(out_delay);
  std::deque<Delayed> cpr_pipe(cpr_delay);

  Controls ctl;
  bool eq_qam16 = false;
  bool cpr_qam16 = false;
  uint32_t next_tag = 0;
  bool in_valid_prev = false;
  int run_left = 0, gap_left = 3;
  bool need_restart = true;
  int srst_left = 0;
  bool bank_swap_prev = false;
  bool reseed_hold = false;
  int bypass_left = 0;

  int64_t errors = 0, loads_seen = 0, nontrivial_loads = 0, saturated = 0;

  // Offset estimates, some of them over a tone exp(j pi f n) whose shifted
  // seed is also checked against the rule computed in floating point.
  int estimate_left = 0, tone_left = 0, shift_hold = 0;
  bool shift_next = false, tone_checked = false, episode_clean = false;
  double tone_turns = 0.0;
  double tone_amplitude[kPols] = {};
  double tone_offset[kPols] = {};
  // A quiet tone carries two sources of the same frequency, the second with
  // a phase drawn anew for every beat, mixed by a unitary matrix that puts
  // them close to the rows of one orientation, each orientation in turn. A
  // loud one is the same tone on both inputs.
  bool tone_mixed = false;
  int mix_target = 0;
  std::complex<double> mix[2][2] = {};
  int64_t check_cycle = -1, tone_checks = 0, shifts_seen = 0;
  int tone_orientation = 0;
  int64_t orientation_checks[3] = {};
  int64_t best_checks[3] = {};
  int64_t ambiguous_checks = 0;

  // guard events and the block ends they must replace, by stream
  const int64_t update_delay_eq = 16 + kLogGradLanes;
  const int64_t update_delay_cpr = 18 + kLogGradLanes;
  std::deque<int64_t> eq_last_cycles, cpr_last_cycles;
  int eq_position = 0, cpr_position = 0;
  int64_t guard_events = 0, determinants_checked = 0, determinants_skipped = 0;
  auto report = [&](const char* what, int64_t cycle, int64_t got, int64_t want) {
    if (errors < 20) {
      std::printf("mismatch %s at cycle %lld: got %lld, expected %lld\n", what,
                  static_cast<long long>(cycle), static_cast<long long>(got),
                  static_cast<long long>(want));
    }
    ++errors;
  };

  dut->clk_i = 0;
  dut->rst_ni = 0;
  dut->srst_i = 0;
  dut->eval();
  dut->clk_i = 1;
  dut->eval();
  dut->clk_i = 0;
  dut->rst_ni = 1;
  dut->eval();

  const Bank spike = model.coef();

  for (int64_t cycle = 0; cycle < cycles; ++cycle) {
    // settings and commands
    if (stim.chance(0.002)) ctl.mode = static_cast<int>(stim.uniform(0, 2));
    // each stream carries the modulation of its own beats
    if (stim.chance(0.001)) eq_qam16 = !eq_qam16;
    if (stim.chance(0.001)) cpr_qam16 = !cpr_qam16;
    if (stim.chance(0.003)) {
      static const int64_t kMus[] = {0, 1, 37, 300, 1200, 5000, 65535};
      ctl.mu = kMus[stim.uniform(0, 6)];
      ctl.mu_dd = stim.chance(0.5) ? ctl.mu : kMus[stim.uniform(0, 6)];
    }
    if (stim.chance(0.003)) ctl.leak_shift = stim.chance(0.4) ? 0 : static_cast<int>(stim.uniform(1, 31));
    if (stim.chance(0.002)) ctl.cma_radius = stim.chance(0.5) ? 256 : stim.uniform(0, 65535);
    if (stim.chance(0.002)) {
      ctl.inner = stim.uniform(0, 300);
      ctl.middle = ctl.inner + stim.uniform(0, 400);
      ctl.outer = ctl.middle + stim.uniform(0, 65535 - ctl.middle);
    }
    if (stim.chance(0.004)) ctl.freeze = !ctl.freeze;
    if (reseed_hold) {
      if (stim.chance(0.05)) reseed_hold = false;
    } else if (stim.chance(0.0008)) {
      reseed_hold = true;
    }
    ctl.reseed = reseed_hold || stim.chance(0.0005);

    ctl.seed_restart = stim.chance(0.0002);
    ctl.shift_seed = false;
    if (estimate_left == 0 && tone_left == 0 && stim.chance(0.0005)) {
      // a loud long tone makes the sum halve
      const bool loud = stim.chance(0.3);
      estimate_left = static_cast<int>(loud ? stim.uniform(6000, 12000) : stim.uniform(200, 8000));
      tone_checked = loud || stim.chance(0.6);
      tone_left = tone_checked ? estimate_left + 40 : 0;
      tone_turns = std::uniform_real_distribution<double>(-0.45, 0.45)(stim.rng);
      for (int pol = 0; pol < kPols; ++pol) {
        tone_amplitude[pol] = static_cast<double>(loud ? stim.uniform(490, 505) : stim.uniform(60, 350));
        tone_offset[pol] = std::uniform_real_distribution<double>(0, 6.283185307179586)(stim.rng);
      }
      tone_mixed = !loud;
      if (tone_mixed) {
        // the inverse of the target orientation's rows, then a rotation of
        // up to 0.5 rad, leaves that orientation's first row the best split
        const std::complex<double> j(0.0, 1.0);
        const std::complex<double> orientation[3][2][2] = {
            {{1.0, 0.0}, {0.0, 1.0}},
            {{M_SQRT1_2, -M_SQRT1_2}, {M_SQRT1_2, M_SQRT1_2}},
            {{M_SQRT1_2, -j * M_SQRT1_2}, {-j * M_SQRT1_2, M_SQRT1_2}}};
        const double angle = std::uniform_real_distribution<double>(0, 0.5)(stim.rng);
        const double phase = std::uniform_real_distribution<double>(0, 6.283185307179586)(stim.rng);
        const std::complex<double> turn[2][2] = {{std::cos(angle), -std::sin(angle) * std::polar(1.0, -phase)},
                                                 {std::sin(angle) * std::polar(1.0, phase), std::cos(angle)}};
        const auto& rows = orientation[mix_target];
        for (int a = 0; a < 2; ++a)
          for (int b = 0; b < 2; ++b) mix[a][b] = std::conj(rows[0][a]) * turn[0][b] + std::conj(rows[1][a]) * turn[1][b];
        mix_target = (mix_target + 1) % 3;
      }
      ctl.seed_restart = tone_checked || stim.chance(0.5);
      episode_clean = tone_checked;
      tone_orientation = static_cast<int>(stim.uniform(0, 2));
    }
    if (estimate_left > 0) {
      --estimate_left;
      shift_next = estimate_left == 0;
      ctl.seed_estimate = true;
    } else if (shift_next) {
      shift_next = false;
      ctl.seed_estimate = false;
      ctl.shift_seed = true;
      shift_hold = stim.chance(0.2) ? static_cast<int>(stim.uniform(1, 20)) : 0;
      if (episode_clean) check_cycle = cycle + 3;
    } else {
      ctl.seed_estimate = stim.chance(0.001) ? !ctl.seed_estimate : ctl.seed_estimate && stim.chance(0.99);
      if (shift_hold > 0) {
        --shift_hold;
        ctl.shift_seed = true;
      } else {
        ctl.shift_seed = stim.chance(0.0003);
      }
    }
    if (tone_left > 0) --tone_left;

    if (stim.chance(0.002)) ctl.seed_orientation = static_cast<int>(stim.uniform(0, 2));
    if (episode_clean) ctl.seed_orientation = tone_orientation;

    ctl.swap_rows = stim.chance(0.001);
    if (bypass_left > 0) {
      --bypass_left;
    } else if (stim.chance(0.0004)) {
      bypass_left = static_cast<int>(stim.uniform(1, 300));
    }
    ctl.bypass = bypass_left > 0;

    // nothing may outrank the shifted seed of a checked tone
    if (episode_clean) {
      reseed_hold = false;
      ctl.reseed = false;
      bypass_left = 0;
      ctl.bypass = false;
    }
    // a seed right after a guard re-seed, as acquisition control gives at a timeout
    if (!episode_clean && model.guard_reseed_written() && follow.chance(0.3)) {
      if (follow.chance(0.5)) {
        ctl.reseed = true;
      } else {
        ctl.shift_seed = true;
      }
    }
    if (stim.chance(0.002)) ctl.singular_enable = stim.chance(0.85);
    if (stim.chance(0.002)) {
      static const int64_t kThresholds[] = {0, 1024, 16384, 40000, 65535};
      ctl.singular_threshold =
          stim.chance(0.3) ? stim.uniform(0, 65535) : kThresholds[stim.uniform(0, 4)];
    }

    // software reset now and then
    bool srst = false;
    if (srst_left > 0) {
      --srst_left;
      srst = true;
    } else if (cycle > 1000 && stim.chance(0.00005)) {
      srst_left = static_cast<int>(stim.uniform(0, 3));
      srst = true;
    }
    if (srst) episode_clean = false;

    // input beats in runs with gaps
    InBeat in;
    if (srst) {
      run_left = 0;
      gap_left = 2;
      need_restart = true;
    } else if (run_left > 0) {
      --run_left;
      in.valid = true;
    } else if (gap_left > 0) {
      --gap_left;
      if (gap_left == 0) {
        run_left = static_cast<int>(stim.uniform(20, 600));
        need_restart = true;
      }
    } else {
      gap_left = static_cast<int>(stim.chance(0.2) ? stim.uniform(10, 80) : stim.uniform(1, 6));
    }
    if (in.valid) {
      in.restart = need_restart;
      need_restart = false;
      in.tag = next_tag;
      next_tag += kLanes;
      const double beat_phase = std::uniform_real_distribution<double>(0, 6.283185307179586)(stim.rng);
      for (int pol = 0; pol < kPols; ++pol) {
        for (int s = 0; s < kSamples; ++s) {
          if (tone_left > 0 && tone_mixed) {
            const double base = M_PI * tone_turns * (2.0 * in.tag + s);
            const std::complex<double> first = std::polar(1.0, base + tone_offset[0]);
            const std::complex<double> second = std::polar(1.0, base + tone_offset[1] + beat_phase);
            const std::complex<double> value = tone_amplitude[0] * (mix[pol][0] * first + mix[pol][1] * second);
            in.sample[pol][s].re = std::lround(value.real()) + stim.uniform(-3, 3);
            in.sample[pol][s].im = std::lround(value.imag()) + stim.uniform(-3, 3);
          } else if (tone_left > 0) {
            const double angle = M_PI * tone_turns * (2.0 * in.tag + s) + tone_offset[pol];
            in.sample[pol][s].re = std::lround(tone_amplitude[pol] * std::cos(angle)) + stim.uniform(-3, 3);
            in.sample[pol][s].im = std::lround(tone_amplitude[pol] * std::sin(angle)) + stim.uniform(-3, 3);
          } else {
            in.sample[pol][s].re = stim.sample();
            in.sample[pol][s].im = stim.sample();
          }
        }
      }
    }
    const bool in_stop = !in.valid && in_valid_prev;
    if (std::getenv("TB_TRACE"))
      std::printf("cycle %lld in %d/%d tag %u srst %d\n", static_cast<long long>(cycle), in.valid,
                  in.restart, in.tag, srst);
    in_valid_prev = in.valid;

    OutBeat out;
    const Delayed head = eq_pipe.front();
    eq_pipe.pop_front();
    eq_pipe.push_back(Delayed{in.valid, in.restart, in.tag});
    const Delayed cpr_head = cpr_pipe.front();
    cpr_pipe.pop_front();
    cpr_pipe.push_back(Delayed{in.valid, in.restart, in.tag});
    if (srst) {
      for (auto& entry : eq_pipe) entry = Delayed{};
      for (auto& entry : cpr_pipe) entry = Delayed{};
    }
    out.valid = head.valid;
    out.restart = head.restart;
    out.tag = head.tag;
    out.qam16 = eq_qam16;
    for (int pol = 0; pol < kPols; ++pol)
      for (int lane = 0; lane < kLanes; ++lane) out.sym[pol][lane] = stim.symbol(eq_qam16);

    CprBeat cpr;
    cpr.valid = cpr_head.valid;
    cpr.restart = cpr_head.restart;
    cpr.tag = cpr_head.tag;
    cpr.qam16 = cpr_qam16;
    for (int pol = 0; pol < kPols; ++pol) {
      cpr.quadrant[pol] = static_cast<int>(stim.uniform(0, 3));
      for (int lane = 0; lane < kLanes; ++lane) {
        cpr.z[pol][lane] = stim.symbol(cpr_qam16);
        cpr.decision[pol][lane] = static_cast<int>(stim.uniform(0, 15));
        cpr.phasor[pol][lane] = stim.phasor();
      }
    }
    cpr.nco_phase = static_cast<uint32_t>(stim.uniform(0, (1 << 20) - 1));
    cpr.nco_step = static_cast<uint32_t>(stim.uniform(0, (1 << 20) - 1));

    const bool bank_swap = stim.chance(0.05);
    out.bank_swap = bank_swap;

    // drive the ports
    pack_meta(in_meta, in.valid, in.restart, in_stop, in.tag);
    to_port(dut->eq_in_meta_i, in_meta);
    in_sample.clear();
    for (int pol = 0; pol < kPols; ++pol) {
      for (int s = 0; s < kSamples; ++s) {
        in_sample.set(sample_lsb(pol, s) + kSampleW, kSampleW, in.sample[pol][s].re);
        in_sample.set(sample_lsb(pol, s), kSampleW, in.sample[pol][s].im);
      }
    }
    to_port(dut->eq_in_sample_i, in_sample);
    pack_meta(out_meta, out.valid, out.restart, false, out.tag);
    out_meta.set(meta::kModulation, 1, out.qam16);
    to_port(dut->eq_out_meta_i, out_meta);
    out_sym.clear();
    for (int pol = 0; pol < kPols; ++pol) {
      for (int lane = 0; lane < kLanes; ++lane) {
        out_sym.set(sym_lsb(pol, lane) + kSymW, kSymW, out.sym[pol][lane].re);
        out_sym.set(sym_lsb(pol, lane), kSymW, out.sym[pol][lane].im);
      }
    }
    to_port(dut->eq_out_sym_i, out_sym);
    pack_meta(cpr_meta, cpr.valid, cpr.restart, false, cpr.tag);
    cpr_meta.set(meta::kModulation, 1, cpr.qam16);
    cpr_meta.set(meta::kQuadrant, 2, cpr.quadrant[0]);
    cpr_meta.set(meta::kQuadrant + 2, 2, cpr.quadrant[1]);
    cpr_meta.set(meta::kNcoPhase, 20, cpr.nco_phase);
    cpr_meta.set(meta::kNcoStep, 20, cpr.nco_step);
    to_port(dut->cpr_meta_i, cpr_meta);
    cpr_z.clear();
    cpr_decision.clear();
    cpr_phasor.clear();
    for (int pol = 0; pol < kPols; ++pol) {
      for (int lane = 0; lane < kLanes; ++lane) {
        cpr_z.set(sym_lsb(pol, lane) + kSymW, kSymW, cpr.z[pol][lane].re);
        cpr_z.set(sym_lsb(pol, lane), kSymW, cpr.z[pol][lane].im);
        cpr_decision.set(decision_lsb(pol, lane), 4, cpr.decision[pol][lane]);
        cpr_phasor.set(phasor_lsb(pol, lane) + kPhasorW, kPhasorW, cpr.phasor[pol][lane].re);
        cpr_phasor.set(phasor_lsb(pol, lane), kPhasorW, cpr.phasor[pol][lane].im);
      }
    }
    to_port(dut->cpr_z_i, cpr_z);
    to_port(dut->cpr_decision_i, cpr_decision);
    to_port(dut->cpr_phasor_i, cpr_phasor);

    cfg_bits.clear();
    cfg_bits.set(cfg::kBypass, 1, ctl.bypass);
    cfg_bits.set(cfg::kSingularEnable, 1, ctl.singular_enable);
    cfg_bits.set(cfg::kSingularThreshold, 16, ctl.singular_threshold);
    cfg_bits.set(cfg::kOuter, 16, ctl.outer);
    cfg_bits.set(cfg::kMiddle, 16, ctl.middle);
    cfg_bits.set(cfg::kInner, 16, ctl.inner);
    cfg_bits.set(cfg::kCma, 16, ctl.cma_radius);
    cfg_bits.set(cfg::kLeakShift, 5, ctl.leak_shift);
    cfg_bits.set(cfg::kMu, 16, ctl.mu);
    cfg_bits.set(cfg::kMuDd, 16, ctl.mu_dd);
    to_port(dut->cfg_i, cfg_bits);
    cmd_bits.clear();
    cmd_bits.set(cmd::kSwapRows, 1, ctl.swap_rows);
    cmd_bits.set(cmd::kReseed, 1, ctl.reseed);
    cmd_bits.set(cmd::kMode, 2, ctl.mode);
    cmd_bits.set(cmd::kFreeze, 1, ctl.freeze);
    cmd_bits.set(cmd::kShiftSeed, 1, ctl.shift_seed);
    cmd_bits.set(cmd::kSeedRestart, 1, ctl.seed_restart);
    cmd_bits.set(cmd::kSeedEstimate, 1, ctl.seed_estimate);
    cmd_bits.set(cmd::kSeedOrientation, 2, static_cast<uint64_t>(ctl.seed_orientation));
    to_port(dut->cmd_i, cmd_bits);
    dut->bank_swap_i = bank_swap;
    dut->srst_i = srst;
    dut->eval();

    // compare this cycle's outputs
    if (dut->coef_load_o != model.load()) report("coef_load_o", cycle, dut->coef_load_o, model.load());
    from_port(dut->coef_o, coef_bits);
    bool coef_ok = true;
    for (int filter = 0; filter < 4 && coef_ok; ++filter) {
      for (int tap = 0; tap < kNtaps && coef_ok; ++tap) {
        const int64_t re = coef_bits.get_signed(coef_lsb(filter, tap) + kCoefW, kCoefW);
        const int64_t im = coef_bits.get_signed(coef_lsb(filter, tap), kCoefW);
        if (re != model.coef()[filter][tap].re || im != model.coef()[filter][tap].im) {
          report("coef_o", cycle, filter * 1000 + tap, 0);
          if (errors < 20)
            std::printf("  filter %d tap %d: got %lld%+lldj expected %lld%+lldj\n", filter, tap,
                        static_cast<long long>(re), static_cast<long long>(im),
                        static_cast<long long>(model.coef()[filter][tap].re),
                        static_cast<long long>(model.coef()[filter][tap].im));
          coef_ok = false;
        }
      }
    }
    if (model.load()) {
      ++loads_seen;
      bool differs = false;
      for (int filter = 0; filter < 4; ++filter)
        for (int tap = 0; tap < kNtaps; ++tap) {
          differs |= model.coef()[filter][tap].re != spike[filter][tap].re;
          differs |= model.coef()[filter][tap].im != spike[filter][tap].im;
          saturated += model.coef()[filter][tap].re == 511 || model.coef()[filter][tap].re == -512;
        }
      nontrivial_loads += differs;
    }
    // The shifted seed of a clean tone, against h[d] exp(j pi f d) rounded.
    // A first row u = a·s1 + b·s2 of the quiet tone has the normalized fourth
    // moment E|u|^4 / (E|u|^2)^2 = 1 + 2·p·(1 - p), p = |a|^2 / (|a|^2 + |b|^2),
    // so the orientation comes from the mixing. Every orientation within 0.1
    // of the smallest is accepted, as the beat phases are a finite sample. The
    // rows of the loud tone have constant modulus and tie, so any is accepted.
    if (cycle == check_cycle && episode_clean) {
      episode_clean = false;
      ++tone_checks;
      if (!dut->coef_load_o) report("load of the shifted seed", cycle, 0, 1);
      const std::complex<double> rows[3][2] = {{1.0, 0.0}, {M_SQRT1_2, -M_SQRT1_2},
                                               {M_SQRT1_2, std::complex<double>(0.0, -M_SQRT1_2)}};
      double moment[3];
      for (int row = 0; row < 3; ++row) {
        const std::complex<double> a = rows[row][0] * mix[0][0] + rows[row][1] * mix[1][0];
        const std::complex<double> b = rows[row][0] * mix[0][1] + rows[row][1] * mix[1][1];
        const double p = std::norm(a) / (std::norm(a) + std::norm(b));
        moment[row] = tone_mixed ? 1.0 + 2.0 * p * (1.0 - p) : 1.0;
      }
      int order[3] = {0, 1, 2};
      std::sort(order, order + 3, [&](int a, int b) { return moment[a] < moment[b]; });
      std::vector<int> candidates = {order[0]};
      for (int rank = 1; rank < 3; ++rank)
        if (moment[order[rank]] < moment[order[0]] + 0.1) candidates.push_back(order[rank]);
      auto differences = [&](int orientation) {
        int count = 0;
        for (int filter = 0; filter < 4; ++filter) {
          for (int tap = 0; tap < kNtaps; ++tap) {
            const int distance = tap - kCentreTap;
            const int reach = std::abs(distance);
            double seed = 0.0;
            if (reach == 0) {
              seed = 181.0;
            } else if (reach % 2 == 1) {
              seed = std::round(362.0 / (M_PI * reach)) * (reach % 4 == 3 ? -1.0 : 1.0);
            }
            // the turned seeds take round(h / sqrt 2), xy = -g or -jg, yx = g or -jg
            const bool diagonal = filter == 0 || filter == 3;
            const double angle = M_PI * tone_turns * distance;
            const double scale = orientation == 0 ? seed : std::round(seed / std::sqrt(2.0));
            double want_re = scale * std::cos(angle);
            double want_im = scale * std::sin(angle);
            if (orientation == 0 && !diagonal) {
              want_re = want_im = 0.0;
            } else if (orientation == 1 && filter == 1) {
              want_re = -want_re;
              want_im = -want_im;
            } else if (orientation == 2 && !diagonal) {
              const double turned_re = want_im;
              want_im = -want_re;
              want_re = turned_re;
            }
            const int64_t re = coef_bits.get_signed(coef_lsb(filter, tap) + kCoefW, kCoefW);
            const int64_t im = coef_bits.get_signed(coef_lsb(filter, tap), kCoefW);
            count += std::abs(re - want_re) > 1.5 || std::abs(im - want_im) > 1.5;
          }
        }
        return count;
      };
      int matched = -1;
      for (int best : candidates) {
        const int orientation = EqAdaptModel::turned(best, tone_orientation);
        if (matched < 0 && differences(orientation) == 0) {
          matched = orientation;
          if (tone_mixed) ++best_checks[best];
        }
      }
      if (matched < 0) {
        report("shifted seed against the tone, orientation", cycle, model.best_orientation(), candidates[0]);
      } else {
        ++orientation_checks[matched];
        ambiguous_checks += candidates.size() > 1;
      }
    }
    if (cycle == check_cycle) check_cycle = -1;
    shifts_seen += ctl.shift_seed;

    from_port(dut->status_o, status_bits);
    const int64_t power = static_cast<int64_t>(status_bits.get(status::kErrorPower, 16));
    if (power != model.power()) report("error_power", cycle, power, model.power());
    if (status_bits.get(status::kBankSwap, 1) != bank_swap_prev)
      report("bank_swap", cycle, static_cast<int64_t>(status_bits.get(status::kBankSwap, 1)), bank_swap_prev);
    const bool singular = status_bits.get(status::kSingular, 1);
    if (singular != model.singular())
      report("singular_event", cycle, singular, model.singular());

    // block ends at the ports, by the block rule of the specification
    if (out.valid) {
      const int position = out.restart ? 0 : eq_position;
      if (position == kBlockBeats - 1) eq_last_cycles.push_back(cycle);
      eq_position = (position + 1) % kBlockBeats;
    }
    if (cpr.valid) {
      const int position = cpr.restart ? 0 : cpr_position;
      if (position == kBlockBeats - 1) cpr_last_cycles.push_back(cycle);
      cpr_position = (position + 1) % kBlockBeats;
    }
    if (srst) eq_position = cpr_position = 0;
    while (!eq_last_cycles.empty() && eq_last_cycles.front() < cycle - 64) eq_last_cycles.pop_front();
    while (!cpr_last_cycles.empty() && cpr_last_cycles.front() < cycle - 64) cpr_last_cycles.pop_front();

    if (singular) {
      ++guard_events;

      // the re-seed takes the place of a block's update
      const bool eq_end = std::find(eq_last_cycles.begin(), eq_last_cycles.end(),
                                    cycle - update_delay_eq) != eq_last_cycles.end();
      const bool cpr_end = std::find(cpr_last_cycles.begin(), cpr_last_cycles.end(),
                                     cycle - update_delay_cpr) != cpr_last_cycles.end();
      if (!eq_end && !cpr_end) report("re-seed off a block end", cycle, 1, 0);

      // det H(0) = |H_xx(0)|^2 + |H_xy(0)|^2, exact unless a negated part sits at a clamp
      bool clamped = false;
      for (int tap = 0; tap < kNtaps; ++tap) {
        const int64_t xy_re = coef_bits.get_signed(coef_lsb(1, tap) + kCoefW, kCoefW);
        const int64_t xx_im = coef_bits.get_signed(coef_lsb(0, tap), kCoefW);
        clamped |= xy_re <= -512 || xy_re >= 511 || xx_im <= -512 || xx_im >= 511;
      }
      const DcMatrix dc = dc_matrix(coef_bits);
      const Cplx det = dc.determinant();
      const int64_t energy = dc.x_row_energy();
      if (clamped) {
        ++determinants_skipped;
      } else {
        ++determinants_checked;
        if (det.re != energy || det.im != 0) report("determinant after re-seed", cycle, det.re, energy);
      }
    }
    bank_swap_prev = srst ? false : bank_swap;

    // clock edge
    model.clock(in, out, cpr, ctl, srst);
    Verilated::threadContextp()->time(cycle + 1);
    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
  }

  if (model.missing_input_) {
    std::printf("model found an output beat without its input beat\n");
    ++errors;
  }
  std::printf("guard: %lld evaluations, %lld judged singular, %lld re-seeds, %lld determinants "
              "checked, %lld skipped at a clamp\n",
              static_cast<long long>(model.guard_evaluations()),
              static_cast<long long>(model.guard_findings()), static_cast<long long>(guard_events),
              static_cast<long long>(determinants_checked),
              static_cast<long long>(determinants_skipped));
  std::printf("cycles %lld, blocks %lld (%lld decision-directed), accumulator writes %lld, "
              "loads %lld (%lld not the spike), saturated coefficients %lld\n",
              static_cast<long long>(cycles), static_cast<long long>(model.blocks_done()),
              static_cast<long long>(model.dd_blocks_done()),
              static_cast<long long>(model.writes_done()), static_cast<long long>(loads_seen),
              static_cast<long long>(nontrivial_loads), static_cast<long long>(saturated));
  std::printf("blocks after a rewrite: %lld dropped, %lld guard events withheld for a seed\n",
              static_cast<long long>(model.dropped_blocks()), static_cast<long long>(model.withheld_events()));
  std::printf("shifted seeds %lld written, %lld checked against a tone (%lld/%lld/%lld diagonal, real, complex), "
              "%lld halvings of the offset sum\n",
              static_cast<long long>(model.shifted_seeds()), static_cast<long long>(tone_checks),
              static_cast<long long>(orientation_checks[0]), static_cast<long long>(orientation_checks[1]),
              static_cast<long long>(orientation_checks[2]), static_cast<long long>(model.seed_halvings()));
  std::printf("smallest normalized fourth moment of a quiet tone on the diagonal, real and complex row "
              "%lld/%lld/%lld times, "
              "%lld near a tie, %lld halvings of the fourth-moment sums\n",
              static_cast<long long>(best_checks[0]), static_cast<long long>(best_checks[1]),
              static_cast<long long>(best_checks[2]), static_cast<long long>(ambiguous_checks),
              static_cast<long long>(model.fourth_halvings()));
  const bool exercised = model.blocks_done() > 100 && model.dd_blocks_done() > 30 &&
                         nontrivial_loads > 100 && determinants_checked > 10 &&
                         model.shifted_seeds() >= cycles / 10000 && tone_checks >= cycles / 40000 &&
                         model.dropped_blocks() > 0 && model.withheld_events() > 0 &&
                         model.seed_halvings() > 0 && orientation_checks[0] > 0 && orientation_checks[1] > 0 &&
                         orientation_checks[2] > 0 && best_checks[0] > 0 && best_checks[1] > 0 && best_checks[2] > 0;
  if (!exercised) std::printf("stimulus did not exercise the update\n");
  const bool pass = errors == 0 && exercised;
  std::printf("%s: eq_adapt bit-exact, %lld mismatches\n", pass ? "PASS" : "FAIL",
              static_cast<long long>(errors));
  dut->final();
  return pass ? 0 : 1;
}
