#ifndef EQ_ADAPT_LAYOUT_H
#define EQ_ADAPT_LAYOUT_H

#include "eq_params.h"

namespace mkb::eq {

// bit layout of the package types at the ports

// meta_t, from the last field up
namespace meta {
constexpr int kPilot = 0;
constexpr int kPreamble = kLanes;
constexpr int kSfStart = 2 * kLanes;
constexpr int kSfPos = 3 * kLanes;
constexpr int kLockLost = kSfPos + 13;
constexpr int kFramed = kLockLost + 1;
constexpr int kQuadrant = kFramed + 1;
constexpr int kNcoStep = kQuadrant + 4;
constexpr int kNcoPhase = kNcoStep + 20;
constexpr int kTag = kNcoPhase + 20;
constexpr int kStop = kTag + 32;
constexpr int kRestart = kStop + 1;
constexpr int kValid = kRestart + 1;
constexpr int kModulation = kValid + 1;
constexpr int kWidth = kModulation + 1;
}  // namespace meta

// sample_beat_t [pol][sample], sample_t {re, im}
constexpr int sample_lsb(int pol, int sample) { return (pol * kSamples + sample) * 2 * kSampleW; }
constexpr int kSampleBeatW = kPols * kSamples * 2 * kSampleW;

// sym_beat_t [pol][lane], sym_t {re, im}
constexpr int sym_lsb(int pol, int lane) { return (pol * kLanes + lane) * 2 * kSymW; }
constexpr int kSymBeatW = kPols * kLanes * 2 * kSymW;

// decision_beat_t [pol][lane], four bits each
constexpr int decision_lsb(int pol, int lane) { return (pol * kLanes + lane) * 4; }
constexpr int kDecisionBeatW = kPols * kLanes * 4;

// phasor_beat_t [pol][lane], phasor_t {re, im}
constexpr int kPhasorW = 12;
constexpr int phasor_lsb(int pol, int lane) { return (pol * kLanes + lane) * 2 * kPhasorW; }
constexpr int kPhasorBeatW = kPols * kLanes * 2 * kPhasorW;

// coef_bank_t [filter][tap], coef_t {re, im}
constexpr int coef_lsb(int filter, int tap) { return (filter * kNtaps + tap) * 2 * kCoefW; }
constexpr int kCoefBankW = 4 * kNtaps * 2 * kCoefW;

// adapt_cfg_t
namespace cfg {
constexpr int kBypass = 0;
constexpr int kSingularEnable = 1;
constexpr int kSingularThreshold = 2;
constexpr int kOuter = 18;
constexpr int kMiddle = 34;
constexpr int kInner = 50;
constexpr int kCma = 66;
constexpr int kLeakShift = 82;
constexpr int kMu = 87;
constexpr int kMuDd = 103;
constexpr int kWidth = 119;
}  // namespace cfg

// acq_cmd_t
namespace cmd {
constexpr int kFoeRestart = 0;
constexpr int kLocked = 1;
constexpr int kCprJointAllowed = 2;
constexpr int kFrameSearch = 3;
constexpr int kFoeFreeze = 4;
constexpr int kSwapRows = 5;
constexpr int kReseed = 6;
constexpr int kMode = 7;
constexpr int kFreeze = 9;
constexpr int kShiftSeed = 15;
constexpr int kSeedRestart = 16;
constexpr int kSeedEstimate = 17;
constexpr int kSeedOrientation = 18;
constexpr int kWidth = 20;
}  // namespace cmd

// adapt_status_t
namespace status {
constexpr int kErrorPower = 0;
constexpr int kBankSwap = 16;
constexpr int kSingular = 17;
constexpr int kWidth = 18;
}  // namespace status

}  // namespace mkb::eq

#endif
