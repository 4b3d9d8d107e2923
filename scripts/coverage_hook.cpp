#include <cstdlib>
#include <string>
#include <unistd.h>
#include "verilated.h"
#include "verilated_cov.h"

// The top harness deletes its model without writing coverage, so the model's
// final() is wrapped at link time to write it while the counters still exist. A
// unit testbench that ends in $fatal skips the write of the generated main, so an
// exit callback writes it there. The callback is registered from the wrapped
// commandArgs because a static constructor runs before the runtime's own.
#ifdef COVERAGE_WRAP_FINAL
static int dumps = 0;
extern "C" void __real__ZN8Vflm_top5finalEv(VerilatedModel* model);
extern "C" void __wrap__ZN8Vflm_top5finalEv(VerilatedModel* model) {
  __real__ZN8Vflm_top5finalEv(model);
  const char* dir = std::getenv("COVERAGE_DAT");
  if (dir) {
    model->contextp()->coveragep()->write(std::string(dir) + "/top_" + std::to_string(getpid()) +
                                          "_" + std::to_string(dumps++) + ".dat");
  }
}
#else
static void write_at_exit(void*) { Verilated::threadContextp()->coveragep()->write(); }
extern "C" void __real__ZN16VerilatedContext11commandArgsEiPPKc(VerilatedContext* context,
                                                                int argc, const char** argv);
extern "C" void __wrap__ZN16VerilatedContext11commandArgsEiPPKc(VerilatedContext* context,
                                                                int argc, const char** argv) {
  Verilated::addExitCb(write_at_exit, nullptr);
  __real__ZN16VerilatedContext11commandArgsEiPPKc(context, argc, argv);
}
#endif
