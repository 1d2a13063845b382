#include <cmath>
#include <complex>
#include <algorithm>
#include <deque>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_eq_loop.h"
#include "bits.h"
#include "eq_adapt_model.h"
#include "guard_check.h"
#include "layout.h"
#include "mimo_eq_model.h"
#include "verilated.h"

using namespace mkb::eq;

// The equalizer and the adaptation in a loop on a dual-polarization QPSK
// signal with a polarization rotation and a short T/2-spaced ISI channel.
// A software reset and a gap fall while CMA converges. Checks that every
// equalizer output beat matches the equalizer model bit for bit, that CMA
// separates the two polarizations to the stated SINR within the stated
// number of blocks, that a row swap exchanges the outputs, and that DD keeps
// them there behind an emulated frequency-offset unit and carrier recovery
// whose rotations and quadrant change under way. The singularity guard must
// stay quiet throughout, fire once X drives both inputs, and leave a bank from
// which Y converges again when both polarizations return.

namespace {

using cd = std::complex<double>;

constexpr double kPi = 3.14159265358979323846;
// the register default, 1/64
constexpr int64_t kGuardThreshold = 1024;
constexpr int64_t kUpdateDelayEq = 16 + kLogGradLanes;

double raised_cosine(double t, double beta) {
  if (std::fabs(t) < 1e-12) return 1.0;
  const double sinc = std::sin(kPi * t) / (kPi * t);
  const double denominator = 1.0 - (2.0 * beta * t) * (2.0 * beta * t);
  if (std::fabs(denominator) < 1e-9) return (kPi / 4.0) * std::sin(kPi / (2 * beta)) / (kPi / (2 * beta));
  return sinc * std::cos(kPi * beta * t) / denominator;
}

// Rotations of the DD phase, piecewise constant per symbol: a carrier phase
// and an NCO phase that turn the channel, undone by the emulated frequency
// offset unit (NCO phasor) and carrier recovery (V = exp(j·theta)·j^-Q), with
// the quadrant Q changing alongside.
struct Rotation {
  double theta = 0;
  uint32_t nco_phase = 0;
  int quadrant = 0;
};

struct Schedule {
  long start_symbol = 0;
  long period_symbols = 1;

  Rotation at(long symbol) const {
    static const double kTheta[] = {0.0, 1.75, -2.62, 0.70, 2.97};
    static const uint32_t kNco[] = {0x50000, 0x50000, 0xC0000, 0x20000, 0x90000};
    static const int kQuadrant[] = {2, 1, 3, 0, 2};
    if (symbol < start_symbol) return Rotation{};
    const long step = std::min<long>((symbol - start_symbol) / period_symbols, 4);
    return Rotation{kTheta[step], kNco[step], kQuadrant[step]};
  }
};

struct Channel {
  std::vector<cd> symbol[kPols];
  std::vector<cd> sample[kPols];
};

Channel make_channel(int symbols, double snr_db, double scale, uint64_t seed,
                     const Schedule& schedule) {
  std::mt19937_64 rng(seed);
  std::bernoulli_distribution bit(0.5);
  const double level = 1.0 / std::sqrt(2.0);
  Channel channel;
  for (int pol = 0; pol < kPols; ++pol) {
    channel.symbol[pol].resize(symbols);
    for (auto& s : channel.symbol[pol]) s = cd(bit(rng) ? level : -level, bit(rng) ? level : -level);
  }

  // pulse at two samples per symbol, symbol k centred on sample 2k
  const int samples = 2 * symbols;
  const int span = 6;
  std::vector<cd> shaped[kPols];
  for (int pol = 0; pol < kPols; ++pol) {
    shaped[pol].assign(samples, cd());
    for (int n = 0; n < samples; ++n) {
      cd value;
      for (int k = n / 2 - span; k <= n / 2 + span; ++k) {
        if (k < 0 || k >= symbols) continue;
        value += channel.symbol[pol][k] * raised_cosine((n - 2 * k) / 2.0, 0.5);
      }
      shaped[pol][n] = value;
    }
  }

  // T/2-spaced ISI, then a polarization rotation
  const cd isi[] = {cd(0, 0.08), cd(1, 0), cd(0.2, -0.1), cd(-0.08, 0)};
  const int isi_start = -1;
  const double theta = 0.5, phi = 0.7;
  const cd rotation[2][2] = {{cd(std::cos(theta), 0), -std::sin(theta) * std::polar(1.0, -phi)},
                             {std::sin(theta) * std::polar(1.0, phi), cd(std::cos(theta), 0)}};
  std::normal_distribution<double> noise(0.0, std::sqrt(0.5 * std::pow(10.0, -snr_db / 10.0)));
  for (int pol = 0; pol < kPols; ++pol) channel.sample[pol].assign(samples, cd());
  for (int n = 0; n < samples; ++n) {
    cd filtered[kPols];
    for (int pol = 0; pol < kPols; ++pol) {
      for (int index = 0; index < 4; ++index) {
        const int source = n - (isi_start + index);
        if (source >= 0 && source < samples) filtered[pol] += isi[index] * shaped[pol][source];
      }
    }
    for (int out = 0; out < kPols; ++out) {
      const cd mixed = rotation[out][0] * filtered[0] + rotation[out][1] * filtered[1];
      const Rotation rotation = schedule.at(n / 2);
      const double phase = rotation.theta + 2.0 * kPi * rotation.nco_phase / 1048576.0;
      channel.sample[out][n] = scale * (mixed + cd(noise(rng), noise(rng))) * std::polar(1.0, phase);
    }
  }
  return channel;
}

int64_t clamp12(int64_t value) { return value > 2047 ? 2047 : (value < -2048 ? -2048 : value); }

// frequency-offset derotation and carrier recovery as the harness stands in
// for them: u = y·conj(p), r = u·j^-Q, z = r·conj(V), QPSK decision
CprBeat emulate_cpr(bool valid, bool restart, uint32_t tag, const Cplx (&y)[kPols][kLanes],
                    const Rotation& rotation) {
  CprBeat beat;
  beat.valid = valid;
  beat.restart = restart;
  beat.tag = tag;
  beat.nco_phase = rotation.nco_phase;
  beat.nco_step = 0;
  const Cplx p = table_phasor(rotation.nco_phase >> 10, 10);
  const cd carrier = std::polar(1024.0, rotation.theta) * std::pow(cd(0, -1), rotation.quadrant);
  const Cplx v{std::lround(carrier.real()), std::lround(carrier.imag())};
  for (int pol = 0; pol < kPols; ++pol) {
    beat.quadrant[pol] = rotation.quadrant;
    for (int lane = 0; lane < kLanes; ++lane) {
      const Cplx& sym = y[pol][lane];
      const Cplx u{clamp12(floor_shift(sym.re * p.re + sym.im * p.im + 512, 10)),
                   clamp12(floor_shift(sym.im * p.re - sym.re * p.im + 512, 10))};
      Cplx r = u;
      if (rotation.quadrant == 1) r = Cplx{u.im, clamp12(-u.re)};
      if (rotation.quadrant == 2) r = Cplx{clamp12(-u.re), clamp12(-u.im)};
      if (rotation.quadrant == 3) r = Cplx{clamp12(-u.im), u.re};
      const Cplx z{clamp12(floor_shift(r.re * v.re + r.im * v.im + 512, 10)),
                   clamp12(floor_shift(r.im * v.re - r.re * v.im + 512, 10))};
      beat.z[pol][lane] = z;
      beat.decision[pol][lane] = (z.re < 0 ? kDecisionINeg : 0) | (z.im < 0 ? kDecisionQNeg : 0);
      beat.phasor[pol][lane] = v;
    }
  }
  return beat;
}

int64_t quantize(double value) {
  const long rounded = std::lround(value * 256.0);
  return rounded > 511 ? 511 : (rounded < -512 ? -512 : rounded);
}

struct Fit {
  double sinr_db = -99;
  int source = -1;
  int lag = 0;
};

// best match of output symbols against either transmitted polarization
Fit fit_output(const std::vector<cd>& output, const std::vector<long>& tags, const Channel& channel) {
  Fit best;
  for (int source = 0; source < kPols; ++source) {
    for (int lag = -12; lag <= 12; ++lag) {
      cd cross;
      double power_s = 0;
      int used = 0;
      for (size_t index = 0; index < output.size(); ++index) {
        const long k = tags[index] - lag;
        if (k < 0 || k >= static_cast<long>(channel.symbol[source].size())) continue;
        cross += output[index] * std::conj(channel.symbol[source][k]);
        power_s += std::norm(channel.symbol[source][k]);
        ++used;
      }
      if (used < 100) continue;
      const cd gain = cross / power_s;
      double error = 0, wanted = 0;
      for (size_t index = 0; index < output.size(); ++index) {
        const long k = tags[index] - lag;
        if (k < 0 || k >= static_cast<long>(channel.symbol[source].size())) continue;
        error += std::norm(output[index] - gain * channel.symbol[source][k]);
        wanted += std::norm(gain * channel.symbol[source][k]);
      }
      const double sinr_db = 10.0 * std::log10(wanted / std::max(error, 1e-12));
      if (sinr_db > best.sinr_db) best = Fit{sinr_db, source, lag};
    }
  }
  return best;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int64_t mu = 1024;
  int leak_shift = 0;
  int converge_blocks = 300;
  double target_db = 15.0;
  for (int index = 1; index < argc; ++index) {
    const std::string arg = argv[index];
    if (arg.rfind("+mu=", 0) == 0) mu = std::stoll(arg.substr(4));
    if (arg.rfind("+leak=", 0) == 0) leak_shift = std::stoi(arg.substr(6));
  }

  const int measure_blocks = 40;
  const int swap_settle_blocks = 60;
  const long dd_block = converge_blocks + measure_blocks + swap_settle_blocks + measure_blocks;
  const int dd_quadrant_blocks = 40;
  const long dd_end_block = dd_block + 5 * dd_quadrant_blocks;
  // X on both rails with leakage collapses the rows onto one polarization, then
  // the dual-polarization input returns and Y must converge again
  const long collapse_block = dd_end_block + 8;
  const int collapse_blocks = 160;
  const int collapse_leak_shift = 4;
  const long restore_block = collapse_block + collapse_blocks;
  const int restore_blocks = 240;
  const int total_blocks = static_cast<int>(restore_block) + restore_blocks;
  const int cpr_delay = 7 + 76;
  const int beats = total_blocks * kBlockBeats;
  const int centre_delay = (kNtaps - 1) / 4;
  const Schedule schedule{(dd_block + 10) * 64, dd_quadrant_blocks * 64L};
  const Channel channel = make_channel(beats * kLanes, 20.0, 0.75, 7, schedule);

  auto dut = std::make_unique<Vtb_eq_loop>();
  MimoEqModel eq_model;
  Packed meta_bits(meta::kWidth), sample_bits(kSampleBeatW), sym_bits(kSymBeatW);
  Packed cfg_bits(cfg::kWidth), cmd_bits(cmd::kWidth), coef_bits(kCoefBankW);
  Packed cpr_meta(meta::kWidth), cpr_z(kSymBeatW), cpr_decision(kDecisionBeatW);
  Packed cpr_phasor(kPhasorBeatW), status_bits(status::kWidth);
  std::vector<cd> dd_z[kPols];
  std::vector<cd> restore_out[kPols];
  std::vector<long> restore_tags;
  std::deque<int64_t> block_end_cycles;
  int64_t healthy_events = 0, collapse_events = 0, restore_events = 0, guard_faults = 0;
  long first_event_block = -1;
  std::vector<long> dd_tags;
  std::deque<CprBeat> cpr_pipe(cpr_delay);
  bool dd_mode = false;
  int64_t dd_power_start = -1, dd_power_end = -1;
  Fit dd_fit[kPols];

  cfg_bits.set(cfg::kMu, 16, mu);
  cfg_bits.set(cfg::kMuDd, 16, mu);
  cfg_bits.set(cfg::kLeakShift, 5, leak_shift);
  cfg_bits.set(cfg::kCma, 16, 256);
  cfg_bits.set(cfg::kInner, 16, 51);
  cfg_bits.set(cfg::kMiddle, 16, 256);
  cfg_bits.set(cfg::kOuter, 16, 461);
  cfg_bits.set(cfg::kSingularEnable, 1, 1);
  cfg_bits.set(cfg::kSingularThreshold, 16, kGuardThreshold);
  to_port(dut->cfg_i, cfg_bits);

  dut->clk_i = 0;
  dut->rst_ni = 0;
  dut->srst_i = 0;
  dut->eval();
  dut->clk_i = 1;
  dut->eval();
  dut->clk_i = 0;
  dut->rst_ni = 1;
  dut->eval();

  int64_t mismatches = 0, beats_checked = 0, swaps_seen = 0;
  std::vector<cd> window_out[kPols];
  std::vector<long> window_tags;
  std::vector<cd> track_out[kPols];
  std::vector<long> track_tags;
  const int kTrackBlocks = 10;
  long first_good = -1;
  long first_good_after_reset = -1;
  const long reset_block = 100;
  Fit before[kPols], converged[kPols], swapped[kPols];
  const int64_t swap_cycle = static_cast<int64_t>(converge_blocks + measure_blocks) * kBlockBeats;
  const int64_t end_cycle = beats + kEqLatency + 2;
  auto window_fits = [&](Fit* fits) {
    for (int a = 0; a < kPols; ++a) fits[a] = fit_output(window_out[a], window_tags, channel);
    for (auto& w : window_out) w.clear();
    window_tags.clear();
  };

  // a software reset and a gap, both while CMA converges
  const int64_t srst_cycle = reset_block * kBlockBeats;
  const int64_t gap_cycle = 150 * kBlockBeats;
  int64_t beats_sent = 0;
  bool in_valid_prev = false;

  for (int64_t cycle = 0; cycle < end_cycle; ++cycle) {
    InBeat in;
    const bool srst = cycle == srst_cycle || cycle == srst_cycle + 1;
    const bool dropped = (cycle >= srst_cycle && cycle < srst_cycle + kBlockBeats) ||
                         (cycle >= gap_cycle && cycle < gap_cycle + kBlockBeats);
    if (cycle < beats && !dropped) {
      in.valid = true;
      in.restart = !in_valid_prev;
      ++beats_sent;
      in.tag = static_cast<uint32_t>(cycle * kLanes);
      const bool collapsed = cycle >= collapse_block * kBlockBeats && cycle < restore_block * kBlockBeats;
      for (int pol = 0; pol < kPols; ++pol) {
        for (int s = 0; s < kSamples; ++s) {
          const cd value = channel.sample[collapsed ? 0 : pol][cycle * kSamples + s];
          in.sample[pol][s].re = quantize(value.real());
          in.sample[pol][s].im = quantize(value.imag());
        }
      }
    }
    meta_bits.clear();
    meta_bits.set(meta::kValid, 1, in.valid);
    meta_bits.set(meta::kRestart, 1, in.restart);
    meta_bits.set(meta::kStop, 1, !in.valid && in_valid_prev);
    in_valid_prev = in.valid;
    meta_bits.set(meta::kTag, 32, in.tag);
    to_port(dut->meta_i, meta_bits);
    sample_bits.clear();
    for (int pol = 0; pol < kPols; ++pol) {
      for (int s = 0; s < kSamples; ++s) {
        sample_bits.set(sample_lsb(pol, s) + kSampleW, kSampleW, in.sample[pol][s].re);
        sample_bits.set(sample_lsb(pol, s), kSampleW, in.sample[pol][s].im);
      }
    }
    to_port(dut->sample_i, sample_bits);
    cmd_bits.clear();
    cmd_bits.set(cmd::kSwapRows, 1, cycle == swap_cycle);
    cmd_bits.set(cmd::kMode, 2, dd_mode ? kModeDd : kModeCma);
    to_port(dut->cmd_i, cmd_bits);

    const CprBeat& cpr = cpr_pipe.front();
    cpr_meta.clear();
    cpr_meta.set(meta::kValid, 1, cpr.valid);
    cpr_meta.set(meta::kRestart, 1, cpr.restart);
    cpr_meta.set(meta::kTag, 32, cpr.tag);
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
    dut->srst_i = srst;
    dut->eval();

    // equalizer output against the model
    const EqOutput& expected = eq_model.output();
    from_port(dut->meta_o, meta_bits);
    from_port(dut->sym_o, sym_bits);
    const bool valid = meta_bits.get(meta::kValid, 1);
    const bool tag_ok = !expected.valid || meta_bits.get(meta::kTag, 32) == expected.tag;
    if (valid != expected.valid || !tag_ok || dut->bank_swap_o != expected.bank_swap ||
        dut->block_o != expected.block_start) {
      if (mismatches < 10) std::printf("meta, swap or block mismatch at cycle %lld\n", static_cast<long long>(cycle));
      ++mismatches;
    }
    if (valid && expected.valid) {
      ++beats_checked;
      swaps_seen += dut->bank_swap_o;
      for (int a = 0; a < kPols; ++a) {
        for (int lane = 0; lane < kLanes; ++lane) {
          const int64_t re = sym_bits.get_signed(sym_lsb(a, lane) + kSymW, kSymW);
          const int64_t im = sym_bits.get_signed(sym_lsb(a, lane), kSymW);
          if (re != expected.sym[a][lane].re || im != expected.sym[a][lane].im) {
            if (mismatches < 10)
              std::printf("symbol mismatch at cycle %lld pol %d lane %d: got %lld%+lldj expected %lld%+lldj\n",
                          static_cast<long long>(cycle), a, lane, static_cast<long long>(re),
                          static_cast<long long>(im), static_cast<long long>(expected.sym[a][lane].re),
                          static_cast<long long>(expected.sym[a][lane].im));
            ++mismatches;
          }
          window_out[a].push_back(cd(re / 256.0, im / 256.0));
          track_out[a].push_back(cd(re / 256.0, im / 256.0));
        }
      }
      for (int lane = 0; lane < kLanes; ++lane) {
        window_tags.push_back(static_cast<long>(meta_bits.get(meta::kTag, 32)) + lane);
        track_tags.push_back(static_cast<long>(meta_bits.get(meta::kTag, 32)) + lane);
      }

      const long block = static_cast<long>(meta_bits.get(meta::kTag, 32)) / 64;
      const bool block_end = (meta_bits.get(meta::kTag, 32) + kLanes) % 64 == 0;
      if (block_end && block < converge_blocks && block % kTrackBlocks == kTrackBlocks - 1) {
        Fit fits[kPols];
        for (int a = 0; a < kPols; ++a) fits[a] = fit_output(track_out[a], track_tags, channel);
        const bool good = fits[0].sinr_db >= target_db && fits[1].sinr_db >= target_db &&
                          fits[0].source != fits[1].source;
        if (good && first_good < 0) first_good = block;
        if (good && block > reset_block + kTrackBlocks && first_good_after_reset < 0)
          first_good_after_reset = block;
        for (auto& w : track_out) w.clear();
        track_tags.clear();
      }
      if (block_end) {
        if (block == 3) window_fits(before);
        else if (block == converge_blocks + measure_blocks - 1) window_fits(converged);
        else if (block == dd_block - 1) window_fits(swapped);
        else if (block == converge_blocks - 1 ||
                 block == converge_blocks + measure_blocks + swap_settle_blocks - 1) {
          for (auto& w : window_out) w.clear();
          window_tags.clear();
        }
      }
    }

    {
      Cplx y[kPols][kLanes];
      for (int a = 0; a < kPols; ++a) {
        for (int lane = 0; lane < kLanes; ++lane) {
          y[a][lane].re = sym_bits.get_signed(sym_lsb(a, lane) + kSymW, kSymW);
          y[a][lane].im = sym_bits.get_signed(sym_lsb(a, lane), kSymW);
        }
      }
      // output symbol k is centred on input symbol k - centre_delay
      const uint32_t tag = static_cast<uint32_t>(meta_bits.get(meta::kTag, 32));
      cpr_pipe.pop_front();
      cpr_pipe.push_back(emulate_cpr(valid, meta_bits.get(meta::kRestart, 1), tag, y,
                                     schedule.at(static_cast<long>(tag) - centre_delay)));
      const long out_block = static_cast<long>(tag) / 64;
      const bool block_end = valid && (tag + kLanes) % 64 == 0;
      if (valid && out_block >= dd_end_block - measure_blocks && out_block < dd_end_block) {
        const CprBeat& emulated = cpr_pipe.back();
        for (int a = 0; a < kPols; ++a)
          for (int lane = 0; lane < kLanes; ++lane)
            dd_z[a].push_back(cd(emulated.z[a][lane].re / 256.0, emulated.z[a][lane].im / 256.0));
        for (int lane = 0; lane < kLanes; ++lane) dd_tags.push_back(static_cast<long>(tag) + lane);
      }
      from_port(dut->status_o, status_bits);
      if (block_end && out_block == dd_block + 10) dd_power_start = static_cast<int64_t>(status_bits.get(status::kErrorPower, 16));
      if (block_end && out_block == dd_end_block - 1) dd_power_end = static_cast<int64_t>(status_bits.get(status::kErrorPower, 16));
      if (cycle == dd_block * kBlockBeats) dd_mode = true;
      if (cycle == collapse_block * kBlockBeats) {
        dd_mode = false;
        cfg_bits.set(cfg::kLeakShift, 5, collapse_leak_shift);
        to_port(dut->cfg_i, cfg_bits);
      }
      if (cycle == restore_block * kBlockBeats) {
        cfg_bits.set(cfg::kLeakShift, 5, leak_shift);
        to_port(dut->cfg_i, cfg_bits);
      }
      if (valid && out_block >= total_blocks - measure_blocks) {
        for (int a = 0; a < kPols; ++a)
          for (int lane = 0; lane < kLanes; ++lane)
            restore_out[a].push_back(cd(y[a][lane].re / 256.0, y[a][lane].im / 256.0));
        for (int lane = 0; lane < kLanes; ++lane) restore_tags.push_back(static_cast<long>(tag) + lane);
      }
      if (block_end) block_end_cycles.push_back(cycle);
      while (!block_end_cycles.empty() && block_end_cycles.front() < cycle - 64) block_end_cycles.pop_front();
    }

    from_port(dut->coef_o, coef_bits);

    // guard events: none while healthy, each on a block end with det H(0) the X row's energy
    if (status_bits.get(status::kSingular, 1)) {
      const long event_block = static_cast<long>(cycle / kBlockBeats);
      if (cycle < collapse_block * kBlockBeats) {
        ++healthy_events;
      } else if (cycle < restore_block * kBlockBeats) {
        ++collapse_events;
        if (first_event_block < 0) first_event_block = event_block;
      } else {
        ++restore_events;
      }
      const bool on_block_end = std::find(block_end_cycles.begin(), block_end_cycles.end(),
                                          cycle - kUpdateDelayEq) != block_end_cycles.end();
      const DcMatrix dc = dc_matrix(coef_bits);
      const Cplx det = dc.determinant();
      const int64_t energy = dc.x_row_energy();
      std::printf("guard event at block %ld: det H(0) %lld%+lldj, X row DC energy %lld, Y row %lld%s\n",
                  event_block, static_cast<long long>(det.re), static_cast<long long>(det.im),
                  static_cast<long long>(energy), static_cast<long long>(dc.y_row_energy()),
                  on_block_end ? "" : ", not on a block end");
      if (!on_block_end || det.re != energy || det.im != 0 || energy <= 0) ++guard_faults;
    }

    Bank coef{};
    for (int filter = 0; filter < 4; ++filter) {
      for (int tap = 0; tap < kNtaps; ++tap) {
        coef[filter][tap].re = coef_bits.get_signed(coef_lsb(filter, tap) + kCoefW, kCoefW);
        coef[filter][tap].im = coef_bits.get_signed(coef_lsb(filter, tap), kCoefW);
      }
    }
    eq_model.clock(in, dut->coef_load_o, coef, srst);
    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
  }

  std::printf("mu %lld (%.3g per symbol), leak shift %d, %d blocks of %d beats\n",
              static_cast<long long>(mu), mu / 1048576.0, leak_shift, total_blocks, kBlockBeats);
  for (int a = 0; a < kPols; ++a) {
    std::printf("output %d: blocks 0-3 %.1f dB (source %d), blocks %d-%d %.1f dB (source %d, lag %d), after row swap %.1f dB (source %d)\n",
                a, before[a].sinr_db, before[a].source, converge_blocks, converge_blocks + measure_blocks - 1,
                converged[a].sinr_db, converged[a].source, converged[a].lag, swapped[a].sinr_db, swapped[a].source);
  }
  std::printf("both outputs first above %.0f dB in the 10 blocks ending with block %ld, "
              "after the software reset at block %ld in those ending with block %ld\n",
              target_db, first_good, reset_block, first_good_after_reset);
  for (int a = 0; a < kPols; ++a) dd_fit[a] = fit_output(dd_z[a], dd_tags, channel);
  std::printf("DD from block %ld: error power %lld at block %ld, %lld at block %ld; "
              "carrier recovery output z of X %.1f dB (source %d), of Y %.1f dB (source %d) "
              "over blocks %ld-%ld\n",
              dd_block, static_cast<long long>(dd_power_start), dd_block + 10,
              static_cast<long long>(dd_power_end), dd_end_block - 1, dd_fit[0].sinr_db,
              dd_fit[0].source, dd_fit[1].sinr_db, dd_fit[1].source, dd_end_block - measure_blocks,
              dd_end_block - 1);
  std::printf("beats checked %lld, bank swaps %lld, mismatches %lld\n", static_cast<long long>(beats_checked),
              static_cast<long long>(swaps_seen), static_cast<long long>(mismatches));

  Fit restored[kPols];
  for (int a = 0; a < kPols; ++a) restored[a] = fit_output(restore_out[a], restore_tags, channel);
  std::printf("guard: %lld events while healthy (blocks 0-%ld), %lld with X on both rails "
              "(blocks %ld-%ld, first at block %ld), %lld after, %lld faulty; "
              "blocks %d-%d after the input returns: X %.1f dB (source %d), Y %.1f dB (source %d)\n",
              static_cast<long long>(healthy_events), collapse_block - 1,
              static_cast<long long>(collapse_events), collapse_block, restore_block - 1,
              first_event_block, static_cast<long long>(restore_events),
              static_cast<long long>(guard_faults), total_blocks - measure_blocks, total_blocks - 1,
              restored[0].sinr_db, restored[0].source, restored[1].sinr_db, restored[1].source);

  bool pass = mismatches == 0 && beats_checked >= beats_sent - kEqLatency && swaps_seen > converge_blocks / 2;
  for (int a = 0; a < kPols; ++a) {
    pass &= converged[a].sinr_db >= target_db;
    pass &= swapped[a].sinr_db >= target_db;
    pass &= swapped[a].source == converged[1 - a].source;
  }
  pass &= converged[0].source != converged[1].source;
  for (int a = 0; a < kPols; ++a) {
    pass &= dd_fit[a].sinr_db >= target_db;
    pass &= dd_fit[a].source == swapped[a].source;
  }
  pass &= healthy_events == 0 && collapse_events > 0 && guard_faults == 0;
  pass &= restored[0].sinr_db >= target_db && restored[1].sinr_db >= target_db;
  pass &= restored[0].source != restored[1].source;
  // 205 is a mean squared DD error of 0.05, 13 dB below the symbol power
  pass &= dd_power_end >= 0 && dd_power_end < 205;
  pass &= before[0].sinr_db < target_db - 5 || before[1].sinr_db < target_db - 5;
  std::printf("%s: eq loop, CMA separates both polarizations to %.0f dB within %d blocks, "
              "DD holds them through every quadrant\n",
              pass ? "PASS" : "FAIL", target_db, converge_blocks);
  dut->final();
  return pass ? 0 : 1;
}
