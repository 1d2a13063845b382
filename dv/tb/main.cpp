#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "check.h"
#include "tests.h"

namespace mkb {
void report_taps();
void report_demap_tap();
void report_back_taps();
void report_gearbox_tap();
void report_eq_tap();
void report_foe_tap();
void report_ingress_tap();
void report_ted_tap();
void report_acq_tap();
void record_stream(const char* path);
void compare_stream(const char* path);
void close_stream_record(bool passed);
}

namespace {

const mkb::TestEntry kTests[] = {
    {"smoke", mkb::test_smoke},
    {"qpsk", mkb::test_qpsk},
    {"qam16", mkb::test_qam16},
    {"ted_edge", mkb::test_ted_edge},
    {"backpressure", mkb::test_backpressure},
    {"overflow", mkb::test_overflow},
    {"hw_reset", mkb::test_hw_reset},
    {"sw_reset", mkb::test_sw_reset},
    {"gap", mkb::test_gap},
    {"zero", mkb::test_zero},
    {"slips", mkb::test_slips},
    {"frontend_qpsk", mkb::test_frontend_qpsk},
    {"frontend_qam16", mkb::test_frontend_qam16},
    {"slip_rate", mkb::test_slip_rate},
    {"backend", mkb::test_backend},
    {"relock", mkb::test_relock},
    {"dd_quadrants", mkb::test_dd_quadrants},
    {"singular", mkb::test_singular},
    {"lock_time", mkb::test_lock_time},
    {"lock_rotation", mkb::test_lock_rotation},
    {"lock_45_degrees", mkb::test_lock_45_degrees},
    {"slip_target_qpsk", mkb::test_slip_target_qpsk},
    {"slip_target_qam16", mkb::test_slip_target_qam16},
    {"target_cpr", mkb::test_target_cpr},
    {"cpr_rewrite", mkb::test_cpr_rewrite},
    {"joint_r2", mkb::test_joint_r2},
    {"joint_entry_y_slip", mkb::test_joint_entry_y_slip},
    {"target_ber", mkb::test_target_ber},
    {"monitor_qpsk", mkb::test_monitor_qpsk},
    {"monitor_qam16", mkb::test_monitor_qam16},
    {"monitor_offset", mkb::test_monitor_offset},
    {"capture", mkb::test_capture},
    {"bypass", mkb::test_bypass},
    {"ingress_range", mkb::test_ingress_range},
    {"los", mkb::test_los},
    {"pol_off", mkb::test_pol_off},
    {"dd_returns", mkb::test_dd_returns},
    {"timing_restart", mkb::test_timing_restart},
    {"pol_return", mkb::test_pol_return},
    {"dd_settle", mkb::test_dd_settle},
    {"offset_probe", mkb::test_offset_probe},
};

const char* plusarg(int argc, char** argv, const char* name) {
  const size_t length = std::strlen(name);
  for (int i = 1; i < argc; ++i)
    if (argv[i][0] == '+' && std::strncmp(argv[i] + 1, name, length) == 0 && argv[i][1 + length] == '=')
      return argv[i] + 2 + length;
  return nullptr;
}

}  // namespace

int main(int argc, char** argv) {
  const char* name = plusarg(argc, argv, "test");
  const char* seed = plusarg(argc, argv, "seed");
  const char* trace = plusarg(argc, argv, "trace");
  const char* stream_record = plusarg(argc, argv, "stream_record");
  const char* stream_reference = plusarg(argc, argv, "stream_reference");
  const char* pll_lag = plusarg(argc, argv, "pll_lag");
  if (trace) mkb::set_trace_level(std::atoi(trace));
  mkb::RunOptions options;
  options.argc = argc;
  options.argv = argv;
  options.seed = seed ? std::strtoull(seed, nullptr, 0) : 1;
  options.init_seed = options.seed;
  if (pll_lag) options.pll_lag = std::strtod(pll_lag, nullptr);

  const mkb::TestEntry* entry = nullptr;
  for (const auto& test : kTests)
    if (name && std::strcmp(name, test.name) == 0) entry = &test;
  if (!entry) {
    std::printf("usage: %s +test=NAME [+seed=N] [+trace=LEVEL] [+pll_lag=CLOCKS] [+stream_record=FILE | +stream_reference=FILE]"
                " [+verilator+rand+reset+2]\ntests:", argv[0]);
    for (const auto& test : kTests) std::printf(" %s", test.name);
    std::printf("\n");
    return 2;
  }

  if (stream_record) mkb::record_stream(stream_record);
  if (stream_reference) mkb::compare_stream(stream_reference);

  const auto start = std::chrono::steady_clock::now();
  entry->function(options);
  mkb::report_ingress_tap();
  mkb::report_ted_tap();
  mkb::report_eq_tap();
  mkb::report_foe_tap();
  mkb::report_taps();
  mkb::report_demap_tap();
  mkb::report_back_taps();
  mkb::report_gearbox_tap();
  mkb::report_acq_tap();
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

  mkb::close_stream_record(mkb::checks().errors() == 0);
  const int errors = mkb::checks().errors();
  if (errors == 0) {
    std::printf("PASS top_%s seed %llu (%.1f s)\n", entry->name, static_cast<unsigned long long>(options.seed), seconds);
    return 0;
  }
  std::printf("FAIL top_%s seed %llu (%.1f s, %d errors): %s\n", entry->name,
              static_cast<unsigned long long>(options.seed), seconds, errors, mkb::checks().first().c_str());
  return 1;
}
