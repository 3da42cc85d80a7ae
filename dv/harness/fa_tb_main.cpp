// Top-level test runner

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "env.h"
#include "test_registry.h"
#include "verilated.h"

namespace tb {

std::vector<TestEntry>& testRegistry() {
  static std::vector<TestEntry> registry;
  return registry;
}

}  // namespace tb

int main(int argc, char** argv) {
  std::string name;
  std::string coverageFile;
  bool seedGiven = false;
  uint64_t seed = 0;

  // Parse the options
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--test") && i + 1 < argc) {
      name = argv[++i];
    } else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) {
      seed = std::strtoull(argv[++i], nullptr, 0);
      seedGiven = true;
    } else if (!std::strcmp(argv[i], "--coverage-file") && i + 1 < argc) {
      coverageFile = argv[++i];
    } else if (!std::strcmp(argv[i], "--list")) {
      for (const tb::TestEntry& entry : tb::testRegistry()) {
        std::printf("%s %llu\n", entry.name, (unsigned long long)entry.seed);
      }
      return 0;
    } else if (argv[i][0] != '+') {
      std::fprintf(stderr, "usage: %s --test NAME [--seed N] [--coverage-file PATH] | --list\n",
                   argv[0]);
      return 2;
    }
  }

  const tb::TestEntry* entry = nullptr;
  for (const tb::TestEntry& candidate : tb::testRegistry()) {
    if (name == candidate.name) entry = &candidate;
  }
  if (!entry) {
    std::printf("FAIL %s: no such test\n", name.c_str());
    return 1;
  }
  if (!seedGiven) seed = entry->seed;

  // Run the test
  unsigned failures = 0;
  uint64_t cycles = 0;
  {
    tb::Env env(entry->name, seed, argc, argv);
    env.setCoverageFile(coverageFile);
    env.progress("start");
    try {
      entry->run(env);
      env.finish();
    } catch (const tb::TestAbort&) {
    } catch (const std::exception& error) {
      env.fail("%s", error.what());
    }
    failures = env.failures();
    cycles = env.cycle();
  }

  if (failures == 0) {
    std::printf("PASS %s seed %llu (%llu cycles)\n", entry->name, (unsigned long long)seed,
                (unsigned long long)cycles);
    return 0;
  }
  std::printf("FAIL %s seed %llu (%u errors, %llu cycles)\n", entry->name, (unsigned long long)seed,
              failures, (unsigned long long)cycles);
  return 1;
}
