// Checks mkb_cordic and mkb_phasor_rom against models written from the
// arithmetic chapter of the specification. Expected values never come from
// the RTL: the CORDIC model is a plain C++ rendering of the documented steps,
// with its own arctangent table, and the phasor check uses std::cos and
// std::sin directly.

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>

#include "Vtb_arith.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr int kCordicConfigs = 6;
constexpr int kInWidth[kCordicConfigs] = {8, 12, 18, 24, 28, 28};
constexpr int kAngleWidth[kCordicConfigs] = {8, 10, 16, 16, 18, 24};
constexpr int kRomConfigs = 9;
constexpr int kRomFirstWidth = 4;
constexpr int kMaxPhaseWidth = 12;
constexpr int kRomLatency = 2;
constexpr int kRandomVectors = 200000;

int64_t floor_shift(int64_t value, int shift) {
  // arithmetic shift that rounds toward minus infinity on every compiler
  return value >= 0 ? value >> shift : -((-value + (int64_t{1} << shift) - 1) >> shift);
}

uint64_t atan_turns32(int i) {
  const long double pi = 3.14159265358979323846264338327950288L;
  const long double turns = std::atan(std::ldexp(1.0L, -i)) / (2.0L * pi);
  return static_cast<uint64_t>(std::floor(turns * std::ldexp(1.0L, 32) + 0.5L));
}

int cordic_latency(int angle_width) { return angle_width + 1; }

uint32_t cordic_model(int64_t x, int64_t y, int angle_width) {
  const int turn_width = angle_width + 4;
  const uint64_t mask = (uint64_t{1} << turn_width) - 1;
  uint64_t z = 0;
  if (x < 0 && y >= 0) {
    const int64_t t = x;
    x = y;
    y = -t;
    z = uint64_t{1} << (turn_width - 2);
  } else if (x < 0) {
    const int64_t t = x;
    x = -y;
    y = t;
    z = uint64_t{3} << (turn_width - 2);
  }
  x *= 4;
  y *= 4;
  z += 8;
  for (int i = 0; i < angle_width; ++i) {
    const int table_shift = 32 - turn_width;
    const uint64_t step = (atan_turns32(i) + (uint64_t{1} << (table_shift - 1))) >> table_shift;
    const int64_t x_shift = floor_shift(x, i);
    const int64_t y_shift = floor_shift(y, i);
    if (y >= 0) {
      x += y_shift;
      y -= x_shift;
      z += step;
    } else {
      x -= y_shift;
      y += x_shift;
      z -= step;
    }
    z &= mask;
  }
  return static_cast<uint32_t>(z >> 4);
}

// Error bound in output LSBs: table rounding, the residual angle after the
// last iteration, the output rounding, and one data LSB lost per iteration in
// each of x and y.
double cordic_bound(int in_width, int angle_width, double magnitude) {
  const double pi = 3.14159265358979323846;
  const double lsb_per_radian = std::ldexp(1.0, angle_width) / (2.0 * pi);
  const double table = angle_width / 32.0;
  const double residual = std::atan(std::ldexp(1.0, -(angle_width - 1))) * lsb_per_radian;
  const double data = angle_width * std::sqrt(2.0) / (4.0 * magnitude) * lsb_per_radian;
  (void)in_width;
  return table + residual + 0.5 + data;
}

struct CordicExpect {
  uint64_t cycle;
  uint32_t angle;
  int64_t x;
  int64_t y;
};

struct RomExpect {
  uint64_t cycle;
  uint32_t phase;
};

int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = uint64_t{1} << (width - 1);
  value &= (sign << 1) - 1;
  return static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign);
}

int16_t field(uint32_t word, int low) {
  return static_cast<int16_t>(sign_extend((word >> low) & 0xfff, 12));
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb_arith>(context.get());
  std::mt19937_64 rng(12345);

  long checks = 0;
  long failures = 0;
  double worst_error[kCordicConfigs] = {};
  std::deque<CordicExpect> cordic_queue[kCordicConfigs];
  std::deque<RomExpect> rom_queue;

  auto report = [&](const char* what) {
    if (failures < 20) std::printf("FAIL %s\n", what);
    ++failures;
  };

  // reset
  top->clk_i = 0;
  top->rst_ni = 0;
  top->valid_i = 0;
  top->x_i = 0;
  top->y_i = 0;
  top->phase_i = 0;
  top->eval();
  for (int i = 0; i < 4; ++i) {
    top->clk_i = 1;
    top->eval();
    top->clk_i = 0;
    top->eval();
  }
  top->rst_ni = 1;
  top->eval();

  // directed cordic inputs, then random ones of every magnitude
  const int64_t full = (int64_t{1} << 27) - 1;
  const int64_t directed[][2] = {
      {0, 0},     {1, 0},     {0, 1},      {-1, 0},      {0, -1},     {1, 1},
      {-1, -1},   {-1, 1},    {1, -1},     {full, 0},    {0, full},   {-full - 1, 0},
      {0, -full - 1}, {-full - 1, -full - 1}, {full, full}, {-full - 1, full}, {full, -full - 1},
      {-full, 1}, {-full, -1}, {5, -3},    {-7, 2}};
  const int directed_count = sizeof(directed) / sizeof(directed[0]);
  const int cycles = directed_count + kRandomVectors + 64;
  const int rom_points = 1 << kMaxPhaseWidth;

  for (uint64_t cycle = 0; cycle < static_cast<uint64_t>(cycles); ++cycle) {
    // stimulus for this cycle
    int64_t x = 0;
    int64_t y = 0;
    bool valid = false;
    if (cycle < static_cast<uint64_t>(directed_count)) {
      x = directed[cycle][0];
      y = directed[cycle][1];
      valid = true;
    } else if (cycle < static_cast<uint64_t>(directed_count + kRandomVectors)) {
      const int width = 1 + static_cast<int>(rng() % 28);
      x = sign_extend(rng(), width);
      y = sign_extend(rng(), width);
      valid = (rng() % 8) != 0;
    }
    const uint32_t phase = static_cast<uint32_t>(cycle % rom_points);

    top->valid_i = valid;
    top->x_i = static_cast<uint32_t>(x) & 0x0fffffff;
    top->y_i = static_cast<uint32_t>(y) & 0x0fffffff;
    top->phase_i = phase;

    if (valid) {
      for (int c = 0; c < kCordicConfigs; ++c) {
        // each instance sees the low IN_W bits of the shared input
        const int64_t cx = sign_extend(static_cast<uint64_t>(x), kInWidth[c]);
        const int64_t cy = sign_extend(static_cast<uint64_t>(y), kInWidth[c]);
        cordic_queue[c].push_back({cycle + cordic_latency(kAngleWidth[c]),
                                   cordic_model(cx, cy, kAngleWidth[c]), cx, cy});
      }
    }
    rom_queue.push_back({cycle + kRomLatency, phase});

    top->clk_i = 1;
    top->eval();
    top->clk_i = 0;
    top->eval();

    // outputs seen during cycle + 1
    const uint64_t now = cycle + 1;
    for (int c = 0; c < kCordicConfigs; ++c) {
      const bool due = !cordic_queue[c].empty() && cordic_queue[c].front().cycle == now;
      const bool out_valid = (top->cordic_valid_o >> c) & 1;
      ++checks;
      if (due != out_valid) {
        char text[128];
        std::snprintf(text, sizeof text, "cordic %d valid_o=%d expected %d at cycle %lu", c,
                      out_valid, due, static_cast<unsigned long>(now));
        report(text);
      }
      if (!due) continue;
      const CordicExpect expect = cordic_queue[c].front();
      cordic_queue[c].pop_front();
      const uint32_t angle = top->cordic_angle_o[c];
      ++checks;
      if (angle != expect.angle) {
        char text[160];
        std::snprintf(text, sizeof text, "cordic %d x=%ld y=%ld angle=%u model=%u", c,
                      static_cast<long>(expect.x), static_cast<long>(expect.y), angle,
                      expect.angle);
        report(text);
      }
      const double magnitude = std::hypot(static_cast<double>(expect.x),
                                          static_cast<double>(expect.y));
      if (magnitude >= 16.0) {
        const double pi = 3.14159265358979323846;
        const double scale = std::ldexp(1.0, kAngleWidth[c]);
        double exact = std::atan2(static_cast<double>(expect.y), static_cast<double>(expect.x)) /
                       (2.0 * pi) * scale;
        double error = std::remainder(angle - exact, scale);
        error = std::fabs(error);
        if (error > worst_error[c] && magnitude >= std::ldexp(1.0, kInWidth[c] - 2))
          worst_error[c] = error;
        ++checks;
        if (error > cordic_bound(kInWidth[c], kAngleWidth[c], magnitude)) {
          char text[160];
          std::snprintf(text, sizeof text, "cordic %d x=%ld y=%ld error %.3f LSB over bound", c,
                        static_cast<long>(expect.x), static_cast<long>(expect.y), error);
          report(text);
        }
      }
    }

    while (!rom_queue.empty() && rom_queue.front().cycle == now) {
      const RomExpect expect = rom_queue.front();
      rom_queue.pop_front();
      for (int r = 0; r < kRomConfigs; ++r) {
        const int width = kRomFirstWidth + r;
        const uint32_t p = expect.phase >> (kMaxPhaseWidth - width);
        const double pi = 3.14159265358979323846;
        const double angle = 2.0 * pi * p / static_cast<double>(1 << width);
        const int re = static_cast<int>(std::floor(1024.0 * std::cos(angle) + 0.5));
        const int im = static_cast<int>(std::floor(1024.0 * std::sin(angle) + 0.5));
        const uint32_t word = top->phasor_o[r];
        const int got_re = field(word, 12);
        const int got_im = field(word, 0);
        ++checks;
        if (got_re != re || got_im != im) {
          char text[160];
          std::snprintf(text, sizeof text, "rom PHASE_W=%d phase=%u got (%d,%d) expected (%d,%d)",
                        width, p, got_re, got_im, re, im);
          report(text);
        }
      }
    }
  }

  for (int c = 0; c < kCordicConfigs; ++c) {
    ++checks;
    if (!cordic_queue[c].empty()) report("cordic results missing at the end");
    std::printf("cordic IN_W=%d ANGLE_W=%d worst error %.3f LSB for |v| >= 2^(IN_W-2)\n",
                kInWidth[c], kAngleWidth[c], worst_error[c]);
  }
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  std::printf("%ld checks\n", checks);
  std::printf("%ld passed, %ld failed\n", checks - failures, failures);
  std::printf("%s test-arith\n", failures == 0 ? "PASS" : "FAIL");
  return failures == 0 ? EXIT_SUCCESS : EXIT_FAILURE;
}
