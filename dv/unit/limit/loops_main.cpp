#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "loops_bench.h"

namespace loops {
bool run_limit_test(const std::string& name, Bench& bench);
bool run_alloc_test(const std::string& name, Bench& bench);
}  // namespace loops

int main(int argc, char** argv) {
  std::string test;
  uint32_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--test") && i + 1 < argc) test = argv[++i];
    else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = uint32_t(std::strtoul(argv[++i], nullptr, 0));
  }
  if (test.empty()) {
    std::printf("FAIL: no --test given\n");
    return 1;
  }
  loops::Bench bench(TB_CORES, TB_RAILS, seed, argc, argv);
  std::printf("test %s, %d cores x %d rails, seed %u\n", test.c_str(), TB_CORES, TB_RAILS, seed);
  bool ok;
  if (test.rfind("alloc", 0) == 0) ok = loops::run_alloc_test(test, bench);
  else ok = loops::run_limit_test(test, bench);
  return ok ? 0 : 1;
}
