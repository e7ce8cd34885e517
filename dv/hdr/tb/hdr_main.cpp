// HDR harness entry point

#include <cstdio>
#include <memory>

#include "hdr_bench.h"
#include "hdr_options.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

int main(int argc, char** argv) {
  HdrOptions options;
  if (!hdr_parse_options(argc, argv, options)) {
    std::printf("dpl_hdr_tb: FAIL (bad command line)\n");
    return 2;
  }
  if (!options.refusal.empty()) {
    std::printf("dpl_hdr_tb: REFUSED (%s)\n", options.refusal.c_str());
    return 3;
  }

  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->fatalOnError(false);
  context->commandArgs(argc, argv);
  context->randSeed(static_cast<int>(options.seed & 0x7FFFFFFF));

  // Write coverage counts while the model still exists, named by +verilator+coverage+file+FILE
  HdrBench bench(options, context.get());
  int result = bench.run();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  return result;
}
