#include <algorithm>
#include <memory>
#include <vector>

#include "log.h"
#include "scenario.h"

namespace {

int job_of(const std::vector<L1::Event>& events, uint64_t line, uint64_t after) {
  for (const L1::Event& event : events)
    if (event.line == line && event.cycle >= after) return event.job;
  return -1;
}

}  // namespace

// A job of x and one job of another line for each of the other sms die in the same cycle. One dead job is
// freed per cycle, so the job of x can wait for its free while a second store to x creates a new job for
// the writer of the first, which stays a sharer. The sweep moves that store around the last acknowledge.
BXW_TEST(job_done_line_live) {
  boot(tb);
  const char* name = "job_done_line_live";
  const int writer = 0;
  const int sharer = 1;
  const int second_writer = 2;
  const int others = std::min(kCfg.num_sm - 2, 12);
  int new_jobs = 0;
  int early = 0;

  for (int offset = -8; offset <= 4; offset++) {
    uint64_t x = tb.fresh_line(static_cast<uint32_t>(600 + offset + 8) % kCfg.sets);
    uint64_t addr = x * kLineBytes;
    std::vector<uint64_t> w;
    for (int i = 0; i < others; i++) w.push_back(tb.fresh_line(static_cast<uint32_t>(640 + i) % kCfg.sets));

    // x shared by the writer and sm1, and one other line each for sm2 and up
    for (int sm : {writer, sharer}) expect_tracked(do_load(tb, sm, addr), name);
    for (int i = 0; i < others; i++) expect_tracked(do_load(tb, 2 + i, w[static_cast<size_t>(i)] * kLineBytes), name);
    for (int sm = 0; sm < 2 + others; sm++) tb.l1[sm]->settings.hold_invalidations = true;

    // the job of x is made last, so that a round-robin free reaches it late
    uint64_t start = tb.cycle;
    for (int i = 0; i < others; i++)
      tb.l1[writer]->store(w[static_cast<size_t>(i)] * kLineBytes, 0xffu, random_sector(tb.rng));
    auto first_store = tracker();
    tb.l1[writer]->store(addr, 0xffu, random_sector(tb.rng), kScopeGpu, handler_of(first_store));
    bool sent = tb.run_until(
        [&] {
          if (!received_invalidation(tb, sharer, x, start)) return false;
          for (int i = 0; i < others; i++)
            if (!received_invalidation(tb, 2 + i, w[static_cast<size_t>(i)], start)) return false;
          return true;
        },
        3000, "the invalidations of x and the other lines");
    if (!sent) break;
    int first_job = job_of(tb.l1[sharer]->received, x, start);

    // the last acknowledges of every job fall in one cycle, and the second store is placed around it
    uint64_t last = tb.cycle + 20;
    tb.at(last, [&] {
      for (int sm = 1; sm < 2 + others; sm++) tb.l1[sm]->settings.hold_invalidations = false;
    });
    auto second_store = tracker();
    Sector second_data = random_sector(tb.rng);
    tb.at(static_cast<uint64_t>(static_cast<int64_t>(last) + offset), [&, addr, second_store, second_data] {
      tb.l1[second_writer]->store(addr, 0xff00u, second_data, kScopeGpu, handler_of(second_store));
    });
    if (!tb.run_until([&] { return received_invalidation(tb, writer, x, start); }, 2000,
                      "the invalidation of the writer by the second store"))
      break;
    uint64_t writer_received = tb.l1[writer]->receive_cycle(x, start);
    int second_job = job_of(tb.l1[writer]->received, x, start);
    uint64_t sharer_ack = tb.l1[sharer]->ack_cycle(x, start);
    bool together = sharer_ack == last;
    for (int i = 0; i < others; i++)
      together = together && tb.l1[2 + i]->ack_cycle(w[static_cast<size_t>(i)], start) == last;
    if (!together)
      ERROR("%s: offset %d: the acknowledges did not fall as planned (sm1 @%llu, planned @%llu)", name, offset,
            (unsigned long long)sharer_ack, (unsigned long long)last);

    // a read while the writer's invalidation is held must wait for its acknowledge and go untracked
    tb.run(30);
    auto read = tracker();
    tb.l1[sharer]->load(addr, kScopeGpu, handler_of(read));
    tb.run(80);
    if (read->done)
      ERROR("%s: offset %d: sm1's read of x was answered @%llu while the writer had not acknowledged", name,
            offset, (unsigned long long)read->result.first_valid);
    if (second_store->done)
      ERROR("%s: offset %d: the second store was answered @%llu before the writer acknowledged", name, offset,
            (unsigned long long)second_store->result.first_valid);
    tb.l1[writer]->settings.hold_invalidations = false;
    tb.run_until([&] { return read->done && second_store->done && first_store->done; }, 4000,
                 "the read and the stores of x");
    uint64_t writer_ack = tb.l1[writer]->ack_cycle(x, start);
    if (!writer_ack) {
      ERROR("%s: offset %d: the writer never acknowledged x", name, offset);
    } else {
      if (read->done && (read->result.first_valid <= writer_ack || read->result.tracked))
        ERROR("%s: offset %d: the read of x was answered @%llu%s, with the writer's acknowledge @%llu", name, offset,
              (unsigned long long)read->result.first_valid, read->result.tracked ? " tracked" : "",
              (unsigned long long)writer_ack);
      if (second_store->done && second_store->result.first_valid <= writer_ack)
        ERROR("%s: offset %d: the second store was answered @%llu before the writer's acknowledge @%llu", name,
              offset, (unsigned long long)second_store->result.first_valid, (unsigned long long)writer_ack);
    }
    if (read->done && read->result.status == kStatusOk && !same_bytes(read->result.data, second_data, 0xff00u))
      ERROR("%s: offset %d: the read of x after the second store misses its bytes", name, offset);

    // A store that comes after the first job died makes a job of its own. One that also takes an index
    // outside the jobs freed with the first was made before any of them could be offered again, which is
    // within the four-cycle quarantine of the first free and so ahead of the free of a late job of x.
    if (second_job != first_job) {
      new_jobs++;
      bool outside = true;
      for (int i = 0; i < others; i++)
        if (job_of(tb.l1[2 + i]->received, w[static_cast<size_t>(i)], start) == second_job) outside = false;
      if (outside) early++;
    }
    INFO("%s: offset %d: first job %d, second job %d, store accepted @%llu, last acknowledge @%llu, writer "
         "invalidated @%llu",
         name, offset, first_job, second_job, (unsigned long long)second_store->result.accept,
         (unsigned long long)last, (unsigned long long)writer_received);
    tb.drain();

    // once both jobs are done the line is clean: a read goes tracked and the next store invalidates it
    Completion again = do_load(tb, sharer, addr + 64);
    expect_tracked(again, name);
    uint64_t before_follow = tb.cycle;
    Completion follow = do_store(tb, second_writer, addr + 96, 0xf0u, random_sector(tb.rng));
    uint64_t sm1_again = tb.l1[sharer]->ack_cycle(x, before_follow);
    if (again.tracked && (!sm1_again || sm1_again >= follow.first_valid))
      ERROR("%s: offset %d: sm1 was delivered x tracked, but the next store was answered @%llu without its "
            "acknowledge",
            name, offset, (unsigned long long)follow.first_valid);
  }
  if (!new_jobs) ERROR("%s: no second store created a job of its own", name);
  if (!early) ERROR("%s: no second job took an index outside the jobs freed with the first", name);
  finish(tb);
}
