#include "apb_driver.h"
#include "mem_model.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kNoWayReader = 63;
constexpr uint32_t kEveryWay = (1u << kWays) - 1;
constexpr uint32_t kFullLimit = uint32_t(kSets) * kWays;
constexpr int kPromisedRounds = 18;
constexpr int kEarlyRounds = 12;
constexpr int kEarliest = 5;
constexpr int kSettleCycles = 16;

struct WayState {
  bool valid = false;
  uint64_t line = 0;
  int owner = -1;
  int rrip = 0;
};

// one set under the victim rules of Way partitioning and capacity limits
struct SetModel {
  std::array<WayState, kWays> ways{};

  int owned(int part) const {
    int count = 0;
    for (const WayState& way : ways) count += way.valid && way.owner == part;
    return count;
  }

  uint32_t candidates(int part, uint32_t mask, bool at_limit) const {
    uint32_t result = 0;
    for (int w = 0; w < kWays; w++) {
      if (!((mask >> w) & 1)) continue;
      if (at_limit && !(ways[w].valid && ways[w].owner == part)) continue;
      result |= 1u << w;
    }
    return result;
  }

  int victim(int part, uint32_t mask, bool at_limit) const {
    const uint32_t set = candidates(part, mask, at_limit);
    if (!set) return -1;
    for (int w = 0; w < kWays; w++) {
      if (((set >> w) & 1) && !ways[w].valid) return w;
    }
    int top = 0;
    for (int w = 0; w < kWays; w++) {
      if ((set >> w) & 1) top = std::max(top, ways[w].rrip);
    }
    for (int w = 0; w < kWays; w++) {
      if (((set >> w) & 1) && ways[w].rrip == top) return w;
    }
    return -1;
  }

  void allocate(int part, uint32_t mask, bool at_limit, uint64_t line) {
    const int way = victim(part, mask, at_limit);
    if (way < 0) return;
    const uint32_t set = candidates(part, mask, at_limit);
    if (ways[way].valid) {
      const int raise = 3 - ways[way].rrip;
      for (int w = 0; w < kWays; w++) {
        if ((set >> w) & 1) ways[w].rrip += raise;
      }
    }
    ways[way] = WayState{true, line, part, 2};
  }
};

// what the ports show after one allocating miss
struct Outcome {
  int way = -1;
  bool evicts = false;
  uint64_t evicted = 0;
  int evicted_owner = -1;
  int occ_part = 0;
  int occ_other = 0;
};

Outcome predict(const SetModel& set, int part, int other, int elsewhere, uint32_t mask, uint32_t limit) {
  Outcome out;
  out.occ_part = set.owned(part) + elsewhere;
  out.occ_other = set.owned(other);
  out.way = set.victim(part, mask, uint32_t(out.occ_part) >= limit);
  if (out.way < 0) return out;
  const WayState& way = set.ways[out.way];
  out.occ_part++;
  if (way.valid) {
    out.evicts = true;
    out.evicted = way.line;
    out.evicted_owner = way.owner;
    if (way.owner == part) {
      out.occ_part--;
    } else {
      out.occ_other--;
    }
  }
  return out;
}

bool same_at_ports(const Outcome& a, const Outcome& b) {
  return (a.way >= 0) == (b.way >= 0) && a.evicts == b.evicts && (!a.evicts || a.evicted == b.evicted);
}

struct Plan {
  bool limit_write = false;
  uint32_t old_mask = kEveryWay;
  uint32_t new_mask = kEveryWay;
  uint32_t old_limit = kFullLimit;
  uint32_t new_limit = kFullLimit;
  std::array<int, kWays> layout{};
  std::vector<int> hits;
  int elsewhere = 0;
  Op op = Op::Read;
  uint64_t mask = kAllBytes;
  SetModel set;
  Outcome want;
  Outcome stale;
};

struct Seen {
  std::map<uint64_t, int> writes;
  std::map<uint64_t, int> reads;
  std::map<uint64_t, int> awuser;
  uint32_t occ_part = 0;
  uint32_t occ_other = 0;
};

struct Tally {
  int exact[4] = {};
  std::map<int, std::pair<int, int>> early;
};

uint32_t random_ways(Rng& rng, int low, int high) {
  const int count = rng.range(low, std::min(high, kWays));
  uint32_t mask = 0;
  while (popcount64(mask) < count) mask |= 1u << rng.below(kWays);
  return mask;
}

Plan make_plan(Rng& rng, bool limit_write, bool read_only, int part, int other) {
  for (int attempt = 0; attempt < 10000; attempt++) {
    Plan plan;
    plan.limit_write = limit_write;
    for (int w = 0; w < kWays; w++) {
      const double pick = rng.uniform();
      plan.layout[w] = pick < 0.2 ? -1 : pick < 0.75 ? other : part;
    }
    plan.elsewhere = int(rng.below(limit_write ? 3 : 2));

    // the fill order of the case gives every line its way
    SetModel set;
    for (int w = 0; w < kWays; w++) {
      if (plan.layout[w] >= 0) set.ways[w] = WayState{true, uint64_t(w + 1), plan.layout[w], 2};
    }
    for (int w = 0; w < kWays; w++) {
      if (set.ways[w].valid && rng.chance(0.25)) {
        plan.hits.push_back(w);
        set.ways[w].rrip = 0;
      }
    }

    if (limit_write) {
      const uint32_t mask = rng.chance(0.6) ? kEveryWay : random_ways(rng, 2, kWays);
      plan.old_mask = plan.new_mask = mask;
      const int occ = set.owned(part) + plan.elsewhere;
      const uint32_t at_limit = rng.below(uint32_t(occ + 1));
      const uint32_t below_limit = rng.chance(0.3) ? kFullLimit : uint32_t(occ + 1) + rng.below(3);
      const bool lower = rng.chance(0.5);
      plan.old_limit = lower ? below_limit : at_limit;
      plan.new_limit = lower ? at_limit : below_limit;
    } else {
      plan.old_mask = random_ways(rng, 1, 3);
      plan.new_mask = rng.chance(0.1) ? 0 : random_ways(rng, 1, 3);
      if (plan.new_mask == plan.old_mask) continue;
    }

    plan.want = predict(set, part, other, plan.elsewhere, plan.new_mask, plan.new_limit);
    plan.stale = predict(set, part, other, plan.elsewhere, plan.old_mask, plan.old_limit);
    if (same_at_ports(plan.want, plan.stale)) continue;

    const double kind = read_only ? 0 : rng.uniform();
    plan.op = kind < 0.5 ? Op::Read : Op::Write;
    if (kind >= 0.8) {
      plan.mask = rng.next() & ~(0xFFull << (8 * rng.below(8)));
      if (plan.mask == 0) plan.mask = 1;
    }
    return plan;
  }
  fail("no layout found whose new and old %s give different allocations", limit_write ? "limits" : "masks");
  return Plan();
}

std::string ways_text(uint32_t mask) { return strf("%0*x", (kWays + 3) / 4, mask); }

// the first difference between the expected outcome and what the ports showed
std::string differ(const Plan& plan, const Outcome& want, const Seen& seen,
                   const std::vector<uint64_t>& lines, uint64_t fresh, int slice, int part, int other) {
  auto got = [](const std::map<uint64_t, int>& map, uint64_t line) {
    auto found = map.find(line);
    return found == map.end() ? 0 : found->second;
  };
  for (uint64_t line : lines) {
    const int expected = want.evicts && line == want.evicted ? 1 : 0;
    if (got(seen.writes, line) != expected) {
      return strf("line %012llx was written to memory %d times, expected %d", (unsigned long long)line,
                  got(seen.writes, line), expected);
    }
  }
  const int fresh_writes = want.way < 0 && plan.op != Op::Read ? 1 : 0;
  if (got(seen.writes, fresh) != fresh_writes) {
    return strf("requested line %012llx was written to memory %d times, expected %d", (unsigned long long)fresh,
                got(seen.writes, fresh), fresh_writes);
  }
  if (want.evicts && got(seen.awuser, want.evicted) != want.evicted_owner) {
    return strf("write-back of line %012llx carries AWUSER %d, expected its owner %d", (unsigned long long)want.evicted,
                got(seen.awuser, want.evicted), want.evicted_owner);
  }
  if (fresh_writes && got(seen.awuser, fresh) != part) {
    return strf("no-allocate write of line %012llx carries AWUSER %d, expected %d", (unsigned long long)fresh,
                got(seen.awuser, fresh), part);
  }
  if (seen.occ_part != uint32_t(want.occ_part)) {
    return strf("SregOcc[%d] of slice %d reads %u, expected %d", part, slice, seen.occ_part, want.occ_part);
  }
  if (seen.occ_other != uint32_t(want.occ_other)) {
    return strf("SregOcc[%d] of slice %d reads %u, expected %d", other, slice, seen.occ_other, want.occ_other);
  }
  for (uint64_t line : lines) {
    const int expected = want.evicts && line == want.evicted ? 1 : 0;
    if (got(seen.reads, line) != expected) {
      return strf("read of line %012llx %s, expected a %s", (unsigned long long)line,
                  got(seen.reads, line) ? "missed" : "hit", expected ? "miss" : "hit");
    }
  }
  const int fresh_reads = want.way < 0 ? 1 : 0;
  if (got(seen.reads, fresh) != fresh_reads) {
    return strf("read of requested line %012llx %s, expected a %s", (unsigned long long)fresh,
                got(seen.reads, fresh) ? "missed" : "hit", fresh_reads ? "miss" : "hit");
  }
  return std::string();
}

// lag counts cycles from the one in which the write completes to the one in which the request is presented
void run_round(Env& env, int round, int part, int other, bool limit_write, int lag,
               std::set<std::pair<int, int>>& used, Tally& tally) {
  Rng& rng = env.rng;
  const int slice = int(rng.below(kSlices));
  auto unused_set = [&]() {
    for (;;) {
      const int set = int(rng.below(kSets));
      if (used.insert({slice, set}).second) return set;
    }
  };
  const int set_index = unused_set();
  Plan plan = make_plan(rng, limit_write, lag < 1, part, other);
  if (g_stop) return;

  // lines of the partition in other sets of the slice
  std::vector<uint64_t> lines;
  env.set_mask(part, kEveryWay);
  for (int i = 0; i < plan.elsewhere; i++) {
    const uint64_t line = fresh_line(slice, unused_set());
    expect_status(env.request(int(rng.below(kPorts)), write_req(rng, line, kAllBytes, false, part)), Status::Ok,
                  "write elsewhere in the slice");
    lines.push_back(line);
  }

  // fill the set way by way, the other partition first
  SetModel& set = plan.set;
  for (int owner : {other, part}) {
    uint32_t ways = 0;
    for (int w = 0; w < kWays; w++) {
      if (plan.layout[w] == owner) ways |= 1u << w;
    }
    if (!ways) continue;
    env.set_mask(owner, ways);
    for (int w = 0; w < kWays; w++) {
      if (!((ways >> w) & 1)) continue;
      const uint64_t line = fresh_line(slice, set_index);
      expect_status(env.request(int(rng.below(kPorts)), write_req(rng, line, kAllBytes, false, owner)), Status::Ok,
                    "fill write");
      set.allocate(owner, ways, false, line);
      lines.push_back(line);
    }
  }
  for (int w : plan.hits) {
    const uint64_t line = set.ways[w].line;
    const int before = reads_of(env, line);
    env.request(int(rng.below(kPorts)), read_req(line, kNoWayReader));
    if (reads_of(env, line) != before) fail("read of filled line %012llx in way %d missed", (unsigned long long)line, w);
    set.ways[w].rrip = 0;
  }
  plan.want = predict(set, part, other, plan.elsewhere, plan.new_mask, plan.new_limit);
  plan.stale = predict(set, part, other, plan.elsewhere, plan.old_mask, plan.old_limit);

  env.set_mask(part, plan.old_mask);
  env.set_limit(part, plan.old_limit);
  const uint16_t occ_part_addr = uint16_t(kSregOccBase + 4 * part);
  const uint16_t occ_other_addr = uint16_t(kSregOccBase + 4 * other);
  const uint32_t occ_part = env.slice_reg(slice, occ_part_addr);
  const uint32_t occ_other = env.slice_reg(slice, occ_other_addr);
  if (occ_part != uint32_t(set.owned(part) + plan.elsewhere) || occ_other != uint32_t(set.owned(other))) {
    fail("after the fill SregOcc[%d] and SregOcc[%d] of slice %d read %u and %u, expected %d and %d", part, other,
         slice, occ_part, occ_other, set.owned(part) + plan.elsewhere, set.owned(other));
  }
  for (uint64_t line : lines) {
    if (writes_of(env, line)) fail("fill line %012llx was written to memory", (unsigned long long)line);
  }
  env.run(kSettleCycles);

  // the partition write, and the request at its planned cycle
  const uint64_t fresh = fresh_line(slice, set_index);
  Req req = plan.op == Op::Read ? read_req(fresh, part) : write_req(rng, fresh, plan.mask, false, part);
  const uint16_t addr = plan.limit_write ? uint16_t(kRegCapLimitBase + 4 * part) : uint16_t(kRegWayMaskBase + 4 * part);
  const uint32_t value = plan.limit_write ? plan.new_limit : plan.new_mask;
  const int port = int(rng.below(kPorts));
  std::map<uint64_t, int> writes_before;
  for (uint64_t line : lines) writes_before[line] = writes_of(env, line);
  writes_before[fresh] = writes_of(env, fresh);

  Done done;
  bool answered = false;
  auto on_done = [&](const Done& response) {
    done = response;
    answered = true;
  };
  uint64_t t_write = 0;
  if (lag >= 1) {
    if (!env.apb_write(addr, value)) fail("write of %04x refused", addr);
    t_write = g_now;
    env.run(uint64_t(lag - 1));
    env.offer(port, req, on_done);
  } else {
    // a rewrite of the old value gives the length of the access
    const uint64_t t_probe = g_now;
    env.apb_write(addr, plan.limit_write ? plan.old_limit : plan.old_mask);
    const int length = int(g_now - t_probe);
    env.run(kSettleCycles);
    bool written = false;
    auto write = [&]() {
      env.apb->push(true, addr, value, [&](uint32_t, bool error) {
        if (error) fail("write of %04x refused", addr);
        t_write = g_now;
        written = true;
      });
    };
    const int lead = length + lag - 1;
    if (lead >= 0) {
      write();
      env.run(uint64_t(lead));
      env.offer(port, req, on_done);
    } else {
      env.offer(port, req, on_done);
      env.run(uint64_t(-lead));
      write();
    }
    env.wait_until([&] { return written; }, 400);
  }
  if (!env.wait_until([&] { return answered; }, 20000)) {
    fail("round %d: %s of line %012llx got no response", round, op_name(req.op), (unsigned long long)fresh);
    g_stop = true;
    return;
  }
  expect_status(done, Status::Ok, "allocating request");
  wait_idle(env);
  const int seen_lag = int(int64_t(done.t_issue) - int64_t(t_write));

  // what the ports show
  Seen seen;
  for (auto& entry : writes_before) {
    seen.writes[entry.first] = writes_of(env, entry.first) - entry.second;
    auto user = env.memory->awuser_of_line.find(entry.first);
    seen.awuser[entry.first] = user == env.memory->awuser_of_line.end() ? -1 : user->second;
  }
  seen.occ_part = env.slice_reg(slice, occ_part_addr);
  seen.occ_other = env.slice_reg(slice, occ_other_addr);
  std::vector<uint64_t> probe = lines;
  probe.push_back(fresh);
  std::map<uint64_t, int> reads_before;
  for (uint64_t line : probe) reads_before[line] = reads_of(env, line);
  int returned = 0;
  for (size_t i = 0; i < probe.size(); i++) {
    env.offer(int(i % kPorts), read_req(probe[i], kNoWayReader), [&](const Done&) { returned++; });
  }
  env.wait_until([&] { return returned == int(probe.size()); }, 20000);
  wait_idle(env);
  for (uint64_t line : probe) seen.reads[line] = reads_of(env, line) - reads_before[line];

  const std::string wrong = differ(plan, plan.want, seen, lines, fresh, slice, part, other);
  const bool stale = differ(plan, plan.stale, seen, lines, fresh, slice, part, other).empty();
  const std::string what =
      plan.limit_write ? strf("RegCapLimit[%d] %u to %u", part, plan.old_limit, plan.new_limit)
                       : strf("RegWayMask[%d] %s to %s", part, ways_text(plan.old_mask).c_str(), ways_text(plan.new_mask).c_str());
  const std::string victim =
      plan.want.evicts ? strf("way %d, evicting %012llx", plan.want.way, (unsigned long long)plan.want.evicted)
      : plan.want.way >= 0 ? strf("free way %d", plan.want.way)
                           : std::string("no allocation");
  const std::string request = strf("port %d %s of line %012llx at cycle %llu, %+d from the write completing at %llu",
                                   port, op_name(req.op), (unsigned long long)fresh, (unsigned long long)done.t_issue,
                                   seen_lag, (unsigned long long)t_write);
  note("round %d: %s in slice %d set %d, %s, expects %s, %s", round, what.c_str(), slice, set_index, request.c_str(),
       victim.c_str(), wrong.empty() ? "new value used" : stale ? "old value used" : "neither value fits");

  if (seen_lag >= 1) {
    if (!wrong.empty()) {
      fail("round %d: %s, then %s: %s (%s)", round, what.c_str(), request.c_str(), wrong.c_str(),
           stale ? "the allocation followed the old value" : "the allocation follows neither value");
    }
    if (seen_lag == lag && lag <= 3) tally.exact[lag]++;
  } else if (wrong.empty()) {
    tally.early[seen_lag].first++;
  } else if (stale) {
    tally.early[seen_lag].second++;
  } else {
    fail("round %d: %s, with %s: %s, and the old value does not explain it either", round, what.c_str(),
         request.c_str(), wrong.c_str());
  }
}

}  // namespace

// allocations right after a way mask or capacity limit write follow the new value
void test_part_write_then_request(Env& env) {
  Rng& rng = env.rng;
  env.set_mask(kNoWayReader, 0);
  std::vector<int> parts;
  for (int part = 1; part < kNoWayReader; part++) parts.push_back(part);
  for (size_t i = 0; i + 1 < parts.size(); i++) std::swap(parts[i], parts[i + rng.below(uint32_t(parts.size() - i))]);
  static_assert(2 * (kPromisedRounds + kEarlyRounds) <= kNoWayReader - 1, "two fresh partitions per round");

  // every round owns two partitions that nothing else uses, so their occupancy is known in every slice
  std::set<std::pair<int, int>> used;
  Tally tally;
  for (int round = 0; round < kPromisedRounds + kEarlyRounds && !g_stop; round++) {
    const int part = parts[2 * round];
    const int other = parts[2 * round + 1];
    if (round < kPromisedRounds) {
      run_round(env, round, part, other, round & 1, 1 + (round / 2) % 3, used, tally);
    } else {
      const int early = round - kPromisedRounds;
      run_round(env, round, part, other, early & 1, -((early / 2) % (kEarliest + 1)), used, tally);
    }
  }
  if (g_stop) return;

  for (int lag = 1; lag <= 3; lag++) {
    note("requests presented %d cycles after the write completed: %d", lag, tally.exact[lag]);
    if (!tally.exact[lag]) fail("no request was presented exactly %d cycles after its write completed", lag);
  }

  // both values are allowed for a request presented before the write completed
  int new_first = 1;
  int old_last = -1000;
  for (const auto& entry : tally.early) {
    note("requests presented at %+d: %d used the new value, %d the old", entry.first, entry.second.first,
         entry.second.second);
    if (entry.second.first) new_first = std::min(new_first, entry.first);
    if (entry.second.second) old_last = std::max(old_last, entry.first);
  }
  note("earliest request that used the new value at %+d, latest that used the old value at %+d", new_first,
       old_last);
}

}  // namespace tb
