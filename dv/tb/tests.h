#pragma once

#include <string>

#include "bench.h"

namespace mkb {

using TestFunction = void (*)(const RunOptions&);

// sent symbols first to last - 1 of both polarizations for the float model,
// each as re, im, payload word (-1 off the payload) and superframe position;
// false when the file could not be written
bool write_sent_symbols(Transmitter& transmitter, const std::string& path, int64_t first, int64_t last);

struct TestEntry {
  const char* name;
  TestFunction function;
};

void test_smoke(const RunOptions& options);
void test_qpsk(const RunOptions& options);
void test_qam16(const RunOptions& options);
void test_ted_edge(const RunOptions& options);
void test_backpressure(const RunOptions& options);
void test_overflow(const RunOptions& options);
void test_hw_reset(const RunOptions& options);
void test_sw_reset(const RunOptions& options);
void test_gap(const RunOptions& options);
void test_zero(const RunOptions& options);
void test_slips(const RunOptions& options);
void test_frontend_qpsk(const RunOptions& options);
void test_frontend_qam16(const RunOptions& options);
void test_slip_rate(const RunOptions& options);
void test_backend(const RunOptions& options);
void test_relock(const RunOptions& options);
void test_dd_quadrants(const RunOptions& options);
void test_singular(const RunOptions& options);
void test_lock_time(const RunOptions& options);
void test_lock_rotation(const RunOptions& options);
void test_lock_45_degrees(const RunOptions& options);
void test_slip_target_qpsk(const RunOptions& options);
void test_slip_target_qam16(const RunOptions& options);
void test_target_cpr(const RunOptions& options);
void test_cpr_rewrite(const RunOptions& options);
void test_joint_r2(const RunOptions& options);
void test_joint_entry_y_slip(const RunOptions& options);
void test_target_ber(const RunOptions& options);
void test_monitor_qpsk(const RunOptions& options);
void test_monitor_qam16(const RunOptions& options);
void test_monitor_offset(const RunOptions& options);
void test_capture(const RunOptions& options);
void test_bypass(const RunOptions& options);
void test_ingress_range(const RunOptions& options);
void test_los(const RunOptions& options);
void test_pol_off(const RunOptions& options);
void test_dd_returns(const RunOptions& options);
void test_timing_restart(const RunOptions& options);
void test_pol_return(const RunOptions& options);
void test_dd_settle(const RunOptions& options);
void test_offset_probe(const RunOptions& options);

}  // namespace mkb
