#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>

#include "config.h"
#include "log.h"
#include "tb.h"
#include "tests.h"

// bit positions from the field tables of the specification
static bool check_layouts() {
  struct Expected {
    const Layout& layout;
    const char* field;
    int lsb;
    int width;
  } expected[] = {
      {req_layout(), "kind", 404, 2},      {req_layout(), "scope", 402, 2},   {req_layout(), "sm", 397, 5},
      {req_layout(), "tag", 389, 8},       {req_layout(), "addr", 341, 48},   {req_layout(), "mask", 309, 32},
      {req_layout(), "data", 53, 256},     {req_layout(), "amo_op", 49, 4},   {req_layout(), "amo_size", 48, 1},
      {req_layout(), "epoch", 0, 48},      {rsp_layout(), "kind", 316, 2},    {rsp_layout(), "status", 314, 2},
      {rsp_layout(), "tag", 306, 8},       {rsp_layout(), "tracked", 305, 1}, {rsp_layout(), "hint", 304, 1},
      {rsp_layout(), "epoch", 256, 48},    {rsp_layout(), "data", 0, 256},    {inv_layout(), "line", 5, 41},
      {inv_layout(), "job", 0, 5},         {ack_layout(), "job", 0, 5}};
  bool ok = req_layout().width() == 406 && rsp_layout().width() == 318 && inv_layout().width() == 46 &&
            ack_layout().width() == 5;
  for (auto& entry : expected) {
    auto& field = entry.layout.field(entry.field);
    if (field.lsb != entry.lsb || field.width != entry.width) {
      std::printf("layout: field %s at [%d +: %d], specification [%d +: %d]\n", entry.field, field.lsb,
                  field.width, entry.lsb, entry.width);
      ok = false;
    }
  }
  return ok;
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
    for (auto& test : test_registry()) std::printf("%s\n", test.name.c_str());
    return 0;
  }
  const TestCase* chosen = nullptr;
  for (auto& test : test_registry())
    if (test.name == name) chosen = &test;
  if (!chosen) {
    std::printf("no test named '%s'\n", name.c_str());
    return 2;
  }

  if (!check_layouts()) {
    std::printf("TEST %s %s seed %llu FAIL: struct layout differs from the specification\n", name.c_str(),
                kCfg.name, (unsigned long long)seed);
    return 1;
  }
  Tb tb(seed, argc, argv);
  try {
    chosen->body(tb);
    tb.final_check();
    if (!tb.checked) tb.check(false);
  } catch (const std::exception& error) {
    ERROR("exception: %s", error.what());
  }
  tb.check_assertions();
  if (!Log::get().errors) tb.write_coverage(name);
  int errors = Log::get().errors;
  if (errors == tb.missed_targets()) tb.print_measurements();
  std::printf("TEST %s %s seed %llu %s: %d errors, %llu cycles, %llu loads and %llu bytes checked\n",
              chosen->name.c_str(), kCfg.name, (unsigned long long)seed, errors ? "FAIL" : "PASS", errors,
              (unsigned long long)tb.cycle, (unsigned long long)tb.ref.checked_loads,
              (unsigned long long)tb.ref.checked_bytes);
  return errors ? 1 : 0;
}
