#include "check.h"

#include <cstdarg>
#include <vector>

namespace mkb {

Checks& checks() {
  static Checks instance;
  return instance;
}

StreamTraffic& stream_traffic() {
  static StreamTraffic instance;
  return instance;
}

void require_compared(uint64_t cycle, const std::string& tap, uint64_t input_beats, uint64_t compared) {
  if (compared > 0) return;
  const StreamTraffic& traffic = stream_traffic();
  if (input_beats > 0)
    checks().fail(cycle, tap,
                  format("%llu beats at the unit's input, but no beat was compared",
                         static_cast<unsigned long long>(input_beats)));
  else if (traffic.rtl && traffic.beats > 0)
    checks().fail(cycle, tap,
                  format("%llu beats at the stream port, but no beat was compared",
                         static_cast<unsigned long long>(traffic.beats)));
}

namespace {

int trace_setting = 0;

}  // namespace

int trace_level() { return trace_setting; }

void set_trace_level(int level) { trace_setting = level; }

void trace(uint64_t cycle, const std::string& where, const std::string& what) {
  std::printf("trace cycle %llu %s: %s\n", static_cast<unsigned long long>(cycle), where.c_str(), what.c_str());
}

std::string format(const char* pattern, ...) {
  va_list args;
  va_start(args, pattern);
  va_list copy;
  va_copy(copy, args);
  const int length = std::vsnprintf(nullptr, 0, pattern, copy);
  va_end(copy);
  std::vector<char> buffer(static_cast<size_t>(length) + 1);
  std::vsnprintf(buffer.data(), buffer.size(), pattern, args);
  va_end(args);
  return std::string(buffer.data(), static_cast<size_t>(length));
}

}  // namespace mkb
