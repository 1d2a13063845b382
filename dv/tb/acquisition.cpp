#include "acquisition.h"

#include <algorithm>
#include <cmath>

#include "../../sw/mkb_regs.h"
#include "check.h"
#include "regmap.h"
#include "traffic.h"

namespace mkb {

namespace {

// delays that line every rail up with the latest
std::array<double, kRails> deskew_delays(const std::array<double, kRails>& skew) {
  const double latest = *std::max_element(skew.begin(), skew.end());
  std::array<double, kRails> delays{};
  for (int r = 0; r < kRails; ++r) delays[r] = latest - skew[r];
  return delays;
}

}  // namespace

bool program_case(Bench& bench, const ChannelConfig& channel, const CaseSettings& settings) {
  uint32_t integer = 0;
  uint32_t fraction = 0;
  const auto delays = deskew_delays(channel.skew);
  for (int r = 0; r < kRails; ++r) {
    auto whole = static_cast<uint32_t>(std::floor(delays[r]));
    auto part = static_cast<uint32_t>(std::lround((delays[r] - whole) * 256.0));
    if (part == 256) {
      ++whole;
      part = 0;
    }
    integer |= std::min<uint32_t>(whole, MKB_DELAY_MAX) << (8 * r);
    fraction |= part << (8 * r);
  }
  std::vector<std::shared_ptr<ApbTransfer>> writes;
  writes.push_back(bench.apb.write(MKB_INGRESS_DELAY, integer));
  writes.push_back(bench.apb.write(MKB_INGRESS_FRAC, fraction));
  if (settings.dd_blocks) writes.push_back(bench.apb.write(MKB_ACQ_DD_BLOCKS, settings.dd_blocks));
  if (settings.joint)
    writes.push_back(bench.apb.write(MKB_CPR_WINDOW, reset_value("CPR_WINDOW").value | MKB_CPR_JOINT));
  if (settings.adapt_singular >= 0)
    writes.push_back(bench.apb.write(MKB_ADAPT_SINGULAR, static_cast<uint32_t>(settings.adapt_singular)));
  writes.push_back(program_modulation(bench, settings.modulation));
  for (const auto& write : writes) {
    if (!bench.complete(write)) return false;
    if (write->error) {
      checks().fail(write->end_cycle, "apb", format("the write of 0x%08x to 0x%03x was refused", write->data, write->address));
      return false;
    }
  }
  return true;
}

bool start_case(Bench& bench, const ChannelConfig& channel, const CaseSettings& settings) {
  if (!bench.run_until([&] { return !bench.reset.active(); }, 4 * Bench::kResetCycles, "rst_ni never released"))
    return false;
  if (!program_case(bench, channel, settings)) return false;
  bench.run(kSettleCycles);
  bench.adc.enable(true);
  return true;
}

bool read_register(Bench& bench, uint32_t address, uint32_t& value) {
  const auto read = bench.apb.read(address);
  if (!bench.complete(read)) return false;
  if (read->error) checks().fail(read->end_cycle, "apb", format("read of 0x%03x got PSLVERR", address));
  value = read->read_data;
  return true;
}

bool write_register(Bench& bench, uint32_t address, uint32_t value) {
  const auto write = bench.apb.write(address, value);
  if (!bench.complete(write)) return false;
  if (write->error) {
    checks().fail(write->end_cycle, "apb", format("the write of 0x%08x to 0x%03x was refused", value, address));
    return false;
  }
  return true;
}

bool StatusWatch::await(uint32_t bits, uint64_t budget, const std::string& what) {
  status_ = 0;
  if (bits != enabled_) {
    const auto enable = bench_.apb.write(MKB_IRQ_ENABLE, bits);
    if (!bench_.complete(enable)) return false;
    enabled_ = bits;
  }
  auto& top = bench_.dut.top();
  if (what.empty()) {
    for (uint64_t i = 0; i < budget && bench_.running() && !top.irq_o; ++i) bench_.step();
    if (!top.irq_o) return false;
  } else if (!bench_.run_until([&] { return top.irq_o != 0; }, budget, what)) {
    return false;
  }
  cycle_ = bench_.dut.cycle();
  const auto read = bench_.apb.read(MKB_STATUS);
  if (!bench_.complete(read)) return false;
  read_ = *read;
  status_ = read->read_data;
  if (read->error) checks().fail(read->end_cycle, "apb", "STATUS read got PSLVERR");
  const auto clear = bench_.apb.write(MKB_STATUS, status_ & bits);
  return bench_.complete(clear) && (status_ & bits) != 0;
}

FrameLog::FrameLog(Bench& bench) {
  bench.sink.on_beat([this, &bench](const OutputBeat& beat) {
    bench.score.add(beat);
    if (!open_ && beat.closing) return;
    if (!open_) {
      current_ = OutputFrame{};
      current_.first_cycle = beat.cycle;
      current_.tag = beat.frame_tag;
      open_ = true;
    }
    current_.last_cycle = beat.cycle;
    current_.lock_lost = beat.lock_lost;
    if (beat.last) {
      current_.complete = !beat.closing;
      frames_.push_back(current_);
      open_ = false;
    }
  });
}

int64_t await_lock(Bench& bench, StatusWatch& watch, uint64_t budget) {
  const uint64_t start = bench.dut.cycle();
  if (!watch.await(MKB_ST_LOCKED, budget, "no lock within the budget")) return -1;
  return static_cast<int64_t>(watch.cycle() - start) * kLanes;
}

bool capture_equalizer(Bench& bench, std::vector<std::array<cplx, kPols>>& symbols) {
  constexpr uint64_t kFillCycles = 2 * MKB_CAPTURE_SYMBOLS / kLanes + 64;
  bench.apb.write(MKB_CAPTURE_CTRL, MKB_CAPTURE_ENABLE | MKB_CAPTURE_TRIG_SOFTWARE);
  bench.apb.write(MKB_CAPTURE_CMD, MKB_CAPTURE_CMD_ARM);
  bench.apb.read(MKB_CAPTURE_STATUS);
  const auto trigger = bench.apb.write(MKB_CAPTURE_CMD, MKB_CAPTURE_CMD_TRIGGER);
  if (!bench.complete(trigger)) return false;

  uint32_t status = 0;
  for (uint64_t waited = 0; !(status & MKB_CAPTURE_DONE); waited += 64) {
    if (waited > kFillCycles) {
      checks().fail(bench.dut.cycle(), "capture", format("capture not done, CAPTURE_STATUS 0x%x", status));
      return false;
    }
    bench.run(64);
    if (!read_register(bench, MKB_CAPTURE_STATUS, status)) return false;
  }

  const auto rewind = bench.apb.write(MKB_CAPTURE_ADDR, 0);
  std::vector<std::shared_ptr<ApbTransfer>> reads;
  for (uint32_t i = 0; i < MKB_CAPTURE_SYMBOLS; ++i) reads.push_back(bench.apb.read(MKB_CAPTURE_DATA));
  if (!bench.complete(rewind)) return false;
  for (const auto& read : reads)
    if (!bench.complete(read)) return false;
  const auto component = [](uint32_t word, int byte) {
    return static_cast<double>(static_cast<int8_t>((word >> (8 * byte)) & 0xff)) / 64.0;
  };
  symbols.clear();
  for (const auto& read : reads) {
    if (read->error) {
      checks().fail(read->end_cycle, "capture", "CAPTURE_DATA read got PSLVERR");
      return false;
    }
    const uint32_t word = read->read_data;
    symbols.push_back({cplx(component(word, 0), component(word, 1)), cplx(component(word, 2), component(word, 3))});
  }
  return true;
}

double output_correlation(const std::vector<std::array<cplx, kPols>>& symbols) {
  constexpr int kDelays = 8;
  const int count = static_cast<int>(symbols.size());
  double best = 0.0;
  for (int delay = -kDelays; delay <= kDelays; ++delay) {
    cplx cross = 0.0;
    double power_x = 0.0;
    double power_y = 0.0;
    for (int n = kDelays; n < count - kDelays; ++n) {
      const cplx& x = symbols[n][0];
      const cplx& y = symbols[n + delay][1];
      cross += x * std::conj(y);
      power_x += std::norm(x);
      power_y += std::norm(y);
    }
    if (power_x > 0.0 && power_y > 0.0) best = std::max(best, std::abs(cross) / std::sqrt(power_x * power_y));
  }
  return best;
}

bool await_state(Bench& bench, uint32_t state, uint64_t budget) {
  const uint64_t until = bench.dut.cycle() + budget;
  while (bench.running() && bench.dut.cycle() < until) {
    uint32_t value = 0;
    if (!read_register(bench, MKB_STATE, value)) return false;
    if (MKB_STATE_ACQ(value) == state) return true;
    bench.run(16);
  }
  return false;
}

double median(std::vector<double> values) {
  if (values.empty()) return 0.0;
  std::sort(values.begin(), values.end());
  const size_t middle = values.size() / 2;
  return values.size() % 2 ? values[middle] : 0.5 * (values[middle - 1] + values[middle]);
}

std::string seed_orientation_text(const Channel& channel) {
  const auto& jones = channel.jones();
  const cplx rows[3][kPols] = {{1.0, 0.0}, {M_SQRT1_2, -M_SQRT1_2}, {M_SQRT1_2, cplx(0.0, -M_SQRT1_2)}};
  std::string text = "seed orientation: X split";
  int best = 0;
  double furthest = -1.0;
  for (int row = 0; row < 3; ++row) {
    const cplx a = rows[row][0] * jones[0][0] + rows[row][1] * jones[1][0];
    const cplx b = rows[row][0] * jones[0][1] + rows[row][1] * jones[1][1];
    const double split = std::norm(a) / (std::norm(a) + std::norm(b));
    text += format(" %.3f", split);
    if (std::abs(split - 0.5) > furthest) {
      furthest = std::abs(split - 0.5);
      best = row;
    }
  }
  text += format(", best by the channel %d, taken", best);
  for (int orientation : eq_seed_orientations()) text += format(" %d", orientation);
  return text;
}

}  // namespace mkb
