#include "tests.h"

#include "log.h"

std::vector<TestCase>& test_registry() {
  static std::vector<TestCase> registry;
  return registry;
}

void boot(Bench& bench) {
  bench.reset(6);
  bench.wait_ready(200);
}

SmRequest load_of(uint64_t addr, int scope) {
  SmRequest request;
  request.kind = kLoad;
  request.scope = scope;
  request.addr = addr;
  return request;
}

SmRequest store_of(uint64_t addr, uint32_t mask, const Sector& data, int scope) {
  SmRequest request;
  request.kind = kStore;
  request.scope = scope;
  request.addr = addr;
  request.mask = mask;
  request.data = data;
  return request;
}

SmRequest atomic_of(uint64_t addr, int op, int size, uint64_t operand, uint64_t compare, int scope) {
  SmRequest request;
  request.kind = kAtomic;
  request.scope = scope;
  request.addr = addr;
  request.amo_op = op;
  request.amo_size = size;
  put_sector_word(request.data, 0, 8, operand);
  put_sector_word(request.data, 8, 8, compare);
  return request;
}

SmRequest fence_of(int kind, int scope) {
  SmRequest request;
  request.kind = kind;
  request.scope = scope;
  return request;
}

Sector random_sector(Bench& bench) {
  Sector data{};
  for (int word = 0; word < 4; word++) put_sector_word(data, 8 * word, 8, bench.rng.next());
  return data;
}

void wait_done(Bench& bench, int op, uint64_t timeout) {
  bench.run_until([&] { return bench.sm.ops[op].done; }, timeout, "an sm response");
}

const SmOp& run_request(Bench& bench, const SmRequest& request, uint64_t timeout) {
  int op = bench.sm.issue(request);
  wait_done(bench, op, timeout);
  return bench.sm.ops[op];
}

void wait_quiet(Bench& bench, uint64_t timeout) {
  bench.run_until(
      [&] {
        if (!bench.sm.idle()) return false;
        for (auto& port : bench.ports)
          if (!port->idle()) return false;
        return true;
      },
      timeout, "the l1 and its slice ports to go quiet");
}

int issue_behind(Bench& bench, int first, int gap, const SmRequest& request) {
  // the op is made now and presented from the hook, so the sm port stays free until then
  SmOp op;
  op.req = request;
  op.era = bench.sm.era;
  bench.sm.ops.push_back(op);
  int id = static_cast<int>(bench.sm.ops.size()) - 1;
  auto fired = std::make_shared<bool>(false);
  bench.hooks.push_back([&bench, first, gap, request, id, fired] {
    const SmOp& earlier = bench.sm.ops[first];
    if (*fired || !earlier.accepted || bench.cycle < earlier.accepted + static_cast<uint64_t>(gap)) return;
    *fired = true;
    bench.sm.enqueue(id);
  });
  return id;
}

void warm(Bench& bench, const std::vector<uint64_t>& lines, int scope) {
  for (uint64_t line : lines)
    for (int sector = 0; sector < kSectors; sector++)
      bench.sm.issue(load_of(line * kLineBytes + static_cast<uint64_t>(sector) * kSectorBytes, scope));
  wait_quiet(bench);
}

uint64_t slice_reads(Bench& bench) {
  uint64_t total = 0;
  for (auto& port : bench.ports) total += port->reads;
  return total;
}

SlicePort& port_of(Bench& bench, uint64_t line) { return *bench.ports[static_cast<size_t>(slice_port_of(line))]; }

void quiet_slice(Bench& bench) {
  SliceSettings& slice = bench.slice;
  slice.req_ready = 1.0;
  slice.rsp_rate = 1.0;
  slice.perform_max = 1;
  slice.latency_min = 3;
  slice.latency_max = 8;
}

void expect_reads(Bench& bench, const SmRequest& request, uint64_t reads, const char* why) {
  uint64_t before = slice_reads(bench);
  const SmOp& op = run_request(bench, request);
  wait_quiet(bench);
  uint64_t seen = slice_reads(bench) - before;
  if (seen != reads)
    ERROR("%s: %s %s of %llx caused %llu slice reads, expected %llu", why, scope_name(request.scope),
          sm_kind_name(request.kind), (unsigned long long)request.addr, (unsigned long long)seen,
          (unsigned long long)reads);
  if (op.status != kStatusOk && !op.expect_bad)
    ERROR("%s: %s tag %d answered %s", why, sm_kind_name(request.kind), request.tag, status_name(op.status));
}

void wait_invalidations(Bench& bench) {
  bench.run_until(
      [&] {
        for (auto& port : bench.ports)
          if (!port->inv_queue.empty() || !port->sent_jobs.empty()) return false;
        return true;
      },
      2000, "every invalidation to be acknowledged");
}

bool resident(Bench& bench, uint64_t addr) {
  uint64_t before = slice_reads(bench);
  run_request(bench, load_of(addr, kScopeCta));
  wait_quiet(bench);
  return slice_reads(bench) == before;
}
