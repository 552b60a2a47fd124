#pragma once

#include <cstdint>
#include <string>

#include "bits.h"
#include "config.h"

// l1 build constants, as the package gives them
struct L1Build {
  const char* name;
  int ways;
  int sets;
  int slice_ports;
  int miss_entries;
  int merged_loads;
  int store_entries;
  int victim_entries;
  int inv_entries;
};

#ifdef BXW_SMALL
constexpr L1Build kL1 = {"l1_small", 4, 32, 2, 32, 4, 32, 4, 8};
#else
constexpr L1Build kL1 = {"l1_large", 4, 128, 4, 64, 4, 64, 4, 8};
#endif
constexpr int kMaxPorts = 4;

enum SmKind : int { kLoad = 0, kStore = 1, kAtomic = 2, kAcquire = 3, kRelease = 4, kAcqRel = 5 };
enum SmRspKind : int { kSmRspLoad = 0, kSmRspStore = 1, kSmRspAtomic = 2, kSmRspFence = 3 };

const char* sm_kind_name(int kind);
const char* scope_name(int scope);
inline bool is_fence(int kind) { return kind >= kAcquire; }
inline bool is_reserved_kind(int kind) { return kind > kAcqRel; }
inline bool is_access(int kind) { return kind <= kAtomic; }
inline int response_kind(int kind) { return is_fence(kind) ? kSmRspFence : kind; }

struct SmRequest {
  int kind = kLoad;
  int scope = kScopeGpu;
  int tag = 0;
  uint64_t addr = 0;
  uint32_t mask = 0;
  Sector data{};
  int amo_op = kAmoAdd;
  int amo_size = 0;
};

struct SmResponse {
  int kind = 0;
  int status = 0;
  int tag = 0;
  Sector data{};
};

const Layout& sm_req_layout();
const Layout& sm_rsp_layout();
Bits encode_sm_request(const SmRequest& request);
SmResponse decode_sm_response(const Bits& bits);

// line to slice port and line to l1 set, from the address rules of the specification
int slice_port_of(uint64_t line);
inline int l1_set_of(uint64_t line) { return static_cast<int>(line & (kL1.sets - 1)); }

// atomic semantics of the slice, computed on the host
uint64_t atomic_result(int op, int size, uint64_t old_value, uint64_t operand, uint64_t compare);
bool atomic_is_bad(int op, int size, int scope, uint64_t addr);

uint64_t sector_word(const Sector& data, int offset, int bytes);
void put_sector_word(Sector& data, int offset, int bytes, uint64_t value);
std::string hex_sector(const Sector& data);
