#include "scoreboard.h"

#include <cmath>

#include "check.h"

namespace mkb {

void Scoreboard::add(const OutputBeat& beat) {
  if (beat.closing) return;
  if (beat.lock_lost) {
    ++skipped_;
    return;
  }

  // transmitted superframe of this output superframe
  if (beat.frame_tag != cached_frame_tag_) {
    double time = 0.0;
    if (beat.frame_tag < 0 || !adc_.tx_time(static_cast<uint64_t>(beat.frame_tag), time)) {
      checks().fail(beat.cycle, "scoreboard",
                    format("superframe start tag %lld was never taken from the ADC",
                           static_cast<long long>(beat.frame_tag)));
      ++skipped_;
      return;
    }
    cached_frame_tag_ = beat.frame_tag;
    cached_superframe_ = std::llround(time / kSuperframe);
    if (first_superframe_ < 0) first_superframe_ = cached_superframe_;
    last_superframe_ = cached_superframe_;
  }

  const int bps = bits_per_symbol(beat.modulation);
  const int per_beat = kLlrsPerBeat / (kPols * bps);
  const bool sent_alike = adc_.transmitter().modulation(cached_superframe_) == beat.modulation;
  if (!sent_alike) ++foreign_;
  for (int s = 0; s < per_beat; ++s) {
    const int j = beat.index * per_beat + s;
    if (j >= kPayload) {
      checks().fail(beat.cycle, "scoreboard", format("payload symbol %d beyond the superframe", j));
      return;
    }
    const int64_t symbol = cached_superframe_ * kSuperframe + payload_position(j);
    int symbol_errors = 0;
    for (int pol = 0; pol < kPols; ++pol) {
      const unsigned word = adc_.transmitter().payload_word(cached_superframe_, pol, j);
      int pol_errors = 0;
      for (int b = 0; b < bps; ++b) {
        const int llr = beat.llr[(s * kPols + pol) * bps + b];
        if (llr == 0 && zero_llrs_++ == 0)
          checks().fail(beat.cycle, "scoreboard", format("zero LLR in the beat at tag %u", beat.tag));
        if (!sent_alike) continue;
        const unsigned decided = llr < 0 ? 1 : 0;
        ++bits_;
        if (decided != ((word >> b) & 1)) {
          ++errors_;
          ++pol_errors;
        }
      }
      symbol_errors += pol_errors;
      if (!sent_alike) continue;
      if (polarization_listener_) polarization_listener_(symbol, pol, pol_errors);
    }
    if (sent_alike && symbol_listener_) symbol_listener_(symbol, symbol_errors);
  }
}

}  // namespace mkb
