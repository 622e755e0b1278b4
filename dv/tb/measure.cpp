#include "apb_driver.h"
#include "mem_model.h"
#include "notice_agent.h"
#include "tests.h"

namespace tb {

void measure_latency(Env& env) {
  Rng& rng = env.rng;
  int worst = 0;
  int best = 1 << 30;
  for (int i = 0; i < 16; i++) {
    const uint64_t line = fresh_line(i % kSlices, int(rng.below(kSets)));
    env.request(i & 3, write_req(rng, line));
    env.request(i & 3, read_req(line));
    wait_idle(env);
    const Done done = env.request(i & 3, read_req(line));
    const int latency = int(done.t_first - done.t_issue);
    worst = std::max(worst, latency);
    best = std::min(best, latency);
  }
  int corrected = 0;
  int clean_after = 0;
  for (int i = 0; i < 8; i++) {
    const int slice = i % kSlices;
    const uint64_t line = fresh_line(slice, int(rng.below(kSets)));
    wait_idle(env);
    Faults::get().arm(kFaultData, 1 + (i & 1), slice, 2);
    env.request(0, write_req(rng, line));
    wait_idle(env);
    Faults::get().disarm();
    Done done = env.request(i & 3, read_req(line));
    corrected = std::max(corrected, int(done.t_first - done.t_issue));
    wait_idle(env);
    done = env.request(i & 3, read_req(line));
    clean_after = std::max(clean_after, int(done.t_first - done.t_issue));
  }
  note("read hit latency %d to %d cycles, corrected read %d cycles, read after correction %d cycles", best, worst,
       corrected, clean_after);
  std::printf("measure latency %d cycles\n", worst);
  std::printf("measure latency_corrected %d cycles\n", corrected);
  std::printf("measure correction_delay %d cycles\n", corrected - worst);
  if (worst > kLatencyTarget) fail("read hit latency %d cycles, target %d", worst, kLatencyTarget);
  if (corrected - worst > kCorrectionTarget) fail("correction adds %d cycles, target %d", corrected - worst, kCorrectionTarget);
  if (env.slice_sum(kSregDataCeCount) < 8) fail("fewer corrected words counted than corrected reads");
}

void measure_bandwidth(Env& env) {
  AddrPool pool;
  pool.add_spread(env.rng, 2048, kHotBase, 1u << 16, 0x0F);
  for (size_t i = 0; i < pool.lines.size(); i++) env.offer(int(i & 3), write_req(env.rng, pool.lines[i]));
  wait_idle(env);
  traffic_on(env, &pool);
  for (Traffic& traffic : env.traffic) {
    fill_mix(traffic, 0.75, 0.25, 0, 0, 0, 0, 0);
    traffic.load = 1.0;
    traffic.malformed = 0.1;
    traffic.poison = 0;
    traffic.narrow = 0;
    traffic.max_pending = 64;
    traffic.ids = 8;
  }
  env.run(1000);
  uint64_t before = 0;
  for (int slice = 0; slice < 4; slice++) before += env.good_bytes[slice];
  const uint64_t window = std::max<uint64_t>(2000, env.opt.cycles);
  env.run(window);
  uint64_t after = 0;
  for (int slice = 0; slice < 4; slice++) after += env.good_bytes[slice];
  const double per_slice = double(after - before) / double(window) / 4.0;
  std::printf("measure bandwidth %.1f B/cycle\n", per_slice);
  if (per_slice < kBandwidthTarget) fail("hit bandwidth %.1f B/cycle per slice, target %.1f", per_slice, kBandwidthTarget);
}

void measure_missbw(Env& env) {
  AddrPool pool;
  pool.fresh_next = kFreshBase;
  pool.fresh_share = 1.0;
  traffic_on(env, &pool);
  for (Traffic& traffic : env.traffic) {
    fill_mix(traffic, 1, 0, 0, 0, 0, 0, 0);
    traffic.load = 1.0;
    traffic.narrow = 0;
    traffic.max_pending = 64;
    traffic.ids = 16;
  }
  env.run(1500);
  const uint64_t before = env.memory->read_bytes;
  const uint64_t window = std::max<uint64_t>(2000, env.opt.cycles);
  env.run(window);
  const double per_slice = double(env.memory->read_bytes - before) / double(window) / double(kSlices);
  std::printf("measure missbw %.1f B/cycle\n", per_slice);
}

namespace {

// the victim's requests as a fixed list, issued in order
struct VictimStream {
  std::vector<uint64_t> lines;
  size_t next = 0;
  size_t done = 0;
  std::multiset<uint64_t> busy;
};

uint64_t isolation_phase(Env& env, bool neighbour, uint64_t seed) {
  env.reset_block(6);
  env.wait_init();
  const int victim = 1;
  const int noisy = 2;
  const uint32_t low = (1u << (kWays / 2)) - 1;
  for (int part = 0; part < 4; part++) env.set_mask(part, 0);
  env.set_mask(victim, low);
  env.set_mask(noisy, ((1u << kWays) - 1) & ~low);

  Rng rng(seed);
  std::vector<uint64_t> victim_lines;
  std::vector<uint64_t> noisy_lines;
  for (int k = 0; k < 12; k++) {
    const int slice = int(rng.below(kSlices));
    const int set = int(rng.below(kSets));
    for (int j = 0; j < 14; j++) victim_lines.push_back(line_addr_of(slice, set, 0x7000 + uint64_t(j)));
    for (int j = 0; j < 40; j++) noisy_lines.push_back(line_addr_of(slice, set, 0x9000 + uint64_t(j)));
  }
  VictimStream stream;
  for (int i = 0; i < 500; i++) stream.lines.push_back(victim_lines[rng.below(uint32_t(victim_lines.size()))]);

  AddrPool noisy_pool;
  noisy_pool.lines = noisy_lines;
  if (neighbour) {
    for (int port = 1; port < kPorts; port++) {
      Traffic& traffic = env.traffic[port];
      traffic.enabled = true;
      traffic.pool = &noisy_pool;
      traffic.part_fixed = noisy;
      traffic.load = 0.6;
      traffic.malformed = 0;
      traffic.poison = 0;
      fill_mix(traffic, 0.5, 0.3, 0.2, 0, 0, 0, 0);
    }
  }
  auto key = [](uint64_t line) { return (uint64_t(slice_of(line)) << 32) | uint64_t(set_of(line)); };
  const uint64_t reads_before = env.memory->reads_by_part[victim];
  while (stream.done < stream.lines.size() && !g_stop) {
    if (stream.next < stream.lines.size() && env.ports[0]->pending() < 12) {
      const uint64_t line = stream.lines[stream.next];
      if (!stream.busy.count(key(line))) {
        stream.busy.insert(key(line));
        stream.next++;
        env.offer(0, read_req(line, victim), [&stream, &key, line](const Done&) {
          stream.done++;
          stream.busy.erase(stream.busy.find(key(line)));
        });
      }
    }
    env.step();
  }
  env.traffic_off();
  wait_idle(env);
  for (Traffic& traffic : env.traffic) traffic = Traffic();
  note("isolation phase %s the neighbour ended at cycle %llu", neighbour ? "with" : "without", (unsigned long long)g_now);
  return env.memory->reads_by_part[victim] - reads_before;
}

}  // namespace

void measure_isolation(Env& env) {
  const uint64_t seed = env.opt.seed * 7919 + 1;
  const uint64_t alone = isolation_phase(env, false, seed);
  const uint64_t shared = isolation_phase(env, true, seed);
  note("victim misses: %llu alone, %llu with a thrashing neighbour", (unsigned long long)alone, (unsigned long long)shared);
  const uint64_t difference = alone > shared ? alone - shared : shared - alone;
  std::printf("measure isolation %llu lines\n", (unsigned long long)difference);
  if (difference) fail("victim miss count changed by %llu with a thrashing neighbour", (unsigned long long)difference);
  if (alone == 0) fail("victim traffic caused no misses, so the isolation figure means nothing");
}

void measure_correction(Env& env) {
  if (env.opt.inject_kind != kFaultData) {
    fail("the correction measurement needs data patterns (--inject data:Nbit:RATE)");
    return;
  }
  random_pool(env);
  traffic_on(env, &g_pool);
  run_traffic(env, env.opt.cycles, false);
}

}  // namespace tb
