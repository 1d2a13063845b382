#include "slip_model.h"

#include "frame.h"

namespace mkb {

namespace {

constexpr int kSymbolWidth = 12;

int64_t negate(int64_t value) { return sat(-value, kSymbolWidth); }

int lowest_lane(uint64_t mask) {
  for (int lane = 0; lane < 64; ++lane)
    if ((mask >> lane) & 1) return lane;
  return -1;
}

}  // namespace

SlipModel::SlipModel(int lanes) : lanes_(lanes) {
  for (int pol = 0; pol < kPols; ++pol) {
    const auto bits = prbs_bits(kPrbsSeed[pol]);
    for (int j = 0; j < kPilots; ++j)
      pilot_reference_[pol][j] = quadrant_index(bits[2 * kPreamble + 2 * j], bits[2 * kPreamble + 2 * j + 1]);
  }
  reset();
}

void SlipModel::reset() {
  q_ = {0, 0};
  pending_ = {0, 0};
  SlipOutput idle;
  for (auto& lanes : idle.beat.z) lanes.assign(lanes_, Complex64{});
  for (auto& lanes : idle.beat.decision) lanes.assign(lanes_, 0);
  pipe_.assign(kLatency, idle);
  quadrant_pipe_.assign(2, std::array<int, 2>{0, 0});
}

Complex64 SlipModel::turn(Complex64 z, int t) {
  switch (t & 3) {
    case 1:
      return {z.im, negate(z.re)};
    case 2:
      return {negate(z.re), negate(z.im)};
    case 3:
      return {negate(z.im), z.re};
    default:
      return z;
  }
}

unsigned SlipModel::turn_decision(unsigned decision, int t) {
  const unsigned i_neg = decision & 1;
  const unsigned i_outer = (decision >> 1) & 1;
  const unsigned q_neg = (decision >> 2) & 1;
  const unsigned q_outer = (decision >> 3) & 1;
  unsigned ni = i_neg, no = i_outer, nq = q_neg, nqo = q_outer;
  switch (t & 3) {
    case 1:
      ni = q_neg, no = q_outer, nq = !i_neg, nqo = i_outer;
      break;
    case 2:
      ni = !i_neg, nq = !q_neg;
      break;
    case 3:
      ni = !q_neg, no = q_outer, nq = i_neg, nqo = i_outer;
      break;
    default:
      break;
  }
  return ni | no << 1 | nq << 2 | nqo << 3;
}

SlipOutput SlipModel::process(const SlipInput& input) {
  const SymbolBeat& beat = input.beat;
  const BeatMeta& meta = beat.meta;
  SlipOutput out;
  out.beat = beat;

  for (int pol = 0; pol < kPols; ++pol) {
    // Q in force per lane
    std::vector<int> lane_q(lanes_, q_[pol]);
    if (meta.valid) {
      for (int lane = 0; lane < lanes_; ++lane) {
        if (!((meta.pilot >> lane) & 1)) continue;
        out.status.pilot_seen[pol] = true;
        if (pol == 0) ++out.status.pilot_count;
        const int position = (meta.sf_pos + lane) % kSuperframe;
        const int j = (position - kPreamble) / kPilotPeriod;
        const int absolute = (decision_quadrant(beat.decision[pol][lane]) + meta.quadrant[pol]) & 3;
        const int error = (absolute - pilot_reference_[pol][j] - q_[pol]) & 3;
        if (input.enable && error != 0 && error == pending_[pol]) {
          q_[pol] = (q_[pol] + error) & 3;
          pending_[pol] = 0;
          out.status.slip_event[pol] = true;
          for (int later = lane; later < lanes_; ++later) lane_q[later] = q_[pol];
        } else {
          pending_[pol] = error;
          out.status.pilot_bit_errors[pol] += error == 2 ? 2 : (error != 0 ? 1 : 0);
        }
      }
      if (!meta.framed) pending_[pol] = 0;
    }
    out.pilot_quadrant[pol] = q_[pol];
    if (input.quadrant_valid) {
      const int start = lowest_lane(meta.sf_start);
      q_[pol] = input.quadrant[pol] & 3;
      pending_[pol] = 0;
      for (int lane = start < 0 ? 0 : start; lane < lanes_; ++lane) lane_q[lane] = q_[pol];
    }

    for (int lane = 0; lane < lanes_; ++lane) {
      const int t = (lane_q[lane] - meta.quadrant[pol]) & 3;
      out.beat.z[pol][lane] = turn(beat.z[pol][lane], t);
      out.beat.decision[pol][lane] = turn_decision(beat.decision[pol][lane], t);
    }
  }
  return out;
}

SlipOutput SlipModel::step(const SlipInput& input) {
  pipe_.push_back(process(input));
  quadrant_pipe_.push_back(q_);
  SlipOutput out = pipe_.front();
  pipe_.pop_front();
  out.quadrant = quadrant_pipe_.front();
  quadrant_pipe_.pop_front();
  return out;
}

}  // namespace mkb
