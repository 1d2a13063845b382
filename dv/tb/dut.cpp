#include "dut.h"

#include "ports.h"

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace mkb {

Dut::Dut(int rand_reset, int seed, int argc, char** argv) : context_(std::make_unique<VerilatedContext>()) {
  // the command line, where given, overrides the start state
  context_->randReset(rand_reset);
  context_->randSeed(seed);
  primary_ = argc > 0;
  if (primary_) context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  top_ = std::make_unique<Vmkb_top>(context_.get(), "top");

  // quiet inputs before the first evaluation
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->adc_valid_i = 0;
  clear(top_->adc_xi_i);
  clear(top_->adc_xq_i);
  clear(top_->adc_yi_i);
  clear(top_->adc_yq_i);
  top_->m_axis_tready_i = 0;
  top_->psel_i = 0;
  top_->penable_i = 0;
  top_->pwrite_i = 0;
  top_->paddr_i = 0;
  top_->pwdata_i = 0;
  top_->pstrb_i = 0;
  top_->pprot_i = 0;
  top_->eval();
}

// only the copy that got the command line writes coverage, to the file it names
Dut::~Dut() {
  top_->final();
#if VM_COVERAGE
  if (primary_) context_->coveragep()->write();
#endif
}

void Dut::step() {
  for (Agent* agent : agents_) agent->sample(cycle_);
  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;
  for (Agent* agent : agents_) agent->drive(cycle_);
  top_->clk_i = 0;
  top_->eval();
  context_->timeInc(1);
}

}  // namespace mkb
