// Expected values come from two places: a cycle model of both units written
// from their chapters of the specification, and the channel's own ground
// truth (superframe position, absolute quadrant, injected slips and the
// transmitted symbols). Neither reads anything from the RTL.

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_frame_slip.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef MKB_LANES
#define MKB_LANES 4
#endif

namespace {

constexpr int kLanes = MKB_LANES;
constexpr int kPols = 2;
constexpr int kSuperframe = 4160;
constexpr int kPreamble = 64;
constexpr int kPilotPeriod = 32;
constexpr int kPilots = 128;
constexpr int kSymW = 12;
constexpr int kWindowBeats = (kLanes + kPreamble - 2) / kLanes + 1;
constexpr int kFrameLatency = kWindowBeats + 7;
constexpr int kFrameDelay = kFrameLatency - 1;
constexpr int kControlStage = kWindowBeats + 4;
constexpr int kCorrelatorStages = 4;
constexpr int kSlipLatency = 3;
constexpr int kSegments = kLanes > kPilotPeriod ? kLanes / kPilotPeriod : 1;
constexpr int kSegmentLanes = kLanes / kSegments;
constexpr int kQpskLevel = 181;
constexpr int kInner = 81;
constexpr int kOuter = 243;
constexpr int kThreshold = 162;
constexpr int kNoise = 20;
constexpr int64_t kBeatsPerSuperframe = kSuperframe / kLanes;

using Lanes = uint64_t;

int mod(int64_t a, int64_t m) { return static_cast<int>(((a % m) + m) % m); }

// reference sequences from the interface specification

std::array<uint8_t, 384> prbs(uint16_t seed) {
  std::array<uint8_t, 384> bits{};
  uint32_t state = seed;
  for (auto& b : bits) {
    b = ((state >> 14) ^ (state >> 13)) & 1;
    state = ((state << 1) | b) & 0x7fff;
  }
  return bits;
}

int quadrant_of(int i_neg, int q_neg) {
  static const int table[2][2] = {{0, 3}, {1, 2}};
  return table[i_neg & 1][q_neg & 1];
}

// decision bits: 0 i_neg, 1 i_outer, 2 q_neg, 3 q_outer
int decision_quadrant(uint8_t d) { return quadrant_of(d & 1, (d >> 2) & 1); }

struct Reference {
  uint8_t preamble_i[kPols][kPreamble], preamble_q[kPols][kPreamble];
  uint8_t pilot_i[kPols][kPilots], pilot_q[kPols][kPilots];
  int preamble_quadrant[kPols][kPreamble];
  int pilot_quadrant[kPols][kPilots];
  Reference() {
    const uint16_t seeds[kPols] = {0x5f3e, 0x707d};
    for (int p = 0; p < kPols; ++p) {
      const auto bits = prbs(seeds[p]);
      for (int n = 0; n < kPreamble; ++n) {
        preamble_i[p][n] = bits[2 * n];
        preamble_q[p][n] = bits[2 * n + 1];
        preamble_quadrant[p][n] = quadrant_of(bits[2 * n], bits[2 * n + 1]);
      }
      for (int k = 0; k < kPilots; ++k) {
        pilot_i[p][k] = bits[128 + 2 * k];
        pilot_q[p][k] = bits[129 + 2 * k];
        pilot_quadrant[p][k] = quadrant_of(bits[128 + 2 * k], bits[129 + 2 * k]);
      }
    }
  }
};

const Reference kRef;

// turns by j^-t, from the slip chapter
uint8_t rotate_decision(uint8_t d, int t) {
  const int i_neg = d & 1, i_outer = (d >> 1) & 1, q_neg = (d >> 2) & 1, q_outer = (d >> 3) & 1;
  int a = i_neg, b = i_outer, c = q_neg, e = q_outer;
  switch (t & 3) {
    case 1: a = q_neg; b = q_outer; c = !i_neg; e = i_outer; break;
    case 2: a = !i_neg; c = !q_neg; break;
    case 3: a = !q_neg; b = q_outer; c = i_neg; e = i_outer; break;
    default: break;
  }
  return static_cast<uint8_t>(a | (b << 1) | (c << 2) | (e << 3));
}

int negate(int v) { return v == -2048 ? 2047 : -v; }

void rotate_symbol(int16_t& re, int16_t& im, int t) {
  const int a = re, b = im;
  int x = a, y = b;
  switch (t & 3) {
    case 1: x = b; y = negate(a); break;
    case 2: x = negate(a); y = negate(b); break;
    case 3: x = negate(b); y = a; break;
    default: break;
  }
  re = static_cast<int16_t>(x);
  im = static_cast<int16_t>(y);
}

// beats

struct Meta {
  bool valid = false, restart = false, stop = false, lock_lost = false, framed = false;
  uint32_t tag = 0, nco_phase = 0, sf_pos = 0;
  int quadrant[kPols] = {0, 0};
  Lanes sf_start = 0, preamble = 0, pilot = 0;
};

struct Payload {
  int16_t re[kPols][kLanes] = {}, im[kPols][kLanes] = {};
  uint8_t d[kPols][kLanes] = {};
};

struct Beat {
  Meta m;
  Payload p;
};

Beat zero_meta(const Beat& b) {
  Beat z;
  z.p = b.p;
  return z;
}

// port access

template <typename T>
void put_bits(T& port, int lsb, int width, uint64_t value) {
  const uint64_t mask = (width == 64 ? ~0ull : ((1ull << width) - 1)) << lsb;
  port = static_cast<T>((static_cast<uint64_t>(port) & ~mask) | ((value << lsb) & mask));
}

template <std::size_t N>
void put_bits(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    const uint32_t m = 1u << (bit % 32);
    if ((value >> i) & 1) port[bit / 32] |= m;
    else port[bit / 32] &= ~m;
  }
}

template <typename T>
uint64_t get_bits(const T& port, int lsb, int width) {
  const uint64_t v = static_cast<uint64_t>(port) >> lsb;
  return width == 64 ? v : (v & ((1ull << width) - 1));
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& port, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    v |= static_cast<uint64_t>((port[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return v;
}

int sign_extend(uint64_t v, int width) {
  const int64_t s = static_cast<int64_t>(v << (64 - width)) >> (64 - width);
  return static_cast<int>(s);
}

// sym_beat_t [pol][lane] of {re, im}, decision_beat_t [pol][lane]
int z_lsb(int p, int l) { return (p * kLanes + l) * 2 * kSymW; }
int d_lsb(int p, int l) { return (p * kLanes + l) * 4; }

template <typename Z, typename D>
void write_payload(const Payload& pl, Z& z, D& d) {
  for (int p = 0; p < kPols; ++p)
    for (int l = 0; l < kLanes; ++l) {
      put_bits(z, z_lsb(p, l) + kSymW, kSymW, static_cast<uint64_t>(pl.re[p][l]) & 0xfff);
      put_bits(z, z_lsb(p, l), kSymW, static_cast<uint64_t>(pl.im[p][l]) & 0xfff);
      put_bits(d, d_lsb(p, l), 4, pl.d[p][l]);
    }
}

template <typename Z, typename D>
Payload read_payload(const Z& z, const D& d) {
  Payload pl;
  for (int p = 0; p < kPols; ++p)
    for (int l = 0; l < kLanes; ++l) {
      pl.re[p][l] = static_cast<int16_t>(sign_extend(get_bits(z, z_lsb(p, l) + kSymW, kSymW), kSymW));
      pl.im[p][l] = static_cast<int16_t>(sign_extend(get_bits(z, z_lsb(p, l), kSymW), kSymW));
      pl.d[p][l] = static_cast<uint8_t>(get_bits(d, d_lsb(p, l), 4));
    }
  return pl;
}

// frame model, from the frame chapter

enum State { kIdle, kSearch, kConfirm, kLocked, kSwapped };

struct Settings {
  int detect = 48, check = 33, miss_limit = 4;
  bool slip_enable = true;
};

struct FrameOutputs {
  Beat beat;
  bool quadrant_valid = false;
  int quadrant[kPols] = {0, 0};
  bool locked = false, swap = false, miss = false, boundary = false;
  Lanes cpr_sf_start = 0;
  bool cpr_framed = false;
  Lanes eq_sf_start = 0;
  bool eq_qam16 = false;
};

// equalizer output seen by the frame unit: valid, tag and the setting
struct EqInput {
  bool valid = false;
  uint32_t tag = 0;
  bool qam16 = false;
};

class FrameModel {
 public:
  explicit FrameModel(const Settings* s) : s_(s) { reset(); }

  void reset() {
    win_.assign(kWindowBeats, Window{});
    corr_.assign(kCorrelatorStages, Correlation{});
    delay_.assign(kFrameDelay, Beat{});
    sum_ = Summary{};
    state_ = kIdle;
    lane_ = pos_ = miss_ = 0;
    cand_ = 0;
    beat_ = BeatRegs{};
    out_ = FrameOutputs{};
    next_start_ = 0;
    armed_ = predicting_ = advance_ = false;
    pending_ = 0;
    eq_ = Tracker{};
    eq_qam16_ = false;
  }

  // outputs of this cycle, then the clock edge
  FrameOutputs step(const Beat& in, bool search, bool srst, bool cpr_valid, uint32_t cpr_tag, const EqInput& eq) {
    FrameOutputs visible = out_;
    visible.cpr_sf_start = predicting_ && armed_ && cpr_valid ? pending_ : 0;
    visible.cpr_framed = predicting_ && armed_;
    visible.eq_sf_start = eq_.predicting && armed_ && eq.valid ? eq_.pending : 0;
    visible.eq_qam16 = eq_qam16_;
    const bool eq_qam16 = !armed_ || srst || visible.eq_sf_start != 0 ? eq.qam16 : eq_qam16_;
    const uint32_t distance = (next_start_ - cpr_tag - kLanes) & 0xffff;
    const bool behind = distance & 0x8000;
    const bool next = !behind && distance < static_cast<uint32_t>(kLanes);

    // correlator, the oldest window beat is the candidate beat
    Correlation next_corr = correlate();

    // summary
    const Correlation& d = corr_[kCorrelatorStages - 1];
    Summary next_sum;
    next_sum.cont = d.cont;
    next_sum.any_direct = d.direct != 0;
    next_sum.any_swap = d.swap != 0;
    next_sum.first = 0;
    for (int l = kLanes - 1; l >= 0; --l)
      if ((d.direct >> l) & 1) next_sum.first = l;
    next_sum.lane_direct = (d.direct >> lane_) & 1;
    next_sum.lane_check = ((d.check_x & d.check_y) >> lane_) & 1;
    next_sum.lane_quadrant[0] = d.kx[lane_];
    next_sum.lane_quadrant[1] = d.ky[lane_];

    // controller
    const Meta& cm = delay_[kControlStage].m;
    int state = state_, lane = lane_, pos = pos_, miss = miss_;
    uint32_t cand = cand_;
    bool framed = false, qvalid = false, miss_pulse = false, boundary = false, lock_taken = false;
    bool search_beat = false;
    const bool start_in_beat = pos_ == 0 || pos_ > kSuperframe - kLanes;
    const int advanced = (pos_ + kLanes) % kSuperframe;
    const bool reached = miss_ + 1 >= s_->miss_limit;
    if (!search) {
      state = kIdle;
      miss = 0;
    } else {
      switch (state_) {
        case kIdle: state = kSearch; break;
        case kSearch: search_beat = cm.valid; break;
        case kConfirm:
          if (cm.valid && cm.restart) {
            search_beat = true;
          } else if (cm.valid) {
            pos = advanced;
            if (start_in_beat) {
              if (sum_.cont && sum_.lane_direct) {
                state = kLocked;
                framed = qvalid = boundary = lock_taken = true;
                miss = 0;
              } else {
                search_beat = true;
              }
            }
          }
          break;
        case kLocked:
          if (cm.valid && cm.restart) {
            search_beat = true;
          } else if (cm.valid) {
            framed = true;
            pos = advanced;
            if (start_in_beat) {
              boundary = true;
              if (sum_.cont && sum_.lane_check) {
                qvalid = true;
                miss = 0;
              } else {
                miss_pulse = true;
                if (reached) {
                  state = kSearch;
                  miss = 0;
                } else {
                  miss = miss_ + 1;
                }
              }
            }
          }
          break;
        default: break;
      }
      if (search_beat) {
        state = kSearch;
        if (sum_.cont && sum_.any_swap) {
          state = kSwapped;
        } else if (sum_.cont && sum_.any_direct) {
          state = kConfirm;
          lane = sum_.first;
          pos = kLanes - sum_.first;
          cand = cm.tag + static_cast<uint32_t>(sum_.first);
        }
      }
    }

    BeatRegs next_beat;
    next_beat.framed = framed;
    next_beat.pos = framed ? pos_ : 0;
    next_beat.qvalid = qvalid;
    next_beat.quadrant[0] = sum_.lane_quadrant[0];
    next_beat.quadrant[1] = sum_.lane_quadrant[1];
    next_beat.miss = miss_pulse;
    next_beat.boundary = boundary;
    next_beat.locked = framed || state == kLocked;
    next_beat.swap = state == kSwapped;

    // annotation
    FrameOutputs next_out;
    next_out.beat = delay_[kFrameDelay - 1];
    Meta& om = next_out.beat.m;
    om.framed = beat_.framed;
    om.sf_pos = beat_.pos;
    om.sf_start = om.preamble = om.pilot = 0;
    if (beat_.framed) {
      for (int l = 0; l < kLanes; ++l) {
        const int x = beat_.pos + l;
        const bool pre = x < kPreamble || x >= kSuperframe;
        if (x == 0 || x == kSuperframe) om.sf_start |= 1ull << l;
        if (pre) om.preamble |= 1ull << l;
        if (!pre && x % kPilotPeriod == 0) om.pilot |= 1ull << l;
      }
    }
    next_out.quadrant_valid = beat_.qvalid;
    for (int p = 0; p < kPols; ++p)
      next_out.quadrant[p] = beat_.qvalid ? beat_.quadrant[p] : out_.quadrant[p];
    next_out.locked = beat_.locked;
    next_out.swap = beat_.swap;
    next_out.miss = beat_.miss;
    next_out.boundary = beat_.boundary;

    // tracker
    uint32_t next_start = next_start_;
    if (lock_taken) next_start = cand_ + 2 * kSuperframe;
    else if (advance_) next_start = next_start_ + kSuperframe;
    const bool armed = state == kLocked;
    bool predicting = predicting_, advance = false;
    Lanes pending = pending_;
    if (lock_taken || !armed_) {
      predicting = false;
      pending = 0;
    } else if (cpr_valid) {
      pending = 0;
      if (!advance_) {
        advance = next || behind;
        if (next) {
          predicting = true;
          pending = 1ull << distance;
        }
      }
    }

    const Tracker eq_next = track(eq_, eq.valid, eq.tag, lock_taken, cand_);

    // window entry of the input beat
    Window entry;
    for (int p = 0; p < kPols; ++p)
      for (int l = 0; l < kLanes; ++l)
        entry.a[p][l] = (decision_quadrant(in.p.d[p][l]) + in.m.quadrant[p]) & 3;
    entry.valid = in.m.valid;
    entry.restart = in.m.restart;

    // clock edge
    if (srst) {
      for (auto& w : win_) w.valid = w.restart = false;
      win_.pop_back();
      entry.valid = entry.restart = false;
      win_.push_front(entry);
      corr_.pop_back();
      corr_.push_front(next_corr);
      for (auto& c : corr_) c.cont = false;
      for (auto& b : delay_) b = zero_meta(b);
      delay_.pop_back();
      delay_.push_front(zero_meta(in));
      sum_ = next_sum;
      sum_.cont = false;
      state_ = kIdle;
      lane_ = pos_ = miss_ = 0;
      cand_ = 0;
      beat_ = BeatRegs{};
      const Payload kept = next_out.beat.p;
      out_ = FrameOutputs{};
      out_.beat.p = kept;
      next_start_ = 0;
      armed_ = predicting_ = advance_ = false;
      pending_ = 0;
      eq_ = Tracker{};
      eq_qam16_ = eq_qam16;
      return visible;
    }
    win_.pop_back();
    win_.push_front(entry);
    corr_.pop_back();
    corr_.push_front(next_corr);
    delay_.pop_back();
    delay_.push_front(in);
    sum_ = next_sum;
    state_ = state;
    lane_ = lane;
    pos_ = pos;
    miss_ = miss;
    cand_ = cand;
    beat_ = next_beat;
    out_ = next_out;
    next_start_ = next_start;
    armed_ = armed;
    predicting_ = predicting;
    advance_ = advance;
    pending_ = pending;
    eq_ = eq_next;
    eq_qam16_ = eq_qam16;
    return visible;
  }

  int state() const { return state_; }

 private:
  struct Window {
    uint8_t a[kPols][kLanes] = {};
    bool valid = false, restart = false;
  };
  struct Correlation {
    bool cont = false;
    Lanes direct = 0, swap = 0, check_x = 0, check_y = 0;
    int kx[kLanes] = {}, ky[kLanes] = {};
  };
  struct Summary {
    bool cont = false, any_direct = false, any_swap = false, lane_direct = false, lane_check = false;
    int first = 0;
    int lane_quadrant[kPols] = {0, 0};
  };
  struct BeatRegs {
    bool framed = false, qvalid = false, miss = false, boundary = false, locked = false, swap = false;
    int pos = 0;
    int quadrant[kPols] = {0, 0};
  };

  Correlation correlate() const {
    Correlation c;
    bool cont = true;
    for (int e = 0; e < kWindowBeats; ++e) {
      cont = cont && win_[e].valid;
      if (e < kWindowBeats - 1) cont = cont && !win_[e].restart;
    }
    c.cont = cont;
    auto symbol = [&](int pol, int j) {
      return win_[kWindowBeats - 1 - j / kLanes].a[pol][j % kLanes];
    };
    for (int l = 0; l < kLanes; ++l) {
      int best[4], hyp[4];
      for (int combo = 0; combo < 4; ++combo) {
        const int pol = combo / 2, ref = combo % 2;
        int count[4] = {0, 0, 0, 0};
        for (int n = 0; n < kPreamble; ++n)
          count[(symbol(pol, l + n) - kRef.preamble_quadrant[ref][n]) & 3]++;
        best[combo] = count[0];
        hyp[combo] = 0;
        for (int k = 1; k < 4; ++k)
          if (count[k] > best[combo]) {
            best[combo] = count[k];
            hyp[combo] = k;
          }
      }
      const int direct_sum = best[0] + best[3], swap_sum = best[1] + best[2];
      const bool direct = best[0] >= s_->detect && best[3] >= s_->detect && direct_sum >= swap_sum;
      const bool swap = best[1] >= s_->detect && best[2] >= s_->detect && swap_sum > direct_sum;
      if (direct) c.direct |= 1ull << l;
      if (swap) c.swap |= 1ull << l;
      if (best[0] >= s_->check) c.check_x |= 1ull << l;
      if (best[3] >= s_->check) c.check_y |= 1ull << l;
      c.kx[l] = hyp[0];
      c.ky[l] = hyp[3];
    }
    return c;
  }

  const Settings* s_;
  std::deque<Window> win_;
  std::deque<Correlation> corr_;
  std::deque<Beat> delay_;
  Summary sum_;
  int state_, lane_, pos_, miss_;
  uint32_t cand_;
  BeatRegs beat_;
  FrameOutputs out_;
  uint32_t next_start_;
  bool armed_, predicting_, advance_;
  Lanes pending_;

  // the second tracker, at the equalizer output, and the modulation register
  // M that it drives
  struct Tracker {
    uint32_t next_start = 0;
    bool predicting = false, advance = false;
    Lanes pending = 0;
  };

  Tracker track(const Tracker& now, bool valid, uint32_t tag, bool lock_taken, uint32_t cand) const {
    const uint32_t distance = (now.next_start - tag - kLanes) & 0xffff;
    const bool behind = distance & 0x8000;
    const bool next = !behind && distance < static_cast<uint32_t>(kLanes);
    Tracker after = now;
    after.advance = false;
    if (lock_taken) after.next_start = cand + 2 * kSuperframe;
    else if (now.advance) after.next_start = now.next_start + kSuperframe;
    if (lock_taken || !armed_) {
      after.predicting = false;
      after.pending = 0;
    } else if (valid) {
      after.pending = 0;
      if (!now.advance) {
        after.advance = next || behind;
        if (next) {
          after.predicting = true;
          after.pending = 1ull << distance;
        }
      }
    }
    return after;
  }

  Tracker eq_;
  bool eq_qam16_;
};

// slip model, from the slip chapter

struct SlipOutputs {
  Beat beat;
  bool slip_event[kPols] = {false, false};
  bool pilot_seen[kPols] = {false, false};
  int bit_errors[kPols] = {0, 0};
  int quadrant[kPols] = {0, 0};
};

class SlipModel {
 public:
  explicit SlipModel(const Settings* s) : s_(s) {}

  SlipOutputs step(const Beat& in, bool qvalid, const int* q, bool srst) {
    SlipOutputs visible = out_;
    visible.quadrant[0] = quadrant_[0];
    visible.quadrant[1] = quadrant_[1];

    // stage 1
    Stage1 n1;
    n1.beat = in;
    n1.preamble_valid = qvalid;
    for (int p = 0; p < kPols; ++p) n1.preamble_quadrant[p] = q[p];
    for (int l = 0, onward = 0; l < kLanes; ++l) {
      onward |= qvalid && ((in.m.sf_start >> l) & 1);
      if (onward) n1.start_onward |= 1ull << l;
    }
    for (int s = 0; s < kSegments; ++s) {
      Lanes mask = 0;
      for (int l = s * kSegmentLanes; l < (s + 1) * kSegmentLanes; ++l)
        if (in.m.valid && ((in.m.pilot >> l) & 1)) mask |= 1ull << l;
      n1.has_pilot[s] = mask != 0;
      for (int l = 0, onward = 0; l < kLanes; ++l) {
        onward |= (mask >> l) & 1;
        if (onward) n1.onward[s] |= 1ull << l;
      }
      if (!mask) continue;
      const int lane = __builtin_ctzll(mask);
      const int j = (mod(static_cast<int64_t>(in.m.sf_pos) + lane, kSuperframe) - kPreamble) / kPilotPeriod;
      for (int p = 0; p < kPols; ++p) {
        const int a = (decision_quadrant(in.p.d[p][lane]) + in.m.quadrant[p]) & 3;
        n1.error[p][s] = (a - kRef.pilot_quadrant[p][j]) & 3;
      }
    }

    // stage 2
    Stage2 n2;
    n2.beat = s1_.beat;
    int next_quadrant[kPols], next_error[kPols];
    for (int p = 0; p < kPols; ++p) {
      int quadrant = quadrant_[p], last = error_[p];
      int after[kSegments];
      bool confirmed[kSegments];
      for (int s = 0; s < kSegments; ++s) {
        confirmed[s] = false;
        if (s1_.has_pilot[s]) {
          n2.seen[p] = true;
          const int e = (s1_.error[p][s] - quadrant) & 3;
          if (s_->slip_enable && e != 0 && e == last) {
            quadrant = (quadrant + e) & 3;
            last = 0;
            confirmed[s] = true;
            n2.slip[p] = true;
          } else {
            last = e;
            n2.errors[p] += e == 0 ? 0 : (e == 2 ? 2 : 1);
          }
        }
        after[s] = quadrant;
      }
      if (s1_.beat.m.valid && !s1_.beat.m.framed) last = 0;
      if (s1_.preamble_valid) {
        quadrant = s1_.preamble_quadrant[p];
        last = 0;
      }
      next_quadrant[p] = quadrant;
      next_error[p] = last;
      for (int l = 0; l < kLanes; ++l) {
        int applied = quadrant_[p];
        for (int s = 0; s < kSegments; ++s)
          if (confirmed[s] && ((s1_.onward[s] >> l) & 1)) applied = after[s];
        if ((s1_.start_onward >> l) & 1) applied = s1_.preamble_quadrant[p];
        n2.turns[p][l] = (applied - s1_.beat.m.quadrant[p]) & 3;
      }
    }

    // stage 3
    SlipOutputs n3;
    n3.beat = s2_.beat;
    for (int p = 0; p < kPols; ++p) {
      n3.slip_event[p] = s2_.slip[p];
      n3.pilot_seen[p] = s2_.seen[p];
      n3.bit_errors[p] = s2_.errors[p];
      for (int l = 0; l < kLanes; ++l) {
        rotate_symbol(n3.beat.p.re[p][l], n3.beat.p.im[p][l], s2_.turns[p][l]);
        n3.beat.p.d[p][l] = rotate_decision(n3.beat.p.d[p][l], s2_.turns[p][l]);
      }
    }

    if (srst) {
      s1_ = n1;
      s1_.beat = zero_meta(n1.beat);
      s1_.preamble_valid = false;
      for (auto& h : s1_.has_pilot) h = false;
      s2_ = Stage2{};
      s2_.beat.p = n2.beat.p;
      out_ = SlipOutputs{};
      out_.beat.p = n3.beat.p;
      quadrant_[0] = quadrant_[1] = error_[0] = error_[1] = 0;
      return visible;
    }
    s1_ = n1;
    s2_ = n2;
    out_ = n3;
    for (int p = 0; p < kPols; ++p) {
      quadrant_[p] = next_quadrant[p];
      error_[p] = next_error[p];
    }
    return visible;
  }

 private:
  struct Stage1 {
    Beat beat;
    bool has_pilot[kSegments] = {};
    int error[kPols][kSegments] = {};
    Lanes onward[kSegments] = {};
    Lanes start_onward = 0;
    bool preamble_valid = false;
    int preamble_quadrant[kPols] = {0, 0};
  };
  struct Stage2 {
    Beat beat;
    int turns[kPols][kLanes] = {};
    bool slip[kPols] = {false, false};
    bool seen[kPols] = {false, false};
    int errors[kPols] = {0, 0};
  };

  const Settings* s_;
  Stage1 s1_;
  Stage2 s2_;
  SlipOutputs out_;
  int quadrant_[kPols] = {0, 0};
  int error_[kPols] = {0, 0};
};

// channel and scenario

struct Slip {
  int64_t tag;
  int pol;
  int delta;
};

struct Scenario {
  std::string name;
  uint64_t seed = 1;
  bool qam16 = false;
  int64_t sf0 = 1000;
  int initial_k[kPols] = {0, 0};
  int cpr_latency = 20;
  int64_t cycles = 20000;
  double error_rate = 0.0;
  double saturate_rate = 0.0;
  bool swap = false;
  int64_t unswap_cycle = -1;
  std::vector<Slip> slips;
  std::vector<int64_t> corrupt_superframes;
  std::vector<int64_t> gap_cycles;
  std::vector<int64_t> srst_cycles;
  std::vector<int64_t> modulation_flips;  // the MODULATION setting toggles
  std::vector<std::pair<int64_t, bool>> search;
  Settings settings;
  // expectations
  bool expect_lock = true;
  bool expect_swap = false;
  bool expect_all_slips = true;
  int64_t lock_budget_superframes = 3;
  int expect_lock_rises = -1;
  int expect_misses = -1;
  int min_inner_changes = 0;
  int min_measured_slips = 0;
  int64_t max_latency = -1;
  bool check_target = true;
  int64_t lock_after = 0;
  int expect_slip_events = -1;
  int min_locked_modulation_changes = 0;
  int64_t first_tag = 0;
};

// the equalizer output is ahead of the carrier recovery input by the
// frequency-offset unit's latency
constexpr int kFoeLatency = 7;

struct TruthSymbol {
  uint8_t tx;
  bool error;
};

class Harness {
 public:
  explicit Harness(const Scenario& sc)
      : sc_(sc), rng_(sc.seed), frame_(&sc_.settings), slip_(&sc_.settings), top_(new Vtb_frame_slip) {
    next_tag_ = sc.first_tag;
    k_[0] = sc.initial_k[0];
    k_[1] = sc.initial_k[1];
    swap_ = sc.swap;
    slips_ = sc.slips;
    std::sort(slips_.begin(), slips_.end(), [](const Slip& a, const Slip& b) { return a.tag < b.tag; });
  }

  bool run() {
    setting_qam16_ = sc_.qam16;
    top_->clk_i = 0;
    top_->rst_ni = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();

    bool search = false;
    bool was_locked = false;
    size_t search_index = 0;
    std::vector<int64_t> restarts;
    std::vector<int64_t> lock_rises;
    bool prev_gap = false;
    int misses = 0;
    for (cycle_ = 0; cycle_ < sc_.cycles && failures_ < 10; ++cycle_) {
      while (search_index < sc_.search.size() && sc_.search[search_index].first == cycle_) {
        if (!search && sc_.search[search_index].second) restarts.push_back(cycle_);
        search = sc_.search[search_index].second;
        ++search_index;
      }
      if (cycle_ == sc_.unswap_cycle) swap_ = false;
      const bool srst = std::find(sc_.srst_cycles.begin(), sc_.srst_cycles.end(), cycle_) != sc_.srst_cycles.end();
      const bool gap = std::find(sc_.gap_cycles.begin(), sc_.gap_cycles.end(), cycle_) != sc_.gap_cycles.end();
      if (srst || gap) restarts.push_back(cycle_);
      if (std::find(sc_.modulation_flips.begin(), sc_.modulation_flips.end(), cycle_) != sc_.modulation_flips.end())
        setting_qam16_ = !setting_qam16_;

      // carrier recovery input, and its output one CPR latency later
      Beat entering;
      if (!gap) {
        entering = make_beat(next_tag_, prev_gap);
        next_tag_ += kLanes;
      }
      prev_gap = gap;
      cpr_.push_back(entering);
      Beat frame_in;
      if (static_cast<int>(cpr_.size()) > sc_.cpr_latency) {
        frame_in = cpr_.front();
        cpr_.pop_front();
      }
      note_input(frame_in);

      // the beat that reaches the carrier recovery input kFoeLatency clocks later
      EqInput eq;
      eq.qam16 = setting_qam16_;
      eq.valid = !gap_at(cycle_ + kFoeLatency);
      eq.tag = next_tag_;
      for (int64_t ahead = cycle_ + 1; ahead < cycle_ + kFoeLatency; ++ahead)
        if (!gap_at(ahead)) eq.tag += kLanes;

      drive(entering, frame_in, eq, search, srst);
      top_->eval();

      const FrameOutputs fe = frame_.step(frame_in, search, srst, entering.m.valid, entering.m.tag, eq);
      const SlipOutputs se = slip_.step(fe.beat, fe.quadrant_valid, fe.quadrant, srst);
      compare_frame(fe);
      compare_slip(se);
      check_truth();

      if (top_->locked_o && !was_locked) lock_rises.push_back(cycle_);
      was_locked = top_->locked_o;
      if (top_->swap_detected_o) swap_seen_ = true;
      if (top_->preamble_miss_o) ++misses;

      top_->clk_i = 1;
      top_->eval();
      top_->clk_i = 0;
      // the quadrant for the next beat at the CPR input is the register just loaded
      q_now_[0] = static_cast<int>(get_bits(top_->quadrant_o, 0, 2));
      q_now_[1] = static_cast<int>(get_bits(top_->quadrant_o, 2, 2));
      if (Verilated::gotFinish()) fail("simulation finished early");
    }
    top_->final();
#if VM_COVERAGE
    Verilated::threadContextp()->coveragep()->write();
#endif

    // every restart of the search is followed by a lock within the budget
    const int64_t budget =
        sc_.lock_budget_superframes * (kSuperframe / kLanes) + 2 * kFrameLatency + sc_.cpr_latency;
    if (sc_.unswap_cycle >= 0) restarts.push_back(sc_.unswap_cycle);
    std::sort(restarts.begin(), restarts.end());
    if (sc_.expect_lock) {
      for (size_t i = 0; i < restarts.size(); ++i) {
        const int64_t from = restarts[i];
        if (from < sc_.lock_after) continue;
        const int64_t until = i + 1 < restarts.size() ? restarts[i + 1] : sc_.cycles;
        if (until - from < budget) continue;
        bool locked = false;
        for (int64_t rise : lock_rises)
          if (rise > from && rise <= from + budget) locked = true;
        if (!locked) fail("no lock within %lld cycles after the restart at cycle %lld", (long long)budget, (long long)from);
      }
    } else if (!lock_rises.empty()) {
      fail("locked although no lock was expected");
    }
    if (sc_.expect_lock && cpr_starts_ < locked_cycles_ / kBeatsPerSuperframe - 3)
      fail("%lld superframe starts marked at the CPR input in %lld locked cycles", (long long)cpr_starts_,
           (long long)locked_cycles_);
    if (sc_.expect_lock_rises >= 0 && static_cast<int>(lock_rises.size()) != sc_.expect_lock_rises)
      fail("%d locks, expected %d", static_cast<int>(lock_rises.size()), sc_.expect_lock_rises);
    if (sc_.expect_misses >= 0 && misses != sc_.expect_misses)
      fail("%d preamble misses, expected %d", misses, sc_.expect_misses);
    if (sc_.expect_slip_events >= 0 && slip_events_ != sc_.expect_slip_events)
      fail("%d slip events, expected %d", slip_events_, sc_.expect_slip_events);
    if (sc_.expect_swap != swap_seen_) fail("swap flag %d, expected %d", swap_seen_, sc_.expect_swap);
    if (locked_modulation_changes_ < sc_.min_locked_modulation_changes)
      fail("%d modulation changes at the equalizer output while locked, expected at least %d",
           locked_modulation_changes_, sc_.min_locked_modulation_changes);
    if (sc_.min_inner_changes > inner_changes_)
      fail("%d preambles saw a quadrant change inside, expected at least %d", inner_changes_, sc_.min_inner_changes);

    close_slip_records();
    int within = 0, measured = 0;
    int64_t worst = -1;
    for (const auto& r : slip_records_) {
      if (!r.checked) continue;
      ++measured;
      const int64_t latency = r.last_wrong < 0 ? 0 : r.last_wrong + 1 - r.tag;
      worst = std::max(worst, latency);
      if (latency <= 2 * kPilotPeriod) ++within;
      if (sc_.max_latency >= 0 && latency > sc_.max_latency)
        fail("slip at tag %lld corrected after %lld symbols", (long long)r.tag, (long long)latency);
    }
    if (measured) {
      const double ratio = static_cast<double>(within) / measured;
      std::printf("  %s: %d of %d slips corrected within two pilot periods, worst %lld symbols\n", sc_.name.c_str(),
                  within, measured, (long long)worst);
      if (sc_.check_target && (sc_.expect_all_slips ? within != measured : ratio < 0.99)) fail("slip target missed");
    }
    if (sc_.min_measured_slips > measured)
      fail("%d slips measured, expected at least %d", measured, sc_.min_measured_slips);
    std::printf("  %s: %lld starts predicted at the equalizer output, %d modulation changes there while locked\n",
                sc_.name.c_str(), (long long)eq_starts_, locked_modulation_changes_);
    std::printf("  %s: %lld checks, %lld symbols checked, %d slip events, %d preamble results, %d with a Q change inside\n",
                sc_.name.c_str(), (long long)checks_, (long long)symbols_checked_, slip_events_, preamble_results_,
                inner_changes_);
    return failures_ == 0;
  }

 private:
  struct SlipRecord {
    int64_t tag;
    int pol;
    int64_t last_wrong = -1;
    bool checked = false;
  };

  // a 32-bit tag seen recently, back on the channel's unwrapped count
  int64_t unwrap(uint32_t tag) const {
    return next_tag_ - static_cast<int64_t>(static_cast<uint32_t>(static_cast<uint32_t>(next_tag_) - tag));
  }

  // the Q recorded in every beat that reaches the frame unit
  void note_input(const Beat& b) {
    if (!b.m.valid) return;
    input_q_[unwrap(b.m.tag)] = b.m.quadrant[0] | (b.m.quadrant[1] << 2);
    if (input_q_.size() > 4096) input_q_.erase(input_q_.begin());
  }

  template <typename... A>
  void fail(const char* format, A... args) {
    ++failures_;
    std::printf("  %s: cycle %lld: ", sc_.name.c_str(), (long long)cycle_);
    std::printf(format, args...);
    std::printf("\n");
  }

  int k_at(int pol, int64_t tag) {
    while (slip_next_ < slips_.size() && slips_[slip_next_].tag <= tag) {
      const Slip& s = slips_[slip_next_];
      k_[s.pol] = (k_[s.pol] + s.delta) & 3;
      slip_records_.push_back(SlipRecord{s.tag, s.pol});
      ++slip_next_;
    }
    return k_[pol];
  }

  Beat make_beat(int64_t tag, bool restart) {
    Beat b;
    b.m.valid = true;
    b.m.restart = restart;
    b.m.stop = rng_() % 7 == 0;
    b.m.lock_lost = rng_() % 5 == 0;
    b.m.tag = static_cast<uint32_t>(tag);
    b.m.nco_phase = rng_() & 0xfffff;
    b.m.quadrant[0] = q_now_[0];
    b.m.quadrant[1] = q_now_[1];
    std::uniform_real_distribution<double> uniform(0.0, 1.0);
    std::uniform_int_distribution<int> noise(-kNoise, kNoise);
    TruthBeat truth;
    for (int l = 0; l < kLanes; ++l) {
      const int64_t s = tag + l;
      const int pos = mod(s - sc_.sf0, kSuperframe);
      const int64_t superframe = (s - sc_.sf0 - pos) / kSuperframe;
      const bool corrupt = std::find(sc_.corrupt_superframes.begin(), sc_.corrupt_superframes.end(), superframe) !=
                           sc_.corrupt_superframes.end();
      int kk[kPols];
      for (int p = 0; p < kPols; ++p) kk[p] = k_at(p, s);
      for (int p = 0; p < kPols; ++p) {
        const int tp = swap_ ? 1 - p : p;
        int i_neg, q_neg, i_outer = 1, q_outer = 1;
        bool payload = false;
        if (pos < kPreamble && !corrupt) {
          i_neg = kRef.preamble_i[tp][pos];
          q_neg = kRef.preamble_q[tp][pos];
        } else if (pos >= kPreamble && pos % kPilotPeriod == 0) {
          i_neg = kRef.pilot_i[tp][(pos - kPreamble) / kPilotPeriod];
          q_neg = kRef.pilot_q[tp][(pos - kPreamble) / kPilotPeriod];
        } else {
          payload = true;
          const uint32_t r = rng_();
          i_neg = r & 1;
          q_neg = (r >> 1) & 1;
          i_outer = (r >> 2) & 1;
          q_outer = (r >> 3) & 1;
        }
        if (!sc_.qam16) i_outer = q_outer = 0;
        const uint8_t tx = static_cast<uint8_t>(i_neg | (i_outer << 1) | (q_neg << 2) | (q_outer << 3));
        const int level_i = sc_.qam16 ? (i_outer ? kOuter : kInner) : kQpskLevel;
        const int level_q = sc_.qam16 ? (q_outer ? kOuter : kInner) : kQpskLevel;
        int16_t re = static_cast<int16_t>(i_neg ? -level_i : level_i);
        int16_t im = static_cast<int16_t>(q_neg ? -level_q : level_q);
        // arrive turned by j^k, leave the CPR turned by j^-Q
        rotate_symbol(re, im, (b.m.quadrant[p] - kk[p]) & 3);
        bool error = false;
        if (sc_.error_rate > 0 && uniform(rng_) < sc_.error_rate) {
          rotate_symbol(re, im, 1 + static_cast<int>(rng_() % 3));
          error = true;
        }
        re = static_cast<int16_t>(re + noise(rng_));
        im = static_cast<int16_t>(im + noise(rng_));
        if (payload && re < -kThreshold && uniform(rng_) < sc_.saturate_rate) re = -2048;
        b.p.re[p][l] = re;
        b.p.im[p][l] = im;
        const int ai = std::abs(re), aq = std::abs(im);
        b.p.d[p][l] = static_cast<uint8_t>((re < 0) | ((sc_.qam16 && ai > kThreshold) << 1) | ((im < 0) << 2) |
                                           ((sc_.qam16 && aq > kThreshold) << 3));
        truth.sym[p][l] = TruthSymbol{tx, error};
      }
    }
    truth_[tag] = truth;
    if (truth_.size() > 4096) truth_.erase(truth_.begin());
    return b;
  }

  bool gap_at(int64_t cycle) const {
    return std::find(sc_.gap_cycles.begin(), sc_.gap_cycles.end(), cycle) != sc_.gap_cycles.end();
  }

  void drive(const Beat& cpr_in, const Beat& in, const EqInput& eq, bool search, bool srst) {
    Vtb_frame_slip& t = *top_;
    t.srst_i = srst;
    t.search_i = search;
    t.detect_threshold_i = sc_.settings.detect;
    t.check_threshold_i = sc_.settings.check;
    t.miss_limit_i = sc_.settings.miss_limit;
    t.slip_enable_i = sc_.settings.slip_enable;
    t.modulation_i = eq.qam16;
    t.eq_valid_i = eq.valid;
    t.eq_tag_i = eq.tag;
    t.cpr_in_valid_i = cpr_in.m.valid;
    t.cpr_in_tag_i = cpr_in.m.tag;
    t.in_valid_i = in.m.valid;
    t.in_restart_i = in.m.restart;
    t.in_stop_i = in.m.stop;
    t.in_tag_i = in.m.tag;
    t.in_nco_phase_i = in.m.nco_phase;
    t.in_quadrant_i = static_cast<uint8_t>(in.m.quadrant[0] | (in.m.quadrant[1] << 2));
    t.in_lock_lost_i = in.m.lock_lost;
    write_payload(in.p, t.in_z_i, t.in_decision_i);
  }

  void expect(bool ok, const char* what) {
    ++checks_;
    if (!ok) fail("%s differs from the model", what);
  }

  void compare_meta(const Meta& e, bool valid, bool restart, bool stop, uint32_t tag, uint32_t phase,
                    uint32_t step, int quadrant, bool lock_lost, bool framed, uint32_t sf_pos, Lanes start,
                    Lanes preamble, Lanes pilot, const char* where) {
    char what[64];
    std::snprintf(what, sizeof what, "%s meta", where);
    const uint32_t expected_step = (~e.nco_phase) & 0xfffff;
    bool ok = valid == e.valid && framed == e.framed && sf_pos == e.sf_pos && start == e.sf_start &&
              preamble == e.preamble && pilot == e.pilot;
    if (e.valid)
      ok = ok && restart == e.restart && stop == e.stop && tag == e.tag && phase == e.nco_phase &&
           step == expected_step && quadrant == (e.quadrant[0] | (e.quadrant[1] << 2)) && lock_lost == e.lock_lost;
    expect(ok, what);
  }

  void compare_frame(const FrameOutputs& e) {
    Vtb_frame_slip& t = *top_;
    compare_meta(e.beat.m, t.frame_valid_o, e.beat.m.restart, e.beat.m.stop, t.frame_tag_o, e.beat.m.nco_phase,
                 (~e.beat.m.nco_phase) & 0xfffff, e.beat.m.quadrant[0] | (e.beat.m.quadrant[1] << 2),
                 e.beat.m.lock_lost, t.frame_framed_o, t.frame_sf_pos_o, get_bits(t.frame_sf_start_o, 0, kLanes),
                 get_bits(t.frame_preamble_o, 0, kLanes), get_bits(t.frame_pilot_o, 0, kLanes), "frame");
    expect(t.preamble_quadrant_valid_o == e.quadrant_valid, "preamble quadrant valid");
    const int q = e.quadrant[0] | (e.quadrant[1] << 2);
    expect(t.preamble_quadrant_o == q && t.status_quadrant_o == q, "preamble quadrant");
    expect(t.locked_o == e.locked, "locked");
    expect(t.swap_detected_o == e.swap, "swap_detected");
    expect(t.preamble_miss_o == e.miss, "preamble_miss");
    expect(t.sf_boundary_o == e.boundary, "sf_boundary");
    expect(t.eq_modulation_o == e.eq_qam16, "eq_modulation");
    eq_starts_ += e.eq_sf_start != 0;
    if (e.locked && e.eq_qam16 != last_eq_qam16_) ++locked_modulation_changes_;
    last_eq_qam16_ = e.eq_qam16;
    expect(get_bits(t.cpr_sf_start_o, 0, kLanes) == e.cpr_sf_start, "cpr_sf_start");
    expect(t.cpr_framed_o == e.cpr_framed, "cpr_framed");
    if (e.quadrant_valid) {
      ++preamble_results_;
      check_preamble_quadrant(e);
    }
  }

  void compare_slip(const SlipOutputs& e) {
    Vtb_frame_slip& t = *top_;
    const Meta& m = e.beat.m;
    compare_meta(m, t.out_valid_o, t.out_restart_o, t.out_stop_o, t.out_tag_o, t.out_nco_phase_o, t.out_nco_step_o,
                 t.out_quadrant_o, t.out_lock_lost_o, t.out_framed_o, t.out_sf_pos_o,
                 get_bits(t.out_sf_start_o, 0, kLanes), get_bits(t.out_preamble_o, 0, kLanes),
                 get_bits(t.out_pilot_o, 0, kLanes), "slip");
    if (m.valid) {
      const Payload got = read_payload(t.out_z_o, t.out_decision_o);
      bool same = true;
      for (int p = 0; p < kPols; ++p)
        for (int l = 0; l < kLanes; ++l)
          same = same && got.re[p][l] == e.beat.p.re[p][l] && got.im[p][l] == e.beat.p.im[p][l] &&
                 got.d[p][l] == e.beat.p.d[p][l];
      expect(same, "slip z or decision");
    }
    for (int p = 0; p < kPols; ++p) {
      expect(((t.slip_event_o >> p) & 1) == e.slip_event[p], "slip_event");
      expect(((t.pilot_seen_o >> p) & 1) == e.pilot_seen[p], "pilot_seen");
      expect(static_cast<int>(get_bits(t.pilot_bit_errors_o, 3 * p, 3)) == e.bit_errors[p], "pilot_bit_errors");
      expect(static_cast<int>(get_bits(t.quadrant_o, 2 * p, 2)) == e.quadrant[p], "quadrant_o");
      if (e.slip_event[p]) ++slip_events_;
    }
    if (m.valid) slip_out_.push_back(e.beat);
  }

  // the preamble result is the channel's absolute quadrant
  void check_preamble_quadrant(const FrameOutputs& e) {
    const Meta& m = e.beat.m;
    const int lane = __builtin_ctzll(m.sf_start);
    const int64_t start = unwrap(m.tag) + lane;
    if (mod(start - sc_.sf0, kSuperframe) != 0) {
      fail("quadrant result at tag %lld, not at a superframe start", (long long)start);
      return;
    }
    std::vector<int> recorded;
    for (int64_t tag = unwrap(m.tag); tag < start + kPreamble; tag += kLanes) {
      auto it = input_q_.find(tag);
      if (it != input_q_.end()) recorded.push_back(it->second);
    }
    if (!recorded.empty() && std::any_of(recorded.begin(), recorded.end(), [&](int v) { return v != recorded[0]; }))
      ++inner_changes_;
    for (int p = 0; p < kPols; ++p) {
      bool slip_inside = false;
      for (const auto& r : slips_)
        if (r.pol == p && r.tag >= start && r.tag < start + kPreamble) slip_inside = true;
      const int truth = k_before(p, start);
      if (!slip_inside && truth != e.quadrant[p]) fail("pol %d preamble quadrant %d, channel %d", p, e.quadrant[p], truth);
    }
  }

  int k_before(int pol, int64_t tag) const {
    int k = sc_.initial_k[pol];
    for (const auto& s : slips_)
      if (s.pol == pol && s.tag <= tag) k = (k + s.delta) & 3;
    return k;
  }

  // corrected decisions against the transmitted symbols
  void check_truth() {
    Vtb_frame_slip& t = *top_;
    // the superframe position of every framed beat and every predicted start
    if (t.frame_valid_o && t.frame_framed_o) {
      ++checks_;
      if (static_cast<int>(t.frame_sf_pos_o) != mod(unwrap(t.frame_tag_o) - sc_.sf0, kSuperframe))
        fail("sf_pos %u at tag %u, channel says %d", t.frame_sf_pos_o, t.frame_tag_o,
             mod(unwrap(t.frame_tag_o) - sc_.sf0, kSuperframe));
    }
    if (t.cpr_framed_o && t.cpr_in_valid_i) {
      Lanes want = 0;
      for (int l = 0; l < kLanes; ++l)
        if (mod(unwrap(t.cpr_in_tag_i) + l - sc_.sf0, kSuperframe) == 0) want |= 1ull << l;
      ++checks_;
      if (get_bits(t.cpr_sf_start_o, 0, kLanes) != want) fail("cpr_sf_start wrong at tag %u", t.cpr_in_tag_i);
      if (want) ++cpr_starts_;
    }
    if (t.locked_o) ++locked_cycles_;

    // once a preamble has set Q, every framed symbol leaves corrected unless a slip explains it
    while (!slip_out_.empty()) {
      const Beat b = slip_out_.front();
      slip_out_.pop_front();
      if (!b.m.framed) {
        checking_ = false;
        continue;
      }
      int first_lane = 0;
      if (!checking_) {
        if (!b.m.sf_start) continue;
        checking_ = true;
        first_lane = __builtin_ctzll(b.m.sf_start);
        checked_from_.push_back(unwrap(b.m.tag) + first_lane);
      }
      auto it = truth_.find(unwrap(b.m.tag));
      if (it == truth_.end()) {
        fail("no channel record of tag %u", b.m.tag);
        continue;
      }
      for (int l = first_lane; l < kLanes; ++l) {
        const int64_t s = unwrap(b.m.tag) + l;
        if ((b.m.preamble >> l) & 1) continue;
        for (int p = 0; p < kPols; ++p) {
          const TruthSymbol& ts = it->second.sym[p][l];
          if (ts.error) continue;
          ++symbols_checked_;
          if (b.p.d[p][l] == ts.tx) continue;
          SlipRecord* owner = nullptr;
          for (auto& r : slip_records_)
            if (r.pol == p && r.tag <= s) owner = &r;
          if (!owner) {
            fail("pol %d symbol %lld wrong with no slip to explain it", p, (long long)s);
            continue;
          }
          owner->last_wrong = std::max(owner->last_wrong, s);
        }
      }
      checked_to_ = unwrap(b.m.tag) + kLanes;
    }
  }

  // a slip counts when its whole correction window was checked
  void close_slip_records() {
    for (auto& r : slip_records_) {
      bool inside = false;
      for (int64_t from : checked_from_)
        if (r.tag >= from) inside = true;
      r.checked = inside && r.tag + 4 * kPilotPeriod < checked_to_;
    }
  }

  struct TruthBeat {
    TruthSymbol sym[kPols][kLanes];
  };

  Scenario sc_;
  std::mt19937_64 rng_;
  FrameModel frame_;
  SlipModel slip_;
  std::unique_ptr<Vtb_frame_slip> top_;
  int64_t cycle_ = 0;
  int64_t next_tag_ = 0;
  int k_[kPols] = {0, 0};
  bool swap_ = false;
  int q_now_[kPols] = {0, 0};
  std::vector<Slip> slips_;
  size_t slip_next_ = 0;
  std::vector<SlipRecord> slip_records_;
  std::deque<Beat> cpr_;
  std::deque<Beat> slip_out_;
  std::map<int64_t, TruthBeat> truth_;
  bool checking_ = false;
  std::vector<int64_t> checked_from_;
  int64_t checked_to_ = 0;
  bool swap_seen_ = false;
  bool setting_qam16_ = false;
  bool last_eq_qam16_ = false;
  int locked_modulation_changes_ = 0;
  int64_t eq_starts_ = 0;
  int failures_ = 0;
  int64_t checks_ = 0;
  int64_t symbols_checked_ = 0;
  int slip_events_ = 0;
  int preamble_results_ = 0;
  int inner_changes_ = 0;
  int64_t cpr_starts_ = 0;
  int64_t locked_cycles_ = 0;
  std::map<int64_t, int> input_q_;
};

int64_t pilot_tag(int64_t sf0, int64_t superframe, int pilot) {
  return sf0 + superframe * kSuperframe + kPreamble + kPilotPeriod * pilot;
}

std::vector<Slip> random_slips(std::mt19937_64& rng, int pol, int64_t from, int64_t to, int spacing) {
  std::vector<Slip> slips;
  std::uniform_int_distribution<int> gap(spacing, 3 * spacing);
  for (int64_t tag = from + gap(rng); tag < to; tag += gap(rng)) {
    const int delta = 1 + static_cast<int>(rng() % 3);
    if (pol < 0) {
      slips.push_back({tag, 0, delta});
      slips.push_back({tag, 1, delta});
    } else {
      slips.push_back({tag, pol, delta});
    }
  }
  return slips;
}

Scenario base(const char* name, uint64_t seed, int superframes) {
  Scenario sc;
  sc.name = name;
  sc.seed = seed;
  std::mt19937_64 rng(seed * 7919);
  sc.sf0 = static_cast<int64_t>(rng() % kSuperframe) + kSuperframe / 2;
  sc.initial_k[0] = static_cast<int>(rng() % 4);
  sc.initial_k[1] = static_cast<int>(rng() % 4);
  sc.cpr_latency = 5 + static_cast<int>(rng() % 36);
  sc.cycles = superframes * kBeatsPerSuperframe;
  sc.search = {{5, true}};
  return sc;
}

std::vector<Scenario> build_scenarios() {
  std::vector<Scenario> all;
  std::mt19937_64 rng(2027);

  {
    Scenario sc = base("lock-qpsk", 1, 8);
    sc.saturate_rate = 0.01;
    sc.expect_lock_rises = 1;
    // MODULATION rewritten while locked, each taken at the next predicted start
    sc.modulation_flips = {4 * kBeatsPerSuperframe + 100, 5 * kBeatsPerSuperframe + 517, 6 * kBeatsPerSuperframe + 3};
    sc.min_locked_modulation_changes = 3;
    all.push_back(sc);
  }
  {
    Scenario sc = base("lock-qam16", 2, 8);
    sc.qam16 = true;
    sc.saturate_rate = 0.01;
    sc.expect_lock_rises = 1;
    all.push_back(sc);
  }
  // pilots in the first and in the last lane, slips on each polarization
  for (int last = 0; last < 2; ++last) {
    Scenario sc = base(last ? "pilot-last-lane" : "pilot-first-lane", 3 + last, 24);
    const int period = std::min(kLanes, kPilotPeriod);
    sc.sf0 = kSuperframe + (last ? period - 1 : 0);
    sc.qam16 = last;
    for (int pol = 0; pol < kPols; ++pol) {
      auto more = random_slips(rng, pol, sc.sf0 + 4 * kSuperframe, sc.sf0 + 22 * kSuperframe, 300);
      sc.slips.insert(sc.slips.end(), more.begin(), more.end());
    }
    sc.min_measured_slips = 20;
    all.push_back(sc);
  }
  {
    Scenario sc = base("slip-before-pilot", 5, 20);
    for (int64_t n = 4; n < 18; ++n)
      for (int pilot : {3, 40, 77, 126}) {
        const int pol = static_cast<int>((n + pilot) % 3);
        const int delta = 1 + static_cast<int>((n * 5 + pilot) % 3);
        const int64_t tag = pilot_tag(sc.sf0, n, pilot) - 1;
        if (pol == 2) {
          sc.slips.push_back({tag, 0, delta});
          sc.slips.push_back({tag, 1, delta});
        } else {
          sc.slips.push_back({tag, pol, delta});
        }
      }
    sc.max_latency = kPilotPeriod + 1;
    sc.min_measured_slips = 50;
    all.push_back(sc);
  }
  for (int pol = 0; pol < kPols; ++pol) {
    Scenario sc = base(pol ? "slips-y" : "slips-x", 6 + pol, 30);
    sc.qam16 = pol;
    sc.slips = random_slips(rng, pol, sc.sf0 + 4 * kSuperframe, sc.sf0 + 28 * kSuperframe, 200);
    sc.min_measured_slips = 100;
    all.push_back(sc);
  }
  {
    Scenario sc = base("slips-joint", 8, 30);
    sc.slips = random_slips(rng, -1, sc.sf0 + 4 * kSuperframe, sc.sf0 + 28 * kSuperframe, 200);
    sc.min_measured_slips = 200;
    all.push_back(sc);
  }
  {
    Scenario sc = base("slips-noise", 9, 40);
    sc.qam16 = true;
    sc.error_rate = 2e-3;
    for (int pol = -1; pol < kPols; ++pol) {
      auto more = random_slips(rng, pol, sc.sf0 + 4 * kSuperframe, sc.sf0 + 38 * kSuperframe, 600);
      sc.slips.insert(sc.slips.end(), more.begin(), more.end());
    }
    sc.expect_all_slips = false;
    sc.min_measured_slips = 200;
    all.push_back(sc);
  }
  {
    // the quadrant change from a slip lands inside the next preamble at the CPR input
    Scenario sc = base("q-change-in-preamble", 10, 16);
    sc.sf0 = kSuperframe + 17;
    const int64_t offset = static_cast<int64_t>(kFrameLatency + sc.cpr_latency + 2) * kLanes;
    for (int64_t n = 3; n < 14; ++n) {
      const int64_t next = sc.sf0 + (n + 1) * kSuperframe;
      int64_t boundary = next + 32 - mod(next + 32, kLanes);
      if (boundary <= next) boundary += kLanes;
      const int64_t confirm_beat = boundary - offset;
      const int64_t first = sc.sf0 + n * kSuperframe + kPreamble;
      const int64_t confirm = first + kPilotPeriod * ((std::max<int64_t>(confirm_beat - first, 32) + kPilotPeriod - 1) / kPilotPeriod);
      sc.slips.push_back({confirm - kPilotPeriod - 1, static_cast<int>(n % 2), 1 + static_cast<int>(n % 3)});
    }
    sc.min_inner_changes = 8;
    sc.min_measured_slips = 8;
    all.push_back(sc);
  }
  {
    Scenario sc = base("swap", 11, 12);
    sc.swap = true;
    sc.expect_swap = true;
    sc.unswap_cycle = 4 * kBeatsPerSuperframe;
    sc.search = {{5, true}, {sc.unswap_cycle, false}, {sc.unswap_cycle + sc.cpr_latency + kFrameLatency + 8, true}};
    sc.expect_lock_rises = 1;
    sc.lock_after = sc.unswap_cycle;
    all.push_back(sc);
  }
  {
    Scenario sc = base("preamble-miss", 12, 18);
    sc.settings.miss_limit = 2;
    sc.corrupt_superframes = {5, 9, 10};
    sc.expect_misses = 3;
    sc.expect_lock_rises = 2;
    all.push_back(sc);
  }
  {
    Scenario sc = base("gap-restart", 13, 16);
    sc.gap_cycles = {5 * kBeatsPerSuperframe + 3};
    for (int i = 0; i < 6; ++i) sc.gap_cycles.push_back(10 * kBeatsPerSuperframe + i);
    sc.expect_lock_rises = 3;
    all.push_back(sc);
  }
  {
    Scenario sc = base("srst", 14, 12);
    for (int i = 0; i < 3; ++i) sc.srst_cycles.push_back(5 * kBeatsPerSuperframe + 7 + i);
    sc.slips = random_slips(rng, 0, sc.sf0 + 3 * kSuperframe, sc.sf0 + 11 * kSuperframe, 400);
    sc.expect_lock_rises = 2;
    all.push_back(sc);
  }
  {
    Scenario sc = base("search-toggle", 15, 12);
    sc.search = {{5, true}, {5 * kBeatsPerSuperframe, false}, {5 * kBeatsPerSuperframe + 40, true}};
    sc.expect_lock_rises = 2;
    all.push_back(sc);
  }
  {
    // a slip at preamble position 32 splits the counts evenly, the lower hypothesis wins
    Scenario sc = base("preamble-tie", 17, 16);
    sc.settings.check = 32;
    sc.initial_k[0] = 2;
    sc.initial_k[1] = 0;
    for (int64_t n = 4; n < 15; ++n) {
      sc.slips.push_back({sc.sf0 + n * kSuperframe + 32, 0, 1});
      sc.slips.push_back({sc.sf0 + n * kSuperframe + 2000, 0, 3});
      sc.slips.push_back({sc.sf0 + n * kSuperframe + 32, 1, 1});
      sc.slips.push_back({sc.sf0 + n * kSuperframe + 2000, 1, 3});
    }
    sc.min_measured_slips = 40;
    all.push_back(sc);
  }
  {
    // the 32-bit tag wraps while locked
    Scenario sc = base("tag-wrap", 18, 14);
    sc.first_tag = (int64_t{1} << 32) - 6 * kSuperframe - 123 * kLanes;
    sc.sf0 += sc.first_tag;
    sc.slips = random_slips(rng, -1, sc.sf0 + 3 * kSuperframe, sc.sf0 + 13 * kSuperframe, 300);
    sc.expect_lock_rises = 1;
    sc.min_measured_slips = 20;
    all.push_back(sc);
  }
  {
    Scenario sc = base("slip-disabled", 16, 10);
    sc.settings.slip_enable = false;
    sc.slips = {{sc.sf0 + 5 * kSuperframe + 1000, 0, 1}};
    sc.min_measured_slips = 1;
    sc.max_latency = kSuperframe - 1000;
    sc.check_target = false;
    sc.expect_slip_events = 0;
    all.push_back(sc);
  }
  return all;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string only;
  for (int i = 1; i < argc; ++i)
    if (std::strncmp(argv[i], "+scenario=", 10) == 0) only = argv[i] + 10;
  int passed = 0, failed = 0;
  for (const Scenario& sc : build_scenarios()) {
    if (!only.empty() && sc.name != only) continue;
    Harness h(sc);
    const bool ok = h.run();
    std::printf("%s %s (LANES %d)\n", ok ? "PASS" : "FAIL", sc.name.c_str(), kLanes);
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
