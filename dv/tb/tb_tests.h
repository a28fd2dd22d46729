// Test registry
#pragma once

#include <vector>

#include "tb_env.h"

namespace tb {

struct TestEntry {
  const char* name;
  void (*run)(Env&);
  bool twin;
  uint64_t max_cycles;
};

const std::vector<TestEntry>& test_registry();

}  // namespace tb
