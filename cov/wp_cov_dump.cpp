// Coverage dump at end of simulation

#include "verilated.h"
#include "verilated_cov.h"

// Write the data file from the model's final blocks, because the harness main deletes its
// context without writing coverage. Write only where the run names the file with
// +verilator+coverage+file+, so a harness run by hand leaves no coverage.dat behind.
extern "C" void wp_cov_write() {
  VerilatedContext* context = Verilated::threadContextp();
  if (!context) return;

  const char* file_arg = context->commandArgsPlusMatch("verilator+coverage+file+");
  if (file_arg && file_arg[0]) context->coveragep()->write();
}
