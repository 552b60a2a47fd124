#include "l1_config.h"

#include <cstdio>
#include <cstring>

const char* sm_kind_name(int kind) {
  static const char* names[] = {"load", "store", "atomic", "acquire", "release", "acq-rel"};
  return kind >= 0 && kind < 6 ? names[kind] : "?";
}

const char* scope_name(int scope) {
  static const char* names[] = {"cta", "gpu", "system", "rsvd"};
  return scope >= 0 && scope < 4 ? names[scope] : "?";
}

const Layout& sm_req_layout() {
  static const Layout layout({{"kind", 3},
                              {"scope", 2},
                              {"tag", kReqTagWidth},
                              {"addr", kAddrWidth},
                              {"mask", kSectorBytes},
                              {"data", kSectorBytes * 8},
                              {"amo_op", 4},
                              {"amo_size", 1}});
  return layout;
}

const Layout& sm_rsp_layout() {
  static const Layout layout({{"kind", 2}, {"status", 2}, {"tag", kReqTagWidth}, {"data", kSectorBytes * 8}});
  return layout;
}

Bits encode_sm_request(const SmRequest& request) {
  const Layout& layout = sm_req_layout();
  Bits bits;
  auto put = [&](const char* name, uint64_t value) {
    auto& field = layout.field(name);
    bits.set(field.lsb, field.width, value);
  };
  put("kind", request.kind);
  put("scope", request.scope);
  put("tag", request.tag);
  put("addr", request.addr);
  put("mask", request.mask);
  bits.set_bytes(layout.field("data").lsb, kSectorBytes, request.data.b);
  put("amo_op", request.amo_op);
  put("amo_size", request.amo_size);
  return bits;
}

SmResponse decode_sm_response(const Bits& bits) {
  const Layout& layout = sm_rsp_layout();
  auto take = [&](const char* name) {
    auto& field = layout.field(name);
    return bits.get(field.lsb, field.width);
  };
  SmResponse response;
  response.kind = static_cast<int>(take("kind"));
  response.status = static_cast<int>(take("status"));
  response.tag = static_cast<int>(take("tag"));
  bits.get_bytes(layout.field("data").lsb, kSectorBytes, response.data.b);
  return response;
}

int slice_port_of(uint64_t line) {
  unsigned even = 0, odd = 0;
  for (int bit = 0; bit < kLineAddrWidth; bit++) {
    unsigned value = (line >> bit) & 1u;
    if (bit % 2)
      odd ^= value;
    else
      even ^= value;
  }
  unsigned port = even | (odd << 1);
  return static_cast<int>(port & static_cast<unsigned>(kL1.slice_ports - 1));
}

namespace {

uint64_t size_mask(int size) { return size == 1 ? ~uint64_t{0} : 0xffffffffULL; }

int64_t signed_of(uint64_t value, int size) {
  return size == 1 ? static_cast<int64_t>(value) : static_cast<int64_t>(static_cast<int32_t>(value));
}

}  // namespace

uint64_t atomic_result(int op, int size, uint64_t old_value, uint64_t operand, uint64_t compare) {
  uint64_t mask = size_mask(size);
  old_value &= mask;
  operand &= mask;
  compare &= mask;
  uint64_t result = old_value;
  switch (op) {
    case kAmoAdd: result = old_value + operand; break;
    case kAmoMin: result = signed_of(old_value, size) <= signed_of(operand, size) ? old_value : operand; break;
    case kAmoMax: result = signed_of(old_value, size) >= signed_of(operand, size) ? old_value : operand; break;
    case kAmoMinU: result = old_value <= operand ? old_value : operand; break;
    case kAmoMaxU: result = old_value >= operand ? old_value : operand; break;
    case kAmoAnd: result = old_value & operand; break;
    case kAmoOr: result = old_value | operand; break;
    case kAmoXor: result = old_value ^ operand; break;
    case kAmoExch: result = operand; break;
    case kAmoCas: result = old_value == compare ? operand : old_value; break;
    case kAmoFadd: {
      // sse arithmetic of the host rounds to nearest even and keeps subnormals
      float left, right;
      uint32_t left_bits = static_cast<uint32_t>(old_value), right_bits = static_cast<uint32_t>(operand);
      std::memcpy(&left, &left_bits, 4);
      std::memcpy(&right, &right_bits, 4);
      volatile float sum = left + right;
      float stored = sum;
      uint32_t sum_bits;
      std::memcpy(&sum_bits, &stored, 4);
      result = stored != stored ? 0x7fc00000u : sum_bits;
      break;
    }
    default: break;
  }
  return result & mask;
}

bool atomic_is_bad(int op, int size, int scope, uint64_t addr) {
  int bytes = size ? 8 : 4;
  if (scope == kScopeRsvd) return true;
  if (addr % bytes) return true;
  if (op > kAmoFadd) return true;
  if (op == kAmoFadd && (size == 1 || scope == kScopeSystem)) return true;
  return false;
}

uint64_t sector_word(const Sector& data, int offset, int bytes) {
  uint64_t value = 0;
  for (int i = 0; i < bytes; i++) value |= uint64_t{data.b[offset + i]} << (8 * i);
  return value;
}

void put_sector_word(Sector& data, int offset, int bytes, uint64_t value) {
  for (int i = 0; i < bytes; i++) data.b[offset + i] = static_cast<uint8_t>(value >> (8 * i));
}

std::string hex_sector(const Sector& data) {
  std::string text;
  char buffer[4];
  for (int i = kSectorBytes - 1; i >= 0; i--) {
    std::snprintf(buffer, sizeof(buffer), "%02x", data.b[i]);
    text += buffer;
  }
  return text;
}
