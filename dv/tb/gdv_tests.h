#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace gdv {

struct TestRun {
  uint64_t seed = 1;
  int argc = 0;
  char** argv = nullptr;
  // measured figures, printed ahead of the result line
  std::vector<std::string> figures;
};

// empty on pass, else the reason
using TestBody = std::string (*)(TestRun&);

struct TestEntry {
  const char* name;
  TestBody body;
};

const std::vector<TestEntry>& all_tests();

// tables of the other test files, joined by all_tests()
const std::vector<TestEntry>& register_tests();
const std::vector<TestEntry>& limit_tests();
const std::vector<TestEntry>& directed_tests();
const std::vector<TestEntry>& lookup_tests();
const std::vector<TestEntry>& drain_tests();
const std::vector<TestEntry>& mirror_system_tests();
const std::vector<TestEntry>& mirror_tests();
const std::vector<TestEntry>& mirror_cover_tests();
const std::vector<TestEntry>& link_rule_tests();

}  // namespace gdv
