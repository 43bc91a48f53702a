#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "gdv_tests.h"
#include "verilated.h"

namespace {

const char* plusarg(int argc, char** argv, const char* name) {
  const size_t length = std::strlen(name);
  for (int index = 1; index < argc; ++index) {
    if (argv[index][0] == '+' && std::strncmp(argv[index] + 1, name, length) == 0 && argv[index][1 + length] == '=')
      return argv[index] + 2 + length;
  }
  return nullptr;
}

}  // namespace

int main(int argc, char** argv) {
  for (int index = 1; index < argc; ++index) {
    if (std::strcmp(argv[index], "+list") == 0) {
      for (const gdv::TestEntry& test : gdv::all_tests()) std::printf("%s\n", test.name);
      return 0;
    }
  }

  const char* name = plusarg(argc, argv, "test");
  const char* seed_text = plusarg(argc, argv, "seed");
  if (!name) {
    std::fprintf(stderr, "usage: %s +test=NAME [+seed=N] [+list]\n", argv[0]);
    return 2;
  }
  gdv::TestRun run;
  run.seed = seed_text ? std::strtoull(seed_text, nullptr, 0) : 1;
  run.argc = argc;
  run.argv = argv;

  for (const gdv::TestEntry& test : gdv::all_tests()) {
    if (std::strcmp(test.name, name) != 0) continue;
    std::string reason = test.body(run);
    for (const std::string& figure : run.figures) std::printf("%s: %s\n", name, figure.c_str());
    if (reason.empty()) {
      std::printf("PASS %s seed=%llu\n", name, static_cast<unsigned long long>(run.seed));
      return 0;
    }
    std::printf("FAIL %s seed=%llu: %s\n", name, static_cast<unsigned long long>(run.seed), reason.c_str());
    return 1;
  }
  std::printf("FAIL %s seed=%llu: no such test\n", name, static_cast<unsigned long long>(run.seed));
  return 1;
}
