// Test registry

#pragma once

#include <cstdint>
#include <vector>

#include "env.h"

namespace tb {

using TestFunction = void (*)(Env&);

struct TestEntry {
  const char* name;
  uint64_t seed;
  TestFunction run;
};

std::vector<TestEntry>& testRegistry();

struct TestRegistrar {
  TestRegistrar(const char* name, uint64_t seed, TestFunction run) {
    testRegistry().push_back({name, seed, run});
  }
};

}  // namespace tb

#define TB_TEST(name, seed)                                        \
  static void name(::tb::Env& env);                                \
  static ::tb::TestRegistrar name##_registrar(#name, seed, &name); \
  static void name(::tb::Env& env)
