#include "log.h"
#include "tests.h"

namespace {

struct Mix {
  int sets = 4;
  int lines_per_set = 6;
  uint64_t cycles = 6000;
  uint64_t min_loads = 300;
};

void run_mix(Bench& bench, const Mix& mix) {
  boot(bench);
  bench.sm.lines = bench.line_pool(mix.sets, mix.lines_per_set, static_cast<int>(bench.rng.range(0, kL1.sets - 1)));
  bench.sm.traffic = true;
  bench.run(mix.cycles);
  bench.sm.traffic = false;
  bench.drain();
  uint64_t fills = 0, arrivals = 0;
  for (auto& port : bench.ports) {
    fills += port->fills;
    arrivals += port->arrivals;
  }
  INFO("random run: %llu responses, %llu invalidations, %llu victim fills, %llu load errors",
       (unsigned long long)bench.sm.responses, (unsigned long long)arrivals, (unsigned long long)fills,
       (unsigned long long)bench.sm.load_errors_seen);
  if (bench.sm.loads_checked < mix.min_loads) ERROR("only %llu loads checked", (unsigned long long)bench.sm.loads_checked);
}

void other_writers(Bench& bench, double scale) {
  bench.slice.foreign_write = 0.01 * scale;
  bench.slice.evict = 0.003 * scale;
  bench.slice.random_inv = 0.003 * scale;
  bench.slice.meet_rate = 0.05 * scale;
}

}  // namespace

L1_TEST(l1_random_mix) {
  other_writers(bench, 1.0);
  run_mix(bench, {});
}

L1_TEST(l1_random_init) {
  // the runner starts every flop at random, and the two runs each start from a reset
  other_writers(bench, 1.0);
  Mix mix;
  mix.cycles = 2000;
  mix.min_loads = 150;
  run_mix(bench, mix);
  run_mix(bench, mix);
}

L1_TEST(l1_random_tracked) {
  other_writers(bench, 2.0);
  bench.slice.delivery = kDeliverTracked;
  bench.sm.settings.load_gpu = 40;
  run_mix(bench, {});
}

L1_TEST(l1_random_untracked) {
  other_writers(bench, 1.0);
  bench.slice.delivery = kDeliverUntracked;
  bench.sm.settings.acquire = 6;
  run_mix(bench, {});
}

L1_TEST(l1_random_hinted) {
  other_writers(bench, 1.0);
  bench.slice.delivery = kDeliverHinted;
  bench.slice.epoch_cycles = 30;
  bench.slice.latency_max = 90;
  Mix mix;
  mix.sets = 2;
  mix.lines_per_set = 8;
  run_mix(bench, mix);
  uint64_t fills = 0;
  for (auto& port : bench.ports) fills += port->fills;
  if (!fills) ERROR("no victim fill in a run of hinted deliveries with evictions");
}

L1_TEST(l1_random_errors) {
  other_writers(bench, 1.0);
  bench.slice.read_error = 0.05;
  bench.slice.write_error = 0.05;
  bench.slice.atomic_error = 0.05;
  run_mix(bench, {});
}

L1_TEST(l1_random_invalidations) {
  other_writers(bench, 5.0);
  bench.slice.meet_rate = 0.4;
  bench.slice.delivery = kDeliverTracked;
  bench.slice.latency_min = 1;
  bench.slice.latency_max = 10;
  run_mix(bench, {});
}

L1_TEST(l1_random_backpressure) {
  other_writers(bench, 1.0);
  bench.probe_handshakes = true;
  bench.slice.req_ready = 0.3;
  bench.slice.rsp_rate = 0.3;
  bench.sm.settings.rsp_ready = 0.3;
  bench.sm.settings.rate = 1.0;
  run_mix(bench, {});
}

L1_TEST(l1_handshake_probe) {
  other_writers(bench, 2.0);
  bench.probe_handshakes = true;
  bench.slice.req_ready = 0.6;
  bench.sm.settings.rsp_ready = 0.6;
  Mix mix;
  mix.cycles = 3000;
  run_mix(bench, mix);
}

L1_TEST(l1_random_conflict) {
  other_writers(bench, 1.0);
  bench.slice.epoch_cycles = 200;
  Mix mix;
  mix.sets = 1;
  mix.lines_per_set = 9;
  run_mix(bench, mix);
}

L1_TEST(l1_random_dense) {
  other_writers(bench, 4.0);
  bench.slice.meet_rate = 0.5;
  bench.slice.latency_min = 1;
  bench.slice.latency_max = 4;
  bench.slice.perform_max = 2;
  bench.slice.read_error = 0.02;
  bench.slice.write_error = 0.02;
  bench.slice.epoch_cycles = 60;
  bench.sm.settings.rate = 1.0;
  bench.sm.settings.rsp_ready = 0.9;
  Mix mix;
  mix.sets = 2;
  mix.lines_per_set = 5;
  run_mix(bench, mix);
}

L1_TEST(l1_random_slow) {
  other_writers(bench, 1.0);
  bench.slice.latency_min = 40;
  bench.slice.latency_max = 220;
  bench.slice.perform_max = 30;
  bench.slice.epoch_cycles = 150;
  bench.sm.settings.rate = 1.0;
  bench.sm.settings.max_outstanding = 160;
  bench.sm.settings.acquire = 1;
  bench.sm.settings.acq_rel = 0;
  Mix mix;
  mix.sets = 16;
  mix.lines_per_set = 5;
  mix.cycles = 8000;
  run_mix(bench, mix);
}

// invalidations on every port in most cycles, with the sm's traffic going on
L1_TEST(l1_random_inv_storm) {
  other_writers(bench, 3.0);
  bench.slice.random_inv = 0.3;
  bench.slice.evict = 0.05;
  bench.slice.delivery = kDeliverTracked;
  bench.slice.latency_min = 1;
  bench.slice.latency_max = 12;
  bench.sm.settings.rate = 1.0;
  bench.sm.settings.rsp_ready = 0.9;
  Mix mix;
  mix.cycles = 5000;
  mix.min_loads = 40;
  run_mix(bench, mix);
}

// every setting drawn from the seed
L1_TEST(l1_random_sweep) {
  Rng& rng = bench.rng;
  other_writers(bench, static_cast<double>(rng.range(0, 60)) / 10.0);
  bench.slice.meet_rate = static_cast<double>(rng.range(0, 60)) / 100.0;
  bench.slice.req_ready = static_cast<double>(rng.range(2, 10)) / 10.0;
  bench.slice.rsp_rate = static_cast<double>(rng.range(2, 10)) / 10.0;
  bench.slice.latency_min = static_cast<int>(rng.range(1, 30));
  bench.slice.latency_max = bench.slice.latency_min + static_cast<int>(rng.range(0, 120));
  bench.slice.perform_max = static_cast<int>(rng.range(0, 20));
  bench.slice.delivery = static_cast<int>(rng.range(0, 3));
  bench.slice.epoch_cycles = rng.chance(0.5) ? static_cast<int>(rng.range(8, 200)) : 4096;
  double errors = rng.chance(0.5) ? static_cast<double>(rng.range(0, 8)) / 100.0 : 0.0;
  bench.slice.read_error = bench.slice.write_error = bench.slice.atomic_error = errors;
  bench.slice.inv_pace = static_cast<double>(rng.range(3, 10)) / 10.0;
  bench.sm.settings.rate = static_cast<double>(rng.range(3, 10)) / 10.0;
  bench.sm.settings.rsp_ready = static_cast<double>(rng.range(2, 10)) / 10.0;
  bench.sm.settings.max_outstanding = static_cast<int>(rng.range(4, 200));
  bench.sm.settings.store = static_cast<int>(rng.range(0, 40));
  bench.sm.settings.atomic = static_cast<int>(rng.range(0, 20));
  bench.sm.settings.acquire = static_cast<int>(rng.range(0, 8));
  bench.sm.settings.release = static_cast<int>(rng.range(0, 4));
  bench.probe_handshakes = rng.chance(0.2);
  Mix mix;
  mix.sets = static_cast<int>(rng.range(1, 12));
  mix.lines_per_set = static_cast<int>(rng.range(1, 9));
  mix.cycles = 5000;
  mix.min_loads = 100;
  run_mix(bench, mix);
}

L1_TEST(l1_random_long) {
  other_writers(bench, 1.5);
  bench.slice.read_error = 0.01;
  bench.slice.write_error = 0.01;
  bench.slice.atomic_error = 0.01;
  bench.slice.epoch_cycles = 300;
  Mix mix;
  mix.sets = 8;
  mix.lines_per_set = 5;
  mix.cycles = 30000;
  mix.min_loads = 2000;
  run_mix(bench, mix);
}

L1_TEST(l1_reset_traffic) {
  other_writers(bench, 2.0);
  boot(bench);
  bench.sm.lines = bench.line_pool(3, 6, 60);
  for (int round = 0; round < 4; round++) {
    bench.sm.traffic = true;
    bench.run(static_cast<uint64_t>(bench.rng.range(300, 1500)));
    // invalidations in flight and buffered when the reset falls
    for (int i = 0; i < 6; i++) {
      uint64_t line = bench.sm.lines[static_cast<size_t>(bench.rng.range(0, 17))];
      port_of(bench, line).invalidate(line);
    }
    bench.run(static_cast<uint64_t>(bench.rng.range(1, 3)));
    int outstanding = bench.sm.outstanding();
    bench.sm.traffic = false;
    bench.reset(static_cast<int>(bench.rng.range(1, 5)));
    INFO("reset %d with %d sm requests outstanding", round, outstanding);

    // an access in the first cycle after reset, with its slice port not ready for a while
    uint64_t line = bench.sm.lines[static_cast<size_t>(bench.rng.range(0, 17))];
    SlicePort& port = port_of(bench, line);
    port.hold_ready = true;
    uint64_t reads = slice_reads(bench);
    int first = bench.sm.issue(load_of(line * kLineBytes, static_cast<int>(bench.rng.range(0, 2))));
    bench.wait_ready(20);
    bench.run(1);
    if (bench.sm.ops[first].accepted != bench.ready_cycle())
      ERROR("first request after reset accepted @%llu, sm_req_ready_o rose @%llu",
            (unsigned long long)bench.sm.ops[first].accepted, (unsigned long long)bench.ready_cycle());
    bench.run(static_cast<uint64_t>(kCfg.sets + 16));
    if (bench.sm.ops[first].done) ERROR("a load answered after reset while its slice port was not ready, from a copy");
    port.hold_ready = false;
    wait_done(bench, first, 2000);
    // the l1 holds no copy after reset, so the first load was read from the slice
    if (slice_reads(bench) == reads) ERROR("the first load after reset sent no read");
  }
  bench.sm.traffic = true;
  bench.run(1000);
  bench.sm.traffic = false;
  bench.drain();
}

L1_TEST(l1_rsp_hold) {
  other_writers(bench, 3.0);
  boot(bench);
  bench.sm.lines = bench.line_pool(4, 5, 70);
  bench.sm.traffic = true;
  bench.run(1000);
  bench.sm.hold_rsp = true;
  uint64_t acks_before = 0;
  for (auto& port : bench.ports) acks_before += port->acks;
  bench.run(3000);
  uint64_t acks = 0;
  for (auto& port : bench.ports) acks += port->acks;
  if (acks - acks_before < 20)
    ERROR("only %llu invalidations acknowledged while the response port was held not ready",
          (unsigned long long)(acks - acks_before));
  bench.sm.hold_rsp = false;
  bench.run(1000);
  bench.sm.traffic = false;
  bench.drain();
}
