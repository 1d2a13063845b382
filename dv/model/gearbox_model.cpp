#include "gearbox_model.h"

#include "frame.h"

namespace mkb {

namespace {

constexpr int kUnitLlrs = 4;

}  // namespace

GearboxModel::GearboxModel(int lanes) : lanes_(lanes) { reset(); }

void GearboxModel::reset() {
  stages_.assign(2, Stage{});
  state_ = State::idle;
  held_.clear();
  beats_ = 0;
  lock_lost_ = false;
  skid_.clear();
  ordinary_ = 0;
  closing_ = false;
}

GearboxModel::Stage GearboxModel::compact(const GearboxInput& input) const {
  Stage stage;
  if (input.software_reset) return stage;
  stage.valid = input.meta.valid;
  stage.meta = input.meta;
  stage.locked = input.locked;
  if (!input.meta.valid || !input.meta.framed) return stage;
  for (int lane = 0; lane < lanes_; ++lane) {
    if (((input.meta.preamble | input.meta.pilot) >> lane) & 1) continue;
    const uint32_t tag = input.meta.tag + static_cast<uint32_t>(lane);
    const auto at = [&](int pol, int bit) { return input.llr[pol][lane * kUnitLlrs + bit]; };
    if (input.meta.qam16) {
      stage.units.push_back({{at(0, 0), at(0, 1), at(0, 2), at(0, 3)}, tag});
      stage.units.push_back({{at(1, 0), at(1, 1), at(1, 2), at(1, 3)}, tag});
    } else {
      stage.units.push_back({{at(0, 0), at(0, 1), at(1, 0), at(1, 1)}, tag});
    }
  }
  return stage;
}

StreamBeat GearboxModel::take_beat() {
  StreamBeat beat;
  beat.tag = held_.front().tag;
  for (int i = 0; i < 2 * lanes_; ++i) {
    for (int llr : held_.front().llr) beat.llr.push_back(llr);
    held_.pop_front();
  }
  return beat;
}

GearboxOutput GearboxModel::output_stage(const Stage& beat, bool software_reset) {
  GearboxOutput out;
  const int units_per_beat = 2 * lanes_;
  const int beats_per_sf = (beat.meta.qam16 ? 2 * kPayload : kPayload) / units_per_beat;
  const bool end_mark = beat.meta.stop && !beat.meta.valid;
  const bool unframed = beat.valid && !beat.meta.framed;
  const bool start = beat.valid && beat.meta.sf_start != 0 && !software_reset;

  // the beat's lock-lost mark counts for the superframe it continues
  if (state_ != State::idle && beat.valid && beat.meta.lock_lost) lock_lost_ = true;

  bool complete = false;
  bool final_beat = false;
  if (state_ != State::idle) {
    for (const Unit& unit : beat.units) held_.push_back(unit);
    complete = static_cast<int>(held_.size()) >= units_per_beat;
    final_beat = complete && beats_ == beats_per_sf - 1;
  }

  bool closed = false;
  const State before = state_;
  if (before == State::open) {
    const bool overflow = complete && full();
    if (software_reset || end_mark || unframed || (start && !final_beat) || overflow) {
      closed = true;
      out.push = true;
      out.beat.llr.assign(8 * lanes_, 0);
      out.beat.last = true;
      out.beat.abort = true;
      out.beat.close = true;
      out.beat.lock_lost = lock_lost_;
      out.status.abort_event = true;
      out.status.overflow_event = overflow;
      if (complete) take_beat();
    } else if (complete) {
      out.push = true;
      out.beat = take_beat();
      out.beat.last = final_beat;
      out.beat.lock_lost = lock_lost_;
    }
  } else if (before == State::drop && complete) {
    take_beat();
    out.status.overflow_event = true;
  }
  if (complete) ++beats_;

  State next = state_;
  if (software_reset || end_mark || unframed || final_beat)
    next = State::idle;
  else if (closed)
    next = State::drop;
  if (start) {
    if (beat.meta.framed && beat.locked && reserve_free() && !closed) {
      next = State::open;
      held_.clear();
      beats_ = 0;
      lock_lost_ = beat.meta.lock_lost;
    } else {
      next = State::idle;
      out.status.sf_dropped = beat.meta.framed && beat.locked;
    }
  }
  state_ = next;
  if (state_ == State::idle) held_.clear();
  return out;
}

GearboxOutput GearboxModel::step(const GearboxInput& input, bool tready, bool* tvalid, StreamBeat* presented) {
  // stream outputs of this clock, from the buffer's registers
  *tvalid = !skid_.empty();
  if (*tvalid) *presented = skid_.front();

  const Stage beat = stages_.front();
  stages_.pop_front();
  stages_.push_back(compact(input));
  if (input.software_reset) stages_.assign(2, Stage{});
  const GearboxOutput out = output_stage(beat, input.software_reset);

  if (*tvalid && tready) {
    if (skid_.front().close)
      closing_ = false;
    else
      --ordinary_;
    skid_.pop_front();
  }
  if (out.push) {
    skid_.push_back(out.beat);
    if (out.beat.close)
      closing_ = true;
    else
      ++ordinary_;
  }
  return out;
}

}  // namespace mkb
