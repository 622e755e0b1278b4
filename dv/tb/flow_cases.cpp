#include "apb_driver.h"
#include "mem_model.h"
#include "notice_agent.h"
#include "tests.h"

namespace tb {

// port 0 sends at full rate into one slice and stops taking responses, so it climbs to its tracker limit with
// its next request right behind, while the other ports keep sending to the same slice
void test_stuck_port_limit(Env& env) {
  constexpr int kLimit = 4;
  constexpr uint64_t kStuck = 1500;
  constexpr uint64_t kMinDone = 60;
  env.apb_write(kRegTrkLimit, kLimit);
  env.trk_limit = kLimit;

  // grants held behind the withheld response credits would otherwise time out, which is legal but not the point
  env.apb_write(kRegRsvTimeout, DORL_RSV_TIMEOUT_MAX);
  env.rsv_timeout = DORL_RSV_TIMEOUT_MAX;
  for (int round = 0; round < 3 && !g_stop; round++) {
    const int slice = (2 + 3 * round) % kSlices;
    AddrPool pool;
    for (int i = 0; i < 192; i++) pool.lines.push_back(fresh_line(slice, int(env.rng.below(kSets))));
    traffic_on(env, &pool);
    for (int port = 0; port < kPorts; port++) {
      Traffic& traffic = env.traffic[port];
      traffic.load = port == 0 ? 1.0 : 0.6;
      traffic.max_pending = 40;
      traffic.poison = 0;
      if (round == 1) fill_mix(traffic, 0.8, 0.1, 0.1, 0, 0, 0, 0);
      if (round == 2) fill_mix(traffic, 0.3, 0.4, 0.2, 0.1, 0, 0, 0);
    }
    env.run(400);
    env.ports[0]->stall_responses = true;
    env.run(300);
    uint64_t before[kPorts];
    for (int port = 0; port < kPorts; port++) before[port] = env.ports[port]->completed;
    env.run(kStuck);
    for (int port = 1; port < kPorts; port++) {
      const uint64_t moved = env.ports[port]->completed - before[port];
      if (moved < kMinDone) {
        fail("round %d: port %d completed %llu requests to slice %d in %llu cycles while port 0 was stuck at a tracker "
             "limit of %d", round, port, (unsigned long long)moved, slice, (unsigned long long)kStuck, kLimit);
      }
    }
    note("round %d: ports 1 to 3 completed %llu, %llu and %llu requests to slice %d while port 0 was stuck", round,
         (unsigned long long)(env.ports[1]->completed - before[1]), (unsigned long long)(env.ports[2]->completed - before[2]),
         (unsigned long long)(env.ports[3]->completed - before[3]), slice);
    env.traffic_off();
    env.ports[0]->stall_responses = false;
    env.progress();
    wait_idle(env);
  }
  env.apb_write(kRegTrkLimit, DORL_TRK_LIMIT_RESET);
  env.trk_limit = DORL_TRK_LIMIT_RESET;
}

namespace {

constexpr int kHeldLimit = 12;
constexpr int kHeldDepth = 4;
constexpr int kHeldPerPort = 300;
constexpr double kHeldMargin = 0.9;
constexpr uint64_t kHeldRateLimit = 40000;

struct HeldLoad {
  int slice = 0;
  std::vector<uint64_t> hits;
  std::vector<uint64_t> port0_lines;
};

uint64_t partial_mask(Rng& rng) { return (rng.next() | 1) & ~(1ull << 63); }

// read hits and partial write hits, some of them to the lines that port 0 has read, and misses
Req held_mix(Rng& rng, const HeldLoad& load) {
  const uint32_t pick = rng.below(100);
  const uint64_t hit = load.hits[rng.below(uint32_t(load.hits.size()))];
  const uint64_t shared = load.port0_lines[rng.below(uint32_t(load.port0_lines.size()))];
  if (pick < 35) return read_req(hit);
  if (pick < 55) return write_req(rng, hit, partial_mask(rng));
  if (pick < 65) return read_req(shared);
  if (pick < 70) return write_req(rng, shared, partial_mask(rng));
  const uint64_t fresh = fresh_line(load.slice, int(rng.below(kSets)));
  if (pick < 92) return read_req(fresh);
  return write_req(rng, fresh, partial_mask(rng));
}

// ports 1 to 3 keep kHeldDepth requests each in flight until kHeldPerPort of each are answered, and the rate is
// their answers per cycle; the same seed gives the same sequence of requests
double held_others_rate(Env& env, const HeldLoad& load, uint64_t seed, const char* phase) {
  Rng rng(seed);
  int offered[kPorts] = {};
  // shared with the callbacks, which may run after a failed measurement has returned
  auto counts = std::make_shared<std::array<int, kPorts>>();
  auto last = std::make_shared<uint64_t>(0);
  std::array<int, kPorts>& answered = *counts;
  const uint64_t start = g_now;
  uint64_t retries = 0;
  uint64_t first_retry = 0;
  auto retries_now = [&] {
    uint64_t total = 0;
#ifdef DORL_VARIANT_RING
    for (int port = 1; port < kPorts; port++) total += ring(env, port).retries;
#endif
    return total;
  };
  retries -= retries_now();
  auto finished = [&] {
    for (int port = 1; port < kPorts; port++) {
      if (answered[port] < kHeldPerPort) return false;
    }
    return true;
  };
  while (!finished() && !g_stop) {
    for (int port = 1; port < kPorts; port++) {
      while (offered[port] < kHeldPerPort && offered[port] - answered[port] < kHeldDepth) {
        env.offer(port, held_mix(rng, load), [counts, last, port](const Done& done) {
          (*counts)[port]++;
          *last = done.t_done;
        });
        offered[port]++;
      }
    }
    env.step();
    if (!first_retry && retries + retries_now() > 0) first_retry = g_now;
    if (g_now - start > kHeldRateLimit) break;
  }
  const int total = answered[1] + answered[2] + answered[3];
  if (!finished()) {
    fail("%s: ports 1 to 3 got %d, %d and %d of %d answers each in %llu cycles", phase, answered[1], answered[2],
         answered[3], kHeldPerPort, (unsigned long long)kHeldRateLimit);
    return double(total) / double(g_now - start);
  }
  const double rate = double(total) / double(*last - start);
  retries += retries_now();
  const std::string retried = first_retry ? strf(", the first at cycle %llu", (unsigned long long)first_retry) : "";
  note("%s: ports 1 to 3 answered %d requests to slice %d from cycle %llu in %llu cycles, %.3f per cycle, after %llu "
       "retries%s", phase, total, load.slice, (unsigned long long)start, (unsigned long long)(*last - start), rate,
       (unsigned long long)retries, retried.c_str());
  return rate;
}

struct StoppedCount {
  int answered = 0;
  int refused = 0;
};

// The stopped port's own misses and reads of lines that the others write. With beyond clear none is retried on
// the ring build and the axi build stays within its reorder buffer, and with it set the ring build has 8 requests
// retried and the axi build has more reads than its reorder buffer takes.
void offer_stopped(Env& env, const HeldLoad& load, bool beyond, std::vector<Req>& offered,
                   const std::shared_ptr<StoppedCount>& count) {
  Rng& rng = env.rng;
#ifdef DORL_VARIANT_RING
  const int reads = kHeldLimit - 4 + (beyond ? 8 : 0);
  const int shared = 2;
  const int writes = 2;
#else
  const int reads = beyond ? 40 : 16;
  const int shared = 8;
  const int writes = 24;
#endif
  for (int i = 0; i < reads; i++) offered.push_back(read_req(fresh_line(load.slice, int(rng.below(kSets)))));
  for (int i = 0; i < shared; i++) offered.push_back(read_req(load.hits[rng.below(uint32_t(load.hits.size()))]));
  for (int i = 0; i < writes; i++) {
    offered.push_back(write_req(rng, fresh_line(load.slice, int(rng.below(kSets))), partial_mask(rng)));
  }
  for (const Req& req : offered) {
    const bool write = req.op == Op::Write;
    env.offer(0, req, [count, write](const Done& done) {
      count->answered++;
      if (write && done.status != Status::Ok) count->refused++;
    });
  }
}

}  // namespace

// Port 0 stops taking responses while misses of its own fill and wait in one slice, and ports 1 to 3 keep
// sending hits, misses and partial writes there, 4 in flight each. At a RegTrkLimit of 12 port 0 holds at most 12
// trackers of the slice and the others together at most 36, which the 48 leave them, so no other port ever waits
// for a tracker because of port 0, whose responses wait in its own response path. The others must then keep
// their rate with port 0 idle, and the margin covers the different fresh lines of the two runs. In the second
// round port 0 offers more than its limit.
void test_held_rsp_others(Env& env) {
  Rng& rng = env.rng;
  env.apb_write(kRegTrkLimit, kHeldLimit);
  env.trk_limit = kHeldLimit;
  PortDriver& stopped = *env.ports[0];

  for (int round = 0; round < 2 && !g_stop; round++) {
    HeldLoad load;
    load.slice = (2 + 5 * round) % kSlices;
    for (int i = 0; i < 96; i++) {
      load.hits.push_back(fresh_line(load.slice, int(rng.below(kSets))));
      env.offer(1 + i % 3, write_req(rng, load.hits.back()));
    }
    // lines that port 0 has read, which in the stopped run are its own fills waiting for their responses
    for (int i = 0; i < 8; i++) {
      load.port0_lines.push_back(fresh_line(load.slice, int(rng.below(kSets))));
      env.offer(0, read_req(load.port0_lines.back()));
    }
    wait_idle(env);
    const uint64_t seed = rng.next();
    const double idle = held_others_rate(env, load, seed, strf("round %d, port 0 idle", round).c_str());
    wait_idle(env);

    // port 0 stops, and on the ring build first uses up its response credits on other slices
    stopped.stall_responses = true;
#ifdef DORL_VARIANT_RING
    RingPort& ring_port = ring(env, 0);
    for (int k = 0; ring_port.response_credits() > 0 && !g_stop; k++) {
      const int other = (load.slice + 1 + k % (kSlices - 1)) % kSlices;
      env.request(0, read_req(fresh_line(other, int(rng.below(kSets)))));
    }
#endif
    std::vector<Req> held;
    auto count = std::make_shared<StoppedCount>();
    offer_stopped(env, load, round == 1, held, count);
    load.port0_lines.clear();
    for (const Req& req : held) {
      if (req.op == Op::Read && std::find(load.hits.begin(), load.hits.end(), req.line) == load.hits.end()) {
        load.port0_lines.push_back(req.line);
      }
    }
    env.run(600);
    const uint64_t stopped_done = stopped.completed;
    const uint64_t watchdog = env.opt.watchdog;
    env.opt.watchdog = 1u << 30;
    const double loaded = held_others_rate(env, load, seed, strf("round %d, port 0 stopped", round).c_str());
    const bool still_held = stopped.completed == stopped_done && stopped.pending() > 0;

    // port 0 resumes, and every one of its requests is answered
    stopped.stall_responses = false;
    env.progress();
    env.wait_until([&] { return count->answered == int(held.size()); }, 20000);
    env.opt.watchdog = watchdog;
    wait_idle(env);

    note("round %d: ports 1 to 3 at %.3f answers per cycle with port 0 idle and %.3f with port 0 stopped (%.0f %%), "
         "port 0 got %d of %zu answers after it resumed", round, idle, loaded, 100.0 * loaded / idle, count->answered,
         held.size());
    if (!still_held) fail("round %d: port 0 was answered during the measurement, so it did not stay stopped", round);
    if (loaded < kHeldMargin * idle) {
      fail("round %d: ports 1 to 3 answered %.3f requests per cycle to slice %d while port 0 held its responses, "
           "below %.0f %% of the %.3f they reach with port 0 idle", round, loaded, load.slice, 100.0 * kHeldMargin,
           idle);
    }
    if (count->answered != int(held.size())) {
      fail("round %d: port 0 got %d of %zu answers after it resumed", round, count->answered, held.size());
    }
    if (count->refused) fail("round %d: %d partial writes of port 0 completed with an error", round, count->refused);
  }
  env.apb_write(kRegTrkLimit, DORL_TRK_LIMIT_RESET);
  env.trk_limit = DORL_TRK_LIMIT_RESET;
}

#ifdef DORL_VARIANT_RING

// A write that is retried is not performed, so a later read of its own port that is answered before the retry
// may return the old line. Port 0 works eight hot lines of one slice at a tracker limit of 4 and stops taking
// responses for a while, so its reads can leave ahead of the retries of its older writes when it resumes.
void test_retry_overtake(Env& env) {
  constexpr int kLimit = 4;
  constexpr int kLines = 8;
  env.apb_write(kRegTrkLimit, kLimit);
  env.trk_limit = kLimit;
  env.apb_write(kRegRsvTimeout, DORL_RSV_TIMEOUT_MAX);
  env.rsv_timeout = DORL_RSV_TIMEOUT_MAX;

  for (int round = 0; round < 12 && !g_stop; round++) {
    const int slice = (1 + 3 * round) % kSlices;
    AddrPool pool;
    for (int i = 0; i < kLines; i++) pool.lines.push_back(fresh_line(slice, int(env.rng.below(kSets))));
    traffic_on(env, &pool);
    for (int port = 0; port < kPorts; port++) {
      Traffic& traffic = env.traffic[port];
      traffic.load = port == 0 ? 1.0 : 0.6;
      traffic.max_pending = 40;
      traffic.poison = 0;
      fill_mix(traffic, 0.5, 0.3, 0.2, 0, 0, 0, 0);
    }
    env.run(400);
    env.ports[0]->stall_responses = true;
    env.run(1000);
    env.ports[0]->stall_responses = false;
    env.run(400);
    env.traffic_off();
    env.progress();
    wait_idle(env);
  }

  const RefModel& model = env.model;
  note("%llu reads answered ahead of an older write of their port, %llu of them ahead of its retry, %llu "
       "returning the line without that write",
       (unsigned long long)model.deferred_judged(), (unsigned long long)model.deferred_retried(),
       (unsigned long long)model.deferred_old_value());
  if (model.deferred_retried() == 0) fail("no read was answered ahead of the retry of an older write of its port");
  env.apb_write(kRegTrkLimit, DORL_TRK_LIMIT_RESET);
  env.trk_limit = DORL_TRK_LIMIT_RESET;
}

#endif

namespace {

void flood_slice(Env& env, int slice, int limit, uint64_t cycles) {
  constexpr uint64_t kMinDone = 20;
  env.apb_write(kRegTrkLimit, uint32_t(limit));
  env.trk_limit = limit;
  AddrPool pool;
  for (int i = 0; i < 128; i++) pool.lines.push_back(fresh_line(slice, int(env.rng.below(kSets))));
  traffic_on(env, &pool);
  uint64_t before[kPorts];
  for (int port = 0; port < kPorts; port++) {
    Traffic& traffic = env.traffic[port];
    traffic.load = 1.0;
    traffic.max_pending = 16;
    traffic.poison = 0;
    fill_mix(traffic, 0.5, 0.2, 0.2, 0.05, 0.05, 0, 0);
    before[port] = env.ports[port]->completed;
  }
  env.run(cycles);
  env.traffic_off();
  wait_idle(env);
  for (int port = 0; port < kPorts; port++) {
    const uint64_t done = env.ports[port]->completed - before[port];
    if (done < kMinDone) {
      fail("port %d completed %llu requests to slice %d at a tracker limit of %d", port, (unsigned long long)done,
           slice, limit);
    }
  }
  env.apb_write(kRegTrkLimit, DORL_TRK_LIMIT_RESET);
  env.trk_limit = DORL_TRK_LIMIT_RESET;
}

}  // namespace

// every port floods one slice at tracker limits of 4 and 2, so the crossbar holds line requests back from ports
// that are at their limit or lose the arbitration
void test_slice_flood(Env& env) {
  flood_slice(env, 1, 4, 1500);
  flood_slice(env, 4, 2, 1500);
}

// a single read at a tracker limit of 1, then every port floods one slice at that limit
void test_limit_one(Env& env) {
  const int slice = 6;
  env.apb_write(kRegTrkLimit, 1);
  env.trk_limit = 1;
  const uint64_t line = fresh_line(slice, int(env.rng.below(kSets)));
  bool done = false;
  env.offer(0, read_req(line), [&](const Done&) { done = true; });
  env.wait_until([&] { return done; }, 2000);
  if (!done) {
    fail("port 0 read of line %012llx at a tracker limit of 1 got no response in 2000 cycles", (unsigned long long)line);
    g_stop = true;
    return;
  }
  flood_slice(env, slice, 1, 1500);
}

#ifdef DORL_VARIANT_AXI

// write beats trickle in, so a port gathers each line over many cycles while its read lines and the other
// ports' requests go past, and every line is read back at the end
void test_axi_slow_write(Env& env) {
  random_pool(env);
  traffic_on(env, &g_pool);
  for (int port = 0; port < kPorts; port++) {
    Traffic& traffic = env.traffic[port];
    fill_mix(traffic, 0.4, 0.3, 0.3, 0, 0, 0, 0);
    traffic.load = 0.5;
    traffic.narrow = 0.5;
    traffic.poison = 0;
    axi(env, port).w_hold = port == 3 ? 0.3 : 0.85;
  }
  env.run(env.opt.cycles / 2);
  for (int port = 0; port < kPorts; port++) axi(env, port).stall_responses = port == 1;
  env.run(env.opt.cycles / 2);
  env.traffic_off();
  for (int port = 0; port < kPorts; port++) {
    axi(env, port).stall_responses = false;
    axi(env, port).w_hold = 0;
  }
}

namespace {

constexpr int kTurnSlice = 5;
constexpr int kTurnStream = 120;
constexpr int kTurnRounds = 4;
constexpr int kTurnCalibrate = 48;
constexpr int kTurnPostedId = 7;

Req turn_req(Env& env, bool write, uint64_t line, int id) {
  Req req = write ? write_req(env.rng, line) : read_req(line);
  req.axi_id = id;
  return req;
}

// longest time between two answers of a stream of one kind from port 0, once it flows
uint64_t stream_gap(Env& env, bool write, const std::vector<uint64_t>& lines) {
  auto last = std::make_shared<uint64_t>(0);
  auto gap = std::make_shared<uint64_t>(0);
  auto count = std::make_shared<int>(0);
  for (int i = 0; i < kTurnCalibrate; i++) {
    env.offer(0, turn_req(env, write, lines[size_t(i) % lines.size()], i & 3), [last, gap, count](const Done& answer) {
      if (++*count > 4) *gap = std::max(*gap, answer.t_done - *last);
      *last = answer.t_done;
    });
  }
  wait_idle(env);
  return *gap;
}

// one request alone, from the cycle it is offered to its last response
uint64_t alone_latency(Env& env, bool write, uint64_t line) {
  uint64_t worst = 0;
  for (int i = 0; i < 4; i++) {
    const uint64_t offered = g_now;
    const Done answer = env.request(0, turn_req(env, write, line, kTurnPostedId));
    worst = std::max(worst, answer.t_done - offered);
    wait_idle(env);
  }
  return worst;
}

// Port 0 streams one kind of line request into a slice at a tracker limit of 1, so a request of the other kind
// posted once the stream flows always finds one waiting beside it. It may be passed by one request of the
// stream besides the one in the slice, so it is answered within its own latency and two stream gaps.
void turn_round(Env& env, bool posted_write, int round, const std::vector<uint64_t>& lines, uint64_t target,
                uint64_t bound) {
  const char* posted_kind = posted_write ? "write" : "read";
  const char* stream_kind = posted_write ? "reads" : "writes";
  auto stream_done = std::make_shared<int>(0);
  auto answered = std::make_shared<uint64_t>(0);
  auto done_before = std::make_shared<int>(-1);
  for (int i = 0; i < kTurnStream; i++) {
    env.offer(0, turn_req(env, !posted_write, lines[size_t(i) % lines.size()], i & 3),
              [stream_done](const Done&) { ++*stream_done; });
  }

  // the post falls at a different point of the stream's cycle in each round
  env.wait_until([&] { return *stream_done >= 4; }, 5000);
  env.run(env.rng.below(32));
  const uint64_t posted_at = g_now;
  env.offer(0, turn_req(env, posted_write, target, kTurnPostedId), [answered, done_before, stream_done](const Done& answer) {
    *answered = answer.t_done;
    *done_before = *stream_done;
  });
  wait_idle(env);

  note("round %d, %s posted at cycle %llu among %d %s: answered at cycle %llu after %d of them, bound %llu", round,
       posted_kind, (unsigned long long)posted_at, kTurnStream, stream_kind, (unsigned long long)*answered,
       *done_before, (unsigned long long)bound);
  if (*answered == 0) {
    fail("port 0 %s of line %012llx posted at cycle %llu among %d %s was never answered", posted_kind,
         (unsigned long long)target, (unsigned long long)posted_at, kTurnStream, stream_kind);
    return;
  }
  if (*answered - posted_at > bound) {
    fail("port 0 %s of line %012llx posted at cycle %llu was answered at cycle %llu, %llu cycles later, after %d of "
         "%d %s, where the turn rule bounds it at %llu cycles", posted_kind, (unsigned long long)target,
         (unsigned long long)posted_at, (unsigned long long)*answered, (unsigned long long)(*answered - posted_at),
         *done_before, kTurnStream, stream_kind, (unsigned long long)bound);
  }
  if (*done_before + 16 > kTurnStream) {
    fail("the %s had nearly ended (%d of %d answered) when the %s was answered, so they did not compete",
         stream_kind, *done_before, kTurnStream, posted_kind);
  }
}

// stream lines and the posted line, all held, and the bound from their unloaded figures
void turn_case(Env& env, bool posted_write) {
  std::vector<uint64_t> lines;
  for (int i = 0; i < 8; i++) lines.push_back(fresh_line(kTurnSlice, int(env.rng.below(kSets))));
  const uint64_t target = fresh_line(kTurnSlice, int(env.rng.below(kSets)));
  for (uint64_t line : lines) env.request(1, write_req(env.rng, line));
  env.request(1, write_req(env.rng, target));
  wait_idle(env);

  const uint64_t alone = alone_latency(env, posted_write, target);
  const uint64_t gap = stream_gap(env, !posted_write, lines);
  const uint64_t bound = alone + 2 * gap;
  note("%s alone %llu cycles, longest gap of a stream of %s %llu cycles", posted_write ? "write" : "read",
       (unsigned long long)alone, posted_write ? "reads" : "writes", (unsigned long long)gap);
  for (int round = 0; round < kTurnRounds && !g_stop; round++) turn_round(env, posted_write, round, lines, target, bound);
}

}  // namespace

// a line write posted among a stream of line reads of its port and slice, and a line read among line writes
void test_axi_turn(Env& env) {
  env.apb_write(kRegTrkLimit, 1);
  env.trk_limit = 1;
  turn_case(env, true);
  turn_case(env, false);
  env.apb_write(kRegTrkLimit, DORL_TRK_LIMIT_RESET);
  env.trk_limit = DORL_TRK_LIMIT_RESET;
}

#endif

#ifdef DORL_VARIANT_RING

// resends held back for a swept number of cycles around RegRsvTimeout, one port per slice
void test_rsv_expiry(Env& env) {
  constexpr uint64_t kTimeout = 128;
  constexpr int kFirst = -24;
  constexpr int kLast = 8;
  env.apb_write(kRegRsvTimeout, kTimeout);
  env.rsv_timeout = kTimeout;
  env.apb_write(kRegTrkLimit, 1);
  env.trk_limit = 1;
  const bool exact = env.counters_exact;

  struct Outcome {
    int delay = 0;
    bool refused = false;
  };
  std::vector<Outcome> outcomes;
  std::vector<int> slices;
  for (int port = 0; port < kPorts; port++) slices.push_back((1 + 2 * port) % kSlices);

  for (int first = kFirst; first <= kLast && !g_stop; first += kPorts) {
    int done = 0;
    int expected = 0;
    Status status[kPorts];
    uint64_t sent[kPorts] = {};
    uint64_t retries[kPorts];
    uint32_t timeouts[kPorts];
    int delay[kPorts];
    const uint32_t links = env.apb_read(kRegLinkErrCount);
    for (int port = 0; port < kPorts; port++) {
      delay[port] = first + port;
      if (delay[port] > kLast) continue;
      RingPort& ring_port = ring(env, port);
      ring_port.resend_delay = uint64_t(int(kTimeout) + delay[port]);
      retries[port] = ring_port.retries;
      timeouts[port] = env.slice_reg(slices[port], kSregRsvTimeoutCount);
      status[port] = Status::Ok;
      Req holder = read_req(fresh_line(slices[port], int(env.rng.below(kSets))));
      holder.src = 1;
      Req retried = read_req(fresh_line(slices[port], int(env.rng.below(kSets))));
      retried.src = 2;
      env.offer(port, holder, [&](const Done&) { done++; });
      env.offer(port, retried, [&, port](const Done& response) {
        done++;
        status[port] = response.status;
        sent[port] = response.t_issue;
      });
      expected += 2;
    }
    env.wait_until([&] { return done == expected; }, 5000);
    uint64_t last_grant = 0;
    for (int port = 0; port < kPorts; port++) last_grant = std::max(last_grant, ring(env, port).last_grant);
    if (last_grant + kTimeout + 64 > g_now) env.run(last_grant + kTimeout + 64 - g_now);

    uint32_t refused = 0;
    for (int port = 0; port < kPorts; port++) {
      if (delay[port] > kLast) continue;
      RingPort& ring_port = ring(env, port);
      const int hold = int(kTimeout) + delay[port];
      if (ring_port.retries != retries[port] + 1) {
        fail("port %d: the second read at a tracker limit of one was retried %llu times", port,
             (unsigned long long)(ring_port.retries - retries[port]));
        continue;
      }
      if (sent[port] != ring_port.last_grant + uint64_t(hold)) {
        fail("port %d: resend left %lld cycles after its grant, %d were planned", port,
             (long long)(sent[port] - ring_port.last_grant), hold);
      }
      const bool was_refused = status[port] == Status::Err;
      const uint32_t counted = env.slice_reg(slices[port], kSregRsvTimeoutCount) - timeouts[port];
      if (counted != (was_refused ? 1u : 0u)) {
        fail("port %d: resend %d cycles after its grant was %s, and slice %d counted %u reservation time-outs", port,
             hold, was_refused ? "refused" : "admitted", slices[port], counted);
      }
      if (was_refused) {
        refused++;
        env.timeouts_expected++;
        env.timeouts_by_slice[slices[port]]++;
        env.link_errors_expected += 2;
      }
      outcomes.push_back({hold, was_refused});
    }
    const uint32_t logged = env.apb_read(kRegLinkErrCount) - links;
    if (logged != 2 * refused) {
      fail("resends %d to %d cycles after their grants: %u refused and %u link errors logged, expected %u", int(kTimeout) + first,
           int(kTimeout) + first + kPorts - 1, refused, logged, 2 * refused);
    }
    env.counters_exact = exact;
  }
  for (int port = 0; port < kPorts; port++) ring(env, port).resend_delay = 0;

  std::sort(outcomes.begin(), outcomes.end(), [](const Outcome& a, const Outcome& b) { return a.delay < b.delay; });
  int admitted_last = -1;
  int refused_first = -1;
  for (const Outcome& outcome : outcomes) {
    if (!outcome.refused) admitted_last = outcome.delay;
    if (outcome.refused && refused_first < 0) refused_first = outcome.delay;
  }
  note("resends admitted up to %d cycles after the grant, refused from %d, RegRsvTimeout %llu", admitted_last,
       refused_first, (unsigned long long)kTimeout);
  if (admitted_last < 0 || refused_first < 0) {
    fail("the sweep of resend delays from %d to %d never crossed the reservation time-out", int(kTimeout) + kFirst,
         int(kTimeout) + kLast);
  }

  // every tracker of the slices is used again, which finds one freed under a live request
  env.apb_write(kRegTrkLimit, DORL_TRK_LIMIT_RESET);
  env.trk_limit = DORL_TRK_LIMIT_RESET;
  AddrPool pool;
  for (int i = 0; i < 1024; i++) pool.lines.push_back(fresh_line(slices[i % kPorts], int(env.rng.below(kSets))));
  traffic_on(env, &pool);
  for (Traffic& traffic : env.traffic) {
    traffic.load = 0.9;
    traffic.max_pending = 48;
  }
  env.run(1500);
  env.traffic_off();
  wait_idle(env);
}

namespace {

constexpr uint64_t kHeldTimeout = 128;
constexpr uint64_t kHeldCycles = 4 * kHeldTimeout;

struct HeldRound {
  int port;
  int slice;
  int delay;
  bool write;
};

// The port's response credits are used up first, so the retry and the grant of a request at a tracker limit of 1
// stay in the block for several time-outs. The time-out counts from the grant leaving the slice, so the resend is
// judged against the cycle in which the grant reached the port.
void held_grant_round(Env& env, const HeldRound& round, bool late) {
  RingPort& port = ring(env, round.port);
  const bool exact = env.counters_exact;
  port.stall_responses = true;

  // use up the response credits
  for (int k = 0; port.response_credits() > 0 && !g_stop; k++) {
    const int other = (round.slice + 1 + k % (kSlices - 1)) % kSlices;
    env.request(round.port, read_req(fresh_line(other, int(env.rng.below(kSets)))));
  }

  const uint64_t retries = port.retries;
  const uint32_t timeouts = env.slice_reg(round.slice, kSregRsvTimeoutCount);
  const uint32_t links = env.apb_read(kRegLinkErrCount);
  port.resend_delay = uint64_t(round.delay);
  const uint64_t target = fresh_line(round.slice, int(env.rng.below(kSets)));
  Req holder = read_req(fresh_line(round.slice, int(env.rng.below(kSets))));
  holder.src = 1;
  Req retried = round.write ? write_req(env.rng, target) : read_req(target);
  retried.src = 2;
  int done = 0;
  Status status = Status::Ok;
  uint64_t sent = 0;
  const uint64_t offered = g_now;
  env.offer(round.port, holder, [&](const Done&) { done++; });
  env.offer(round.port, retried, [&](const Done& answer) {
    done++;
    status = answer.status;
    sent = answer.t_issue;
  });

  env.run(kHeldCycles);
  const uint64_t released = g_now;
  if (done) fail("port %d answered %d requests while it held no response credit", round.port, done);
  port.stall_responses = false;
  env.wait_until([&] { return done == 2; }, 5000);
  port.resend_delay = 0;
  if (done != 2) {
    fail("port %d: %d of 2 requests to slice %d answered after the response credits came back", round.port, done,
         round.slice);
    return;
  }
  if (port.retries != retries + 1) {
    fail("port %d: the second request to slice %d at a tracker limit of 1 was retried %llu times", round.port,
         round.slice, (unsigned long long)(port.retries - retries));
    return;
  }

  const uint64_t arrived = port.last_grant;
  if (arrived < released) {
    fail("port %d: grant from slice %d arrived at cycle %llu, before the response credits came back at %llu",
         round.port, round.slice, (unsigned long long)arrived, (unsigned long long)released);
  }
  if (sent != arrived + uint64_t(round.delay)) {
    fail("port %d: resend left %lld cycles after its grant, %d were planned", round.port, (long long)(sent - arrived),
         round.delay);
  }

  // any expiry of the reservation is counted by now
  if (arrived + kHeldTimeout + 64 > g_now) env.run(arrived + kHeldTimeout + 64 - g_now);
  const uint32_t counted = env.slice_reg(round.slice, kSregRsvTimeoutCount) - timeouts;
  const uint32_t logged = env.apb_read(kRegLinkErrCount) - links;
  const bool refused = status == Status::Err;
  note("port %d slice %d: requests offered at cycle %llu, grant arrived at %llu, %s resend sent at %llu and %s, "
       "time-out count %u, link error count %u",
       round.port, round.slice, (unsigned long long)offered, (unsigned long long)arrived,
       round.write ? "write" : "read", (unsigned long long)sent, refused ? "refused" : "admitted", counted, logged);
  const uint32_t expected = late ? 1 : 0;
  if (refused != late) {
    fail("port %d: %s resend to slice %d sent %d cycles after its grant reached the port was %s, expected %s with "
         "RegRsvTimeout %llu", round.port, round.write ? "write" : "read", round.slice, round.delay,
         refused ? "refused" : "admitted", late ? "a refusal" : "admission", (unsigned long long)kHeldTimeout);
  }
  if (counted != expected || logged != 2 * expected) {
    fail("port %d: slice %d counted %u reservation time-outs and %u link errors, expected %u and %u", round.port,
         round.slice, counted, logged, expected, 2 * expected);
  }
  env.timeouts_expected += counted;
  env.timeouts_by_slice[round.slice] += counted;
  env.link_errors_expected += logged;
  env.counters_exact = exact;

  // the line reads back as the model left it
  env.request((round.port + 1) % kPorts, read_req(target));
  wait_idle(env);
}

void held_grant_case(Env& env, bool late) {
  const uint64_t timeout = kHeldTimeout;
  const int early = int(timeout) - 64;
  const int after = int(timeout) + 48;
  const HeldRound admitted[] = {{0, 1, early, false}, {1, 4, early, true}, {2, 7, 1, true}, {3, 2, int(timeout) / 4, false}};
  const HeldRound refused[] = {{0, 3, after, true}, {1, 6, after, false}, {2, 1, after + 16, false}, {3, 5, after + 16, true}};
  env.apb_write(kRegRsvTimeout, uint32_t(timeout));
  env.rsv_timeout = timeout;
  env.apb_write(kRegTrkLimit, 1);
  env.trk_limit = 1;
  for (const HeldRound& round : late ? refused : admitted) {
    if (g_stop) break;
    held_grant_round(env, round, late);
  }
  env.apb_write(kRegTrkLimit, DORL_TRK_LIMIT_RESET);
  env.trk_limit = DORL_TRK_LIMIT_RESET;
}

}  // namespace

// grants held behind withheld response credits, then resends within RegRsvTimeout - 64 of their arrival
void test_rsv_grant_held(Env& env) { held_grant_case(env, false); }

// the same, with resends RegRsvTimeout + 48 and + 64 cycles after the grants arrive
void test_rsv_grant_late(Env& env) { held_grant_case(env, true); }

#endif

}  // namespace tb
