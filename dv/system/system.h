#pragma once

#include <cstdint>

#include "bits.h"
#include "config.h"

constexpr int kNumL1 = 8;
constexpr int kSlices = 2;
constexpr int kLinks = kNumL1 * kSlices;
constexpr int kL1Sets = 32;
constexpr int kL1Ways = 4;
constexpr int kL1Tags = 256;

// sm-side request kinds and response kinds of the l1 package
enum L1Kind : int { kL1Load = 0, kL1Store = 1, kL1Atomic = 2, kL1Acquire = 3, kL1Release = 4, kL1AcqRel = 5 };
enum L1RspKind : int { kL1RspLoad = 0, kL1RspStore = 1, kL1RspAtomic = 2, kL1RspFence = 3 };

const char* l1_kind_name(int kind);

struct SmRequest {
  int kind = kL1Load;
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
SmRequest decode_sm_request(const Bits& bits);
SmResponse decode_sm_response(const Bits& bits);
Bits encode_sm_response(const SmResponse& response);

// line to slice port, as the l1 package folds the line address
inline int slice_of(uint64_t line) {
  uint64_t fold = 0;
  for (int bit = 0; bit + 1 < kLineAddrWidth; bit += 2) fold ^= (line >> bit) & 3u;
  fold ^= (line >> (kLineAddrWidth - 1)) & 1u;
  return static_cast<int>(fold & (kSlices - 1));
}

inline int l1_set_of(uint64_t line) { return static_cast<int>(line & (kL1Sets - 1)); }

// one l1's sm port, as seen by the program driver
struct SmSide {
  bool req_valid = false;
  Bits req;
  bool req_ready = false;
  bool rsp_valid = false;
  Bits rsp;
  bool rsp_ready = false;
};

// one l1 slice port, as seen by the crossbar
struct LinkSide {
  bool req_valid = false;
  Bits req;
  bool req_ready = false;
  bool rsp_valid = false;
  Bits rsp;
  bool rsp_ready = false;
  bool inv_valid = false;
  Bits inv;
  bool credit = false;
  bool ack_valid = false;
  Bits ack;
};

inline int link_of(int l1, int slice) { return l1 * kSlices + slice; }
inline int slice_port_of(int slice, int l1) { return slice * kNumL1 + l1; }
