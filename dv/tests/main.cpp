// Runs one registered test and prints PASS or FAIL.
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "tests.h"
#include "verilated.h"

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  // A failed assertion is reported here as a failure instead of ending the run
  context->fatalOnError(false);

  std::string name;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) name = argv[i] + 6;
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
  }
  auto& registry = dky::test_registry();
  auto found = registry.find(name);
  if (found == registry.end()) {
    std::printf("FAIL unknown test '%s'; known:", name.c_str());
    for (const auto& entry : registry) std::printf(" %s", entry.first.c_str());
    std::printf("\n");
    return 2;
  }

  int errors = 0;
  std::string reason;
  dky::Params params;
  try {
    params = dky::build_params();
    dky::Bench bench(context.get(), params, seed);
    try {
      found->second(bench);
      bench.finish();
    } catch (const dky::Failure& failure) {
      reason = failure.what();
    }
    errors = bench.errors;
    std::printf("cycles: %llu, frames: %zu\n", (unsigned long long)bench.cycle, bench.frames.size());
  } catch (const dky::Failure& failure) {
    reason = failure.what();
  }

  const bool passed = errors == 0 && reason.empty() && !context->gotError();
  if (!reason.empty()) std::printf("error: %s\n", reason.c_str());
  std::printf("%s %s seed %llu build %d/%d/%d (%d errors)\n", passed ? "PASS" : "FAIL", name.c_str(),
              (unsigned long long)seed, params.channels, params.neighbors, params.latency_depth,
              errors + (reason.empty() ? 0 : 1));
  std::fflush(stdout);
  return passed ? 0 : 1;
}
