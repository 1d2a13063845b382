#pragma once

#include <cmath>
#include <cstdint>
#include <string>
#include <vector>

#include "../model/frame.h"
#include "adc_driver.h"
#include "check.h"
#include "dut.h"
#include "slip_watch.h"

namespace mkb {

// Every quadrant change of the slip unit while a bench runs, printed as it
// comes with the transmitted superframe of its beat. At most kListed are
// printed, and the count of the rest goes into the summary. The class stays
// in this header so that the model's build keeps its list of sources.
class SlipLog {
 public:
  static constexpr size_t kListed = 64;

  struct Entry {
    uint64_t cycle = 0;
    SlipEvent event;
    int64_t superframe = -1;  // transmitted, -1 when the beat's tag is unknown
  };

  SlipLog(const Dut& dut, const AdcDriver& adc)
      : dut_(dut), adc_(adc), id_(add_slip_listener([this](const SlipEvent& event) { add(event); })) {}

  ~SlipLog() {
    remove_slip_listener(id_);
    const uint64_t moves = entries_.size() - slips_;
    std::string text =
        format("slip unit: %llu slip%s confirmed by pilots and %llu quadrant%s moved by a later preamble",
               static_cast<unsigned long long>(slips_), slips_ == 1 ? "" : "s", static_cast<unsigned long long>(moves),
               moves == 1 ? "" : "s");
    if (entries_.size() > kListed)
      text += format(", %llu of them not listed", static_cast<unsigned long long>(entries_.size() - kListed));
    checks().info(text);
  }

  SlipLog(const SlipLog&) = delete;
  SlipLog& operator=(const SlipLog&) = delete;

  const std::vector<Entry>& entries() const { return entries_; }
  uint64_t slips() const { return slips_; }

  // "Y +1 at superframe 57 position 1312" or "X -1 by the preamble of superframe 58", turns in quarters
  static std::string brief(const Entry& entry) {
    const SlipEvent& event = entry.event;
    if (event.preamble)
      return format("%s %+d by the preamble of superframe %lld", pol_name(event.pol), signed_turns(event.turns),
                    static_cast<long long>(entry.superframe));
    return format("%s %+d at superframe %lld position %d", pol_name(event.pol), signed_turns(event.turns),
                  static_cast<long long>(entry.superframe), event.sf_pos);
  }

 private:
  static std::string turn_text(int turns) {
    switch (turns) {
      case 1:
        return "+1 quarter turn";
      case 2:
        return "2 quarter turns";
      case 3:
        return "-1 quarter turn";
      default:
        return "no turn";
    }
  }

  static int signed_turns(int turns) { return turns == 3 ? -1 : turns; }
  static const char* pol_name(int pol) { return pol == 0 ? "X" : "Y"; }

  void add(const SlipEvent& event) {
    Entry entry;
    entry.cycle = dut_.cycle();
    entry.event = event;
    double time = 0.0;
    if (adc_.tx_time(event.tag, time)) {
      const double start = event.preamble ? time + event.lane : time - event.sf_pos;
      entry.superframe = std::llround(start / kSuperframe);
    }
    slips_ += !event.preamble;
    entries_.push_back(entry);
    if (entries_.size() > kListed) return;

    const std::string turn = turn_text(event.turns);
    if (event.preamble)
      checks().info(format("slip unit: the preamble of superframe %lld moved Q of %s by %s, beat at tag %u "
                           "with the start in lane %d, cycle %llu",
                           static_cast<long long>(entry.superframe), pol_name(event.pol), turn.c_str(), event.tag,
                           event.lane, static_cast<unsigned long long>(entry.cycle)));
    else
      checks().info(format("slip unit: slip of %s on %s confirmed in the output beat at tag %u, superframe "
                           "%lld position %d, cycle %llu",
                           turn.c_str(), pol_name(event.pol), event.tag, static_cast<long long>(entry.superframe),
                           event.sf_pos, static_cast<unsigned long long>(entry.cycle)));
  }

  const Dut& dut_;
  const AdcDriver& adc_;
  int id_;
  std::vector<Entry> entries_;
  uint64_t slips_ = 0;
};

}  // namespace mkb
