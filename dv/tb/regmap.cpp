#include "regmap.h"

#include <cstring>

#include "check.h"

namespace mkb {

namespace {

// build column of the reset tables: test, small, large
int build_column() { return kLanes == 4 ? 0 : (kLanes == 16 ? 1 : 2); }

uint32_t per_build(uint32_t test, uint32_t small, uint32_t large) {
  const uint32_t values[] = {test, small, large};
  return values[build_column()];
}

}  // namespace

std::shared_ptr<ApbTransfer> program_modulation(Bench& bench, Modulation modulation) {
  if (modulation == Modulation::qam16) bench.apb.write(MKB_ADAPT_CMA_RADIUS, kQam16CmaRadius);
  return bench.apb.write(MKB_MODULATION, modulation == Modulation::qam16 ? MKB_MODULATION_QAM16 : 0);
}

std::shared_ptr<ApbTransfer> set_datapath_reset(Bench& bench, bool asserted) {
  return bench.apb.write(MKB_CTRL, asserted ? MKB_CTRL_SRST : 0);
}

std::vector<RegisterValue> reset_values() {
  // counters have no reset value in the register chapter; rst_ni clearing
  // them to 0 is the literal reading of "rst_ni clears every unit"
  return {
      {"ID", MKB_ID, per_build(0x040f0401, 0x10091001, 0x100f4001)},
      {"CTRL", MKB_CTRL, 0},
      // loss of signal is 1 from the reset on, so LOS is set from the third
      // clock after it
      {"STATUS", MKB_STATUS, 0, ~MKB_ST_LOS},
      {"IRQ_ENABLE", MKB_IRQ_ENABLE, 0},
      {"CNT_SLIP_X", MKB_CNT_SLIP_X, 0},
      {"CNT_SLIP_Y", MKB_CNT_SLIP_Y, 0},
      {"CNT_PILOT_ERRORS_X", MKB_CNT_PILOT_ERRORS_X, 0},
      {"CNT_PILOT_ERRORS_Y", MKB_CNT_PILOT_ERRORS_Y, 0},
      {"CNT_DROPPED_SF", MKB_CNT_DROPPED_SF, 0},
      {"CNT_ABORTS", MKB_CNT_ABORTS, 0},
      {"CNT_OVERFLOWS", MKB_CNT_OVERFLOWS, 0},
      {"CNT_PREAMBLE_MISSES", MKB_CNT_PREAMBLE_MISSES, 0},
      {"CNT_LOCK_LOSSES", MKB_CNT_LOCK_LOSSES, 0},
      {"CNT_RELOCKS", MKB_CNT_RELOCKS, 0},
      {"CNT_TIMEOUTS", MKB_CNT_TIMEOUTS, 0},
      {"CNT_SINGULAR", MKB_CNT_SINGULAR, 0},
      {"CNT_GUARD_LIMIT", MKB_CNT_GUARD_LIMIT, 0},
      {"CNT_RETURN_LIMIT", MKB_CNT_RETURN_LIMIT, 0},
      {"CNT_EARLY_LOSSES", MKB_CNT_EARLY_LOSSES, 0},
      {"MODULATION", MKB_MODULATION, 0},
      {"INGRESS_DELAY", MKB_INGRESS_DELAY, 0},
      {"INGRESS_FRAC", MKB_INGRESS_FRAC, 0},
      {"INGRESS_LOOP", MKB_INGRESS_LOOP, per_build(0x0008090a, 0x00060908, 0x00060906)},
      {"INGRESS_AGC_TARGET", MKB_INGRESS_AGC_TARGET, 32768},
      {"INGRESS_LOS_THRESHOLD", MKB_INGRESS_LOS_THRESHOLD, per_build(0x02460040, 0x02440040, 0x02420040)},
      {"TED_GAIN", MKB_TED_GAIN, per_build(0x0d04, 0x0f07, 0x130b)},
      {"TED_LOCK_ERROR", MKB_TED_LOCK_ERROR, 2048},
      {"TED_LOCK_DRIFT", MKB_TED_LOCK_DRIFT, per_build(16384, 8192, 2048)},
      {"TED_LOCK_WINDOW", MKB_TED_LOCK_WINDOW, per_build(1024, 512, 256)},
      {"ADAPT_MU", MKB_ADAPT_MU, per_build(0x04000400, 0x02000200, 0x02000400)},
      {"ADAPT_LEAK", MKB_ADAPT_LEAK, 0},
      {"ADAPT_BYPASS", MKB_ADAPT_BYPASS, 0},
      {"ADAPT_CMA_RADIUS", MKB_ADAPT_CMA_RADIUS, 256},
      {"ADAPT_RDE_INNER", MKB_ADAPT_RDE_INNER, 51},
      {"ADAPT_RDE_MIDDLE", MKB_ADAPT_RDE_MIDDLE, 256},
      {"ADAPT_RDE_OUTER", MKB_ADAPT_RDE_OUTER, 461},
      {"ADAPT_SINGULAR", MKB_ADAPT_SINGULAR, 0x00010400},
      {"FOE_LEAK", MKB_FOE_LEAK, per_build(12, 10, 8)},
      {"FOE_RING_INNER", MKB_FOE_RING_INNER, 0x08610000},
      {"FOE_RING_OUTER", MKB_FOE_RING_OUTER, 0xffff15ef},
      {"FOE_STEP", MKB_FOE_STEP, 0},
      {"CPR_ALPHA", MKB_CPR_ALPHA, 0x7333},
      {"CPR_WINDOW", MKB_CPR_WINDOW, 10},
      {"CPR_FLOOR", MKB_CPR_FLOOR, 0},
      {"CPR_RELATIVE_LEAK", MKB_CPR_RELATIVE_LEAK, 4},
      {"FRAME_THRESHOLD", MKB_FRAME_THRESHOLD, 0x00022130},
      {"SLIP_ENABLE", MKB_SLIP_ENABLE, 1},
      {"DEMAP_CTRL", MKB_DEMAP_CTRL, 1},
      {"DEMAP_SCALE", MKB_DEMAP_SCALE, 0x0a000a00},
      {"MONITOR_WINDOW", MKB_MONITOR_WINDOW, 12},
      {"MONITOR_LIMITS", MKB_MONITOR_LIMITS, 0xffff0000},
      {"ACQ_CTRL", MKB_ACQ_CTRL, 0},
      {"ACQ_TIMEOUT_TIMING", MKB_ACQ_TIMEOUT_TIMING, per_build(8192, 4096, 2048)},
      {"ACQ_TIMEOUT_CMA", MKB_ACQ_TIMEOUT_CMA, per_build(2048, 512, 128)},
      {"ACQ_TIMEOUT_FOE", MKB_ACQ_TIMEOUT_FOE, per_build(12288, 3072, 768)},
      {"ACQ_TIMEOUT_RDE", MKB_ACQ_TIMEOUT_RDE, per_build(2048, 512, 128)},
      {"ACQ_TIMEOUT_FRAME", MKB_ACQ_TIMEOUT_FRAME, per_build(6240, 1560, 520)},
      {"ACQ_TIMEOUT_DD", MKB_ACQ_TIMEOUT_DD, per_build(2400, 784, 650)},
      {"ACQ_CMA_BLOCKS", MKB_ACQ_CMA_BLOCKS, 64},
      {"ACQ_FOE_BLOCKS", MKB_ACQ_FOE_BLOCKS, 384},
      {"ACQ_RDE_BLOCKS", MKB_ACQ_RDE_BLOCKS, 64},
      {"ACQ_DD_BLOCKS", MKB_ACQ_DD_BLOCKS, per_build(64, 64, 192)},
      {"ACQ_PILOT_LIMIT", MKB_ACQ_PILOT_LIMIT, 100},
      {"ACQ_PILOT_WINDOW", MKB_ACQ_PILOT_WINDOW, 8},
      {"ACQ_GUARD", MKB_ACQ_GUARD, 8},
      {"ACQ_RETURNS", MKB_ACQ_RETURNS, 4},
      {"CAPTURE_CTRL", MKB_CAPTURE_CTRL, 0x101},
      {"CAPTURE_ADDR", MKB_CAPTURE_ADDR, 0},
  };
}

RegisterValue reset_value(const char* name) {
  for (const RegisterValue& entry : reset_values())
    if (std::strcmp(entry.name, name) == 0) return entry;
  checks().fail(0, "regmap", format("no reset value for %s", name));
  return {name, 0xfff, 0};
}

void check_read(const ApbTransfer& read, const RegisterValue& expected, const std::string& when) {
  if (!read.done) {
    checks().fail(read.end_cycle, "apb", format("read of %s %s not completed", expected.name, when.c_str()));
    return;
  }
  if (read.error || ((read.read_data ^ expected.value) & expected.mask) != 0)
    checks().fail(read.end_cycle, "apb",
                  format("%s %s reads 0x%08x%s, expected 0x%08x under mask 0x%08x", expected.name, when.c_str(),
                         read.read_data, read.error ? " with PSLVERR" : "", expected.value, expected.mask));
}

bool check_registers(Bench& bench, const std::vector<RegisterValue>& expected, const std::string& when) {
  std::vector<std::shared_ptr<ApbTransfer>> reads;
  for (const RegisterValue& entry : expected) reads.push_back(bench.apb.read(entry.address));
  if (!bench.complete(reads.back())) return false;
  const int before = checks().errors();
  for (size_t i = 0; i < reads.size(); ++i) check_read(*reads[i], expected[i], when);
  checks().info(format("%zu registers read %s, %d differ", reads.size(), when.c_str(), checks().errors() - before));
  return true;
}

}  // namespace mkb
