#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "../../sw/mkb_regs.h"
#include "../model/frame.h"
#include "bench.h"

namespace mkb {

// constant-modulus radius for 16-QAM, as the register chapter gives it
constexpr uint32_t kQam16CmaRadius = 338;

// settings the top-level tests make through the register file. Each queues
// its transfers and returns the last.
std::shared_ptr<ApbTransfer> program_modulation(Bench& bench, Modulation modulation);
std::shared_ptr<ApbTransfer> set_datapath_reset(Bench& bench, bool asserted);

struct RegisterValue {
  const char* name;
  uint32_t address;
  uint32_t value;
  uint32_t mask = 0xffffffff;  // bits compared
};

// value of every register with a documented reset value, for this build
std::vector<RegisterValue> reset_values();

// the known value of one register, or stops the bench when it has none
RegisterValue reset_value(const char* name);

// reads every listed register with back-to-back transfers and fails on any
// value or error other than the expected; returns false when a read hung
bool check_registers(Bench& bench, const std::vector<RegisterValue>& expected, const std::string& when);

// the outcome of one read against an expected value
void check_read(const ApbTransfer& read, const RegisterValue& expected, const std::string& when);

}  // namespace mkb
