#include "channel.h"

#include <algorithm>
#include <cmath>

namespace mkb {

namespace {

std::array<std::array<cplx, kPols>, kPols> rotation_matrix(double angle, double phase) {
  const double c = std::cos(angle);
  const double s = std::sin(angle);
  return {{{cplx(c, 0), -std::polar(s, -phase)}, {std::polar(s, phase), cplx(c, 0)}}};
}

double raised_cosine(double t, double beta) {
  const double sinc = std::fabs(t) < 1e-9 ? 1.0 : std::sin(M_PI * t) / (M_PI * t);
  const double edge = 2.0 * beta * t;
  if (beta > 0.0 && std::fabs(std::fabs(edge) - 1.0) < 1e-9) return M_PI / 4.0 * sinc;
  return sinc * std::cos(M_PI * beta * t) / (1.0 - edge * edge);
}

// Haar-random unitary with a random common phase
std::array<std::array<cplx, kPols>, kPols> random_jones(Rng& rng) {
  double v[4];
  double norm = 0.0;
  for (double& x : v) {
    x = rng.normal();
    norm += x * x;
  }
  norm = std::sqrt(norm);
  const cplx a(v[0] / norm, v[1] / norm);
  const cplx b(v[2] / norm, v[3] / norm);
  const cplx common = std::polar(1.0, rng.uniform(-M_PI, M_PI));
  return {{{common * a, -common * std::conj(b)}, {common * b, common * std::conj(a)}}};
}

}  // namespace

double root_raised_cosine(double t, double beta) {
  if (std::fabs(t) < 1e-9) return 1.0 - beta + 4.0 * beta / M_PI;
  if (beta > 0.0 && std::fabs(std::fabs(t) - 1.0 / (4.0 * beta)) < 1e-9) {
    const double angle = M_PI / (4.0 * beta);
    return beta / std::sqrt(2.0) *
           ((1.0 + 2.0 / M_PI) * std::sin(angle) + (1.0 - 2.0 / M_PI) * std::cos(angle));
  }
  const double numerator = std::sin(M_PI * t * (1.0 - beta)) + 4.0 * beta * t * std::cos(M_PI * t * (1.0 + beta));
  const double denominator = M_PI * t * (1.0 - 16.0 * beta * beta * t * t);
  return numerator / denominator;
}

Channel::Channel(const ChannelConfig& config, Transmitter& transmitter)
    : config_(config),
      transmitter_(transmitter),
      noise_rng_(config.seed * 0x2545f4914f6cdd1dULL + 11),
      phase_rng_(config.seed * 0x2545f4914f6cdd1dULL + 23),
      noise_sigma_(std::sqrt(std::pow(10.0, -config.snr_db / 10.0))),
      tx_period_(1.0 / (1.0 + config.tx_clock_ppm * 1e-6)),
      time_(config.start_symbol * tx_period_) {
  // pulse table, unit energy
  const int points = 2 * config_.pulse_span * table_resolution_ + 2;
  table_.resize(points);
  for (int i = 0; i < points; ++i) {
    const double u = static_cast<double>(i) / table_resolution_ - config_.pulse_span;
    table_[i] = config_.raised_cosine ? raised_cosine(u, config_.rolloff) : root_raised_cosine(u, config_.rolloff);
  }

  // jones matrix
  jones_ = {{{cplx(1, 0), cplx(0, 0)}, {cplx(0, 0), cplx(1, 0)}}};
  if (config_.rotation == Rotation::swap) {
    jones_ = {{{cplx(0, 0), cplx(1, 0)}, {cplx(1, 0), cplx(0, 0)}}};
  } else if (config_.rotation == Rotation::random) {
    Rng rng(config_.seed * 0x9e3779b97f4a7c15ULL + 37);
    jones_ = random_jones(rng);
  } else if (config_.rotation == Rotation::fixed) {
    jones_ = rotation_matrix(config_.rotation_angle, config_.rotation_phase);
  }

  // loss on the second transmitted polarization, ahead of the rotation
  if (config_.pdl_db != 0.0) {
    jones_[0][1] *= pdl_loss();
    jones_[1][1] *= pdl_loss();
  }

  // loss of received Y, then a second rotation
  if (config_.received_pdl_db != 0.0)
    for (cplx& entry : jones_[1]) entry *= std::pow(10.0, -config_.received_pdl_db / 20.0);
  if (config_.second_rotation) {
    Rng rng(config_.seed * 0x9e3779b97f4a7c15ULL + 43);
    const Jones second = random_jones(rng);
    const Jones first = jones_;
    for (int row = 0; row < kPols; ++row)
      for (int column = 0; column < kPols; ++column)
        jones_[row][column] = second[row][0] * first[0][column] + second[row][1] * first[1][column];
  }
  const std::vector<PolarizationJump> jumps = config_.jumps;
  config_.jumps.clear();
  for (const PolarizationJump& jump : jumps) add_jump(jump);
  const cplx y_turn = std::polar(1.0, config_.y_phase);
  for (cplx& entry : jones_[1]) entry *= y_turn;
  phase_ = config_.initial_phase;
}

void Channel::add_jump(const PolarizationJump& jump) {
  config_.jumps.push_back(jump);
  jump_jones_.push_back(rotation_matrix(jump.angle, jump.phase));
  jump_jones_.back()[0][1] *= pdl_loss();
  jump_jones_.back()[1][1] *= pdl_loss();
}

void Channel::set_noise_only(double power) {
  noise_only_ = true;
  noise_only_sigma_ = std::sqrt(0.5 * power) / config_.adc_gain;
}

double Channel::pdl_loss() const { return std::pow(10.0, -config_.pdl_db / 20.0); }

double Channel::pulse(double u) const {
  const double position = (u + config_.pulse_span) * table_resolution_;
  if (position < 0.0 || position >= static_cast<double>(table_.size() - 1)) return 0.0;
  const auto index = static_cast<size_t>(position);
  const double fraction = position - static_cast<double>(index);
  return table_[index] + fraction * (table_[index + 1] - table_[index]);
}

const std::array<cplx, kPols>& Channel::impaired_symbol(int64_t n) {
  while (first_symbol_ + static_cast<int64_t>(symbols_.size()) <= n) {
    const int64_t index = next_phase_symbol_++;
    if (index > 0 && config_.phase_noise_var > 0.0)
      phase_ += std::sqrt(config_.phase_noise_var) * phase_rng_.normal();
    for (const Slip& slip : config_.slips)
      if (slip.symbol == index && slip.pol < 0) phase_ += slip.quarter_turns * M_PI / 2.0;
    if (phase_listener_) phase_listener_(index, phase_);
    auto clean = transmitter_.symbol(index);
    if (index % kSuperframe < kPreamble)
      for (const SymbolSpan& span : config_.false_preambles)
        if (index >= span.from && index < span.to) {
          const uint64_t bits = Rng(static_cast<uint64_t>(index) * 0x9e3779b97f4a7c15ULL + 41).next();
          for (int pol = 0; pol < kPols; ++pol)
            clean[pol] = map_known(config_.modulation, {static_cast<uint8_t>((bits >> (2 * pol)) & 1),
                                                        static_cast<uint8_t>((bits >> (2 * pol + 1)) & 1)});
        }
    const cplx rotation = std::polar(1.0, phase_);
    std::array<cplx, kPols> impaired = {clean[0] * rotation, clean[1] * rotation};

    // one-polarization slips stay in force from their symbol on
    for (const Slip& slip : config_.slips)
      if (slip.pol >= 0 && index >= slip.symbol) impaired[slip.pol] *= std::polar(1.0, slip.quarter_turns * M_PI / 2.0);
    for (const PhaseRamp& ramp : config_.ramps)
      if (index >= ramp.symbol) {
        const double done = std::min(1.0, static_cast<double>(index - ramp.symbol + 1) / ramp.length);
        impaired[ramp.pol] *= std::polar(1.0, done * ramp.angle);
      }
    for (const PolarizationOff& span : config_.polarization_off)
      if (index >= span.from && index < span.to) impaired[span.pol] = 0.0;
    symbols_.push_back(impaired);
  }
  return symbols_[static_cast<size_t>(n - first_symbol_)];
}

// one transmitted polarization at transmitted-symbol time u
cplx Channel::transmitted(int pol, double u) {
  const auto low = static_cast<int64_t>(std::ceil(u - config_.pulse_span));
  const auto high = static_cast<int64_t>(std::floor(u + config_.pulse_span));
  cplx sum = 0.0;
  for (int64_t n = std::max<int64_t>(low, 0); n <= high; ++n) sum += pulse(u - static_cast<double>(n)) * impaired_symbol(n)[pol];
  return sum;
}

cplx Channel::field(int pol, double t) {
  const double u = t / tx_period_;
  cplx sum[kPols] = {};
  if (config_.dgd != 0.0) {
    sum[0] = transmitted(0, u + 0.5 * config_.dgd);
    sum[1] = transmitted(1, u - 0.5 * config_.dgd);
  } else {
    const auto low = static_cast<int64_t>(std::ceil(u - config_.pulse_span));
    const auto high = static_cast<int64_t>(std::floor(u + config_.pulse_span));
    for (int64_t n = std::max<int64_t>(low, 0); n <= high; ++n) {
      const double weight = pulse(u - static_cast<double>(n));
      const auto& symbol = impaired_symbol(n);
      sum[0] += weight * symbol[0];
      sum[1] += weight * symbol[1];
    }
  }
  const cplx carrier = std::polar(1.0, 2.0 * M_PI * config_.freq_offset * t);
  const Jones* jones = &jones_;
  for (size_t i = 0; i < config_.jumps.size(); ++i)
    if (u >= config_.jumps[i].symbol) jones = &jump_jones_[i];
  return ((*jones)[pol][0] * sum[0] + (*jones)[pol][1] * sum[1]) * carrier;
}

double Channel::noise_sigma_at(double symbol) const {
  double sigma = noise_sigma_;
  for (const SnrStep& step : config_.snr_steps)
    if (symbol >= step.symbol) sigma = std::sqrt(std::pow(10.0, -step.snr_db / 10.0));
  return sigma;
}

bool Channel::zero_at(double symbol) const {
  for (const SymbolSpan& span : config_.zero_spans)
    if (symbol >= span.from && symbol < span.to) return true;
  return false;
}

int8_t Channel::quantize(double value) {
  const long code = std::lround(value * config_.adc_gain);
  ++samples_;
  if (code > 127 || code < -128) ++saturated_;
  return static_cast<int8_t>(std::clamp<long>(code, -128, 127));
}

AdcBeat Channel::next_beat(double sample_period, bool zero) {
  const int count = 2 * config_.lanes;
  const double step = 0.5 * sample_period;
  AdcBeat beat;
  beat.first_symbol = time_ / tx_period_;
  for (auto& rail : beat.rail) rail.assign(count, 0);

  if (!zero) {
    for (int m = 0; m < count; ++m) {
      const double t = time_ + m * step;
      double sigma = config_.snr_steps.empty() ? noise_sigma_ : noise_sigma_at(t / tx_period_);
      if (noise_only_) sigma = noise_only_sigma_;
      const bool zeroed = !config_.zero_spans.empty() && zero_at(t / tx_period_);
      for (int r = 0; r < kRails; ++r) {
        const int pol = r / 2;
        const double instant = t - 0.5 * config_.skew[r];
        cplx value = field(pol, instant);
        if (noise_only_) value = 0.0;
        value += cplx(sigma * noise_rng_.normal(), sigma * noise_rng_.normal());
        double out;
        if (r % 2 == 0) {
          out = value.real();
        } else {
          const double phase = config_.iq_phase[pol];
          out = config_.iq_gain[pol] * (value.imag() * std::cos(phase) - value.real() * std::sin(phase));
        }
        beat.rail[r][m] = zeroed ? 0 : quantize(out + config_.dc[r]);
      }
    }
  }
  time_ += count * step;

  // drop symbols no rail can reach again
  const double max_skew = *std::max_element(config_.skew.begin(), config_.skew.end());
  const auto oldest = static_cast<int64_t>((time_ - 0.5 * max_skew) / tx_period_) - config_.pulse_span - 64;
  while (!symbols_.empty() && first_symbol_ < oldest) {
    symbols_.pop_front();
    ++first_symbol_;
  }
  return beat;
}

}  // namespace mkb
