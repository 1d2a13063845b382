#ifndef EQ_ADAPT_LAYOUT_H
#define EQ_ADAPT_LAYOUT_H

// Build parameters and the bit layout of the package types at the ports.

#ifndef MKB_LANES
#define MKB_LANES 4
#endif
#ifndef MKB_NTAPS
#define MKB_NTAPS 15
#endif
#ifndef MKB_GRAD_LANES
#define MKB_GRAD_LANES 4
#endif

constexpr int log2_exact(int value) { return value <= 1 ? 0 : 1 + log2_exact(value / 2); }

constexpr int kLanes = MKB_LANES;
constexpr int kNtaps = MKB_NTAPS;
constexpr int kGradLanes = MKB_GRAD_LANES;
constexpr int kPols = 2;
constexpr int kSamples = 2 * kLanes;
constexpr int kBlockLen = 64;
constexpr int kBlockBeats = kBlockLen / kLanes;
constexpr int kGradStride = kLanes / kGradLanes;
constexpr int kGradPerBlock = kGradLanes * kBlockBeats;
constexpr int kLogGradLanes = log2_exact(kGradLanes);
constexpr int kLog4GradLanes = log2_exact(4 * kGradLanes);
constexpr int kCentreOffset = ((kNtaps - 1) / 2) % 2;
constexpr int kCentreTap = (kNtaps - 1) / 2;
constexpr int kEqLatency = 9;

constexpr int kSampleW = 10;
constexpr int kSymW = 12;
constexpr int kCoefW = 10;

constexpr int kModeCma = 0;
constexpr int kModeRde = 1;
constexpr int kModeDd = 2;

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
constexpr int kWidth = kValid + 1;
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
constexpr int kSingularThreshold = 1;
constexpr int kOuter = 17;
constexpr int kMiddle = 33;
constexpr int kInner = 49;
constexpr int kCma = 65;
constexpr int kLeakShift = 81;
constexpr int kMu = 86;
constexpr int kWidth = 102;
}  // namespace cfg

// acq_cmd_t
namespace cmd {
constexpr int kLocked = 0;
constexpr int kCprJointAllowed = 1;
constexpr int kFrameSearch = 2;
constexpr int kFoeFreeze = 3;
constexpr int kSwapRows = 4;
constexpr int kReseed = 5;
constexpr int kMode = 6;
constexpr int kFreeze = 8;
constexpr int kWidth = 13;
}  // namespace cmd

// adapt_status_t
namespace status {
constexpr int kErrorPower = 0;
constexpr int kBankSwap = 16;
constexpr int kSingular = 17;
constexpr int kWidth = 18;
}  // namespace status

#endif
