#pragma once

// build parameters, from the defines of the build
#ifndef MKB_LANES
#define MKB_LANES 4
#endif
#ifndef MKB_NTAPS
#define MKB_NTAPS 15
#endif
#ifndef MKB_GRAD_LANES
#define MKB_GRAD_LANES 4
#endif

namespace mkb::eq {

constexpr int log2_exact(int value) { return value <= 1 ? 0 : 1 + log2_exact(value / 2); }

constexpr int kLanes = MKB_LANES;
constexpr int kNtaps = MKB_NTAPS;
constexpr int kGradLanes = MKB_GRAD_LANES;
constexpr int kPols = 2;
constexpr int kSamples = 2 * kLanes;
constexpr int kBlockLen = 64;
constexpr int kBlockBeats = kBlockLen / kLanes;
// the gradient takes the last GRAD_LANES lanes of each beat
constexpr int kGradFirstLane = kLanes - kGradLanes;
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

constexpr int kSeedDiagonal = 0;
constexpr int kSeedReal = 1;
constexpr int kSeedComplex = 2;

}  // namespace mkb::eq
