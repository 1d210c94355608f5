// ============================================================================
// hw_block_main.cpp  Simulation loop of builds with a tile block
// ============================================================================

#include <memory>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// HW_MODEL names the model class, Vtb_top for example
#define HW_STRING(name) #name
#define HW_HEADER(name) HW_STRING(name.h)
#include HW_HEADER(HW_MODEL)

int main(int argc, char **argv) {
  Verilated::debug(0);
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);
  context->commandArgs(argc, argv);
  const std::unique_ptr<HW_MODEL> model{new HW_MODEL{context.get(), ""}};

  // Run to $finish or to the last event
  while (!context->gotFinish()) {
    model->eval();
    if (!model->eventsPending()) break;
    context->time(model->nextTimeSlot());
  }

  // Each tile block frees its coverage counters in its final block, so the
  // data is written before the final blocks run
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  model->final();
  context->statsPrintSummary();
  return 0;
}
