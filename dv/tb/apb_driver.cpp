#include "apb_driver.h"

#include "check.h"

namespace mkb {

std::shared_ptr<ApbTransfer> ApbDriver::read(uint32_t address) {
  auto transfer = std::make_shared<ApbTransfer>();
  transfer->address = address;
  queue_.push_back(transfer);
  return transfer;
}

std::shared_ptr<ApbTransfer> ApbDriver::write(uint32_t address, uint32_t data, uint8_t strobe) {
  auto transfer = std::make_shared<ApbTransfer>();
  transfer->write = true;
  transfer->address = address;
  transfer->data = data;
  transfer->strobe = strobe;
  queue_.push_back(transfer);
  return transfer;
}

void ApbDriver::sample(uint64_t cycle) {
  auto& top = dut_.top();
  if (phase_ == Phase::setup) {
    current_->setup_cycle = cycle;
    return;
  }
  if (phase_ != Phase::access) return;

  if (top.pready_o) {
    current_->done = true;
    current_->read_data = top.prdata_o;
    current_->error = top.pslverr_o;
    current_->end_cycle = cycle;
    if (listener_) listener_(*current_);
  } else if (++waited_ > kWaitLimit) {
    checks().fail(cycle, "apb", format("pready not asserted within %d cycles at address 0x%03x", kWaitLimit,
                                       current_->address));
    current_->done = true;
    current_->timed_out = true;
    current_->end_cycle = cycle;
  }
}

void ApbDriver::drive(uint64_t) {
  auto& top = dut_.top();

  if (phase_ == Phase::setup) {
    phase_ = Phase::access;
    waited_ = 0;
    top.penable_i = 1;
    return;
  }
  if (phase_ == Phase::access && !current_->done) return;

  // next transfer, back to back when one is queued
  current_.reset();
  if (!queue_.empty() && top.rst_ni) {
    current_ = queue_.front();
    queue_.pop_front();
    phase_ = Phase::setup;
    top.psel_i = 1;
    top.penable_i = 0;
    top.pwrite_i = current_->write;
    top.paddr_i = current_->address;
    top.pwdata_i = current_->write ? current_->data : 0;
    top.pstrb_i = current_->write ? current_->strobe : 0;
    top.pprot_i = 0;
    return;
  }
  phase_ = Phase::idle;
  top.psel_i = 0;
  top.penable_i = 0;
}

}  // namespace mkb
