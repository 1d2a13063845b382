#include <cmath>
#include <string>
#include <vector>

#include "../../sw/mkb_regs.h"
#include "acquisition.h"
#include "check.h"
#include "demap_watch.h"
#include "frame_watch.h"
#include "tests.h"
#include "traffic.h"

namespace mkb {

namespace {

// superframes between rewrites, enough for the pipeline from the ADC to the
// stream, which spans more superframes at more lanes
constexpr uint64_t kSpacing = kLanes >= 64 ? 6 : (kLanes >= 16 ? 4 : 3);
constexpr int kRewrites = 12;
constexpr double kSnrDb = 30.0;
constexpr double kMaxOffset = 0.02;

// the far end changes at a superframe that its channel has not drawn yet,
// beyond the pulse span
constexpr double kDrawAhead = 64.0;

// beats by which the write and the predicted starts must clear each other
// for the first superframe in the new setting to be certain
constexpr int64_t kMarginBeats = 4;

// first superframe start tag at or after tag, starts being a whole number of
// superframes from known
int64_t start_at_or_after(int64_t tag, int64_t known) {
  return tag + ((known - tag) % kSuperframe + kSuperframe) % kSuperframe;
}

struct Rewrite {
  Modulation modulation;
  uint64_t cycle;          // the write completed
  int64_t far_superframe;  // the first the far end sends in it
  bool exact;              // the first the block must slice in it, clear of both starts by some beats
};

// an output superframe as it left the stream
struct StreamFrame {
  int64_t tag = 0;
  uint64_t first_cycle = 0;
  Modulation modulation = Modulation::qpsk;
  int64_t superframe = -1;  // transmitted
  bool sent_alike = false;
  bool counted = false;     // its bits count toward the error check
  bool complete = false;
  uint64_t errors = 0;
  int first_error = -1;  // superframe position
};

// decision words at the demapper input by symbol tag and polarization, bit 4
// marking a recorded word
class DecisionLog {
 public:
  void add(uint32_t tag, const DemapDecisions& decisions) {
    const size_t needed = 2 * (static_cast<size_t>(tag) + kLanes);
    if (words_.size() < needed) words_.resize(2 * needed, 0);
    for (int pol = 0; pol < kPols; ++pol)
      for (int lane = 0; lane < kLanes; ++lane)
        words_[2 * (tag + lane) + pol] = static_cast<uint8_t>(0x10 | (decisions[pol][lane] & 0xf));
  }

  // the word, or -1 when no beat with this symbol reached the demapper
  int word(int64_t tag, int pol) const {
    const size_t at = 2 * static_cast<size_t>(tag) + pol;
    if (tag < 0 || at >= words_.size() || !(words_[at] & 0x10)) return -1;
    return words_[at] & 0xf;
  }

 private:
  std::vector<uint8_t> words_;
};

const char* short_name(Modulation modulation) { return modulation == Modulation::qam16 ? "16" : "Q"; }

}  // namespace

// MODULATION rewritten in LOCKED while the far end changes its modulation at
// a superframe boundary near the write. Every superframe on the stream must
// be whole in one modulation, each rewrite must change the stream's
// modulation once, every LLR must be nonzero with the sign of its decision at
// the demapper, and superframes packed as they were sent carry no bit error.
void test_modulation(const RunOptions& options) {
  Rng rng(options.seed * 0x2545f4914f6cdd1dULL + 17);
  ChannelConfig channel = traffic_channel(Modulation::qpsk, options.seed);
  channel.snr_db = kSnrDb;
  channel.freq_offset = rng.uniform(-kMaxOffset, kMaxOffset);
  channel.phase_noise_var = 0.0;
  channel.tx_clock_ppm = 0.0;
  channel.iq_gain = {1.0, 1.0};
  channel.iq_phase = {0.0, 0.0};
  channel.dc = {};
  CaseSettings settings;
  settings.modulation = Modulation::qpsk;

  const uint64_t run_frames = 3 + kRewrites * (kSpacing + 1) + 4;
  Bench bench(options, channel, kStartCycles + kLockCycles + kFirstBeatCycles + run_frames * kFrameCycles);
  bench.sink.infer_modulation(true);
  StatusWatch watch(bench);

  DecisionLog decisions;
  on_demap_input([&](uint32_t tag, const DemapDecisions& words) { decisions.add(tag, words); });

  std::vector<StreamFrame> frames;
  bool counting = false;
  uint64_t sign_errors = 0;
  uint64_t undecided = 0;
  bench.score.on_symbol([&](int64_t symbol, int errors) {
    if (!counting || frames.empty() || errors == 0) return;
    StreamFrame& frame = frames.back();
    if (frame.errors == 0) frame.first_error = static_cast<int>(symbol % kSuperframe);
    frame.errors += errors;
  });
  bench.sink.on_beat([&](const OutputBeat& beat) {
    if (beat.closing) return;
    if (beat.index == 0) {
      StreamFrame frame;
      frame.tag = beat.frame_tag;
      frame.first_cycle = beat.cycle;
      frame.modulation = beat.modulation;
      frame.counted = counting;
      frames.push_back(frame);
    }
    bench.score.add(beat);
    if (frames.empty()) return;
    StreamFrame& frame = frames.back();
    if (beat.index == 0 && bench.score.last_superframe() >= 0) {
      frame.superframe = bench.score.last_superframe();
      frame.sent_alike = bench.adc.transmitter().modulation(frame.superframe) == frame.modulation;
    }
    if (beat.last) frame.complete = true;

    // LLR signs against the decisions the demapper was given
    const int bits = bits_per_symbol(beat.modulation);
    const int per_beat = kLlrsPerBeat / (kPols * bits);
    for (int s = 0; s < per_beat; ++s) {
      const int j = beat.index * per_beat + s;
      if (j >= kPayload) break;
      const int64_t tag = beat.frame_tag + payload_position(j);
      for (int pol = 0; pol < kPols; ++pol) {
        const int word = decisions.word(tag, pol);
        if (word < 0) {
          if (undecided++ == 0)
            checks().fail(beat.cycle, "rewrite",
                          format("LLRs of symbol tag %lld on the stream, which never reached the demapper",
                                 static_cast<long long>(tag)));
          continue;
        }
        for (int b = 0; b < bits; ++b) {
          const int llr = beat.llr[(s * kPols + pol) * bits + b];
          const unsigned decided = (word >> (beat.modulation == Modulation::qam16 ? b : 2 * b)) & 1;
          if (llr == 0 || (llr < 0) == (decided == 1)) continue;
          if (sign_errors++ == 0)
            checks().fail(beat.cycle, "rewrite",
                          format("%s LLR %d of symbol tag %lld, pol %d is %d against decision word 0x%x",
                                 name_of(beat.modulation), b, static_cast<long long>(tag), pol, llr, word));
        }
      }
    }
  });

  if (!start_case(bench, channel, settings)) return;
  const int64_t lock = await_lock(bench, watch, kLockCycles);
  if (lock < 0) return;
  checks().info(format("offset %+.4f, locked after %lld symbols", channel.freq_offset, static_cast<long long>(lock)));
  if (!await_first_beat(bench) || !await_frames(bench, 1)) return;
  bench.score.restart_counts();
  counting = true;

  // Each write comes at a random clock. The far end changes at the
  // superframe that the interface chapter (Modulation change) has the block
  // slice first in the new setting: the first start predicted at the
  // equalizer output after the frame unit's next superframe boundary. When
  // that superframe is already on its way, the far end changes at the next
  // one it can.
  std::vector<Rewrite> rewrites;
  Modulation next = Modulation::qam16;
  int late = 0;
  for (int i = 0; i < kRewrites; ++i) {
    bench.run(rng.range(kFrameCycles / 2, 3 * kFrameCycles / 2));
    const StreamFrame& known = frames.front();

    // A write that completes in the clock of the frame unit's boundary waits
    // for the next one (interface chapter, Simultaneous requests), and the
    // write itself takes a few clocks, so it is moved past a boundary that it
    // could meet.
    const int64_t ahead = start_at_or_after(static_cast<int64_t>(frame_watch().out_tag) + kLanes, known.tag) -
                          static_cast<int64_t>(frame_watch().out_tag);
    if (ahead < 2 * kMarginBeats * kLanes) bench.run(static_cast<uint64_t>(ahead / kLanes + kMarginBeats));
    const FrameWatch& frame = frame_watch();
    const int64_t boundary = start_at_or_after(static_cast<int64_t>(frame.out_tag) + kLanes, known.tag);
    const int64_t equalizer = static_cast<int64_t>(frame.eq_tag) + boundary - frame.out_tag;
    const int64_t start = start_at_or_after(equalizer + kLanes, known.tag);
    int64_t far = known.superframe + (start - known.tag) / kSuperframe;
    bool exact = boundary - frame.out_tag >= kMarginBeats * kLanes &&
                 start - equalizer >= kMarginBeats * kLanes && start - equalizer <= kSuperframe - kMarginBeats * kLanes;
    const double now = bench.adc.channel().symbol_time();
    const auto earliest = static_cast<int64_t>(std::floor((now + kDrawAhead) / kSuperframe)) + 1;
    if (far < earliest) {
      far = earliest;
      exact = false;
      ++late;
    }
    if (known.superframe < 0 || !bench.adc.transmitter().switch_modulation(far, next)) {
      checks().fail(bench.dut.cycle(), "rewrite", format("superframe %lld was already sent", static_cast<long long>(far)));
      return;
    }
    if (!write_register(bench, MKB_MODULATION, next == Modulation::qam16 ? MKB_MODULATION_QAM16 : 0)) return;
    rewrites.push_back({next, bench.dut.cycle(), far, exact});
    next = next == Modulation::qam16 ? Modulation::qpsk : Modulation::qam16;
    bench.run((kSpacing - 1) * kFrameCycles);
  }
  if (!await_frames(bench, kSpacing + 1)) return;
  check_clean_stream(bench);
  if (!frames.empty() && !frames.back().complete) frames.pop_back();

  // one change of the stream's modulation for each rewrite, its first
  // superframe starting on the stream after the write and early enough that
  // the change is over before the next
  std::string sequence;
  std::vector<int> alike(rewrites.size() + 1, 0);
  size_t changes = 0;
  Modulation stream = Modulation::qpsk;
  uint64_t checked = 0;
  for (const StreamFrame& frame : frames) {
    const Modulation sent =
        frame.superframe >= 0 ? bench.adc.transmitter().modulation(frame.superframe) : frame.modulation;
    sequence += format(" %lld:%s", static_cast<long long>(frame.superframe), short_name(frame.modulation));
    if (!frame.sent_alike) sequence += format("(sent %s)", short_name(sent));
    if (frame.errors)
      sequence += format("(%llu errors from position %d)", static_cast<unsigned long long>(frame.errors),
                         frame.first_error);

    if (frame.modulation != stream) {
      if (changes == rewrites.size()) {
        checks().fail(frame.first_cycle, "rewrite",
                      format("the stream changed to %s at the superframe at tag %lld without a rewrite",
                             name_of(frame.modulation), static_cast<long long>(frame.tag)));
      } else {
        const Rewrite& cause = rewrites[changes];
        if (frame.first_cycle <= cause.cycle || frame.first_cycle > cause.cycle + kSpacing * kFrameCycles)
          checks().fail(frame.first_cycle, "rewrite",
                        format("the first %s superframe after rewrite %zu, written at cycle %llu, starts on the "
                               "stream at cycle %llu",
                               name_of(frame.modulation), changes, static_cast<unsigned long long>(cause.cycle),
                               static_cast<unsigned long long>(frame.first_cycle)));
        if (cause.exact && frame.superframe != cause.far_superframe)
          checks().fail(frame.first_cycle, "rewrite",
                        format("the first %s superframe after rewrite %zu is transmitted superframe %lld, the next "
                               "predicted start after the write gives %lld",
                               name_of(frame.modulation), changes, static_cast<long long>(frame.superframe),
                               static_cast<long long>(cause.far_superframe)));
      }
      ++changes;
      stream = frame.modulation;
    }
    if (frame.counted && frame.sent_alike) {
      ++checked;
      if (changes < alike.size()) ++alike[changes];
      if (frame.errors)
        checks().fail(frame.first_cycle, "rewrite",
                      format("%llu bit errors in the %s superframe at tag %lld, sent in the same modulation",
                             static_cast<unsigned long long>(frame.errors), name_of(frame.modulation),
                             static_cast<long long>(frame.tag)));
    }
  }
  checks().info("superframes on the stream, by transmitted number" + sequence);
  std::string far;
  for (const Rewrite& entry : rewrites)
    far += format(" %s:%llu:%lld%s", short_name(entry.modulation), static_cast<unsigned long long>(entry.cycle),
                  static_cast<long long>(entry.far_superframe), entry.exact ? "" : "?");
  checks().info(format("rewrites (modulation:cycle:first superframe sent in it, ? where the block's may differ, %d of "
                       "them later than the block's change)", late) + far);
  checks().info(format("%zu superframes, %llu compared with %llu bits and %llu errors, %llu beats packed in another "
                       "modulation than sent, %llu zero LLRs, %llu LLR signs against their decision",
                       frames.size(), static_cast<unsigned long long>(checked),
                       static_cast<unsigned long long>(bench.score.bits()),
                       static_cast<unsigned long long>(bench.score.bit_errors()),
                       static_cast<unsigned long long>(bench.score.foreign_beats()),
                       static_cast<unsigned long long>(bench.score.zero_llrs()),
                       static_cast<unsigned long long>(sign_errors)));

  if (changes != rewrites.size())
    checks().fail(bench.dut.cycle(), "rewrite",
                  format("the stream changed modulation %zu times for %zu rewrites", changes, rewrites.size()));
  for (size_t segment = 0; segment < alike.size() && segment <= changes; ++segment)
    if (alike[segment] == 0)
      checks().fail(bench.dut.cycle(), "rewrite",
                    format("no superframe sent and packed alike was compared %s", segment == 0
                               ? "before the first rewrite"
                               : format("after rewrite %zu", segment - 1).c_str()));
}

}  // namespace mkb
