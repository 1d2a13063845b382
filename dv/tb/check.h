#pragma once

#include <cstdint>
#include <cstdio>
#include <string>

namespace mkb {

// failures of one test run; the first few are printed as they happen
class Checks {
 public:
  void fail(uint64_t cycle, const std::string& where, const std::string& what) {
    if (errors_ < kPrinted)
      std::printf("ERROR cycle %llu %s: %s\n", static_cast<unsigned long long>(cycle), where.c_str(), what.c_str());
    if (errors_ == 0) first_ = where + ": " + what;
    ++errors_;
  }

  void info(const std::string& text) const { std::printf("note: %s\n", text.c_str()); }

  int errors() const { return errors_; }
  const std::string& first() const { return first_; }

 private:
  static constexpr int kPrinted = 20;
  int errors_ = 0;
  std::string first_;
};

Checks& checks();

// Beats at the stream port of a run on the RTL, where every unit tap is
// bound. A netlist keeps only the stream tap, so there the unit taps are
// not held to it.
struct StreamTraffic {
  bool rtl = false;
  uint64_t beats = 0;
};

StreamTraffic& stream_traffic();

// fails a tap summary that compared no beat although its unit's input
// carried beats or the stream port did
void require_compared(uint64_t cycle, const std::string& tap, uint64_t input_beats, uint64_t compared);

// level of the optional event trace, from +trace=N (0 prints nothing)
int trace_level();
void set_trace_level(int level);
void trace(uint64_t cycle, const std::string& where, const std::string& what);

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));

}  // namespace mkb
