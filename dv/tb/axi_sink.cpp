#include "axi_sink.h"

#include "check.h"
#include "ports.h"

namespace mkb {

AxiSink::AxiSink(Dut& dut, uint64_t seed) : dut_(dut), rng_(seed) { dut_.attach(this); }

AxiSink::Snapshot AxiSink::capture() const {
  auto& top = dut_.top();
  Snapshot snapshot;
  snapshot.valid = top.m_axis_tvalid_o;
  snapshot.data = top.m_axis_tdata_o;
  snapshot.last = top.m_axis_tlast_o;
  snapshot.user = top.m_axis_tuser_o;
  return snapshot;
}

bool AxiSink::same(const Snapshot& a, const Snapshot& b) const {
  return a.valid == b.valid && equal(a.data, b.data) && a.last == b.last && a.user == b.user;
}

void AxiSink::sample(uint64_t cycle) {
  auto& top = dut_.top();
  const Snapshot now = capture();

  // hardware reset clears the stream and any frame in progress. A flop whose
  // reset net starts low from the random start state sees no reset event
  // until the first clock edge, so tvalid is checked from that edge on.
  if (!top.rst_ni) {
    if (now.valid && reset_edges_ > 0) checks().fail(cycle, "axi", "tvalid high while rst_ni is low");
    ++reset_edges_;
    pending_ = false;
    in_frame_ = 0;
    frame_lock_lost_ = false;
    discontinuity_ = true;
    return;
  }

  reset_edges_ = 0;
  if (pending_) {
    if (!now.valid)
      checks().fail(cycle, "axi", "tvalid withdrawn before its handshake");
    else if (!same(now, held_))
      checks().fail(cycle, "axi", "tdata, tlast or tuser changed while stalled");
  }

  const bool handshake = now.valid && top.m_axis_tready_i;
  pending_ = now.valid && !handshake;
  if (pending_) held_ = now;
  if (handshake) accept(cycle, now);
}

// the second beat of a superframe follows its first by one beat of payload
// symbols, 2·LANES in QPSK and LANES in 16-QAM
void AxiSink::infer(uint64_t cycle, uint32_t tag) {
  const int64_t step = static_cast<int64_t>(tag) - frame_tag_;
  if (step == payload_position(2 * kLanes))
    modulation_ = Modulation::qpsk;
  else if (step == payload_position(kLanes))
    modulation_ = Modulation::qam16;
  else
    checks().fail(cycle, "axi",
                  format("beat 1 of the superframe at tag %lld has tag %u, the second beat of neither format",
                         static_cast<long long>(frame_tag_), tag));
}

void AxiSink::deliver(OutputBeat& out) {
  if (holding_first_) {
    holding_first_ = false;
    first_beat_.modulation = modulation_;
    if (listener_) listener_(first_beat_);
  }
  out.modulation = modulation_;
  if (listener_) listener_(out);
}

void AxiSink::accept(uint64_t cycle, const Snapshot& beat) {
  const auto tag = static_cast<uint32_t>(get_field(beat.user, 0, kTagBits));
  const bool abort = (beat.user >> kTuserAbort) & 1;
  const bool lock_lost = (beat.user >> kTuserLockLost) & 1;
  const bool closing = beat.last && abort;

  if (beats_ == 0) first_accept_ = cycle;
  ++beats_;
  last_accept_ = cycle;

  OutputBeat out{cycle, tag, beat.last, abort, lock_lost, closing, 0, in_frame_, {}};

  if (abort && !beat.last) checks().fail(cycle, "axi", format("abort flag on beat %u without tlast", tag));

  if (closing) {
    ++aborted_;
    out.frame_tag = frame_tag_;
    in_frame_ = 0;
    frame_lock_lost_ = false;
    deliver(out);
    return;
  }

  // order of tags inside and across superframes
  if (in_frame_ == 0) {
    frame_tag_ = static_cast<int64_t>(tag) - payload_position(0);
    if (have_previous_frame_ && !discontinuity_) {
      const int64_t step = frame_tag_ - previous_frame_tag_;
      if (step <= 0 || step % kSuperframe != 0)
        checks().fail(cycle, "axi",
                      format("superframe starts at tag %lld, %lld symbols after the previous one, not a "
                             "whole number of superframes",
                             static_cast<long long>(frame_tag_), static_cast<long long>(step)));
    }
    have_previous_frame_ = true;
    previous_frame_tag_ = frame_tag_;
    discontinuity_ = false;
  } else {
    if (infer_ && in_frame_ == 1) infer(cycle, tag);
    const int64_t expected = frame_tag_ + payload_position(in_frame_ * symbols_per_beat());
    if (static_cast<int64_t>(tag) != expected)
      checks().fail(cycle, "axi",
                    format("beat %d of the superframe at tag %lld has tag %u, expected %lld", in_frame_,
                           static_cast<long long>(frame_tag_), tag, static_cast<long long>(expected)));
  }

  if (frame_lock_lost_ && !lock_lost)
    checks().fail(cycle, "axi", format("lock-lost flag cleared inside a superframe at tag %u", tag));
  frame_lock_lost_ = frame_lock_lost_ || lock_lost;
  if (lock_lost) ++lock_lost_beats_;

  out.frame_tag = frame_tag_;
  last_tag_ = tag;
  out.llr.resize(kLlrsPerBeat);
  for (int i = 0; i < kLlrsPerBeat; ++i)
    out.llr[i] = static_cast<int>(sign_extend(get_field(beat.data, kLlrBits * i, kLlrBits), kLlrBits));
  ++data_beats_;
  ++in_frame_;

  // tlast exactly on the last payload beat
  const bool final_beat = in_frame_ == beats_per_frame();
  if (beat.last != final_beat)
    checks().fail(cycle, "axi",
                  format("tlast %d on beat %d of a superframe of %d beats (tag %u)", beat.last ? 1 : 0,
                         in_frame_ - 1, beats_per_frame(), tag));
  if (beat.last || in_frame_ >= beats_per_frame()) {
    ++frames_;
    in_frame_ = 0;
    frame_lock_lost_ = false;
  }
  if (infer_ && out.index == 0 && !beat.last) {
    out.modulation = modulation_;
    first_beat_ = std::move(out);
    holding_first_ = true;
    return;
  }
  deliver(out);
}

void AxiSink::drive(uint64_t cycle) {
  bool ready;
  bool forced = false;
  for (const auto& window : policy_.stalls)
    if (cycle >= window.first && cycle < window.second) forced = true;

  if (forced) {
    ready = false;
  } else if (policy_.burst_max > 0) {
    if (burst_left_ > 0) {
      --burst_left_;
      ready = false;
    } else if (gap_left_ > 0) {
      --gap_left_;
      ready = true;
    } else {
      burst_left_ = static_cast<int>(rng_.range(policy_.burst_min, policy_.burst_max)) - 1;
      gap_left_ = static_cast<int>(rng_.range(policy_.gap_min, policy_.gap_max));
      ready = false;
    }
  } else {
    ready = policy_.probability >= 1.0 || rng_.chance(policy_.probability);
  }
  ready_ = ready;
  dut_.top().m_axis_tready_i = ready_;
}

}  // namespace mkb
