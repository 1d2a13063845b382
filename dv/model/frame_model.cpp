#include "frame_model.h"

#include <algorithm>

#include "frame.h"

namespace mkb {

namespace {

constexpr int kCombinations = 4;  // X/PX, X/PY, Y/PX, Y/PY

}  // namespace

FrameModel::FrameModel(int lanes) : lanes_(lanes), window_beats_((lanes + 62) / lanes + 1) {
  for (int pol = 0; pol < kPols; ++pol) {
    const auto bits = prbs_bits(kPrbsSeed[pol]);
    for (int n = 0; n < kPreamble; ++n) reference_[pol][n] = quadrant_index(bits[2 * n], bits[2 * n + 1]);
  }
  reset();
}

void FrameModel::reset() {
  SymbolBeat idle;
  for (auto& lanes : idle.z) lanes.assign(lanes_, Complex64{});
  for (auto& lanes : idle.decision) lanes.assign(lanes_, 0);
  history_.assign(window_beats_ + 6, idle);
  FrameOutput none;
  none.beat = idle;
  pipe_.assign(2, none);
  state_ = State::idle;
  candidate_lane_ = 0;
  candidate_tag_ = 0;
  position_ = 0;
  misses_ = 0;
  quadrant_ = {0, 0};
  tracking_ = false;
  cpr_ = Predictor{};
  eq_ = Predictor{};
  eq_qam16_ = false;
}

void FrameModel::software_reset(bool qam16) {
  reset();
  eq_qam16_ = qam16;
}

// the chapter's rules: a cycle right after N rose only clears the mask, and
// the predictions turn on with the first start found
uint64_t FrameModel::predict(Predictor& predictor, bool valid, uint32_t tag) const {
  const uint64_t mask = predictor.framed && valid ? predictor.pending : 0;
  bool raised = false;
  if (tracking_ && valid) {
    const auto d = static_cast<int16_t>(static_cast<uint16_t>(predictor.next_start - tag - lanes_));
    if (predictor.raised) {
      predictor.pending = 0;
    } else if (d >= 0 && d < lanes_) {
      predictor.pending = uint64_t{1} << d;
      predictor.next_start += kSuperframe;
      raised = true;
      predictor.framed = true;
    } else if (d < 0) {
      predictor.pending = 0;
      predictor.next_start += kSuperframe;
      raised = true;
    } else {
      predictor.pending = 0;
    }
  }
  predictor.raised = raised;
  return mask;
}

FrameModel::LaneResult FrameModel::evaluate(size_t oldest, int lane, const FrameSettings& settings) const {
  LaneResult result;
  result.continuous = true;
  for (int j = 0; j < window_beats_; ++j) {
    const BeatMeta& meta = history_[oldest + j].meta;
    if (!meta.valid || (j > 0 && meta.restart)) result.continuous = false;
  }
  if (!result.continuous) return result;

  std::array<Match, kCombinations> match{};
  for (int c = 0; c < kCombinations; ++c) {
    const int pol = c / 2;
    const int ref = c % 2;
    std::array<int, 4> count{};
    for (int n = 0; n < kPreamble; ++n) {
      const int offset = lane + n;
      const SymbolBeat& beat = history_[oldest + offset / lanes_];
      const int absolute = (decision_quadrant(beat.decision[pol][offset % lanes_]) + beat.meta.quadrant[pol]) & 3;
      ++count[(absolute - reference_[ref][n]) & 3];
    }
    for (int k = 0; k < 4; ++k)
      if (count[k] > match[c].best) match[c] = {count[k], k};
  }

  const Match& xpx = match[0];
  const Match& xpy = match[1];
  const Match& ypx = match[2];
  const Match& ypy = match[3];
  const int direct_sum = xpx.best + ypy.best;
  const int swap_sum = xpy.best + ypx.best;
  result.direct = xpx.best >= settings.detect_threshold && ypy.best >= settings.detect_threshold && direct_sum >= swap_sum;
  result.swap = xpy.best >= settings.detect_threshold && ypx.best >= settings.detect_threshold && swap_sum > direct_sum;
  result.check = xpx.best >= settings.check_threshold && ypy.best >= settings.check_threshold;
  result.quadrant = {xpx.k, ypy.k};
  for (int c = 0; c < kCombinations; ++c) result.best[c] = match[c].best;
  return result;
}

void FrameModel::search_beat(size_t index, const FrameSettings& settings) {
  const SymbolBeat& beat = history_[index];
  int direct_lane = -1;
  int strongest = -1;
  for (int lane = 0; lane < lanes_; ++lane) {
    const LaneResult result = evaluate(index, lane, settings);
    const int strength = std::max(result.best[0] + result.best[3], result.best[1] + result.best[2]);
    if (strength > strongest) {
      strongest = strength;
      probe_ = {true, true, lane, beat.meta.tag, result};
    }
    if (result.swap) {
      state_ = State::swapped;
      return;
    }
    if (result.direct && direct_lane < 0) direct_lane = lane;
  }
  if (direct_lane < 0) {
    state_ = State::search;
    return;
  }
  state_ = State::confirm;
  candidate_lane_ = direct_lane;
  candidate_tag_ = beat.meta.tag + static_cast<uint32_t>(direct_lane);
  position_ = lanes_ - direct_lane;
}

void FrameModel::annotate(FrameOutput& out, int position) const {
  BeatMeta& meta = out.beat.meta;
  meta.framed = true;
  meta.sf_pos = position;
  for (int lane = 0; lane < lanes_; ++lane) {
    const int x = position + lane;
    const bool preamble = x < kPreamble || x >= kSuperframe;
    if (x == 0 || x == kSuperframe) meta.sf_start |= uint64_t{1} << lane;
    if (preamble) meta.preamble |= uint64_t{1} << lane;
    if (!preamble && x % kPilotPeriod == 0) meta.pilot |= uint64_t{1} << lane;
  }
}

FrameOutput FrameModel::step(const FrameInput& input) {
  probe_.evaluated = false;
  history_.pop_front();
  history_.push_back(input.beat);

  // carrier recovery input and equalizer output, from the registers of the
  // previous cycle
  FrameOutput result_now;
  const bool cpr_framed_out = cpr_.framed;
  const uint64_t cpr_start_out = predict(cpr_, input.cpr_in_valid, input.cpr_in_tag);
  const uint64_t eq_start_out = predict(eq_, input.eq_valid, input.eq_tag);

  // M takes the setting outside LOCKED and after a predicted start
  const bool eq_qam16_out = eq_qam16_;
  if (!tracking_ || eq_start_out != 0) eq_qam16_ = input.qam16;

  // controller on the beat that entered window_beats + 5 cycles ago
  const SymbolBeat& beat = history_.front();
  FrameOutput out;
  out.beat = beat;
  out.beat.meta.framed = false;
  out.beat.meta.sf_pos = 0;
  out.beat.meta.sf_start = 0;
  out.beat.meta.preamble = 0;
  out.beat.meta.pilot = 0;
  const State before = state_;
  const FrameSettings& settings = input.settings;
  bool framed = false;
  bool dropped = false;
  bool took_lock = false;
  const auto holds_start = [&](int position) { return position == 0 || position > kSuperframe - lanes_; };
  const auto advance = [&] { position_ = (position_ + lanes_) % kSuperframe; };

  if (!input.search) {
    dropped = before == State::locked;
    state_ = State::idle;
  } else {
    switch (before) {
      case State::idle:
        state_ = State::search;
        break;
      case State::search:
        if (beat.meta.valid) search_beat(0, settings);
        break;
      case State::confirm:
        if (!beat.meta.valid) break;
        if (beat.meta.restart) {
          search_beat(0, settings);
          break;
        }
        {
          const int position = position_;
          advance();
          if (!holds_start(position)) break;
          const LaneResult result = evaluate(0, candidate_lane_, settings);
          probe_ = {true, false, candidate_lane_, beat.meta.tag, result};
          if (!result.direct) {
            search_beat(0, settings);
            break;
          }
          state_ = State::locked;
          took_lock = true;
          framed = true;
          annotate(out, position);
          out.status.sf_boundary = true;
          out.quadrant_valid = true;
          quadrant_ = result.quadrant;
          misses_ = 0;
        }
        break;
      case State::locked:
        if (!beat.meta.valid) break;
        if (beat.meta.restart) {
          dropped = true;
          search_beat(0, settings);
          break;
        }
        {
          const int position = position_;
          advance();
          framed = true;
          annotate(out, position);
          if (!holds_start(position)) break;
          out.status.sf_boundary = true;
          const LaneResult result = evaluate(0, candidate_lane_, settings);
          probe_ = {true, false, candidate_lane_, beat.meta.tag, result};
          if (result.continuous && result.check) {
            out.quadrant_valid = true;
            quadrant_ = result.quadrant;
            misses_ = 0;
            break;
          }
          out.status.preamble_miss = true;
          ++misses_;
          if (misses_ >= std::max(settings.miss_limit, 1)) {
            dropped = true;
            state_ = State::search;
          }
        }
        break;
      case State::swapped:
        break;
    }
  }

  out.status.locked = framed || (input.search && before == State::locked && !beat.meta.valid);
  // swap_detected follows the state after this beat, so it is high with the
  // beat that found the swap; the chapter's "while the state is SWAPPED"
  // reads either way
  out.status.swap_detected = state_ == State::swapped;
  out.quadrant = quadrant_;
  out.status.quadrant = quadrant_;

  // lock changes at the carrier recovery input and the equalizer output take
  // effect next cycle
  for (Predictor* predictor : {&cpr_, &eq_}) {
    if (took_lock) *predictor = {false, 0, candidate_tag_ + 2 * kSuperframe, false};
    if (dropped) {
      predictor->pending = 0;
      predictor->framed = false;
    }
  }
  tracking_ = state_ == State::locked;

  pipe_.push_back(out);
  result_now = pipe_.front();
  pipe_.pop_front();
  result_now.cpr_framed = cpr_framed_out;
  result_now.cpr_sf_start = cpr_start_out;
  result_now.eq_sf_start = eq_start_out;
  result_now.eq_qam16 = eq_qam16_out;
  return result_now;
}

}  // namespace mkb
