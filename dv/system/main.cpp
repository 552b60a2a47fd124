#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>

#include "log.h"
#include "systb.h"
#include "tests.h"

std::vector<SystemTest>& system_tests() {
  static std::vector<SystemTest> tests;
  return tests;
}

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  bool list = false;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--test") && i + 1 < argc)
      name = argv[++i];
    else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc)
      seed = std::strtoull(argv[++i], nullptr, 0);
    else if (!std::strcmp(argv[i], "--list"))
      list = true;
    else if (!std::strcmp(argv[i], "--verbose"))
      Log::get().verbose = true;
  }
  if (list) {
    for (auto& test : system_tests()) std::printf("%s\n", test.name.c_str());
    return 0;
  }

  // rows of one test with other seeds carry a suffix after a dot
  std::string base = name.substr(0, name.find('.'));
  const SystemTest* chosen = nullptr;
  for (auto& test : system_tests())
    if (test.name == base) chosen = &test;
  if (!chosen) {
    std::printf("no test named '%s'\n", name.c_str());
    return 2;
  }

  SystemTb tb(seed, argc, argv);
  try {
    chosen->body(tb);
    if (!tb.checked) tb.final_check();
  } catch (const std::exception& error) {
    ERROR("exception: %s", error.what());
  }
  tb.check_assertions();
  if (!Log::get().errors) tb.write_coverage(name);
  int errors = Log::get().errors;
  if (!errors) tb.print_figures();
  std::printf("TEST %s system seed %llu %s: %d errors, %llu cycles, %llu loads and %llu bytes checked\n",
              name.c_str(), (unsigned long long)seed, errors ? "FAIL" : "PASS", errors,
              (unsigned long long)tb.cycle, (unsigned long long)tb.ref.checked_loads,
              (unsigned long long)tb.ref.checked_bytes);
  return errors ? 1 : 0;
}
