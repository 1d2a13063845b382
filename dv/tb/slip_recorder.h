#pragma once

#include <array>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <deque>
#include <memory>
#include <string>

#include "../../sw/mkb_regs.h"
#include "acquisition.h"
#include "carrier_truth.h"
#include "check.h"
#include "cpr_vtap.h"
#include "slip_windows.h"

namespace mkb {

inline const char* plusarg_value(const RunOptions& options, const char* name) {
  const size_t length = std::strlen(name);
  for (int i = 1; i < options.argc; ++i) {
    const char* arg = options.argv[i];
    if (arg[0] == '+' && std::strncmp(arg + 1, name, length) == 0 && arg[1 + length] == '=') return arg + 2 + length;
  }
  return nullptr;
}

// Writes one record per symbol of every V(k) tap beat: the transmitted
// symbol, the channel's carrier phase less the NCO phase, the angle of V(k)
// of both polarizations and the carrier recovery's input symbol.
class SlipRecorder {
 public:
  static constexpr size_t kRecordBytes = 40;

  SlipRecorder(AdcDriver& adc, std::FILE* file)
      : own_truth_(std::make_unique<CarrierTruth>(adc)), truth_(*own_truth_), file_(file) {
    on_cpr_input([this](const CprInput& input) { inputs_.push_back(input); });
    on_vtap([this](const VTap& beat) {
      CarrierTruth::Beat entry;
      const bool entered = own_truth_->take(beat.tag, entry);
      record(beat, entered ? &entry : nullptr);
    });
  }

  // Beside the slip windows, which hold the carrier recovery's listeners and
  // tie every beat before passing it on. Their channel phase has run since
  // the bench started, so re-anchors count from the first symbol recorded.
  SlipRecorder(CorrectionWindows& windows, std::FILE* file) : truth_(windows.truth()), windows_(&windows), file_(file) {
    on_cpr_input([this](const CprInput& input) { inputs_.push_back(input); });
    windows.on_beat([this](const VTap& beat, const CarrierTruth::Beat* entry) { record(beat, entry); });
  }

  ~SlipRecorder() {
    on_cpr_input(nullptr);
    if (windows_)
      windows_->on_beat(nullptr);
    else
      on_vtap(nullptr);
  }

  void start() { recording_ = true; }
  void stop() {
    recording_ = false;
    armed_ = false;
  }

  // Starts with the first beat tied to a superframe start, together with the
  // superframe of beats before it. The frame unit marks its first start at
  // the carrier recovery's input more than a superframe after frame lock at
  // 64 lanes, so those beats take the offset of the first mark. That holds
  // while the timing loop keeps one tag per transmitted symbol.
  void start_when_anchored() {
    armed_ = true;
    pending_.clear();
  }

  bool anchored() const { return truth_.anchored(); }
  uint64_t recorded() const { return recorded_; }
  uint64_t unmatched() const { return unmatched_; }
  uint64_t reanchors() const { return truth_.reanchors() - reanchor_base_; }
  uint64_t restarts() const { return restarts_; }

 private:
  void record(const VTap& beat, const CarrierTruth::Beat* found) {
    while (!inputs_.empty() && inputs_.front().tag != beat.tag) inputs_.pop_front();
    if (!found || inputs_.empty()) {
      unmatched_ += recording_ ? kLanes : 0;
      return;
    }
    CarrierTruth::Beat entry = *found;
    const CprInput input = inputs_.front();
    inputs_.pop_front();
    if (armed_) {
      if (!entry.anchored) {
        pending_.push_back({beat, entry, input});
        if (pending_.size() > kPendingBeats) pending_.pop_front();
        return;
      }
      armed_ = false;
      recording_ = true;
      for (Pending& earlier : pending_) {
        earlier.entry.anchored = true;
        earlier.entry.offset = entry.offset;
        write(earlier.beat, earlier.entry, earlier.input);
      }
      pending_.clear();
    }
    if (!recording_) return;
    if (!entry.anchored) {
      unmatched_ += kLanes;
      return;
    }
    write(beat, entry, input);
  }

  void write(const VTap& beat, const CarrierTruth::Beat& entry, const CprInput& input) {
    for (int lane = 0; lane < kLanes; ++lane) {
      int64_t symbol = 0;
      double truth = 0.0;
      if (!truth_.phase(entry, lane, symbol, truth)) {
        ++unmatched_;
        continue;
      }
      const bool restart = ((beat.restart >> lane) & 1) != 0;
      restarts_ += restart;

      unsigned char bytes[kRecordBytes] = {};
      size_t at = 0;
      const auto put = [&](const void* value, size_t size) {
        std::memcpy(bytes + at, value, size);
        at += size;
      };
      put(&symbol, 8);
      put(&truth, 8);
      for (int pol = 0; pol < kPols; ++pol) {
        const Complex64 v = beat.v[pol][lane];
        const float angle = static_cast<float>(std::atan2(static_cast<double>(v.im), static_cast<double>(v.re)));
        put(&angle, 4);
      }
      for (int pol = 0; pol < kPols; ++pol) {
        const int16_t re = static_cast<int16_t>(input.symbol[pol][lane].re);
        const int16_t im = static_cast<int16_t>(input.symbol[pol][lane].im);
        put(&re, 2);
        put(&im, 2);
      }
      const int32_t flags = restart ? 1 : 0;
      put(&flags, 4);
      std::fwrite(bytes, 1, kRecordBytes, file_);
      if (recorded_ == 0 && windows_) reanchor_base_ = truth_.reanchors();
      ++recorded_;
    }
  }

  struct Pending {
    VTap beat;
    CarrierTruth::Beat entry;
    CprInput input;
  };
  static constexpr size_t kPendingBeats = kSuperframe / kLanes;

  std::unique_ptr<CarrierTruth> own_truth_;
  const CarrierTruth& truth_;
  CorrectionWindows* windows_ = nullptr;
  std::FILE* file_;
  std::deque<CprInput> inputs_;
  bool recording_ = false;
  bool armed_ = false;
  std::deque<Pending> pending_;
  uint64_t recorded_ = 0;
  uint64_t reanchor_base_ = 0;
  uint64_t unmatched_ = 0;
  uint64_t restarts_ = 0;
};

// What dv/float/slip_rate.py needs beside the records of one run: the
// settings, the recording's extent and checks, and the slip unit's own count
// over the recorded cycles [from, to).
struct SlipRecording {
  int64_t settle = -1;  // superframes from lock to the start of recording, -1 when not known
  uint64_t frames = 0;
  uint64_t from = 0;
  uint64_t to = 0;
};

inline bool write_slip_info(Bench& bench, const std::string& stem, const ChannelConfig& channel, uint64_t seed,
                            const SlipRecorder& recorder, const SlipRecording& recording) {
  std::array<uint64_t, kPols> unit_slips{};
  std::array<uint64_t, kPols> preamble_moves{};
  for (const SlipLog::Entry& entry : bench.slips.entries()) {
    if (entry.cycle < recording.from || entry.cycle >= recording.to) continue;
    (entry.event.preamble ? preamble_moves : unit_slips)[entry.event.pol]++;
  }

  uint32_t alpha = 0;
  uint32_t window = 0;
  uint32_t state = 0;
  if (!read_register(bench, MKB_CPR_ALPHA, alpha) || !read_register(bench, MKB_CPR_WINDOW, window) ||
      !read_register(bench, MKB_STATE, state))
    return false;
  checks().info(format("%llu symbols recorded, %llu unmatched, %llu re-anchors, %llu window restarts, state %u",
                       static_cast<unsigned long long>(recorder.recorded()),
                       static_cast<unsigned long long>(recorder.unmatched()),
                       static_cast<unsigned long long>(recorder.reanchors()),
                       static_cast<unsigned long long>(recorder.restarts()), MKB_STATE_ACQ(state)));

  std::FILE* info = std::fopen((stem + ".txt").c_str(), "w");
  if (!info) {
    checks().fail(bench.dut.cycle(), "slip rate", "cannot write " + stem + ".txt");
    return false;
  }
  std::fprintf(info, "seed %llu\nlanes %d\nsnr_db %.6f\nphase_var %.9g\noffset %.9g\nalpha %u\nwindow %u\n",
               static_cast<unsigned long long>(seed), kLanes, channel.snr_db, channel.phase_noise_var,
               channel.freq_offset, alpha & 0xffff, window & ~MKB_CPR_JOINT);
  std::fprintf(info,
               "settle %lld\nframes %llu\nsymbols %llu\nunmatched %llu\nreanchors %llu\nrestarts %llu\nlocked %d\n",
               static_cast<long long>(recording.settle), static_cast<unsigned long long>(recording.frames),
               static_cast<unsigned long long>(recorder.recorded()),
               static_cast<unsigned long long>(recorder.unmatched()),
               static_cast<unsigned long long>(recorder.reanchors()),
               static_cast<unsigned long long>(recorder.restarts()), MKB_STATE_ACQ(state) == MKB_ACQ_LOCKED);
  std::fprintf(info, "unit_slips_x %llu\nunit_slips_y %llu\npreamble_moves_x %llu\npreamble_moves_y %llu\n",
               static_cast<unsigned long long>(unit_slips[0]), static_cast<unsigned long long>(unit_slips[1]),
               static_cast<unsigned long long>(preamble_moves[0]), static_cast<unsigned long long>(preamble_moves[1]));
  std::fclose(info);
  return true;
}

}  // namespace mkb
