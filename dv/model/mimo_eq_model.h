#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "eq_adapt_model.h"
#include "eq_params.h"

namespace mkb::eq {

// Reference model of the MIMO equalizer, written from its chapter of the
// specification: filter, history, banks and swap rule, fixed latency.

struct EqOutput {
  bool valid = false;
  bool restart = false;
  uint32_t tag = 0;
  bool bank_swap = false;
  bool block_start = false;
  Cplx sym[kPols][kLanes];
};

class MimoEqModel {
 public:
  static constexpr int kHistory = kNtaps - 1 - kCentreOffset;

  MimoEqModel() : pipe_(kEqLatency) { reset(); }

  void reset() {
    Bank spike{};
    spike[0][kCentreTap].re = 256;
    spike[3][kCentreTap].re = 256;
    active_ = shadow_ = spike;
    pending_ = false;
    position_ = 0;
    for (auto& entry : pipe_) entry = EqOutput{};
  }

  // output expected in the current cycle
  const EqOutput& output() const { return pipe_.front(); }

  // clock edge with this cycle's inputs
  void clock(const InBeat& in, bool load, const Bank& coef, bool srst) {
    EqOutput out;
    if (in.valid) {
      out.block_start = in.restart || position_ == 0;
      position_ = ((in.restart ? 0 : position_) + 1) % kBlockBeats;
      if (out.block_start && pending_) {
        active_ = shadow_;
        pending_ = false;
        out.bank_swap = true;
      }
      if (in.restart) {
        for (auto& row : history_)
          for (auto& sample : row) sample = Cplx{};
      }
      std::array<std::array<Cplx, kHistory + kSamples>, kPols> window;
      for (int pol = 0; pol < kPols; ++pol) {
        for (int index = 0; index < kHistory; ++index) window[pol][index] = history_[pol][index];
        for (int s = 0; s < kSamples; ++s) window[pol][kHistory + s] = in.sample[pol][s];
        for (int index = 0; index < kHistory; ++index)
          history_[pol][index] = window[pol][index + kSamples];
      }
      for (int a = 0; a < kPols; ++a) {
        for (int lane = 0; lane < kLanes; ++lane) {
          int64_t acc_re = 0, acc_im = 0;
          for (int b = 0; b < kPols; ++b) {
            for (int tap = 0; tap < kNtaps; ++tap) {
              const Cplx& h = active_[kPols * a + b][tap];
              const Cplx& x = window[b][kHistory + 2 * lane + kCentreOffset - tap];
              acc_re += h.re * x.re - h.im * x.im;
              acc_im += h.re * x.im + h.im * x.re;
            }
          }
          out.sym[a][lane].re = sat(floor_shift(acc_re + 128, 8), kSymW);
          out.sym[a][lane].im = sat(floor_shift(acc_im + 128, 8), kSymW);
        }
      }
    }
    if (load) {
      shadow_ = coef;
      pending_ = true;
    }
    out.valid = in.valid;
    out.restart = in.restart;
    out.tag = in.tag;
    pipe_.pop_front();
    pipe_.push_back(out);
    if (srst) reset();
  }

  const Bank& active() const { return active_; }

 private:
  Bank active_{}, shadow_{};
  bool pending_ = false;
  int position_ = 0;
  std::array<std::array<Cplx, kHistory>, kPols> history_{};
  std::deque<EqOutput> pipe_;
};

}  // namespace mkb::eq
