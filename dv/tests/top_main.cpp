// Entry point of the top-level test binary, one test per run.
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "top_env.h"

int main(int argc, char** argv) {
  lm::TestArgs args;
  args.argc = argc;
  args.argv = argv;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    auto value = [&](const char* name) -> const char* {
      if (i + 1 >= argc) {
        std::fprintf(stderr, "%s needs a value\n", name);
        std::exit(2);
      }
      return argv[++i];
    };
    if (arg == "--test") {
      args.test = value("--test");
    } else if (arg == "--cases") {
      args.cases_dir = value("--cases");
    } else if (arg == "--report") {
      args.report = value("--report");
    } else if (arg == "--seed") {
      args.seed = std::strtoull(value("--seed"), nullptr, 0);
    } else if (arg == "--full") {
      args.full = true;
    } else if (arg == "--model") {
      args.model = true;
    } else if (arg == "--list") {
      for (const auto& entry : lm::test_registry()) std::printf("%s\n", entry.first.c_str());
      return 0;
    }
  }
  auto found = lm::test_registry().find(args.test);
  if (found == lm::test_registry().end()) {
    std::printf("FAIL: unknown test '%s' (--list shows the tests)\n", args.test.c_str());
    return 1;
  }
  std::printf("test %s, %u cores, %u rails, %u-bit sensors, %u events of %u bits, seed %llu\n",
              args.test.c_str(), lm::kNumCores, lm::kNumRails, lm::kSensorW, lm::kNumEvents,
              lm::kActW, static_cast<unsigned long long>(args.seed));
  return found->second(args);
}
