#include "verilated.h"
#include "verilated_cov.h"

namespace {

void write_coverage(void*) { Verilated::threadContextp()->coveragep()->write(); }

}  // namespace

// A failing run stops through vl_fatal, which skips the data write of the generated main
// but runs the exit callbacks, so its data is written there.
extern "C" void omp_cov_write_on_exit() { Verilated::addExitCb(write_coverage, nullptr); }
