#include "check.h"
#include "ports.h"
#include "regmap.h"
#include "tests.h"

namespace mkb {

namespace {

constexpr uint64_t kIdleCycles = 2000;
constexpr uint32_t kUnmapped = 0xffc;
constexpr uint32_t kProbeAddresses[] = {0x000, 0x004, 0x008, 0x00c, 0x010, kUnmapped};

// outputs that must not depend on the initial state of the flops
struct KnownPorts {
  uint32_t word;
  bool valid;
  bool irq;
  bool apb_done;
  uint32_t read_data;
  bool error;
  bool stream_last;
  uint64_t stream_user;
  VlWide<(kLlrsPerBeat * kLlrBits + 31) / 32> stream_data;

  explicit KnownPorts(Vmkb_top& top)
      : word(top.pll_freq_word_o),
        valid(top.m_axis_tvalid_o),
        irq(top.irq_o),
        apb_done(top.psel_i && top.penable_i && top.pready_o),
        read_data(apb_done && !top.pwrite_i ? top.prdata_o : 0),
        error(apb_done ? top.pslverr_o : false),
        stream_last(valid ? top.m_axis_tlast_o : false),
        stream_user(valid ? top.m_axis_tuser_o : 0),
        stream_data() {
    if (valid) stream_data = top.m_axis_tdata_o;
  }

  std::string differs(const KnownPorts& other) const {
    if (word != other.word) return "pll_freq_word_o";
    if (valid != other.valid) return "m_axis_tvalid_o";
    if (irq != other.irq) return "irq_o";
    if (apb_done != other.apb_done) return "pready_o";
    if (read_data != other.read_data) return "prdata_o";
    if (error != other.error) return "pslverr_o";
    if (stream_last != other.stream_last || stream_user != other.stream_user || !equal(stream_data, other.stream_data))
      return "m_axis_tdata_o, tlast or tuser";
    return "";
  }
};

}  // namespace

// two copies of the DUT start from different random flop values and get the
// same stimulus. Every control output and every valid response must agree
// from the reset on, which shows that none of them depends on the start state.
void test_smoke(const RunOptions& options) {
  ChannelConfig channel;
  RunOptions other = options;
  other.init_seed = options.init_seed * 7919 + 17;
  other.argc = 0;
  other.argv = nullptr;
  const uint64_t limit = kIdleCycles + 1000;
  Bench first(options, channel, limit);
  Bench second(other, channel, limit);

  if (first.initial_word != second.initial_word)
    checks().info("the two copies start from different flop values");
  else
    checks().info("the frequency word does not show the random start state");

  ReadyPolicy ready;
  ready.probability = 0.5;
  first.sink.set_policy(ready);
  second.sink.set_policy(ready);

  // reads queued during reset start in the first cycle after it
  std::vector<std::shared_ptr<ApbTransfer>> reads[2];
  for (uint32_t address : kProbeAddresses) {
    reads[0].push_back(first.apb.read(address));
    reads[1].push_back(second.apb.read(address));
  }

  bool reported = false;
  for (uint64_t i = 0; i < kIdleCycles && first.running() && second.running(); ++i) {
    first.step();
    second.step();
    auto& top = first.dut.top();
    const uint64_t cycle = first.dut.cycle();

    const std::string mismatch = KnownPorts(top).differs(KnownPorts(second.dut.top()));
    if (!mismatch.empty() && !reported) {
      checks().fail(cycle, "smoke", mismatch + " depends on the random initial state");
      reported = true;
    }
    if (top.m_axis_tvalid_o) checks().fail(cycle, "smoke", "tvalid high with adc_valid_i low");
    if (top.irq_o && top.rst_ni) checks().fail(cycle, "smoke", "irq_o high with nothing enabled");
  }

  // first read in the first cycle after reset, every read answered
  const auto& probe = reads[0].front();
  if (probe->done && probe->setup_cycle != first.reset.released_at())
    checks().fail(probe->setup_cycle, "smoke",
                  format("first APB setup phase at cycle %llu, reset released at %llu",
                         static_cast<unsigned long long>(probe->setup_cycle),
                         static_cast<unsigned long long>(first.reset.released_at())));
  for (size_t i = 0; i < reads[0].size(); ++i) {
    const auto& a = reads[0][i];
    const auto& b = reads[1][i];
    if (!a->done || !b->done) {
      checks().fail(first.dut.cycle(), "smoke", format("APB read of 0x%03x not completed", a->address));
      continue;
    }
    checks().info(format("read 0x%03x: prdata 0x%08x pslverr %d, %llu cycles", a->address, a->read_data,
                         a->error ? 1 : 0, static_cast<unsigned long long>(a->end_cycle - a->setup_cycle)));
    bool known = false;
    for (const RegisterValue& entry : reset_values())
      if (entry.address == a->address) {
        check_read(*a, entry, "after rst_ni");
        known = true;
      }
    if (!known && a->address == kUnmapped && (!a->error || a->read_data != 0))
      checks().fail(a->end_cycle, "smoke", "a read of an unmapped address must give PSLVERR and 0");
  }
}

}  // namespace mkb
