// Coverage dump at end of simulation

#include "verilated.h"
#include "verilated_cov.h"

// Write the data file from the model's final blocks, because the harness main deletes its
// context without writing coverage. The file name follows +verilator+coverage+file+.
extern "C" void wp_cov_write() {
  VerilatedContext* context = Verilated::threadContextp();
  if (context) context->coveragep()->write();
}
