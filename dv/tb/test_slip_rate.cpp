#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <string>

#include "../../sw/mkb_regs.h"
#include "acquisition.h"
#include "carrier_truth.h"
#include "check.h"
#include "cpr_vtap.h"
#include "tests.h"
#include "traffic.h"

namespace mkb {

namespace {

constexpr uint64_t kDefaultFrames = 200;

const char* plusarg_value(const RunOptions& options, const char* name) {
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

  SlipRecorder(AdcDriver& adc, std::FILE* file) : truth_(adc), file_(file) {
    on_cpr_input([this](const CprInput& input) { inputs_.push_back(input); });
    on_vtap([this](const VTap& beat) { record(beat); });
  }

  ~SlipRecorder() {
    on_cpr_input(nullptr);
    on_vtap(nullptr);
  }

  void start() { recording_ = true; }
  void stop() { recording_ = false; }

  bool anchored() const { return truth_.anchored(); }
  uint64_t recorded() const { return recorded_; }
  uint64_t unmatched() const { return unmatched_; }
  uint64_t reanchors() const { return truth_.reanchors(); }
  uint64_t restarts() const { return restarts_; }

 private:
  void record(const VTap& beat) {
    CarrierTruth::Beat entry;
    const bool entered = truth_.take(beat.tag, entry);
    while (!inputs_.empty() && inputs_.front().tag != beat.tag) inputs_.pop_front();
    if (!entered || inputs_.empty()) {
      unmatched_ += recording_ ? kLanes : 0;
      return;
    }
    const CprInput input = inputs_.front();
    inputs_.pop_front();
    if (!recording_) return;
    if (!entry.anchored) {
      unmatched_ += kLanes;
      return;
    }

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
      ++recorded_;
    }
  }

  CarrierTruth truth_;
  std::FILE* file_;
  std::deque<CprInput> inputs_;
  bool recording_ = false;
  uint64_t recorded_ = 0;
  uint64_t unmatched_ = 0;
  uint64_t restarts_ = 0;
};

}  // namespace

// Records the carrier recovery of the 16-QAM front-end case without skew or
// offset over many locked superframes, for the slip count of the block and
// of the float model on the same input symbols (dv/float/slip_rate.py).
void test_slip_rate(const RunOptions& options) {
  const char* folder = plusarg_value(options, "dump");
  if (!folder) {
    checks().fail(0, "slip rate", "no +dump=FOLDER given");
    return;
  }
  const char* frames_text = plusarg_value(options, "frames");
  const uint64_t frames = frames_text ? std::strtoull(frames_text, nullptr, 0) : kDefaultFrames;

  ChannelConfig channel = traffic_channel(Modulation::qam16, options.seed);
  channel.freq_offset = 0.0;
  const std::string stem = format("%s/seed%llu", folder, static_cast<unsigned long long>(options.seed));
  std::FILE* file = std::fopen((stem + ".bin").c_str(), "wb");
  if (!file) {
    checks().fail(0, "slip rate", "cannot write " + stem + ".bin");
    return;
  }

  {
    Bench bench(options, channel, kFirstBeatCycles + (frames + 4) * kFrameCycles);
    SlipRecorder recorder(bench.adc, file);
    StatusWatch watch(bench);
    CaseSettings settings;
    settings.modulation = Modulation::qam16;
    if (!start_case(bench, channel, settings)) {
      std::fclose(file);
      return;
    }
    const int64_t lock = await_lock(bench, watch, kLockCycles);
    if (lock < 0) {
      std::fclose(file);
      return;
    }
    checks().info(format("locked after %lld symbols", static_cast<long long>(lock)));

    // one superframe for the decision-directed equalizer to settle
    bench.run(kFrameCycles);
    if (!recorder.anchored()) checks().fail(bench.dut.cycle(), "slip rate", "no superframe start seen after lock");
    recorder.start();
    bench.run(frames * kFrameCycles);
    recorder.stop();

    uint32_t alpha = 0;
    uint32_t window = 0;
    uint32_t state = 0;
    read_register(bench, MKB_CPR_ALPHA, alpha);
    read_register(bench, MKB_CPR_WINDOW, window);
    read_register(bench, MKB_STATE, state);
    std::fclose(file);
    file = nullptr;

    checks().info(format("%llu symbols recorded, %llu unmatched, %llu re-anchors, %llu window restarts, state %u",
                         static_cast<unsigned long long>(recorder.recorded()),
                         static_cast<unsigned long long>(recorder.unmatched()),
                         static_cast<unsigned long long>(recorder.reanchors()),
                         static_cast<unsigned long long>(recorder.restarts()), MKB_STATE_ACQ(state)));
    if (recorder.recorded() < (frames - 1) * kSuperframe)
      checks().fail(bench.dut.cycle(), "slip rate", "fewer symbols recorded than the run holds");

    std::FILE* info = std::fopen((stem + ".txt").c_str(), "w");
    if (!info) {
      checks().fail(bench.dut.cycle(), "slip rate", "cannot write " + stem + ".txt");
      return;
    }
    std::fprintf(info, "seed %llu\nlanes %d\nsnr_db %.6f\nphase_var %.9g\nalpha %u\nwindow %u\n",
                 static_cast<unsigned long long>(options.seed), kLanes, channel.snr_db, channel.phase_noise_var,
                 alpha & 0xffff, window & ~MKB_CPR_JOINT);
    std::fprintf(info, "frames %llu\nsymbols %llu\nunmatched %llu\nreanchors %llu\nrestarts %llu\nlocked %d\n",
                 static_cast<unsigned long long>(frames), static_cast<unsigned long long>(recorder.recorded()),
                 static_cast<unsigned long long>(recorder.unmatched()),
                 static_cast<unsigned long long>(recorder.reanchors()),
                 static_cast<unsigned long long>(recorder.restarts()), MKB_STATE_ACQ(state) == MKB_ACQ_LOCKED);
    std::fclose(info);
  }
  if (file) std::fclose(file);
}

}  // namespace mkb
