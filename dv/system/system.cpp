#include "system.h"

const char* l1_kind_name(int kind) {
  static const char* names[] = {"load", "store", "atomic", "acquire", "release", "acq-rel"};
  return kind >= 0 && kind < 6 ? names[kind] : "?";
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

namespace {

void put(Bits& bits, const Layout& layout, const char* name, uint64_t value) {
  auto& field = layout.field(name);
  bits.set(field.lsb, field.width, value);
}

uint64_t take(const Bits& bits, const Layout& layout, const char* name) {
  auto& field = layout.field(name);
  return bits.get(field.lsb, field.width);
}

}  // namespace

Bits encode_sm_request(const SmRequest& request) {
  const Layout& layout = sm_req_layout();
  Bits bits;
  put(bits, layout, "kind", request.kind);
  put(bits, layout, "scope", request.scope);
  put(bits, layout, "tag", request.tag);
  put(bits, layout, "addr", request.addr);
  put(bits, layout, "mask", request.mask);
  bits.set_bytes(layout.field("data").lsb, kSectorBytes, request.data.b);
  put(bits, layout, "amo_op", request.amo_op);
  put(bits, layout, "amo_size", request.amo_size);
  return bits;
}

SmRequest decode_sm_request(const Bits& bits) {
  const Layout& layout = sm_req_layout();
  SmRequest request;
  request.kind = static_cast<int>(take(bits, layout, "kind"));
  request.scope = static_cast<int>(take(bits, layout, "scope"));
  request.tag = static_cast<int>(take(bits, layout, "tag"));
  request.addr = take(bits, layout, "addr");
  request.mask = static_cast<uint32_t>(take(bits, layout, "mask"));
  bits.get_bytes(layout.field("data").lsb, kSectorBytes, request.data.b);
  request.amo_op = static_cast<int>(take(bits, layout, "amo_op"));
  request.amo_size = static_cast<int>(take(bits, layout, "amo_size"));
  return request;
}

SmResponse decode_sm_response(const Bits& bits) {
  const Layout& layout = sm_rsp_layout();
  SmResponse response;
  response.kind = static_cast<int>(take(bits, layout, "kind"));
  response.status = static_cast<int>(take(bits, layout, "status"));
  response.tag = static_cast<int>(take(bits, layout, "tag"));
  bits.get_bytes(layout.field("data").lsb, kSectorBytes, response.data.b);
  return response;
}

Bits encode_sm_response(const SmResponse& response) {
  const Layout& layout = sm_rsp_layout();
  Bits bits;
  put(bits, layout, "kind", response.kind);
  put(bits, layout, "status", response.status);
  put(bits, layout, "tag", response.tag);
  bits.set_bytes(layout.field("data").lsb, kSectorBytes, response.data.b);
  return bits;
}
