#include <array>
#include <chrono>
#include <cmath>
#include <map>
#include <memory>

#include "check.h"
#include "../../sw/mkb_regs.h"
#include "acq_watch.h"
#include "acquisition.h"
#include "regmap.h"
#include "slip_recorder.h"
#include "slip_windows.h"
#include "ted_watch.h"
#include "tests.h"
#include "traffic.h"

namespace mkb {

namespace {

double q_function(double x) { return 0.5 * std::erfc(x / std::sqrt(2.0)); }

}  // namespace

double ber_theory(Modulation modulation, double snr_db) {
  const double snr = std::pow(10.0, snr_db / 10.0);
  if (modulation == Modulation::qpsk) return q_function(std::sqrt(snr));
  const double x = std::sqrt(snr / 5.0);
  return (3.0 * q_function(x) + 2.0 * q_function(3.0 * x) - q_function(5.0 * x)) / 4.0;
}

const char* name_of(Modulation modulation) { return modulation == Modulation::qam16 ? "16-QAM" : "QPSK"; }

ChannelConfig traffic_channel(Modulation modulation, uint64_t seed) {
  Rng rng(seed * 0x632be59bd9b4e019ULL + 3);
  ChannelConfig channel;
  channel.modulation = modulation;
  channel.seed = seed;
  channel.lanes = kLanes;
  channel.snr_db = modulation == Modulation::qam16 ? 18.0 : 11.0;
  channel.tx_clock_ppm = 20.0;
  channel.phase_noise_var = 2.0 * M_PI * 6.35e-5;
  channel.freq_offset = 5e-3;
  channel.initial_phase = rng.uniform(-M_PI, M_PI);
  channel.rotation = Rotation::random;
  channel.iq_gain = {1.02, 0.98};
  channel.iq_phase = {0.03, -0.02};
  channel.dc = {0.02, -0.01, 0.015, 0.0};
  channel.start_symbol = rng.uniform(500.0, 4000.0);
  return channel;
}

ChannelConfig plain_channel(Modulation modulation, uint64_t seed) {
  ChannelConfig channel = traffic_channel(modulation, seed);
  channel.phase_noise_var = 0.0;
  channel.iq_gain = {1.0, 1.0};
  channel.iq_phase = {};
  channel.dc = {};
  return channel;
}

bool start_traffic(Bench& bench, Modulation modulation) {
  bench.run_until([&] { return !bench.reset.active(); }, 4 * Bench::kResetCycles, "rst_ni never released");
  const auto transfer = program_modulation(bench, modulation);
  if (!transfer || !bench.complete(transfer)) return false;
  bench.run(kSettleCycles);
  bench.adc.enable(true);
  return true;
}

bool await_first_beat(Bench& bench) {
  const uint64_t before = bench.sink.beats();
  return bench.run_until([&] { return bench.sink.beats() > before; }, kFirstBeatCycles,
                         format("no output beat within %llu cycles of the first ADC beat",
                                static_cast<unsigned long long>(kFirstBeatCycles)));
}

bool await_frames(Bench& bench, uint64_t count) {
  const uint64_t target = bench.sink.frames() + count;
  return bench.run_until([&] { return bench.sink.frames() >= target; }, (count + 1) * kFrameCycles + 512,
                         format("fewer than %llu superframes delivered in time", static_cast<unsigned long long>(count)));
}

void check_ber(Bench& bench, Modulation modulation, double snr_db, uint64_t min_bits, CorrectionWindows* windows) {
  const double limit = ber_theory(modulation, snr_db - kMarginDb);
  const auto& score = bench.score;
  checks().info(format("%s at %.1f dB: %llu bits, %llu errors, BER %.3g (erfc curve %.3g, limit %.3g)",
                       name_of(modulation), snr_db, static_cast<unsigned long long>(score.bits()),
                       static_cast<unsigned long long>(score.bit_errors()), score.ber(),
                       ber_theory(modulation, snr_db), limit));
  uint64_t bits = score.bits();
  uint64_t errors = score.bit_errors();
  if (windows) {
    const CorrectionWindows::Result& result = windows->apply();
    bits -= result.bits;
    errors -= result.errors;
    checks().info(format("outside %zu slip window%s: %llu bits, %llu errors, BER %.3g, limit %.3g, with %llu bits and "
                         "%llu errors left out",
                         result.windows.size(), result.windows.size() == 1 ? "" : "s",
                         static_cast<unsigned long long>(bits), static_cast<unsigned long long>(errors),
                         bits ? static_cast<double>(errors) / static_cast<double>(bits) : 0.0, limit,
                         static_cast<unsigned long long>(result.bits), static_cast<unsigned long long>(result.errors)));
  }
  const double ber = bits ? static_cast<double>(errors) / static_cast<double>(bits) : 0.0;
  if (score.bits() < min_bits)
    checks().fail(bench.dut.cycle(), "scoreboard",
                  format("only %llu payload bits checked, %llu needed", static_cast<unsigned long long>(score.bits()),
                         static_cast<unsigned long long>(min_bits)));
  else if (ber > limit)
    checks().fail(bench.dut.cycle(), "scoreboard",
                  format("BER %.3g > %.3g%s", ber, limit, windows ? " outside the slip windows" : ""));
}

uint64_t frame_bits(Modulation modulation) {
  return static_cast<uint64_t>(kPayload) * kPols * bits_per_symbol(modulation);
}

void check_clean_stream(Bench& bench) {
  if (bench.sink.aborted_frames() > 0)
    checks().fail(bench.dut.cycle(), "axi",
                  format("%llu superframes aborted", static_cast<unsigned long long>(bench.sink.aborted_frames())));
  if (bench.sink.lock_lost_beats() > 0)
    checks().fail(bench.dut.cycle(), "axi",
                  format("%llu beats flagged lock lost", static_cast<unsigned long long>(bench.sink.lock_lost_beats())));
}

// An update every two windows of 2^12 symbols at four lanes, with its latency
constexpr uint64_t kMonitorUpdateCycles = 2 * (1u << 12) / 4 + 512;

namespace {

// the last cycle run
uint64_t traffic(const RunOptions& options, const ChannelConfig& channel, const ReadyPolicy& ready) {
  constexpr uint64_t kFrames = 8;
  constexpr int kBurstErrors = 16;
  const Modulation modulation = channel.modulation;
  Bench bench(options, channel,
              kStartCycles + kFirstBeatCycles + (kFrames + 3) * kFrameCycles + 2 * kMonitorUpdateCycles);
  bench.sink.set_policy(ready);
  const auto windows = correction_windows(bench, modulation);

  // errors per pilot period, to tell bursts from a uniform loss
  std::map<int64_t, int> period_errors;
  bench.score.on_symbol([&](int64_t symbol, int errors) {
    if (errors) period_errors[symbol / kPilotPeriod] += errors;
  });
  if (!start_traffic(bench, modulation) || !await_first_beat(bench)) return bench.dut.cycle();
  checks().info(format("first beat after %llu cycles", static_cast<unsigned long long>(bench.dut.cycle())));
  if (!await_frames(bench, kFrames)) return bench.dut.cycle();

  // The last update can hold a window from before lock, because at 64 lanes
  // only one window in seven is measured. With a stale update cleared, the
  // second update from here holds a window that closed after this point.
  if (!bench.complete(bench.apb.write(MKB_STATUS, MKB_ST_MONITOR_UPDATE))) return bench.dut.cycle();
  StatusWatch monitor(bench);
  for (int update = 0; update < 2; ++update)
    if (!monitor.await(MKB_ST_MONITOR_UPDATE, kMonitorUpdateCycles, "no monitor update in time"))
      return bench.dut.cycle();
  const auto snr = bench.apb.read(MKB_MON_SNR);
  const auto evm = bench.apb.read(MKB_MON_EVM);
  if (bench.complete(evm))
    checks().info(format("monitor SNR x/y 0x%04x/0x%04x, EVM x/y 0x%04x/0x%04x", snr->read_data & 0xffff,
                         snr->read_data >> 16, evm->read_data & 0xffff, evm->read_data >> 16));
  check_clean_stream(bench);
  int burst_errors = 0;
  int total_errors = 0;
  for (const auto& [period, errors] : period_errors) {
    total_errors += errors;
    if (errors >= kBurstErrors) burst_errors += errors;
  }
  checks().info(format("%d of %d bit errors in pilot periods with %d or more", burst_errors, total_errors, kBurstErrors));
  check_ber(bench, modulation, channel.snr_db, (kFrames - 1) * frame_bits(modulation), windows.get());
  return bench.dut.cycle();
}

void traffic(const RunOptions& options, Modulation modulation, const ReadyPolicy& ready) {
  traffic(options, traffic_channel(modulation, options.seed), ready);
}

}  // namespace

bool await_frame_after(Bench& bench, uint64_t tag, const std::string& what) {
  if (!bench.run_until([&] { return bench.sink.frame_open() && bench.sink.frame_tag() > static_cast<int64_t>(tag); },
                       kFirstBeatCycles, what))
    return false;
  bench.score.restart_counts();
  return true;
}

// A gap in mid-superframe must close the open superframe with a closing
// beat. After a gap or an all-zero span acquisition starts again and the
// output resumes with tags that keep increasing.
void discontinuity(const RunOptions& options, const std::vector<uint64_t>& lengths, bool zero, Modulation modulation) {
  const ChannelConfig channel = traffic_channel(modulation, options.seed);
  uint64_t limit = kFirstBeatCycles + kFrameCycles;
  for (uint64_t length : lengths) limit += kFirstBeatCycles + 4 * kFrameCycles + length;
  Bench bench(options, channel, limit);
  const auto windows = correction_windows(bench, modulation);
  if (!start_traffic(bench, modulation) || !await_first_beat(bench) || !await_frames(bench, 1)) return;

  for (uint64_t length : lengths) {
    if (!bench.run_until([&] { return bench.sink.frame_beats() > bench.sink.beats_per_frame() / 3; }, 2 * kFrameCycles,
                         "no superframe in progress"))
      return;
    const uint64_t aborted = bench.sink.aborted_frames();
    const uint32_t tag_before = bench.sink.last_tag();
    const uint64_t from = bench.dut.cycle() + 2;
    if (zero)
      bench.adc.add_zero_span(from, from + length);
    else
      bench.adc.add_gap(from, from + length);
    bench.sink.expect_discontinuity();
    bench.run(length + 2);
    const uint64_t tag_after = bench.adc.next_tag();

    if (!zero && !bench.run_until([&] { return bench.sink.aborted_frames() > aborted; }, kFrameCycles,
                                  format("no closing beat for the superframe open at a gap of %llu cycles",
                                         static_cast<unsigned long long>(length))))
      return;
    if (!await_frame_after(bench, tag_after, "no superframe after the discontinuity")) return;
    if (bench.sink.last_tag() <= tag_before)
      checks().fail(bench.dut.cycle(), "axi",
                    format("tag %u after the discontinuity, %u before it", bench.sink.last_tag(), tag_before));
    if (!await_frames(bench, 2)) return;
    // the superframe's first beat was scored before the counts restarted
    check_ber(bench, modulation, channel.snr_db, 2 * frame_bits(modulation) - kLlrsPerBeat, windows.get());
  }
}

void test_qpsk(const RunOptions& options) { traffic(options, Modulation::qpsk, ReadyPolicy{}); }

void test_qam16(const RunOptions& options) { traffic(options, Modulation::qam16, ReadyPolicy{}); }

// The odd ADC samples are the strobes, so a whole start symbol with no clock
// offset holds them on the eye edge when the timing loop is enabled. The loop
// must leave the edge with a hang-up pulse and then carry clean traffic.
void test_ted_edge(const RunOptions& options) {
  ChannelConfig channel = traffic_channel(Modulation::qpsk, options.seed);
  channel.tx_clock_ppm = 0.0;
  channel.start_symbol = std::floor(channel.start_symbol);
  const uint64_t last = traffic(options, channel, ReadyPolicy{});
  if (ted_hang_up_pulses() == 0)
    checks().fail(last, "ted edge", "the timing loop took no hang-up pulse, so the strobes never stayed on the edge");
}

// stalls of up to six cycles a few hundred cycles apart stay inside the
// skid buffer at the 16-QAM output rate of 62 beats in 65.
void test_backpressure(const RunOptions& options) {
  ReadyPolicy ready;
  ready.burst_min = 1;
  ready.burst_max = 6;
  ready.gap_min = 150;
  ready.gap_max = 400;
  traffic(options, Modulation::qam16, ready);
}

// A stall longer than a superframe overflows the skid buffer. The open
// superframe must end with a closing beat and the next complete one follow.
void test_overflow(const RunOptions& options) {
  constexpr uint64_t kStall = 3 * kFrameCycles / 2;
  const Modulation modulation = Modulation::qam16;
  const ChannelConfig channel = traffic_channel(modulation, options.seed);
  Bench bench(options, channel, kFirstBeatCycles + 8 * kFrameCycles + kStall);
  const auto windows = correction_windows(bench, modulation);
  if (!start_traffic(bench, modulation) || !await_first_beat(bench) || !await_frames(bench, 1)) return;

  // stall in mid-superframe
  if (!bench.run_until([&] { return bench.sink.frame_beats() > bench.sink.beats_per_frame() / 3; }, 2 * kFrameCycles,
                       "no superframe in progress to stall"))
    return;
  const uint64_t from = bench.dut.cycle() + 1;
  ReadyPolicy ready;
  ready.stalls.emplace_back(from, from + kStall);
  bench.sink.set_policy(ready);
  bench.run(kStall);

  if (!bench.run_until([&] { return bench.sink.aborted_frames() > 0; }, kFrameCycles,
                       "no closing beat after the skid buffer overflowed"))
    return;
  const uint64_t frames = bench.sink.frames();
  if (!await_frames(bench, 2)) return;
  if (bench.sink.frames() < frames + 2) checks().fail(bench.dut.cycle(), "axi", "no complete superframe after the overflow");
  check_ber(bench, modulation, channel.snr_db, 2 * frame_bits(modulation), windows.get());
}

// rst_ni in mid-superframe with 16-QAM programmed. The first read starts in
// the first cycle after the reset and must see MODULATION back at QPSK, and
// every register then reads its reset value. 16-QAM is written again only
// after beats have flowed for a while, so beats sliced as QPSK are still on
// their way to the demapper when the new setting is applied.
void test_hw_reset(const RunOptions& options) {
  constexpr int kPulse = 5;
  constexpr uint64_t kFlowCycles = 256;
  const Modulation modulation = Modulation::qam16;
  const ChannelConfig channel = traffic_channel(modulation, options.seed);
  Bench bench(options, channel, 2 * kFirstBeatCycles + 6 * kFrameCycles);
  const auto windows = correction_windows(bench, modulation);
  if (!start_traffic(bench, modulation) || !await_first_beat(bench) || !await_frames(bench, 1)) return;
  if (!bench.run_until([&] { return bench.sink.frame_open(); }, 2 * kFrameCycles, "no superframe in progress")) return;

  bench.reset.pulse(kPulse);
  bench.step();
  const RegisterValue probe = reset_value("MODULATION");
  const auto first = bench.apb.read(probe.address);
  const bool answered = bench.complete(first);
  checks().info(format("rst_ni pulse of %d cycles released at cycle %llu", kPulse,
                       static_cast<unsigned long long>(bench.reset.released_at())));
  if (!answered) return;
  if (first->setup_cycle != bench.reset.released_at())
    checks().fail(first->setup_cycle, "apb", "the read after reset did not start in the first cycle");
  check_read(*first, probe, "in the first cycle after rst_ni");
  if (!check_registers(bench, reset_values(), "after rst_ni")) return;

  // settings are lost with rst_ni
  uint64_t flowing_from = 0;
  on_acq_cycle([&](const AcqCycle& now) {
    if (flowing_from == 0 && !now.reset && now.state != MKB_ACQ_LOS) flowing_from = bench.dut.cycle();
  });
  const bool flowing = bench.run_until([&] { return flowing_from != 0 && bench.dut.cycle() >= flowing_from + kFlowCycles; },
                                       kFlowCycles + kFrameCycles, "acquisition control stayed in LOS after rst_ni");
  on_acq_cycle(nullptr);
  if (!flowing) return;
  const auto setting = program_modulation(bench, modulation);
  if (!setting || !bench.complete(setting)) return;
  if (!await_first_beat(bench) || !await_frames(bench, 2)) return;
  check_ber(bench, modulation, channel.snr_db, 2 * frame_bits(modulation), windows.get());
}

// settings after the software reset: all kept, 16-QAM and its radius
// programmed and SRST clear. Status bits and counters are kept as they were and are not checked.
std::vector<RegisterValue> settings_after_sw_reset() {
  std::vector<RegisterValue> kept;
  for (RegisterValue entry : reset_values()) {
    const std::string name = entry.name;
    if (name == "STATUS" || name.rfind("CNT_", 0) == 0) continue;
    if (name == "MODULATION") entry.value = MKB_MODULATION_QAM16;
    if (name == "ADAPT_CMA_RADIUS") entry.value = kQam16CmaRadius;
    kept.push_back(entry);
  }
  return kept;
}

// Software datapath reset in mid-superframe while tready is held low, so
// beats wait in the skid buffer when SRST rises. A read follows each SRST
// write back to back, so its setup phase is the first clock of the new SRST
// level. The buffered beats must still leave, followed by one closing beat,
// and every later beat must come from symbols accepted after the reset.
void test_sw_reset(const RunOptions& options) {
  constexpr int kHold = 16;
  constexpr uint64_t kStall = 40;
  const Modulation modulation = Modulation::qam16;
  const ChannelConfig channel = traffic_channel(modulation, options.seed);
  Bench bench(options, channel, 2 * kFirstBeatCycles + 6 * kFrameCycles);
  CorrectionWindows windows(bench, modulation);
  std::vector<OutputBeat> beats;
  bool recording = false;
  std::map<int64_t, int> frame_errors[2];
  bool closed = false;
  bench.score.on_symbol([&](int64_t symbol, int errors) { frame_errors[closed][symbol / kSuperframe] += errors; });
  bench.sink.on_beat([&](const OutputBeat& beat) {
    bench.score.add(beat);
    closed = closed || (recording && beat.closing);
    if (recording) beats.push_back({beat.cycle, beat.tag, beat.last, beat.abort, beat.lock_lost, beat.closing,
                                    beat.frame_tag, beat.index, {}});
  });
  if (!start_traffic(bench, modulation) || !await_first_beat(bench) || !await_frames(bench, 1)) return;
  if (!bench.run_until([&] { return bench.sink.frame_open() && bench.sink.frame_beats() > 4; }, 2 * kFrameCycles,
                       "no superframe in progress"))
    return;

  // stall, then enter the reset with a read behind the write
  const int64_t open_frame = bench.sink.frame_tag();
  const uint64_t aborted = bench.sink.aborted_frames();
  ReadyPolicy ready;
  ready.stalls.emplace_back(bench.dut.cycle() + 1, bench.dut.cycle() + 1 + kStall);
  bench.sink.set_policy(ready);
  bench.run(2);
  recording = true;
  RegisterValue probe = reset_value("MODULATION");
  probe.value = MKB_MODULATION_QAM16;
  const auto enter = set_datapath_reset(bench, true);
  if (!enter) return;
  const auto during = bench.apb.read(probe.address);
  if (!bench.complete(enter)) return;
  if (!bench.dut.top().m_axis_tvalid_o || bench.dut.top().m_axis_tready_i)
    checks().fail(bench.dut.cycle(), "axi", "no beat waiting on a stalled stream when SRST rose");
  if (!bench.complete(during)) return;
  if (during->setup_cycle != enter->end_cycle + 1 || during->end_cycle != during->setup_cycle + 1)
    checks().fail(during->setup_cycle, "apb", "the read behind the SRST write did not complete without a wait state");
  check_read(*during, probe, "in the first cycle of the software reset");
  bench.run(kHold);

  // the read follows the releasing write back to back
  const auto leave = set_datapath_reset(bench, false);
  if (!leave) return;
  const auto first = bench.apb.read(probe.address);
  if (!bench.complete(first)) return;
  if (first->setup_cycle != leave->end_cycle + 1 || first->end_cycle != first->setup_cycle + 1)
    checks().fail(first->setup_cycle, "apb", "the read after the software reset did not follow it without a wait state");
  check_read(*first, probe, "in the first cycle after the software reset");
  const uint64_t released = leave->end_cycle;
  bench.adc.restart_tags();
  bench.sink.expect_discontinuity();

  // with +dump=FOLDER the carrier recovery after the reset is recorded for
  // dv/float/slip_rate.py, which runs the float model on the same symbols
  const char* folder = plusarg_value(options, "dump");
  const std::string stem = folder ? format("%s/seed%llu", folder, static_cast<unsigned long long>(options.seed)) : "";
  std::unique_ptr<std::FILE, int (*)(std::FILE*)> file(folder ? std::fopen((stem + ".bin").c_str(), "wb") : nullptr,
                                                       &std::fclose);
  if (folder && !file) checks().fail(bench.dut.cycle(), "sw reset", "cannot write " + stem + ".bin");
  std::unique_ptr<SlipRecorder> recorder = file ? std::make_unique<SlipRecorder>(windows, file.get()) : nullptr;
  SlipRecording slip_record;
  slip_record.from = bench.dut.cycle();
  if (recorder) recorder->start_when_anchored();

  if (!check_registers(bench, settings_after_sw_reset(), "after the software reset")) return;

  if (!bench.run_until([&] { return bench.sink.aborted_frames() > aborted; }, kFrameCycles,
                       "no closing beat for the superframe open at the software reset"))
    return;
  if (!await_first_beat(bench) || !await_frames(bench, 2)) return;
  slip_record.to = bench.dut.cycle();
  if (recorder) {
    recorder->stop();
    file.reset();
    slip_record.frames = recorder->recorded() / kSuperframe;
  }
  recording = false;

  // beats of the open superframe, one closing beat, then only symbols
  // accepted after the reset, whose tags restart at 0
  size_t index = 0;
  int buffered = 0;
  while (index < beats.size() && !beats[index].closing) {
    if (beats[index].frame_tag != open_frame)
      checks().fail(beats[index].cycle, "sw reset",
                    format("beat at tag %u before the closing beat is not from the open superframe", beats[index].tag));
    ++buffered;
    ++index;
  }
  if (index == beats.size()) {
    checks().fail(bench.dut.cycle(), "sw reset", "no closing beat recorded");
    return;
  }
  if (beats[index].frame_tag != open_frame || beats[index].cycle <= enter->end_cycle)
    checks().fail(beats[index].cycle, "sw reset", "closing beat not for the superframe open at the reset");
  for (++index; index < beats.size(); ++index) {
    const OutputBeat& beat = beats[index];
    const uint64_t accepted = beat.cycle > released ? (beat.cycle - released) * kLanes : 0;
    if (beat.closing || beat.tag >= accepted)
      checks().fail(beat.cycle, "sw reset",
                    format("beat at tag %u%s after the closing beat, %llu symbols accepted since the reset", beat.tag,
                           beat.closing ? " (closing)" : "", static_cast<unsigned long long>(accepted)));
  }
  checks().info(format("%d beats of the open superframe left after SRST rose, then its closing beat", buffered));
  std::string per_frame[2];
  for (int side = 0; side < 2; ++side)
    for (const auto& [frame, errors] : frame_errors[side])
      per_frame[side] += format(" %lld:%d", static_cast<long long>(frame), errors);
  checks().info("bit errors per superframe, before the closing beat" + per_frame[0] + ", after it" + per_frame[1]);
  std::string slips;
  size_t slip_count = 0;
  for (const SlipLog::Entry& entry : bench.slips.entries())
    if (entry.cycle > released) {
      slips += (slips.empty() ? ": " : ", ") + SlipLog::brief(entry);
      ++slip_count;
    }
  checks().info(format("%zu slip%s after the software reset%s", slip_count, slip_count == 1 ? "" : "s", slips.c_str()));
  const auto overflows = bench.apb.read(MKB_CNT_OVERFLOWS);
  if (bench.complete(overflows) && overflows->read_data != 0)
    checks().fail(overflows->end_cycle, "sw reset", "the stall overflowed the skid buffer, so SRST closed nothing");
  check_ber(bench, modulation, channel.snr_db, 2 * frame_bits(modulation), &windows);

  // the register reads of the record come after every count
  if (recorder) write_slip_info(bench, stem, channel, options.seed, *recorder, slip_record);
}

}  // namespace mkb

namespace mkb {

// a one-beat gap, then a long one, each in mid-superframe
void test_gap(const RunOptions& options) { discontinuity(options, {1, 3000}, false); }

// all-zero input for longer than a superframe, then relock
void test_zero(const RunOptions& options) { discontinuity(options, {3 * kFrameCycles / 2}, true); }

}  // namespace mkb

namespace mkb {

// quarter-turn slips injected after lock, one every few pilot periods and
// half of them one symbol before a pilot. A slip counts as corrected when
// the payload from two pilot periods after it on is decided as well as
// before it, leaving out the correction window of a natural carrier slip
// there. A miss is listed with its errors per pilot period from the slip and
// the slip unit's quadrant changes in that span.
void test_slips(const RunOptions& options) {
  constexpr int kSlips = 24;
  constexpr int64_t kSpacing = 40 * kPilotPeriod;
  constexpr int64_t kSettle = 2 * kPilotPeriod;
  constexpr int64_t kCheck = 8 * kPilotPeriod;
  constexpr double kCorrectedErrorRate = 0.05;
  constexpr double kTarget = 0.99;

  const Modulation modulation = Modulation::qam16;
  ChannelConfig channel = traffic_channel(modulation, options.seed);

  // slips from three superframes after the start of sampling, so after lock
  Rng rng(options.seed * 0x94d049bb133111ebULL + 7);
  const auto first = static_cast<int64_t>(channel.start_symbol) + kLockCycles * kLanes + 3 * kSuperframe;
  std::vector<int64_t> at;
  for (int i = 0; i < kSlips; ++i) {
    int64_t symbol = first + i * kSpacing + rng.range(0, kSpacing / 2);
    const int64_t position = symbol % kSuperframe;
    if (i % 2 == 0 && position > kPreamble) symbol += kPilotPeriod - 1 - (position - kPreamble) % kPilotPeriod;
    at.push_back(symbol);
    channel.slips.push_back({symbol, rng.bit() ? 1 : -1});
  }

  // counted from the first ADC beat, so the limit adds the settle time before it
  const uint64_t cycles = static_cast<uint64_t>(at.back() + kSpacing - channel.start_symbol) / kLanes + 4 * kFrameCycles;
  Bench bench(options, channel, kSettleCycles + cycles + kFrameCycles);
  CorrectionWindows carrier_slips(bench, modulation);
  constexpr int64_t kPeriods = (kSettle + kCheck) / kPilotPeriod;
  std::vector<std::pair<int, int>> window(kSlips, {0, 0});
  std::vector<std::array<int, kPeriods>> period_errors(kSlips, std::array<int, kPeriods>{});
  bench.score.on_symbol([&](int64_t symbol, int errors) {
    for (int i = 0; i < kSlips; ++i) {
      if (symbol >= at[i] && symbol < at[i] + kSettle + kCheck)
        period_errors[i][(symbol - at[i]) / kPilotPeriod] += errors;
      if (symbol >= at[i] + kSettle && symbol < at[i] + kSettle + kCheck) {
        window[i].first += errors;
        window[i].second += kPols * bits_per_symbol(modulation);
      }
    }
  });
  if (!start_traffic(bench, modulation) || !await_first_beat(bench)) return;
  bench.run_until([&] { return bench.score.last_superframe() * kSuperframe > at.back() + kSpacing; }, cycles,
                  "output did not reach the last slip");

  int corrected = 0;
  int seen = 0;
  uint64_t left_bits = 0;
  const CorrectionWindows::Result& found = carrier_slips.find();
  std::vector<std::string> natural;
  for (const CorrectionWindows::Window& window : found.windows)
    if (CorrectionWindows::natural(window, channel.slips))
      natural.push_back(format("%s, quadrant step at symbol %lld, confirming pilot at %lld",
                               CorrectionWindows::describe(window.slip).c_str(), static_cast<long long>(window.step),
                               static_cast<long long>(window.confirm)));
  checks().info(format("%zu carrier slips confirmed in the output, %zu of them natural%s", found.windows.size(),
                       natural.size(), natural.empty() ? "" : ":"));
  for (const std::string& line : natural) checks().info("  " + line);
  for (int i = 0; i < kSlips; ++i) {
    if (window[i].second == 0) continue;
    ++seen;
    const CorrectionWindows::Count left =
        carrier_slips.leave_out(channel.slips, at[i] + kSettle, at[i] + kSettle + kCheck, format("slip %d", i));
    left_bits += left.bits;
    window[i].first -= static_cast<int>(left.errors);
    window[i].second -= static_cast<int>(left.bits);
    if (window[i].second == 0) continue;
    const double rate = static_cast<double>(window[i].first) / window[i].second;
    if (rate <= kCorrectedErrorRate) {
      ++corrected;
      continue;
    }
    std::string periods;
    for (int errors : period_errors[i]) periods += format(" %d", errors);
    std::string changes;
    for (const SlipLog::Entry& entry : bench.slips.entries()) {
      const int64_t symbol = entry.superframe * kSuperframe + (entry.event.preamble ? 0 : entry.event.sf_pos);
      if (entry.superframe >= 0 && symbol + kLanes > at[i] && symbol < at[i] + kSettle + kCheck)
        changes += (changes.empty() ? ": " : ", ") + SlipLog::brief(entry);
    }
    checks().info(format("slip %d of %+d at superframe %lld position %lld missed, %d of %d bits wrong from two pilot "
                         "periods after it, errors per pilot period from the slip%s, slip unit%s",
                         i, channel.slips[i].quarter_turns, static_cast<long long>(at[i] / kSuperframe),
                         static_cast<long long>(at[i] % kSuperframe), window[i].first, window[i].second,
                         periods.c_str(), changes.empty() ? " without a change there" : changes.c_str()));
  }
  checks().info(format("%d of %d slips corrected within two pilot periods (%d inside the output, %llu bits of natural "
                       "slips left out)",
                       corrected, kSlips, seen, static_cast<unsigned long long>(left_bits)));
  if (seen < kSlips)
    checks().fail(bench.dut.cycle(), "slips", format("only %d of %d slips fell in checked output", seen, kSlips));
  else if (corrected < kTarget * kSlips)
    checks().fail(bench.dut.cycle(), "slips", format("%d of %d slips corrected, %.0f%% needed", corrected, kSlips, 100 * kTarget));
}

}  // namespace mkb
