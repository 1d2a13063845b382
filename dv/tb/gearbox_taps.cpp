#include <cstdio>
#include <deque>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "../model/gearbox_model.h"
#include "check.h"
#include "tap_bits.h"

namespace mkb {

namespace {

constexpr int kTagBits = 32;

struct GearboxRecord {
  bool reset = false;
  GearboxInput input;
  bool full = false;
  bool reserve_free = false;
  GearboxOutput observed;
};

struct StreamRecord {
  bool tvalid = false;
  bool tready = false;
  StreamBeat beat;
};

StreamBeat decode_beat(const svBitVecVal* data, bool last, const svBitVecVal* user) {
  StreamBeat beat;
  for (int i = 0; i < 8 * kLanes; ++i) beat.llr.push_back(static_cast<int>(tap_signed(data, kLlrBits * i, kLlrBits)));
  beat.last = last;
  beat.tag = static_cast<uint32_t>(tap_bits(user, 0, kTagBits));
  beat.abort = tap_bits(user, kTagBits, 1);
  beat.lock_lost = tap_bits(user, kTagBits + 1, 1);
  return beat;
}

std::string compare_beat(const StreamBeat& e, const StreamBeat& g) {
  if (e.last != g.last || e.abort != g.abort || e.lock_lost != g.lock_lost)
    return format("tlast/abort/lock_lost %d/%d/%d, model %d/%d/%d", g.last, g.abort, g.lock_lost, e.last, e.abort,
                  e.lock_lost);
  if (e.tag != g.tag) return format("tag %u, model %u", g.tag, e.tag);
  for (size_t i = 0; i < e.llr.size(); ++i)
    if (e.llr[i] != g.llr[i]) return format("LLR %zu is %d, model %d", i, g.llr[i], e.llr[i]);
  return "";
}

// one clock of the model's stream: "-" in reset, "0" without a beat, else
// "1 last tag abort lock_lost" and the LLRs
std::string stream_line(bool reset, bool tvalid, const StreamBeat& beat) {
  if (reset) return "-";
  if (!tvalid) return "0";
  std::string line = format("1 %d %u %d %d", beat.last, beat.tag, beat.abort, beat.lock_lost);
  for (int llr : beat.llr) line += format(" %d", llr);
  return line;
}

struct ReferenceClock {
  bool reset = false;
  bool tvalid = false;
  StreamBeat beat;
};

ReferenceClock parse_stream_line(const std::string& line) {
  ReferenceClock clock;
  if (line == "-") {
    clock.reset = true;
    return clock;
  }
  std::istringstream in(line);
  int valid = 0;
  in >> valid;
  clock.tvalid = valid != 0;
  if (!clock.tvalid) return clock;
  int last = 0;
  int abort = 0;
  int lock_lost = 0;
  in >> last >> clock.beat.tag >> abort >> lock_lost;
  clock.beat.last = last;
  clock.beat.abort = abort;
  clock.beat.lock_lost = lock_lost;
  for (int llr = 0; in >> llr;) clock.beat.llr.push_back(llr);
  return clock;
}

// The gearbox and the stream port are sampled by two taps in the same clock,
// in either order, so records are paired oldest first.
//
// A netlist has no gearbox tap. Its stream port is compared clock for clock
// with the model's stream as recorded by a passing run of the same test and
// seed on the RTL, in which the gearbox model ran on the tapped demapper
// output. The record is kept only if that run ends without an error.
class StreamCheck {
 public:
  void add(const GearboxRecord& record) {
    gearbox_.push_back(record);
    drain();
  }
  void add(const StreamRecord& record) {
    if (!reference_.empty() || reference_failed_) {
      compare_reference(record);
      return;
    }
    stream_.push_back(record);
    drain();
  }

  void record_to(const std::string& path) {
    record_path_ = path;
    record_.open(path + ".part");
    if (!record_) checks().fail(0, "stream record", "cannot write " + path + ".part");
  }

  void compare_with(const std::string& path) {
    std::ifstream in(path);
    std::string line;
    while (std::getline(in, line))
      if (line.rfind("end ", 0) != 0) reference_.push_back(parse_stream_line(line));
      else reference_end_ = std::stoull(line.substr(4));
    if (reference_.empty() || reference_end_ != reference_.size()) {
      reference_failed_ = true;
      reference_.clear();
      checks().fail(0, "stream record", "no complete record in " + path);
    }
  }

  // the record is renamed into place only after a run without errors
  void close_record(bool passed) {
    if (record_path_.empty()) return;
    record_ << "end " << cycles_ << "\n";
    record_.close();
    const std::string part = record_path_ + ".part";
    if (passed && std::rename(part.c_str(), record_path_.c_str()) == 0) {
      checks().info("stream record written to " + record_path_);
      return;
    }
    std::remove(part.c_str());
    if (passed) checks().fail(cycles_, "stream record", "cannot rename " + part);
  }

  void summary() {
    if (cycles_ > 0)
      checks().info(format("gearbox and stream: %llu cycles compared, %llu pushes, %llu handshakes, %llu differ",
                           static_cast<unsigned long long>(cycles_), static_cast<unsigned long long>(pushes_),
                           static_cast<unsigned long long>(handshakes_), static_cast<unsigned long long>(differ_)));
    if (!reference_.empty()) {
      checks().info(format("stream against the record: %llu of %zu clocks, %llu beats compared, %llu differ",
                           static_cast<unsigned long long>(reference_at_), reference_.size(),
                           static_cast<unsigned long long>(reference_beats_),
                           static_cast<unsigned long long>(differ_)));
      if (reference_at_ != reference_.size())
        checks().fail(reference_at_, "stream record",
                      format("the run ended after %llu clocks, the record after %zu",
                             static_cast<unsigned long long>(reference_at_), reference_.size()));
      if (reference_beats_ == 0) checks().fail(reference_at_, "stream record", "no beat compared");
    } else if (!stream_.empty() && cycles_ == 0 && !reference_failed_) {
      checks().fail(stream_.size(), "stream tap", "the stream port was never compared: no gearbox tap and no record");
    }
    if (cycles_ == 0) return;

    // both taps are called in every clock, so at most one record waits
    if (gearbox_.size() > 1 || stream_.size() > 1)
      checks().fail(cycles_, "gearbox tap",
                    format("the gearbox and stream taps went out of step, %zu and %zu records unpaired",
                           gearbox_.size(), stream_.size()));
    require_compared(cycles_, "gearbox and stream", 0, stream_beats_);
  }

 private:
  void drain() {
    while (!gearbox_.empty() && !stream_.empty()) {
      cycle(gearbox_.front(), stream_.front());
      gearbox_.pop_front();
      stream_.pop_front();
    }
  }

  void cycle(const GearboxRecord& record, const StreamRecord& stream) {
    ++cycles_;
    std::string what;
    if (record.reset) {
      model_.reset();
      if (record_.is_open()) record_ << "-\n";
      return;
    }
    if (record.full != model_.full() || record.reserve_free != model_.reserve_free())
      what = format("skid full/reserve_free %d/%d, model %d/%d", record.full, record.reserve_free, model_.full(),
                    model_.reserve_free());

    bool tvalid = false;
    StreamBeat presented;
    const GearboxOutput expected = model_.step(record.input, stream.tready, &tvalid, &presented);
    const GearboxOutput& got = record.observed;
    pushes_ += got.push;
    handshakes_ += stream.tvalid && stream.tready;
    if (record_.is_open()) record_ << stream_line(false, tvalid, presented) << "\n";

    if (what.empty() && (got.push != expected.push || (got.push && got.beat.close != expected.beat.close)))
      what = format("push %d close %d, model %d close %d", got.push, got.beat.close, expected.push, expected.beat.close);
    if (what.empty() && got.push) what = compare_beat(expected.beat, got.beat);
    if (what.empty() && (got.status.overflow_event != expected.status.overflow_event ||
                         got.status.abort_event != expected.status.abort_event ||
                         got.status.sf_dropped != expected.status.sf_dropped))
      what = format("status overflow/abort/dropped %d/%d/%d, model %d/%d/%d", got.status.overflow_event,
                    got.status.abort_event, got.status.sf_dropped, expected.status.overflow_event,
                    expected.status.abort_event, expected.status.sf_dropped);
    if (what.empty() && stream.tvalid != tvalid) what = format("tvalid %d, model %d", stream.tvalid, tvalid);
    stream_beats_ += stream.tvalid && stream.tready && tvalid;
    if (what.empty() && tvalid) {
      what = compare_beat(presented, stream.beat);
      if (!what.empty()) what = "stream " + what;
    }
    if (what.empty()) return;
    if (differ_ == 0)
      checks().fail(cycles_, "gearbox tap", format("input tag %u: ", record.input.meta.tag) + what);
    else if (differ_ < kShown)
      checks().info(format("gearbox tap cycle %llu, input tag %u: ", static_cast<unsigned long long>(cycles_),
                           record.input.meta.tag) + what);
    ++differ_;
  }

  void compare_reference(const StreamRecord& stream) {
    if (reference_failed_) return;
    const uint64_t at = reference_at_++;
    handshakes_ += stream.tvalid && stream.tready;
    if (at >= reference_.size()) {
      if (at == reference_.size()) checks().fail(at, "stream record", "the run goes on past the end of the record");
      return;
    }
    const ReferenceClock& expected = reference_[at];
    if (expected.reset) return;
    std::string what;
    if (stream.tvalid != expected.tvalid) what = format("tvalid %d, model %d", stream.tvalid, expected.tvalid);
    if (what.empty() && expected.tvalid) {
      ++reference_beats_;
      what = compare_beat(expected.beat, stream.beat);
    }
    if (what.empty()) return;
    if (differ_ == 0)
      checks().fail(at, "stream record", "stream " + what);
    else if (differ_ < kShown)
      checks().info(format("stream record clock %llu: ", static_cast<unsigned long long>(at)) + what);
    ++differ_;
  }

  static constexpr uint64_t kShown = 6;
  GearboxModel model_{kLanes};
  std::ofstream record_;
  std::string record_path_;
  std::vector<ReferenceClock> reference_;
  uint64_t reference_end_ = 0;
  uint64_t reference_at_ = 0;
  uint64_t reference_beats_ = 0;
  bool reference_failed_ = false;
  std::deque<GearboxRecord> gearbox_;
  std::deque<StreamRecord> stream_;
  uint64_t cycles_ = 0;
  uint64_t pushes_ = 0;
  uint64_t handshakes_ = 0;
  uint64_t stream_beats_ = 0;
  uint64_t differ_ = 0;
};

StreamCheck& stream_check() {
  static StreamCheck instance;
  return instance;
}

}  // namespace

void report_gearbox_tap() { stream_check().summary(); }
void record_stream(const char* path) { stream_check().record_to(path); }
void compare_stream(const char* path) { stream_check().compare_with(path); }
void close_stream_record(bool passed) { stream_check().close_record(passed); }

}  // namespace mkb

extern "C" void mkb_gearbox_tap(svBit in_reset, svBit in_srst, const svBitVecVal* in_meta, const svBitVecVal* in_llr,
                                svBit in_locked, svBit skid_full, svBit skid_reserve_free, svBit push,
                                const svBitVecVal* push_data, svBit push_last, const svBitVecVal* push_user,
                                svBit push_close, svBit overflow_event, svBit abort_event, svBit sf_dropped) {
  using namespace mkb;
  stream_traffic().rtl = true;
  GearboxRecord record;
  record.reset = in_reset;
  record.input.meta = tap_meta(in_meta);
  for (int pol = 0; pol < 2; ++pol)
    for (int i = 0; i < 4 * kLanes; ++i)
      record.input.llr[pol].push_back(static_cast<int>(tap_signed(in_llr, kLlrBits * (pol * 4 * kLanes + i), kLlrBits)));
  record.input.locked = in_locked;
  record.input.software_reset = in_srst;
  record.full = skid_full;
  record.reserve_free = skid_reserve_free;
  record.observed.push = push;
  record.observed.beat = decode_beat(push_data, push_last, push_user);
  record.observed.beat.close = push_close;
  record.observed.status = {static_cast<bool>(overflow_event), static_cast<bool>(abort_event),
                            static_cast<bool>(sf_dropped)};
  stream_check().add(record);
}

extern "C" void mkb_stream_tap(svBit tvalid, svBit tready, const svBitVecVal* tdata, svBit tlast,
                               const svBitVecVal* tuser) {
  using namespace mkb;
  stream_traffic().beats += tvalid && tready;
  StreamRecord record;
  record.tvalid = tvalid;
  record.tready = tready;
  record.beat = decode_beat(tdata, tlast, tuser);
  stream_check().add(record);
}
