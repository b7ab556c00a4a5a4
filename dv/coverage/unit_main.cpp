// Unit testbench main with coverage

#include <memory>

#include "verilated.h"

// Include the model named by VM_TOP (for example Vtb_ftq.h)
#define MNU_STRING(text) #text
#define MNU_HEADER(name) MNU_STRING(name.h)
#include MNU_HEADER(VM_TOP)

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);
  context->commandArgs(argc, argv);

  // Keep going after $fatal or a failed assertion so that final blocks run and the data is written
  context->fatalOnError(false);

  const std::unique_ptr<VM_TOP> top{new VM_TOP{context.get(), ""}};
  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) {
      break;
    }
    context->time(top->nextTimeSlot());
  }
  top->final();
  context->coveragep()->write();
  return context->gotError() ? 1 : 0;
}
