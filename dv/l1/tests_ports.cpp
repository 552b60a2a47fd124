#include <algorithm>
#include <cstdio>
#include <memory>

#include "Vbxw_l1_top.h"
#include "log.h"
#include "tests.h"

namespace {

struct Seen {
  int port;
  Request request;
  uint64_t cycle;
};

// every slice request from now on, in handshake order
std::shared_ptr<std::vector<Seen>> record_requests(Bench& bench) {
  auto seen = std::make_shared<std::vector<Seen>>();
  bench.request_watchers.push_back(
      [&bench, seen](int port, const Request& request) { seen->push_back({port, request, bench.cycle}); });
  return seen;
}

std::string describe(const Request& request) {
  char text[160];
  std::snprintf(text, sizeof text, "%s %s of %llx, sm %d, tag %d", scope_name(request.scope),
                req_kind_name(request.kind), (unsigned long long)request.addr, request.sm, request.tag);
  return text;
}

// the field of a slice request that differs from what its sm request must send, or empty
std::string mismatch(const SmRequest& want, int port, const Request& got, int sm) {
  if (port != slice_port_of(line_of(want.addr))) return "port";
  if (got.sm != sm) return "sm";
  int kind = want.kind == kLoad ? kReqRead : (want.kind == kStore ? kReqWrite : kReqAtomic);
  if (got.kind != kind) return "kind";
  if (got.scope != want.scope) return "scope";
  if (kind != kReqAtomic && sector_of(got.addr) != sector_of(want.addr)) return "sector";
  if (kind == kReqWrite) {
    if (got.mask != want.mask) return "mask";
    for (int byte = 0; byte < kSectorBytes; byte++)
      if (((want.mask >> byte) & 1u) && got.data.b[byte] != want.data.b[byte]) return "data";
  }
  if (kind == kReqAtomic) {
    if (got.addr != want.addr) return "address";
    if (got.amo_op != want.amo_op) return "operation";
    if (got.amo_size != want.amo_size) return "size";
    int bytes = want.amo_size ? 8 : 4;
    if (sector_word(got.data, 0, bytes) != sector_word(want.data, 0, bytes)) return "operand";
    if (want.amo_op == kAmoCas && sector_word(got.data, 8, bytes) != sector_word(want.data, 8, bytes))
      return "compare value";
  }
  return "";
}

uint64_t fresh_line(Bench& bench, int set, int port) {
  return bench.line_at(0x90000 + static_cast<uint64_t>(bench.rng.range(0, 1 << 22)), set, port);
}

SmRequest random_store(Bench& bench, uint64_t addr) {
  uint32_t mask = static_cast<uint32_t>(bench.rng.next());
  if (bench.rng.chance(0.3)) mask = ~0u;
  if (bench.rng.chance(0.05)) mask = 0;
  return store_of(addr, mask, random_sector(bench), static_cast<int>(bench.rng.range(0, 2)));
}

SmRequest random_atomic(Bench& bench, uint64_t addr) {
  Rng& rng = bench.rng;
  int op = static_cast<int>(rng.range(0, kAmoFadd));
  int size = op == kAmoFadd ? 0 : static_cast<int>(rng.range(0, 1));
  int scope = static_cast<int>(rng.range(0, op == kAmoFadd ? 1 : 2));
  int bytes = size ? 8 : 4;
  uint64_t offset = static_cast<uint64_t>(rng.range(0, kSectorBytes / bytes - 1) * bytes);
  uint64_t operand = op == kAmoFadd ? 0x3f800000u + static_cast<uint32_t>(rng.range(0, 0x7fffff)) : rng.next();
  return atomic_of((addr & ~uint64_t{31}) + offset, op, size, operand, rng.chance(0.5) ? rng.next() : 0, scope);
}

enum Access : int { kLoadCta, kLoadGpu, kLoadSystem, kStoreAny, kAtomicAny, kAccessKinds };

SmRequest access_of(Bench& bench, int access, uint64_t addr) {
  switch (access) {
    case kLoadCta: return load_of(addr, kScopeCta);
    case kLoadGpu: return load_of(addr, kScopeGpu);
    case kLoadSystem: return load_of(addr, kScopeSystem);
    case kStoreAny: return random_store(bench, addr);
    default: return random_atomic(bench, addr);
  }
}

void random_writers(Bench& bench) {
  bench.slice.foreign_write = 0.01;
  bench.slice.evict = 0.003;
  bench.slice.random_inv = 0.003;
  bench.slice.meet_rate = 0.05;
}

// not-ready stretches on every port
struct Stalls {
  bool enabled = true;
  double on_arrival = 0.5;
  double start = 0.04;
  int longest = 24;
  std::vector<int> left = std::vector<int>(kMaxPorts, 0);
};

std::shared_ptr<Stalls> stall_ports(Bench& bench) {
  auto stalls = std::make_shared<Stalls>();
  bench.hooks.push_back([&bench, stalls] {
    for (int index = 0; index < kL1.slice_ports; index++) {
      SlicePort& port = *bench.ports[static_cast<size_t>(index)];
      int& left = stalls->left[static_cast<size_t>(index)];
      if (!stalls->enabled) {
        left = 0;
        continue;
      }
      // req_valid_o is read after the last edge, so a request that was not waiting appears in this cycle
      bool fresh = bench.top->req_valid_o[index] && !port.waiting();
      if (left == 0) {
        if (fresh && bench.rng.chance(stalls->on_arrival))
          left = static_cast<int>(bench.rng.range(1, 8));
        else if (bench.rng.chance(stalls->start))
          left = static_cast<int>(bench.rng.range(1, stalls->longest));
      }
      port.hold_ready = left > 0;
      port.force_ready = left == 0;
      if (left > 0) left--;
    }
  });
  return stalls;
}

void release_ports(Bench& bench) {
  for (auto& port : bench.ports) {
    port->hold_ready = false;
    port->force_ready = false;
  }
}

std::vector<int> sm_ids(Bench& bench) {
  int largest = kCfg.num_sm - 1;
  std::vector<int> ids = {largest, 0, 0x15 & largest, 0x0a & largest, largest};
  while (ids.size() < 8) {
    int id = static_cast<int>(bench.rng.range(0, largest));
    if (id != ids.back()) ids.push_back(id);
  }
  return ids;
}

}  // namespace

L1_TEST(l1_sm_id_first_request) {
  std::vector<int> ids = sm_ids(bench);
  auto seen = record_requests(bench);
  std::vector<uint64_t> pool;

  for (size_t round = 0; round < ids.size(); round++) {
    int id = ids[round];
    int previous = bench.sm_id;
    int mode = static_cast<int>(round % 3);

    // sm_id_i changes only while rst_ni is low
    if (round > 0) {
      for (int i = 0; i < 3; i++) {
        int64_t pick = bench.rng.range(0, static_cast<int64_t>(bench.sm.lines.size()) - 1);
        uint64_t line = bench.sm.lines[static_cast<size_t>(pick)];
        port_of(bench, line).invalidate(line);
      }
      bench.run(static_cast<uint64_t>(bench.rng.range(1, 3)));
      bench.sm.traffic = false;
    }
    int outstanding = bench.sm.outstanding();
    bool decoy = round % 2 == 1;
    int low = static_cast<int>(bench.rng.range(decoy ? 2 : 1, 6));
    int change = decoy ? low - 1 : static_cast<int>(bench.rng.range(0, low - 1));
    bench.assert_reset();
    release_ports(bench);
    if (decoy) bench.sm_id = id ^ (kCfg.num_sm - 1);
    bench.run(static_cast<uint64_t>(change));
    bench.sm_id = id;
    bench.run(static_cast<uint64_t>(low - change));

    // first accesses after reset
    bench.slice = SliceSettings();
    quiet_slice(bench);
    bench.slice.delivery = kDeliverMixed;
    bench.slice.req_ready = mode == 1 ? 0.4 : 1.0;
    std::vector<int> burst;
    std::vector<int> fences;
    std::vector<int> sets;
    auto next_line = [&](int port) {
      int set;
      do set = static_cast<int>(bench.rng.range(0, kL1.sets - 1));
      while (std::find(sets.begin(), sets.end(), set) != sets.end());
      sets.push_back(set);
      return fresh_line(bench, set, port);
    };
    for (int i = 0; i < kAccessKinds; i++) {
      int access = (static_cast<int>(round) + i) % kAccessKinds;
      uint64_t line = next_line((static_cast<int>(round) + i) % kL1.slice_ports);
      burst.push_back(bench.sm.issue(access_of(bench, access, addr_of(line, static_cast<int>(bench.rng.range(0, 3))))));
    }
    fences.push_back(bench.sm.issue(fence_of(kRelease, kScopeGpu)));
    fences.push_back(bench.sm.issue(fence_of(kAcquire, kScopeGpu)));
    uint64_t behind = next_line(static_cast<int>(round) % kL1.slice_ports);
    burst.push_back(bench.sm.issue(load_of(addr_of(behind, 1), kScopeSystem)));
    int first = burst.front();
    uint64_t first_line = line_of(bench.sm.ops[first].req.addr);
    SlicePort& first_port = port_of(bench, first_line);
    int hold = mode == 2 ? static_cast<int>(bench.rng.range(1, kCfg.sets + 16)) : 0;
    if (hold) first_port.hold_ready = true;

    bench.release_reset();
    uint64_t release = bench.cycle;
    size_t mark = seen->size();
    bench.wait_ready(20);
    bench.run(1);
    if (bench.sm.ops[first].accepted != bench.ready_cycle())
      ERROR("round %zu: first request after reset accepted @%llu, sm_req_ready_o rose @%llu", round,
            (unsigned long long)bench.sm.ops[first].accepted, (unsigned long long)bench.ready_cycle());
    if (hold) {
      bench.run_until([&] { return bench.cycle >= bench.sm.ops[first].accepted + static_cast<uint64_t>(hold); },
                      static_cast<uint64_t>(hold) + 10, "the end of the hold");
      first_port.hold_ready = false;
    }
    wait_quiet(bench);
    INFO("round %zu: sm_id_i %d (was %d), reset %d cycles low with the id set after %d%s, %d sm requests "
         "discarded, port %s",
         round, id, previous, low, change, decoy ? " and a decoy before" : "", outstanding,
         mode == 0 ? "always ready" : (mode == 1 ? "ready at random" : "held for the first request"));

    // each access sent once, unchanged, with the new id
    std::vector<bool> matched(burst.size(), false);
    for (size_t index = mark; index < seen->size(); index++) {
      const Seen& record = (*seen)[index];
      if (record.request.kind == kReqVictimFill) continue;
      bool found = false;
      for (size_t i = 0; i < burst.size() && !found; i++) {
        const SmOp& op = bench.sm.ops[static_cast<size_t>(burst[i])];
        if (matched[i] || line_of(op.req.addr) != line_of(record.request.addr)) continue;
        found = true;
        matched[i] = true;
        std::string wrong = mismatch(op.req, record.port, record.request, id);
        if (!wrong.empty())
          ERROR("round %zu: %s tag %d reached port %d @%llu as %s, which differs in its %s (sm_id_i %d, previous %d)",
                round, sm_kind_name(op.req.kind), op.req.tag, record.port, (unsigned long long)record.cycle,
                describe(record.request).c_str(), wrong.c_str(), id, previous);
        if (burst[i] == first)
          INFO("round %zu: first request accepted @%llu, %llu cycles after rst_ni rose, at its slice port @%llu",
               round, (unsigned long long)op.accepted, (unsigned long long)(op.accepted - release),
               (unsigned long long)record.cycle);
      }
      if (!found)
        ERROR("round %zu: port %d sent %s @%llu, which no access of the round asked for", round, record.port,
              describe(record.request).c_str(), (unsigned long long)record.cycle);
    }
    for (size_t i = 0; i < burst.size(); i++) {
      const SmOp& op = bench.sm.ops[static_cast<size_t>(burst[i])];
      if (!matched[i])
        ERROR("round %zu: %s %s tag %d of %llx never reached its slice port", round, scope_name(op.req.scope),
              sm_kind_name(op.req.kind), op.req.tag, (unsigned long long)op.req.addr);
      if (op.status != kStatusOk)
        ERROR("round %zu: %s tag %d answered %s", round, sm_kind_name(op.req.kind), op.req.tag, status_name(op.status));
    }
    for (int fence : fences)
      if (bench.sm.ops[static_cast<size_t>(fence)].status != kStatusOk)
        ERROR("round %zu: fence tag %d answered %s", round, bench.sm.ops[static_cast<size_t>(fence)].req.tag,
              status_name(bench.sm.ops[static_cast<size_t>(fence)].status));

    // victim fills
    int fill_port = static_cast<int>(round) % kL1.slice_ports;
    int fill_set;
    do fill_set = static_cast<int>(bench.rng.range(0, kL1.sets - 1));
    while (std::find(sets.begin(), sets.end(), fill_set) != sets.end());
    bench.ports[static_cast<size_t>(fill_port)]->delivery = kDeliverHinted;
    for (int way = 0; way < kL1.ways; way++) warm(bench, {fresh_line(bench, fill_set, fill_port)});
    run_request(bench, load_of(addr_of(fresh_line(bench, fill_set, -1), 0), kScopeGpu));
    wait_quiet(bench);
    bench.ports[static_cast<size_t>(fill_port)]->delivery = -1;

    // traffic up to the next reset
    bench.slice.req_ready = 0.7;
    random_writers(bench);
    pool = bench.line_pool(3, 6, static_cast<int>(bench.rng.range(0, kL1.sets - 1)));
    bench.sm.lines = pool;
    bench.sm.traffic = true;
    bench.run(static_cast<uint64_t>(bench.rng.range(400, 900)));
    bench.ports[static_cast<size_t>(bench.rng.range(0, kL1.slice_ports - 1))]->hold_ready = true;
    bench.run(static_cast<uint64_t>(bench.rng.range(4, 16)));

    // id and kinds of the round
    uint64_t kinds[4] = {0, 0, 0, 0};
    for (size_t index = mark; index < seen->size(); index++) {
      const Seen& record = (*seen)[index];
      kinds[record.request.kind]++;
      if (record.request.sm != id)
        ERROR("round %zu: port %d sent %s @%llu, %llu cycles after rst_ni rose, with sm %d while sm_id_i is %d "
              "(previous %d)",
              round, record.port, describe(record.request).c_str(), (unsigned long long)record.cycle,
              (unsigned long long)(record.cycle - release), record.request.sm, id, previous);
    }
    for (int kind = 0; kind < 4; kind++)
      if (!kinds[kind]) ERROR("round %zu: no %s sent, so its sm field went unchecked", round, req_kind_name(kind));
    INFO("round %zu: %llu reads, %llu writes, %llu atomics and %llu victim fills carried sm %d", round,
         (unsigned long long)kinds[kReqRead], (unsigned long long)kinds[kReqWrite],
         (unsigned long long)kinds[kReqAtomic], (unsigned long long)kinds[kReqVictimFill], id);
  }
  bench.sm.traffic = false;
  release_ports(bench);
  bench.drain();
  bench.request_watchers.clear();
}

L1_TEST(l1_slice_port_backpressure) {
  // hints must not age out between the warm-up and the eviction of the exact fill rounds
  bench.slice.epoch_cycles = 1 << 20;
  boot(bench);
  auto seen = record_requests(bench);
  auto stalls = stall_ports(bench);

  // system-scope loads never hit or merge, so every access of this stream sends exactly one request
  quiet_slice(bench);
  bench.probe_handshakes = true;
  std::vector<uint64_t> lines;
  for (int port = 0; port < kL1.slice_ports; port++)
    for (int i = 0; i < 2; i++)
      lines.push_back(fresh_line(bench, static_cast<int>(lines.size() * 7 % kL1.sets), port));
  bench.sm.lines = lines;
  bench.slice.random_inv = 0.01;
  bench.slice.foreign_write = 0.01;
  size_t mark = seen->size();
  std::vector<int> stream;
  for (int i = 0; i < 600; i++) {
    uint64_t addr = addr_of(lines[static_cast<size_t>(bench.rng.range(0, static_cast<int64_t>(lines.size()) - 1))],
                            static_cast<int>(bench.rng.range(0, 3)));
    int pick = static_cast<int>(bench.rng.range(0, 99));
    SmRequest request;
    if (pick < 35)
      request = load_of(addr, kScopeSystem);
    else if (pick < 70)
      request = random_store(bench, addr);
    else if (pick < 92)
      request = random_atomic(bench, addr);
    else if (pick < 96)
      request = fence_of(static_cast<int>(bench.rng.range(kAcquire, kAcqRel)), static_cast<int>(bench.rng.range(0, 2)));
    else {
      request = load_of(addr, kScopeCta);
      request.scope = kScopeRsvd;
    }
    stream.push_back(bench.sm.issue(request));
  }
  wait_quiet(bench, 200000);
  bench.slice.random_inv = 0;
  bench.slice.foreign_write = 0;
  bench.probe_handshakes = false;

  // order on each line
  std::vector<int> accesses;
  for (int op : stream) {
    const SmOp& each = bench.sm.ops[static_cast<size_t>(op)];
    if (is_access(each.req.kind) && !each.must_skip && each.seq > 0) accesses.push_back(op);
  }
  auto seq_of = [&](int op) { return bench.sm.ops[static_cast<size_t>(op)].seq; };
  std::sort(accesses.begin(), accesses.end(), [&](int a, int b) { return seq_of(a) < seq_of(b); });
  uint64_t ordered = 0;
  for (uint64_t line : lines) {
    std::vector<int> want;
    for (int op : accesses)
      if (line_of(bench.sm.ops[static_cast<size_t>(op)].req.addr) == line) want.push_back(op);
    std::vector<const Seen*> got;
    for (size_t index = mark; index < seen->size(); index++)
      if ((*seen)[index].request.kind != kReqVictimFill && line_of((*seen)[index].request.addr) == line)
        got.push_back(&(*seen)[index]);
    size_t common = std::min(want.size(), got.size());
    for (size_t i = 0; i < common; i++) {
      const SmOp& op = bench.sm.ops[static_cast<size_t>(want[i])];
      std::string wrong = mismatch(op.req, got[i]->port, got[i]->request, bench.sm_id);
      if (!wrong.empty()) {
        ERROR("line %llx: slice request %zu is %s @%llu, but access %zu in acceptance order is %s %s tag %d of %llx "
              "(differs in its %s)",
              (unsigned long long)line, i, describe(got[i]->request).c_str(), (unsigned long long)got[i]->cycle, i,
              scope_name(op.req.scope), sm_kind_name(op.req.kind), op.req.tag, (unsigned long long)op.req.addr,
              wrong.c_str());
        break;
      }
      ordered++;
    }
    if (want.size() != got.size())
      ERROR("line %llx: %zu accesses accepted, %zu slice requests sent (lost or duplicated)", (unsigned long long)line,
            want.size(), got.size());
  }
  INFO("ordered stream: %llu requests in acceptance order on %zu lines", (unsigned long long)ordered, lines.size());

  // exact victim-fill counts
  int counted = 0;
  for (int round = 0; round < 8; round++) {
    int port = round % kL1.slice_ports;
    int hinted = 1 + round % kSectors;
    int set = static_cast<int>(bench.rng.range(0, kL1.sets - 1));
    bench.ports[static_cast<size_t>(port)]->delivery = kDeliverHinted;
    std::vector<uint64_t> ways;
    for (int way = 0; way < kL1.ways; way++) {
      ways.push_back(fresh_line(bench, set, port));
      for (int sector = 0; sector < hinted; sector++) bench.sm.issue(load_of(addr_of(ways.back(), sector), kScopeCta));
    }
    wait_quiet(bench);
    bool full = true;
    for (uint64_t line : ways)
      for (int sector = 0; sector < hinted; sector++) full = full && resident(bench, addr_of(line, sector));
    if (!full) {
      INFO("fill round %d: set %d does not hold the %d lines just loaded, so the count is not exact", round, set,
           kL1.ways);
      bench.ports[static_cast<size_t>(port)]->delivery = -1;
      continue;
    }
    size_t before = seen->size();
    bench.ports[static_cast<size_t>(port)]->delivery = kDeliverTracked;
    int miss_port = static_cast<int>(bench.rng.range(0, kL1.slice_ports - 1));
    bench.sm.issue(load_of(addr_of(fresh_line(bench, set, miss_port), 0), kScopeGpu));
    // reads of the same port beside the fills
    for (int i = 0; i < 6; i++)
      bench.sm.issue(load_of(addr_of(fresh_line(bench, (set + 1 + i) % kL1.sets, port), i % 4), kScopeSystem));
    wait_quiet(bench);
    bench.ports[static_cast<size_t>(port)]->delivery = -1;
    std::vector<uint64_t> sectors;
    for (size_t index = before; index < seen->size(); index++)
      if ((*seen)[index].request.kind == kReqVictimFill) sectors.push_back(sector_of((*seen)[index].request.addr));
    std::sort(sectors.begin(), sectors.end());
    bool one_line = !sectors.empty() && line_of(sectors.front() << 5) == line_of(sectors.back() << 5) &&
                    std::find(ways.begin(), ways.end(), sectors.front() >> 2) != ways.end();
    bool distinct = std::adjacent_find(sectors.begin(), sectors.end()) == sectors.end();
    if (static_cast<int>(sectors.size()) != hinted || !one_line || !distinct)
      ERROR("fill round %d: eviction of a line with %d hinted sectors sent %zu victim fills%s%s", round, hinted,
            sectors.size(), one_line ? "" : ", not all of one evicted line", distinct ? "" : ", some twice");
    counted++;
  }
  INFO("%d of 8 evictions sent exactly the hinted sectors of one line", counted);
  if (counted < 6) ERROR("only %d of 8 fill rounds could be counted exactly", counted);

  // random traffic
  bench.slice = SliceSettings();
  bench.slice.epoch_cycles = 1 << 20;
  random_writers(bench);
  bench.sm.settings = SmSettings();
  bench.sm.lines = bench.line_pool(4, 6, static_cast<int>(bench.rng.range(0, kL1.sets - 1)));
  bench.probe_handshakes = true;
  uint64_t reads = 0, writes = 0, atomics = 0, fills = 0;
  for (auto& port : bench.ports) {
    reads -= port->reads;
    writes -= port->writes;
    atomics -= port->atomics;
    fills -= port->fills;
  }
  bench.sm.traffic = true;
  bench.run(8000);
  bench.sm.traffic = false;
  bench.drain();
  bench.probe_handshakes = false;
  for (auto& port : bench.ports) {
    reads += port->reads;
    writes += port->writes;
    atomics += port->atomics;
    fills += port->fills;
  }
  INFO("random traffic: %llu reads, %llu writes, %llu atomics, %llu victim fills",
       (unsigned long long)reads, (unsigned long long)writes, (unsigned long long)atomics, (unsigned long long)fills);
  if (!reads || !writes || !atomics || !fills) ERROR("random traffic left a request kind out");

  uint64_t presented = 0, stalled = 0;
  for (auto& port : bench.ports) {
    presented += port->presented;
    stalled += port->stalled_on_arrival;
  }
  INFO("%llu slice requests presented, %llu of them met req_ready_i low in their first cycle",
       (unsigned long long)presented, (unsigned long long)stalled);
  if (stalled * 5 < presented) ERROR("too few requests met a not-ready port in their first cycle");

  // throughput targets, every port always ready
  stalls->enabled = false;
  bench.hooks.clear();
  for (auto& port : bench.ports) {
    port->hold_ready = false;
    port->force_ready = true;
  }
  bench.slice = SliceSettings();
  quiet_slice(bench);
  bench.slice.delivery = kDeliverTracked;

  std::vector<uint64_t> resident_lines;
  for (int set = 0; set < kL1.sets; set++)
    for (int way = 0; way < 2; way++) resident_lines.push_back(fresh_line(bench, set, -1));
  warm(bench, resident_lines);
  SmSettings hits;
  hits.load_cta = 1;
  hits.load_gpu = hits.load_system = hits.store = hits.atomic = 0;
  hits.acquire = hits.release = hits.acq_rel = hits.reserved = hits.bad_atomic = 0;
  hits.rate = 1.0;
  hits.rsp_ready = 1.0;
  hits.max_outstanding = 200;
  bench.sm.settings = hits;
  bench.sm.lines = resident_lines;
  uint64_t before_reads = slice_reads(bench);
  bench.sm.traffic = true;
  bench.run(200);
  uint64_t start = bench.sm.responses;
  bench.run(3000);
  double hit_rate = static_cast<double>(bench.sm.responses - start) / 3000.0;
  bench.sm.traffic = false;
  wait_quiet(bench);
  if (slice_reads(bench) != before_reads)
    ERROR("%llu slice reads while every load should hit", (unsigned long long)(slice_reads(bench) - before_reads));
  bench.measure("load_hit_responses_per_cycle_after_stalls", hit_rate, ">=", 0.95);

  bench.slice.fixed_latency = true;
  bench.slice.fixed = 400;
  bench.max_reads_in_flight = 0;
  for (int i = 0; i < 3 * kL1.miss_entries; i++)
    bench.sm.issue(load_of(addr_of(fresh_line(bench, i % kL1.sets, -1), i / kL1.sets % 4), kScopeGpu));
  wait_quiet(bench, 10000);
  bench.slice.fixed_latency = false;
  bench.measure("read_misses_in_flight_after_stalls", static_cast<double>(bench.max_reads_in_flight), ">=",
                kL1.miss_entries);

  int index = static_cast<int>(bench.rng.range(0, kL1.slice_ports - 1));
  SlicePort& sink = *bench.ports[static_cast<size_t>(index)];
  sink.max_credit_hold = 0;
  uint64_t base = sink.arrivals;
  for (int i = 0; i < 1200; i++)
    sink.invalidate(fresh_line(bench, static_cast<int>(bench.rng.range(0, kL1.sets - 1)), index));
  bench.run_until([&] { return sink.arrivals >= base + 100; }, 1000, "100 invalidations");
  uint64_t first = bench.cycle, first_arrivals = sink.arrivals;
  bench.run_until([&] { return sink.arrivals >= base + 1100; }, 4000, "1100 invalidations");
  double sunk = static_cast<double>(sink.arrivals - first_arrivals) / static_cast<double>(bench.cycle - first);
  wait_quiet(bench);
  bench.measure("invalidations_sunk_per_cycle_after_stalls", sunk, ">=", 1.0);
  bench.measure("invalidation_credit_hold_cycles_after_stalls", sink.max_credit_hold, "<=", 8);
  release_ports(bench);
  bench.request_watchers.clear();
}
