// Harness entry point

#include <cstdio>
#include <memory>

#include "tb_bench.h"
#include "tb_options.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

int main(int argc, char** argv) {
  Options options;
  if (!parse_options(argc, argv, options)) {
    std::printf("dpl_tb: FAIL (bad command line)\n");
    return 2;
  }

  if (!options.refusal.empty()) {
    std::printf("dpl_tb: REFUSED (%s)\n", options.refusal.c_str());
    return 3;
  }

  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->fatalOnError(false);
  context->commandArgs(argc, argv);
  context->randSeed(static_cast<int>(options.seed & 0x7FFFFFFF));

  Bench bench(options, context.get());
  int result = bench.run();

#if VM_COVERAGE
  // Write coverage counts, named by +verilator+coverage+file+FILE
  context->coveragep()->write();
#endif
  return result;
}
