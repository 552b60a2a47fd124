#pragma once

#include <functional>
#include <string>
#include <vector>

#include "systb.h"

struct SystemTest {
  std::string name;
  std::function<void(SystemTb&)> body;
};

std::vector<SystemTest>& system_tests();

struct SystemTestRegistration {
  SystemTestRegistration(const char* name, std::function<void(SystemTb&)> body) {
    system_tests().push_back({name, std::move(body)});
  }
};

#define SYSTEM_TEST(name)                                                \
  static void test_##name(SystemTb& tb);                                 \
  static SystemTestRegistration registration_##name(#name, test_##name); \
  static void test_##name(SystemTb& tb)

namespace reg {
constexpr uint32_t kPolicy = 0x020;
constexpr uint32_t kThreshold = 0x024;
constexpr uint32_t kEpochLength = 0x028;
constexpr uint32_t kBudget = 0x02c;
constexpr uint32_t kWindow = 0x030;
inline uint32_t forced_base_lo(int w) { return 0x040 + 16 * w; }
inline uint32_t forced_base_hi(int w) { return 0x044 + 16 * w; }
inline uint32_t forced_size_log2(int w) { return 0x048 + 16 * w; }
inline uint32_t forced_ctrl(int w) { return 0x04c + 16 * w; }
constexpr uint32_t kPolicyAdaptive = 0;
constexpr uint32_t kPolicyInclusive = 1;
constexpr uint32_t kPolicyExclusive = 2;
}  // namespace reg

// reset of every block together, then the slices' initialization
void boot(SystemTb& tb);

// a forced window on both slices
void force_window(SystemTb& tb, int window, uint64_t base, int size_log2, bool exclusive);

// random requests of every kind over a pool of lines
struct MixSettings {
  int ops = 300;
  std::vector<uint64_t> lines;
  // 8-byte granules that only atomics touch, each with its own size
  std::vector<uint64_t> atomic_granules;
  double load = 0.45;
  double store = 0.25;
  double atomic = 0.15;
  double system_scope = 0.08;
  double cta_scope = 0.3;
  int max_gap = 4;
  // statuses allowed for loads, stores and atomics
  unsigned allowed = kAllowOk;
};

void push_random_mix(SystemTb& tb, int l1, const MixSettings& settings);
std::vector<uint64_t> mixed_lines(SystemTb& tb, int count, int l1_sets);
