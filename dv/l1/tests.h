#pragma once

#include <functional>
#include <string>
#include <vector>

#include "bench.h"

struct TestCase {
  std::string name;
  std::function<void(Bench&)> body;
};

std::vector<TestCase>& test_registry();

struct TestRegistration {
  TestRegistration(const char* name, std::function<void(Bench&)> body) {
    test_registry().push_back({name, std::move(body)});
  }
};

#define L1_TEST(name)                                                \
  static void test_##name(Bench& bench);                             \
  static TestRegistration registration_##name(#name, test_##name);   \
  static void test_##name(Bench& bench)

// reset with the slice models and wait for the sm port
void boot(Bench& bench);

SmRequest load_of(uint64_t addr, int scope = kScopeCta);
SmRequest store_of(uint64_t addr, uint32_t mask, const Sector& data, int scope = kScopeGpu);
SmRequest atomic_of(uint64_t addr, int op, int size, uint64_t operand, uint64_t compare = 0, int scope = kScopeGpu);
SmRequest fence_of(int kind, int scope);
Sector random_sector(Bench& bench);

// one request through the sm port, waiting for its response
const SmOp& run_request(Bench& bench, const SmRequest& request, uint64_t timeout = 5000);
void wait_done(Bench& bench, int op, uint64_t timeout = 5000);
void wait_quiet(Bench& bench, uint64_t timeout = 20000);

// presents a request a fixed number of cycles after another was accepted
int issue_behind(Bench& bench, int first, int gap, const SmRequest& request);

// every sector of the lines loaded once, waiting for each
void warm(Bench& bench, const std::vector<uint64_t>& lines, int scope = kScopeCta);

uint64_t slice_reads(Bench& bench);
inline uint64_t addr_of(uint64_t line, int sector) {
  return line * kLineBytes + static_cast<uint64_t>(sector) * kSectorBytes;
}

// a slice that accepts at once and answers within a few cycles
void quiet_slice(Bench& bench);

// runs one request to the end and checks how many slice reads it caused
void expect_reads(Bench& bench, const SmRequest& request, uint64_t reads, const char* why);
void wait_invalidations(Bench& bench);

// a cta load of the sector, which is resident when it causes no slice read
bool resident(Bench& bench, uint64_t addr);
SlicePort& port_of(Bench& bench, uint64_t line);
