#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>

#include "bench.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#include "log.h"
#include "tests.h"

// bit positions from the field tables of the two specifications
static bool check_layouts() {
  struct Expected {
    const Layout& layout;
    const char* field;
    int lsb;
    int width;
  } expected[] = {
      {sm_req_layout(), "kind", 351, 3},   {sm_req_layout(), "scope", 349, 2},  {sm_req_layout(), "tag", 341, 8},
      {sm_req_layout(), "addr", 293, 48},  {sm_req_layout(), "mask", 261, 32},  {sm_req_layout(), "data", 5, 256},
      {sm_req_layout(), "amo_op", 1, 4},   {sm_req_layout(), "amo_size", 0, 1}, {sm_rsp_layout(), "kind", 266, 2},
      {sm_rsp_layout(), "status", 264, 2}, {sm_rsp_layout(), "tag", 256, 8},    {sm_rsp_layout(), "data", 0, 256},
      {req_layout(), "kind", 404, 2},      {req_layout(), "scope", 402, 2},     {req_layout(), "sm", 397, 5},
      {req_layout(), "tag", 389, 8},       {req_layout(), "addr", 341, 48},     {req_layout(), "mask", 309, 32},
      {req_layout(), "data", 53, 256},     {req_layout(), "amo_op", 49, 4},     {req_layout(), "amo_size", 48, 1},
      {req_layout(), "epoch", 0, 48},      {rsp_layout(), "kind", 316, 2},      {rsp_layout(), "status", 314, 2},
      {rsp_layout(), "tag", 306, 8},       {rsp_layout(), "tracked", 305, 1},   {rsp_layout(), "hint", 304, 1},
      {rsp_layout(), "epoch", 256, 48},    {rsp_layout(), "data", 0, 256},      {inv_layout(), "line", 5, 41},
      {inv_layout(), "job", 0, 5},         {ack_layout(), "job", 0, 5}};
  bool ok = sm_req_layout().width() == 354 && sm_rsp_layout().width() == 268 && req_layout().width() == 406 &&
            rsp_layout().width() == 318 && inv_layout().width() == 46 && ack_layout().width() == 5;
  for (auto& entry : expected) {
    auto& field = entry.layout.field(entry.field);
    if (field.lsb != entry.lsb || field.width != entry.width) {
      std::printf("layout: field %s at [%d +: %d], specification [%d +: %d]\n", entry.field, field.lsb, field.width,
                  entry.lsb, entry.width);
      ok = false;
    }
  }
  return ok;
}

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--test") && i + 1 < argc)
      name = argv[++i];
    else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc)
      seed = std::strtoull(argv[++i], nullptr, 0);
    else if (!std::strcmp(argv[i], "--list")) {
      for (auto& test : test_registry()) std::printf("%s\n", test.name.c_str());
      return 0;
    } else if (!std::strcmp(argv[i], "--verbose"))
      Log::get().verbose = true;
  }
  // a list may run one test on several seeds as NAME.N
  std::string base = name;
  size_t dot = base.rfind('.');
  if (dot != std::string::npos && dot + 1 < base.size() &&
      base.find_first_not_of("0123456789", dot + 1) == std::string::npos)
    base = base.substr(0, dot);
  const TestCase* chosen = nullptr;
  for (auto& test : test_registry())
    if (test.name == base) chosen = &test;
  if (!chosen) {
    std::printf("no test named '%s'\n", name.c_str());
    return 2;
  }
  if (!check_layouts()) {
    std::printf("TEST %s %s seed %llu FAIL: struct layout differs from the packages\n", name.c_str(), kL1.name,
                (unsigned long long)seed);
    return 1;
  }

  Bench bench(seed, argc, argv);
  try {
    chosen->body(bench);
    bench.final_check();
  } catch (const std::exception& error) {
    ERROR("exception: %s", error.what());
  }
  bench.check_assertions();
#if VM_COVERAGE
  // a coverage build writes its counts for the report, named by build and test
  if (!Log::get().errors) {
    const char* folder = std::getenv("BXW_COVERAGE_DIR");
    if (!folder || !*folder) {
      ERROR("coverage build run without BXW_COVERAGE_DIR");
    } else {
      std::string path = std::string(folder) + "/" + kL1.name + "." + name + ".dat";
      bench.context()->coveragep()->write(path);
      if (FILE* file = std::fopen(path.c_str(), "r"))
        std::fclose(file);
      else
        ERROR("cannot write %s", path.c_str());
    }
  }
#endif
  int errors = Log::get().errors;
  if (errors == bench.missed_targets()) bench.print_measurements();
  std::printf("TEST %s %s seed %llu %s: %d errors, %llu cycles, %llu loads, %llu stores, %llu atomics and %llu fences "
              "checked\n",
              name.c_str(), kL1.name, (unsigned long long)seed, errors ? "FAIL" : "PASS", errors,
              (unsigned long long)bench.cycle, (unsigned long long)bench.sm.loads_checked,
              (unsigned long long)bench.sm.stores_checked, (unsigned long long)bench.sm.atomics_checked,
              (unsigned long long)bench.sm.fences_checked);
  return errors ? 1 : 0;
}
