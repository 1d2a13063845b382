#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "bench.h"

namespace mkb {

class CorrectionWindows;

// acquisition must lock within 2^17 symbols, and output starts with the next
// superframe, so the first beat is due one superframe and the pipeline later.
constexpr uint64_t kLockCycles = (1u << 17) / kLanes;
constexpr uint64_t kFrameCycles = kSuperframe / kLanes;
constexpr uint64_t kFirstBeatCycles = kLockCycles + 2 * kFrameCycles;

// settings take effect through the carrier recovery's table recompute, so the
// ADC starts after it has certainly finished.
constexpr uint64_t kSettleCycles = 512;

// reset, the register writes and the settle time come before the first ADC
// beat. They take the same clocks at every build, so a watchdog sized in
// superframes adds them to stay clear of the lock limit at 64 lanes.
constexpr uint64_t kStartCycles = kSettleCycles + 256;

// end-to-end allowance over the erfc curve, not the SNR-penalty target
constexpr double kMarginDb = 1.5;

// Gray-coded BER over AWGN at symbol SNR Es/N0
double ber_theory(Modulation modulation, double snr_db);
const char* name_of(Modulation modulation);

ChannelConfig traffic_channel(Modulation modulation, uint64_t seed);
// the traffic channel without phase noise, I/Q imbalance and DC
ChannelConfig plain_channel(Modulation modulation, uint64_t seed);
bool start_traffic(Bench& bench, Modulation modulation);
bool await_first_beat(Bench& bench);
bool await_frames(Bench& bench, uint64_t count);

// with slip windows the limit applies to the bits outside them
void check_ber(Bench& bench, Modulation modulation, double snr_db, uint64_t min_bits,
               CorrectionWindows* windows = nullptr);
uint64_t frame_bits(Modulation modulation);
void check_clean_stream(Bench& bench);

// runs until a superframe that starts after the given tag has begun, then
// counts bits from there.
bool await_frame_after(Bench& bench, uint64_t tag, const std::string& what);

// gaps in adc_valid_i, or all-zero spans, of the given lengths in cycles, each
// in mid-superframe
void discontinuity(const RunOptions& options, const std::vector<uint64_t>& lengths, bool zero,
                   Modulation modulation = Modulation::qam16);

}  // namespace mkb
