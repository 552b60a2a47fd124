#pragma once

#include <cstdint>
#include <cstring>
#include <stdexcept>
#include <string>

#include "bits.h"

// build constants, copied from the package
struct BuildConfig {
  const char* name;
  int num_sm;
  int ways;
  int sets;
  int mshrs;
  int targets;
  int wb_lines;
  int trackers;
  int pool_entries;
  int jobs;
  int held_resps;
  int link_credits;
  int replay_depth;
  int sm_queue_depth;
  int rsp_queue_depth;
  int axi_data_width;
  int epoch_cycles;
  int evict_jobs;
  int issue_credits;
};

#ifdef BXW_SMALL
constexpr BuildConfig kCfg = {"small", 8, 8, 256, 64, 8, 16, 64, 16, 16, 28, 8, 8, 2, 4, 128, 4096, 4, 12};
#else
constexpr BuildConfig kCfg = {"large", 32, 16, 512, 128, 8, 16, 128, 32, 32, 40, 8, 8, 2, 4, 256, 4096, 8, 24};
#endif

constexpr int kAddrWidth = 48;
constexpr int kLineBytes = 128;
constexpr int kSectorBytes = 32;
constexpr int kSectors = 4;
constexpr int kLineAddrWidth = 41;
constexpr int kSmIdWidth = 5;
constexpr int kReqTagWidth = 8;
constexpr int kJobIdWidth = 5;
constexpr int kEpochWidth = 48;
constexpr int kAxiIdWidth = 8;
constexpr int kAxiBytes = kCfg.axi_data_width / 8;
constexpr int kBeatsPerLine = kLineBytes / kAxiBytes;
constexpr int kMaxTags = 1 << kReqTagWidth;
constexpr uint64_t kEpochMask = (uint64_t{1} << kEpochWidth) - 1;

enum ReqKind : int { kReqRead = 0, kReqWrite = 1, kReqAtomic = 2, kReqVictimFill = 3 };
enum Scope : int { kScopeCta = 0, kScopeGpu = 1, kScopeSystem = 2, kScopeRsvd = 3 };
enum AmoOp : int {
  kAmoAdd = 0,
  kAmoMin = 1,
  kAmoMax = 2,
  kAmoMinU = 3,
  kAmoMaxU = 4,
  kAmoAnd = 5,
  kAmoOr = 6,
  kAmoXor = 7,
  kAmoExch = 8,
  kAmoCas = 9,
  kAmoFadd = 10
};
enum RspKind : int { kRspReadData = 0, kRspWriteAck = 1, kRspAtomic = 2, kRspVictimAck = 3 };
enum Status : int { kStatusOk = 0, kStatusBusError = 1, kStatusBadRequest = 2, kStatusRsvd = 3 };

const char* req_kind_name(int kind);
const char* rsp_kind_name(int kind);
const char* status_name(int status);
const char* amo_name(int op);

struct Sector {
  uint8_t b[kSectorBytes];
};

struct Request {
  int kind = kReqRead;
  int scope = kScopeGpu;
  int sm = 0;
  int tag = 0;
  uint64_t addr = 0;
  uint32_t mask = 0;
  Sector data{};
  int amo_op = kAmoAdd;
  int amo_size = 0;
  uint64_t epoch = 0;
};

struct Response {
  int kind = 0;
  int status = 0;
  int tag = 0;
  bool tracked = false;
  bool hint = false;
  uint64_t epoch = 0;
  Sector data{};
};

struct Invalidation {
  uint64_t line = 0;
  int job = 0;
};

// field order of req_t, rsp_t, inv_t and ack_t in the package
const Layout& req_layout();
const Layout& rsp_layout();
const Layout& inv_layout();
const Layout& ack_layout();

Bits encode_request(const Request& request);
Request decode_request(const Bits& bits);
Response decode_response(const Bits& bits);
Bits encode_response(const Response& response);
Invalidation decode_invalidation(const Bits& bits);
Bits encode_ack(int job);

// set hash of the package, written out again
uint32_t set_hash(uint64_t line);

inline uint64_t line_of(uint64_t addr) { return addr >> 7; }
inline uint64_t sector_of(uint64_t addr) { return addr >> 5; }
inline int sector_index(uint64_t addr) { return static_cast<int>((addr >> 5) & 3); }
