#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "../../sw/mkb_regs.h"
#include "acquisition.h"
#include "check.h"
#include "slip_recorder.h"
#include "tests.h"
#include "traffic.h"

namespace mkb {

namespace {

constexpr uint64_t kDefaultFrames = 200;

}  // namespace

// Records the carrier recovery of the 16-QAM front-end case without skew, and
// without offset unless +offset is given, over many locked superframes, for the
// slip count of the block and of the float model on the same input symbols
// (dv/float/slip_rate.py).
void test_slip_rate(const RunOptions& options) {
  const char* folder = plusarg_value(options, "dump");
  if (!folder) {
    checks().fail(0, "slip rate", "no +dump=FOLDER given");
    return;
  }
  const char* frames_text = plusarg_value(options, "frames");
  const uint64_t frames = frames_text ? std::strtoull(frames_text, nullptr, 0) : kDefaultFrames;

  // Superframes left out after lock, one by default for the decision-directed
  // equalizer to settle. With 0 the first superframes after lock are recorded too.
  const char* settle_text = plusarg_value(options, "settle");
  const uint64_t settle = settle_text ? std::strtoull(settle_text, nullptr, 0) : 1;

  // Lock budget in attempts of 2^17 symbols, one by default. A channel whose
  // first attempts fail locks on a later seed orientation beyond the first.
  const char* attempts_text = plusarg_value(options, "attempts");
  const uint64_t attempts = attempts_text ? std::max<uint64_t>(1, std::strtoull(attempts_text, nullptr, 0)) : 1;

  // carrier offset as a fraction of the symbol rate, none by default
  const char* offset_text = plusarg_value(options, "offset");
  ChannelConfig channel = traffic_channel(Modulation::qam16, options.seed);
  channel.freq_offset = offset_text ? std::strtod(offset_text, nullptr) : 0.0;
  const std::string stem = format("%s/seed%llu", folder, static_cast<unsigned long long>(options.seed));
  std::FILE* file = std::fopen((stem + ".bin").c_str(), "wb");
  if (!file) {
    checks().fail(0, "slip rate", "cannot write " + stem + ".bin");
    return;
  }

  {
    Bench bench(options, channel, kFirstBeatCycles + (attempts - 1) * kLockCycles + (frames + settle + 3) * kFrameCycles);
    SlipRecorder recorder(bench.adc, file);
    StatusWatch watch(bench);
    CaseSettings settings;
    settings.modulation = Modulation::qam16;
    if (!start_case(bench, channel, settings)) {
      std::fclose(file);
      return;
    }
    const int64_t lock = await_lock(bench, watch, attempts * kLockCycles);
    checks().info(seed_orientation_text(bench.adc.channel()));
    if (lock < 0) {
      std::fclose(file);
      return;
    }
    checks().info(format("locked after %lld symbols", static_cast<long long>(lock)));

    bench.run(settle * kFrameCycles);
    if (!recorder.anchored()) checks().fail(bench.dut.cycle(), "slip rate", "no superframe start seen after lock");
    SlipRecording recording;
    recording.settle = static_cast<int64_t>(settle);
    recording.frames = frames;
    recording.from = bench.dut.cycle();
    recorder.start();
    bench.run(frames * kFrameCycles);
    recorder.stop();
    recording.to = bench.dut.cycle();
    std::fclose(file);
    file = nullptr;

    if (recorder.recorded() < (frames - 1) * kSuperframe)
      checks().fail(bench.dut.cycle(), "slip rate", "fewer symbols recorded than the run holds");
    write_slip_info(bench, stem, channel, options.seed, recorder, recording);

    uint32_t losses = 0;
    uint32_t relocks = 0;
    if (read_register(bench, MKB_CNT_LOCK_LOSSES, losses) && read_register(bench, MKB_CNT_RELOCKS, relocks))
      checks().info(format("%u lock losses and %u relocks from the first lock to the end of the recording", losses,
                           relocks));
  }
  if (file) std::fclose(file);
}

}  // namespace mkb
