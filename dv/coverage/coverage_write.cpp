#include "verilated.h"
#include "verilated_cov.h"

// the c++ harnesses never save coverage themselves, so the model's final block does
extern "C" void alt_coverage_write() {
  VerilatedContext* context = Verilated::threadContextp();
  context->coveragep()->write(context->coverageFilename());
}
