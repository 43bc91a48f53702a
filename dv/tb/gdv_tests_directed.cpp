#include "gdv_tests.h"

#include "gdv_env.h"
#include "gdv_test_util.h"
#include "../../include/gdv_ntb_regs.h"

namespace gdv {

namespace {

}  // namespace

const std::vector<TestEntry>& directed_tests() {
  static const std::vector<TestEntry> tests = {};
  return tests;
}

}  // namespace gdv
