#include "apb_driver.h"
#include "mem_model.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kSetLines = 10;
constexpr int kStoppedRequests = 24;
constexpr int kFirstGroup = 12;
constexpr int kSecondGroup = 8;
constexpr uint64_t kSettle = 200;
// cycles watched past a bound, to report how far it was missed
constexpr uint64_t kWatch = 1000;
constexpr int kPlacePart = 5;
constexpr int kEmptyPart = 62;

// bounds from Patrol scrub, Maintenance operations and Performance targets
constexpr uint64_t kScrubStepCycles = 32;
constexpr uint64_t kScrubLineCycles = 2;
constexpr uint64_t kSetWayCycles = 64;
constexpr uint64_t kHitAccess = 14;
// each bound adds one APB poll, which may start just inside it
constexpr uint64_t kPollSlack = 12;

struct Group {
  int answered = 0;
  uint64_t longest = 0;
  uint64_t longest_line = 0;
  Op longest_op = Op::Read;
};

uint16_t slice_addr(int slice, uint16_t offset) { return uint16_t(kRegSliceBase + kRegSliceStride * slice + offset); }

uint32_t read_reg(Env& env, uint16_t addr, const char* name) {
  bool error = false;
  const uint32_t value = env.apb_read(addr, &error);
  if (error) fail("%s (%04x) read answered with pslverr", name, addr);
  return value;
}

void write_reg(Env& env, uint16_t addr, uint32_t value, const char* name) {
  if (!env.apb_write(addr, value)) fail("%s (%04x) write of %08x answered with pslverr", name, addr, value);
}

const char* maint_name(uint32_t op) {
  if (op == DORL_MAINT_CLEAN) return "clean";
  if (op == DORL_MAINT_CLEAN_INV) return "clean-invalidate";
  return "invalidate";
}

Op maint_model_op(uint32_t op) {
  if (op == DORL_MAINT_CLEAN) return Op::Clean;
  if (op == DORL_MAINT_CLEAN_INV) return Op::CleanInv;
  return Op::Inv;
}

// reads and full and partial writes of the lines, spread over the three running ports
void offer_group(Env& env, int stopped, const std::vector<uint64_t>& lines, int count,
                 const std::shared_ptr<Group>& group) {
  Rng& rng = env.rng;
  for (int i = 0; i < count; i++) {
    const int port = (stopped + 1 + i % (kPorts - 1)) % kPorts;
    const uint64_t line = lines[rng.below(uint32_t(lines.size()))];
    const uint32_t pick = rng.below(3);
    Req req = read_req(line);
    if (pick == 1) req = write_req(rng, line);
    if (pick == 2) req = write_req(rng, line, (rng.next() | 1) & ~(1ull << 63));
    env.offer(port, req, [group, line, op = req.op](const Done& done) {
      group->answered++;
      const uint64_t waited = done.t_done - done.t_issue;
      if (waited >= group->longest) {
        group->longest = waited;
        group->longest_line = line;
        group->longest_op = op;
      }
    });
  }
}

// every request of a group answered within its bound of its handshake
void check_group(Env& env, const std::shared_ptr<Group>& group, int count, uint64_t bound, const char* what) {
  env.wait_until([&] { return group->answered == count; }, bound + kWatch);
  if (group->answered != count) {
    fail("%s: %d of %d requests of the running ports answered in %llu cycles, each is due within %llu cycles", what,
         group->answered, count, (unsigned long long)(bound + kWatch), (unsigned long long)bound);
  } else if (group->longest > bound) {
    fail("%s: %s of line %012llx answered %llu cycles after its handshake, at most %llu allowed", what,
         op_name(group->longest_op), (unsigned long long)group->longest_line, (unsigned long long)group->longest,
         (unsigned long long)bound);
  } else {
    note("%s: %d requests of the running ports answered, the longest in %llu cycles, bound %llu", what,
         group->answered, (unsigned long long)group->longest, (unsigned long long)bound);
  }
}

// the port stops taking responses, and the ring block still holds its free response credits
int stop_port(Env& env, int stopped) {
  int free_credits = 0;
#ifdef DORL_VARIANT_RING
  free_credits = ring(env, stopped).response_credits();
#endif
  env.ports[stopped]->stall_responses = true;
  return free_credits;
}

// after a settle every request of the stopped port is held but those its free response credits answered
int expect_held(const PortDriver& port, int stopped, int offered, int free_credits, const std::string& what) {
  const int held = int(port.pending());
  if (held != offered - free_credits) {
    fail("%sport %d has %d of %d requests unanswered with %d response credits held by the block, expected %d",
         what.c_str(), stopped, held, offered, free_credits, offered - free_credits);
  }
  return held;
}

// a read with a partition of no ways, which shows by a memory read whether the line was cached
bool cached(Env& env, int port, uint64_t line) {
  const int before = reads_of(env, line);
  env.request(port, read_req(line, kEmptyPart));
  return reads_of(env, line) == before;
}

void stall_round(Env& env, int round, int slice, uint32_t op) {
  Rng& rng = env.rng;
  const int stopped = int(rng.below(kPorts));
  const uint16_t position_addr = slice_addr(slice, DORL_SREG_SCRUB_POS);
  const uint32_t start = read_reg(env, position_addr, "SregScrubPos") & (kSets - 1);
  const int ahead = 2 + int(rng.below(4));
  const int set = int(start + uint32_t(ahead)) % kSets;
  const int way = int(rng.below(kWays));

  // the line of the set-and-way operation in a known way, then the ten lines of the set
  const Req target = write_req(rng, fresh_line(slice, set), kAllBytes, false, kPlacePart);
  env.set_mask(kPlacePart, 1u << way);
  env.request((stopped + 1) % kPorts, target);
  env.set_mask(kPlacePart, DORL_WAY_MASK_RESET);
  std::vector<uint64_t> lines;
  for (int i = 0; i < kSetLines; i++) {
    lines.push_back(fresh_line(slice, set));
    env.offer(i % kPorts, write_req(rng, lines.back()));
  }
  wait_idle(env);
  const uint64_t valid_lines = kSetLines + 1;
  note("round %d: port %d stops, slice %d set %d holds %llu lines, %s of way %d, scrub at set %u", round, stopped,
       slice, set, (unsigned long long)valid_lines, maint_name(op), way, start);

  // the stopped port's requests, of which only those its credits cover are answered
  PortDriver& port = *env.ports[stopped];
  const int free_credits = stop_port(env, stopped);
  auto stopped_answers = std::make_shared<int>(0);
  for (int i = 0; i < kStoppedRequests; i++) {
    const uint64_t line = lines[size_t(i) % lines.size()];
    env.offer(stopped, i % 3 == 2 ? write_req(rng, line) : read_req(line), [stopped_answers](const Done&) {
      (*stopped_answers)++;
    });
    env.run(2);
  }
  env.run(kSettle);
  const int held = expect_held(port, stopped, kStoppedRequests, free_credits, strf("round %d: ", round));

  // requests of the running ports to the same lines
  auto first = std::make_shared<Group>();
  offer_group(env, stopped, lines, kFirstGroup, first);
  check_group(env, first, kFirstGroup, uint64_t(held + kFirstGroup) * kHitAccess,
              strf("round %d, first requests", round).c_str());

  // patrol scrub must pass the set, each step within its hold bound
  uint64_t scrub_bound = kPollSlack;
  for (int step = 0; step <= ahead; step++) {
    std::vector<uint64_t> set_lines;
    env.model.lines_in_set(slice, int(start + uint32_t(step)) % kSets, set_lines);
    scrub_bound += kScrubStepCycles + kScrubLineCycles * set_lines.size();
  }
  write_reg(env, kRegScrubInterval, 0, "RegScrubInterval");
  write_reg(env, DORL_REG_SCRUB_CTRL, DORL_SCRUB_ENABLE, "RegScrubCtrl");
  const uint64_t scrub_from = g_now;
  uint32_t position = start;
  auto distance = [&](uint32_t value) { return (value + uint32_t(kSets) - start) % uint32_t(kSets); };
  while (distance(position) <= uint32_t(ahead) && g_now - scrub_from <= scrub_bound + kWatch && !g_stop) {
    position = read_reg(env, position_addr, "SregScrubPos") & (kSets - 1);
  }
  const uint64_t scrub_taken = g_now - scrub_from;
  write_reg(env, DORL_REG_SCRUB_CTRL, 0, "RegScrubCtrl");
  if (distance(position) <= uint32_t(ahead)) {
    fail("round %d: slice %d SregScrubPos is %u %llu cycles after scrub was enabled at set %u, the step of set %d "
         "must finish within %llu", round, slice, position, (unsigned long long)scrub_taken, start, set,
         (unsigned long long)scrub_bound);
  } else if (scrub_taken > scrub_bound) {
    fail("round %d: slice %d scrub passed set %d %llu cycles after it was enabled, at most %llu allowed", round, slice,
         set, (unsigned long long)scrub_taken, (unsigned long long)scrub_bound);
  } else {
    note("round %d: scrub passed set %d in %llu cycles, bound %llu", round, set, (unsigned long long)scrub_taken,
         (unsigned long long)scrub_bound);
  }
  env.run(kSettle);

  // set-and-way operation on the set
  const bool writes_back = op != DORL_MAINT_INV;
  const uint64_t maint_watch = kSetWayCycles + kPollSlack + uint64_t(env.opt.mem_lat) + kWatch;
  env.memory->write_cycles_of_line.erase(target.line);
  write_reg(env, DORL_REG_MAINT_SET_WAY, DORL_SET_WAY(uint32_t(slice), uint32_t(set), uint32_t(way)),
            "RegMaintSetWay");
  write_reg(env, DORL_REG_MAINT_CMD, DORL_MAINT_CMD(op, DORL_MAINT_SET_WAY), "RegMaintCmd");
  const uint64_t maint_from = g_now;
  const uint64_t model_id = env.model.maint_begin(maint_model_op(op), {target.line}, {});
  uint32_t status = DORL_MAINT_BUSY;
  while ((status & DORL_MAINT_BUSY) && g_now - maint_from <= maint_watch && !g_stop) {
    status = read_reg(env, DORL_REG_MAINT_STATUS, "RegMaintStatus");
  }
  const uint64_t maint_taken = g_now - maint_from;
  const bool maint_done = !(status & DORL_MAINT_BUSY);

  // a write-back adds its memory write, from its AW handshake to its B handshake
  const auto write_back = env.memory->write_cycles_of_line.find(target.line);
  const bool answered = write_back != env.memory->write_cycles_of_line.end();
  const uint64_t maint_bound = kSetWayCycles + (answered ? write_back->second : 0) + kPollSlack;
  if (maint_done && writes_back && !answered) {
    fail("round %d: set-and-way %s of a dirty line cleared busy before the B response of its write-back", round,
         maint_name(op));
  }
  if (!maint_done) {
    fail("round %d: set-and-way %s of slice %d set %d way %d still busy %llu cycles after the command, at most %llu "
         "allowed", round, maint_name(op), slice, set, way, (unsigned long long)maint_taken,
         (unsigned long long)maint_bound);
  } else if (maint_taken > maint_bound) {
    fail("round %d: set-and-way %s took %llu cycles, at most %llu allowed", round, maint_name(op),
         (unsigned long long)maint_taken, (unsigned long long)maint_bound);
  } else {
    note("round %d: set-and-way %s done in %llu cycles, bound %llu", round, maint_name(op),
         (unsigned long long)maint_taken, (unsigned long long)maint_bound);
  }

  // more requests of the running ports after the operation
  auto second = std::make_shared<Group>();
  offer_group(env, stopped, lines, kSecondGroup, second);
  check_group(env, second, kSecondGroup, uint64_t(held + kSecondGroup) * kHitAccess,
              strf("round %d, requests after the set-and-way %s", round, maint_name(op)).c_str());
  if (*stopped_answers != free_credits) {
    fail("round %d: port %d got %d answers while it returned no credits, expected %d", round, stopped,
         *stopped_answers, free_credits);
  }

  // the stopped port resumes and everything completes
  port.stall_responses = false;
  env.progress();
  env.wait_until([&] { return *stopped_answers == kStoppedRequests; }, kDrainLimit);
  if (*stopped_answers != kStoppedRequests) {
    fail("round %d: port %d got %d of %d answers after it resumed", round, stopped, *stopped_answers,
         kStoppedRequests);
  }
  if (maint_wait(env, kDrainLimit) < 0) fail("round %d: set-and-way %s never finished", round, maint_name(op));
  env.model.maint_end(model_id);
  wait_idle(env);

  // the operation's own line
  const int written = writes_of(env, target.line);
  if (written != (writes_back ? 1 : 0)) {
    fail("round %d: set-and-way %s of a dirty line wrote it to memory %d times, expected %d", round, maint_name(op),
         written, writes_back ? 1 : 0);
  }
  if (writes_back) {
    const MemVersion memory = env.mem.current(target.line);
    if (memory.data != target.data || memory.poison) {
      fail("round %d: memory holds %s poison %d for line %012llx after the set-and-way %s, expected %s poison 0",
           round, hex_line(memory.data.data(), kAllBytes).c_str(), memory.poison, (unsigned long long)target.line,
           maint_name(op), hex_line(target.data.data(), kAllBytes).c_str());
    }
  }
  const bool kept = cached(env, stopped, target.line);
  if (kept != (op == DORL_MAINT_CLEAN)) {
    fail("round %d: line %012llx is %s after the set-and-way %s, expected %s", round, (unsigned long long)target.line,
         kept ? "cached" : "not cached", maint_name(op), op == DORL_MAINT_CLEAN ? "cached" : "not cached");
  }
  env.request(stopped, read_req(target.line));
  for (uint64_t line : lines) env.offer(stopped, read_req(line));
  wait_idle(env);
}

constexpr int kHeldSets = 5;
constexpr int kHeldReads = 2;
// more than the response queue and output register of a slice take for one port, so trackers keep the rest
constexpr int kStoppedPerSet = 16;
constexpr int kGroupPerSet = 4;
constexpr int kSweepPart = 9;

// bounds from Maintenance operations and Correctable-error table and retirement
constexpr uint64_t kEmptySweepCycles = 4 * uint64_t(kSets);
constexpr uint64_t kCoveredLineCycles = 24;
constexpr uint64_t kRetireCycles = 64;
// AR and R handshakes of one fill, or AW, W and B of one write-back, on top of the memory latency
constexpr uint64_t kFillSlack = 64;
constexpr uint64_t kWriteBackSlack = 64;

enum HeldPart { kRangeSet, kPartitionSet, kRetireSet, kStashSet, kOrderSet };

const char* const kPartNames[kHeldSets] = {"range operation", "partition operation", "retirement", "stash",
                                           "line order"};

// one set with requests of the stopped port, of which line 0 it only reads
struct HeldSet {
  int slice = 0;
  int set = 0;
  std::vector<uint64_t> lines;
  LineData first{};
  bool first_poison = false;
};

struct Stall {
  int stopped = 0;
  int free_credits = 0;
  std::shared_ptr<int> answers = std::make_shared<int>(0);
  HeldSet sets[kHeldSets];
  uint64_t retire_line = 0;
  Req retire_write;
  uint32_t retire_count = 0;
  int retire_writes = 0;
  uint64_t retire_model = 0;
  uint64_t late_maint = 0;
};

// the running ports' requests answered and memory quiet, with the stopped port's own still held
void wait_running(Env& env, int stopped) {
  env.wait_until([&] {
    for (int port = 0; port < kPorts; port++) {
      if (port != stopped && env.ports[port]->pending()) return false;
    }
    return !env.memory->busy();
  }, kDrainLimit);
}

uint64_t group_bound(int ahead, bool misses, const Env& env) {
  return uint64_t(ahead) * kHitAccess + (misses ? uint64_t(env.opt.mem_lat) + kFillSlack : 0) + kPollSlack;
}

// a request of a running port, answered within its bound
Done timed_request(Env& env, int port, const Req& req, uint64_t bound, const std::string& what) {
  const Done done = env.request(port, req);
  const uint64_t waited = done.t_done - done.t_issue;
  if (done.status != Status::Ok) {
    fail("%s: %s of line %012llx answered with status %d, expected OK", what.c_str(), op_name(req.op),
         (unsigned long long)req.line, int(done.status));
  }
  if (waited > bound) {
    fail("%s: %s of line %012llx answered %llu cycles after its handshake, at most %llu allowed", what.c_str(),
         op_name(req.op), (unsigned long long)req.line, (unsigned long long)waited, (unsigned long long)bound);
  } else {
    note("%s: %s of line %012llx answered in %llu cycles, bound %llu", what.c_str(), op_name(req.op),
         (unsigned long long)req.line, (unsigned long long)waited, (unsigned long long)bound);
  }
  return done;
}

// the running operation timed against its bound. the watch limit includes its last cycle, so a poll may still start
// there.
bool maint_within(Env& env, uint64_t bound, uint64_t limit, const std::string& what) {
  const int64_t taken = maint_wait(env, limit + 1);
  if (taken < 0) {
    fail("%s not done %llu cycles after the command, at most %llu allowed", what.c_str(), (unsigned long long)limit,
         (unsigned long long)bound);
    return false;
  }
  if (uint64_t(taken) > bound) {
    fail("%s took %lld cycles, at most %llu allowed", what.c_str(), (long long)taken, (unsigned long long)bound);
  } else {
    note("%s done in %lld cycles, bound %llu", what.c_str(), (long long)taken, (unsigned long long)bound);
  }
  return true;
}

// reads that allocate nothing from the running ports, which show by memory reads which lines are cached
void probe_lines(Env& env, const Stall& stall, const std::vector<uint64_t>& lines, bool expect_cached,
                 const std::string& what) {
  std::vector<int> before;
  for (uint64_t line : lines) before.push_back(reads_of(env, line));
  auto group = std::make_shared<Group>();
  for (size_t i = 0; i < lines.size(); i++) {
    const int port = (stall.stopped + 1 + int(i) % (kPorts - 1)) % kPorts;
    const uint64_t line = lines[i];
    env.offer(port, read_req(line, kEmptyPart), [group, line](const Done& done) {
      group->answered++;
      const uint64_t waited = done.t_done - done.t_issue;
      if (waited >= group->longest) {
        group->longest = waited;
        group->longest_line = line;
      }
    });
  }
  check_group(env, group, int(lines.size()), group_bound(kStoppedPerSet + int(lines.size()), !expect_cached, env),
              (what + ", reads after it").c_str());
  for (size_t i = 0; i < lines.size(); i++) {
    const bool kept = reads_of(env, lines[i]) == before[i];
    if (kept != expect_cached) {
      fail("%s: line %012llx is %s, expected %s", what.c_str(), (unsigned long long)lines[i],
           kept ? "cached" : "not cached", expect_cached ? "cached" : "not cached");
    }
  }
}

// more requests of the running ports to the set
void later_group(Env& env, const Stall& stall, const HeldSet& held, bool misses, const std::string& what) {
  auto group = std::make_shared<Group>();
  offer_group(env, stall.stopped, held.lines, kGroupPerSet, group);
  check_group(env, group, kGroupPerSet, group_bound(kStoppedPerSet + kGroupPerSet, misses, env),
              (what + ", requests after it").c_str());
}

// range or partition operation over the lines of one held set
bool sweep_held(Env& env, Stall& stall, int index, uint32_t op) {
  const HeldSet& held = stall.sets[index];
  const bool range = index == kRangeSet;
  const std::string what = strf("%s %s", range ? "range" : "partition", maint_name(op));
  std::vector<int> written;
  for (uint64_t line : held.lines) written.push_back(writes_of(env, line));
  const uint16_t occ_addr = slice_addr(held.slice, uint16_t(DORL_SREG_OCC(kSweepPart)));
  const uint32_t occ_before = read_reg(env, occ_addr, "SregOcc");

  if (range) {
    const uint64_t first = held.lines.front() << 6;
    const uint64_t last = held.lines.back() << 6;
    write_reg(env, DORL_REG_MAINT_ADDR_LO, uint32_t(first), "RegMaintAddrLo");
    write_reg(env, DORL_REG_MAINT_ADDR_HI, uint32_t(first >> 32), "RegMaintAddrHi");
    write_reg(env, DORL_REG_MAINT_LIMIT_LO, uint32_t(last), "RegMaintLimitLo");
    write_reg(env, DORL_REG_MAINT_LIMIT_HI, uint32_t(last >> 32), "RegMaintLimitHi");
  } else {
    write_reg(env, DORL_REG_MAINT_PART, kSweepPart, "RegMaintPart");
  }
  const bool writes_back = op != DORL_MAINT_INV;
  const uint64_t covered = held.lines.size();
  const uint64_t bound = kEmptySweepCycles + kCoveredLineCycles * covered +
                         (writes_back ? covered * (uint64_t(env.opt.mem_lat) + kWriteBackSlack) : 0) +
                         kPollSlack;
  write_reg(env, DORL_REG_MAINT_CMD, DORL_MAINT_CMD(op, range ? DORL_MAINT_RANGE : DORL_MAINT_PART), "RegMaintCmd");
  const uint64_t model_id = env.model.maint_begin(maint_model_op(op), held.lines, {});
  const bool done = maint_within(env, bound, bound + kWatch, what);
  if (!done) {
    stall.late_maint = model_id;
    return false;
  }
  env.model.maint_end(model_id);

  // every covered line was dirty
  for (size_t i = 0; i < held.lines.size(); i++) {
    const int count = writes_of(env, held.lines[i]) - written[i];
    if (count != (writes_back ? 1 : 0)) {
      fail("%s wrote dirty line %012llx to memory %d times, expected %d", what.c_str(),
           (unsigned long long)held.lines[i], count, writes_back ? 1 : 0);
    }
  }
  if (!range) {
    const uint32_t occ_after = read_reg(env, occ_addr, "SregOcc");
    const uint32_t expected = op == DORL_MAINT_CLEAN ? occ_before : 0;
    if (occ_after != expected) {
      fail("%s: slice %d SregOcc[%d] is %u, expected %u", what.c_str(), held.slice, kSweepPart, occ_after, expected);
    }
  }
  probe_lines(env, stall, held.lines, op == DORL_MAINT_CLEAN, what);
  later_group(env, stall, held, op != DORL_MAINT_CLEAN, what);
  return true;
}

// the entry of the set retired, and the dirty line written back and removed
void retire_checks(Env& env, Stall& stall) {
  const HeldSet& held = stall.sets[kRetireSet];
  wait_running(env, stall.stopped);
  env.model.maint_end(stall.retire_model);
  stall.retire_model = 0;
  bool found = false;
  for (uint32_t i = 0; i < DORL_CE_ENTRIES; i++) {
    const uint32_t entry = read_reg(env, slice_addr(held.slice, uint16_t(DORL_SREG_CE_ENTRY(i))), "SregCeEntry");
    if (!(entry & DORL_CE_VALID) || int(DORL_FIELD(entry, DORL_CE_SET_LSB, DORL_CE_SET_W)) != held.set) continue;
    found = true;
    if (!(entry & DORL_CE_RETIRED) || DORL_FIELD(entry, DORL_CE_COUNT_LSB, DORL_CE_COUNT_W) != 1) {
      fail("slice %d SregCeEntry[%u] is %08x after the retirement, expected retired with a count of 1", held.slice, i,
           entry);
    }
  }
  if (!found) fail("no SregCeEntry of slice %d names set %d after the corrected read", held.slice, held.set);
  const int written = writes_of(env, stall.retire_line) - stall.retire_writes;
  if (written != 1) {
    fail("retirement wrote dirty line %012llx to memory %d times, expected once", (unsigned long long)stall.retire_line,
         written);
  }
  const MemVersion memory = env.mem.current(stall.retire_line);
  if (memory.data != stall.retire_write.data || memory.poison) {
    fail("memory holds %s poison %d for retired line %012llx, expected %s poison 0",
         hex_line(memory.data.data(), kAllBytes).c_str(), memory.poison, (unsigned long long)stall.retire_line,
         hex_line(stall.retire_write.data.data(), kAllBytes).c_str());
  }
  probe_lines(env, stall, {stall.retire_line}, false, "retirement");
}

// one retirement counted in the slice of the retirement set, with the watch limit including its last cycle
bool retire_counted(Env& env, const Stall& stall, uint64_t from, uint64_t limit) {
  return wait_retired(env, stall.sets[kRetireSet].slice, stall.retire_count + 1, from, limit + 1);
}

// a corrected word at a line of the set reaches a threshold of 1, so its way is retired at once
void retire_held(Env& env, Stall& stall) {
  const HeldSet& held = stall.sets[kRetireSet];
  stall.retire_count = read_reg(env, slice_addr(held.slice, DORL_SREG_RETIRE_COUNT), "SregRetireCount");
  stall.retire_writes = writes_of(env, stall.retire_line);
  write_reg(env, kRegRetireThreshold, 1, "RegRetireThreshold");
  stall.retire_model = env.model.maint_begin(Op::CleanInv, {stall.retire_line}, {});
  timed_request(env, (stall.stopped + 1) % kPorts, read_req(stall.retire_line),
                group_bound(kStoppedPerSet + 1, false, env) + kCorrectionTarget, "corrected read before retirement");

  const uint64_t from = g_now;
  const uint64_t bound =
      kRetireCycles + uint64_t(env.opt.mem_lat) + kWriteBackSlack + kPollSlack;
  const bool counted = retire_counted(env, stall, from, bound + kWatch);
  const uint64_t taken = g_now - from;
  write_reg(env, kRegRetireThreshold, 0, "RegRetireThreshold");
  if (!counted) {
    fail("retirement in slice %d set %d not counted %llu cycles after the corrected read of line %012llx, at most %llu "
         "allowed", held.slice, held.set, (unsigned long long)taken, (unsigned long long)stall.retire_line,
         (unsigned long long)bound);
  } else if (taken > bound) {
    fail("retirement in slice %d set %d counted %llu cycles after the corrected read, at most %llu allowed", held.slice,
         held.set, (unsigned long long)taken, (unsigned long long)bound);
  } else {
    note("retirement in slice %d set %d counted %llu cycles after the corrected read, bound %llu", held.slice, held.set,
         (unsigned long long)taken, (unsigned long long)bound);
  }
  if (counted) retire_checks(env, stall);
  later_group(env, stall, held, false, "retirement");
}

// a stash that hits the line the stopped port reads and one that allocates in the set
void stash_held(Env& env, Stall& stall) {
  Rng& rng = env.rng;
  const HeldSet& held = stall.sets[kStashSet];
  const uint64_t fresh = fresh_line(held.slice, held.set);
  const uint64_t notices_before = env.notices_received;
  const uint64_t bound = group_bound(kStoppedPerSet + 2, false, env);
  const Req hit = stash_req(rng, held.lines[0], 0, int(rng.below(16)));
  const Req miss = stash_req(rng, fresh, 0, int(rng.below(16)));
  timed_request(env, (stall.stopped + 1) % kPorts, hit, bound, "stash to a line the stopped port reads");
  timed_request(env, (stall.stopped + 2) % kPorts, miss, bound, "stash that allocates in the set");
  env.wait_until([&] { return env.notices_received == notices_before + 2; }, kSettle);
  if (env.notices_received != notices_before + 2) {
    fail("%llu notices for two stashes that hit or allocated",
         (unsigned long long)(env.notices_received - notices_before));
  }
  if (reads_of(env, fresh)) fail("allocated stash line %012llx was read from memory", (unsigned long long)fresh);
  timed_request(env, (stall.stopped + 3) % kPorts, read_req(held.lines[0]), group_bound(kStoppedPerSet + 1, false, env),
                "read of the stashed line");
  timed_request(env, (stall.stopped + 1) % kPorts, read_req(fresh), group_bound(kStoppedPerSet + 1, false, env),
                "read of the allocated stash line");
  later_group(env, stall, held, false, "stashes");
}

// a full-line write and then a partial write of the line the stopped port reads
void order_held(Env& env, Stall& stall) {
  Rng& rng = env.rng;
  const HeldSet& held = stall.sets[kOrderSet];
  const uint64_t line = held.lines[0];
  const uint64_t bound = group_bound(kStoppedPerSet + 1, false, env);
  const Req full = write_req(rng, line);
  timed_request(env, (stall.stopped + 1) % kPorts, full, bound, "full-line write after held reads");
  const Req partial = write_req(rng, line, (rng.next() | 1) & ~(1ull << 63));
  timed_request(env, (stall.stopped + 2) % kPorts, partial, bound, "partial write after held reads");
  LineData expected = full.data;
  for (int i = 0; i < kLineBytes; i++) {
    if ((partial.mask >> i) & 1) expected[size_t(i)] = partial.data[size_t(i)];
  }
  const Done read = timed_request(env, (stall.stopped + 3) % kPorts, read_req(line), bound, "read after both writes");
  if (read.data != expected || read.poison) {
    fail("line %012llx reads %s poison %d after the two writes, expected %s poison 0", (unsigned long long)line,
         hex_line(read.data.data(), kAllBytes).c_str(), read.poison, hex_line(expected.data(), kAllBytes).c_str());
  }
  later_group(env, stall, held, false, "writes after held reads");
}

// the stopped port's requests, spread over the held sets, and a check of what its reads of line 0 return
void offer_stopped(Env& env, Stall& stall) {
  Rng& rng = env.rng;
  PortDriver& port = *env.ports[stall.stopped];
  stall.free_credits = stop_port(env, stall.stopped);
  for (int i = 0; i < kStoppedPerSet; i++) {
    for (int index = 0; index < kHeldSets; index++) {
      const HeldSet& held = stall.sets[index];
      auto answers = stall.answers;
      if (i < kHeldReads) {
        const uint64_t line = held.lines[0];
        const LineData first = held.first;
        const bool poison = held.first_poison;
        env.offer(stall.stopped, read_req(line), [answers, line, first, poison, index](const Done& done) {
          (*answers)++;
          if (done.data != first || done.poison != poison) {
            fail("%s set: held read of line %012llx returned %s poison %d, expected the value before the later "
                 "writes %s poison %d", kPartNames[index], (unsigned long long)line,
                 hex_line(done.data.data(), kAllBytes).c_str(), done.poison, hex_line(first.data(), kAllBytes).c_str(),
                 poison);
          }
        });
      } else {
        const uint64_t line = held.lines[1 + size_t(i) % (held.lines.size() - 1)];
        env.offer(stall.stopped, i % 2 == 0 ? write_req(rng, line) : read_req(line), [answers](const Done&) {
          (*answers)++;
        });
      }
      env.run(2);
    }
  }
  env.run(kSettle);
  expect_held(port, stall.stopped, kStoppedPerSet * kHeldSets, stall.free_credits, "");
}

constexpr int kTouchedLines = 5;
// more than the block's response credits and the slice's response path take for one port, so trackers keep the rest
constexpr int kStoppedHits = 32;
constexpr uint64_t kQuiet = 50;

// one read hit of a running port with nothing else in flight, timed as the latency measurement times it
void hit_alone(Env& env, int stopped, int port, uint64_t line, const LineData& expected, const std::string& what) {
  wait_running(env, stopped);
  env.run(kQuiet);
  const Done done = env.request(port, read_req(line));
  const uint64_t latency = done.t_first - done.t_issue;
  if (done.status != Status::Ok) {
    fail("%s: port %d read of line %012llx answered with status %d, expected OK", what.c_str(), port,
         (unsigned long long)line, int(done.status));
  } else if (done.data != expected || done.poison) {
    fail("%s: port %d read of line %012llx returned %s poison %d, expected %s poison 0", what.c_str(), port,
         (unsigned long long)line, hex_line(done.data.data(), kAllBytes).c_str(), done.poison,
         hex_line(expected.data(), kAllBytes).c_str());
  }
  if (latency > uint64_t(kLatencyTarget)) {
    fail("%s: port %d read hit of line %012llx has data %llu cycles after its handshake, target %d", what.c_str(),
         port, (unsigned long long)line, (unsigned long long)latency, kLatencyTarget);
  } else {
    note("%s: port %d read hit of line %012llx has data %llu cycles after its handshake, target %d", what.c_str(),
         port, (unsigned long long)line, (unsigned long long)latency, kLatencyTarget);
  }
}

}  // namespace

// A port stops returning response credits (ring) or holds its R and B readies low (axi) with requests to one set
// outstanding. The running ports must reach the same lines, patrol scrub must pass the set and a set-and-way
// operation on it must finish within their hold bounds. One round for each of the three operations.
//
// The stopped port's requests finished their array accesses and gave up their place in the set order long before
// the set-level operations arrive, so the hold bounds allow nothing for them. No latency is given for requests
// under load, so a request of the running ports is allowed the unloaded read-hit latency for every unanswered
// request to the set, those of the stopped port and of its own group.
void test_stall_set_ops(Env& env) {
  // a grant held behind the withheld credits must not time out
  write_reg(env, kRegRsvTimeout, DORL_RSV_TIMEOUT_MAX, "RegRsvTimeout");
  env.rsv_timeout = DORL_RSV_TIMEOUT_MAX;
  env.set_mask(kEmptyPart, 0);
  const int first_slice = int(env.rng.below(kSlices));
  const uint32_t ops[] = {DORL_MAINT_CLEAN, DORL_MAINT_CLEAN_INV, DORL_MAINT_INV};
  for (int round = 0; round < 3 && !g_stop; round++) {
    stall_round(env, round, (first_slice + 3 * round) % kSlices, ops[round]);
  }
  env.set_mask(kEmptyPart, DORL_WAY_MASK_RESET);
}

// A port stops returning response credits (ring) or holds its R and B readies low (axi) with sixteen requests
// to each of five sets in five slices outstanding. While it stays stopped, a range operation covering the lines
// of one set, a partition operation on the owner of another's, a retirement of a way of the third, stashes to
// the fourth and a full-line and a partial write to the fifth must finish within their bounds, and so must the
// requests of the running ports to each set afterwards. The stopped port's reads of the line that the later
// writes and stashes change must return its value from before them. As in stall_set_ops, the bounds of the
// set-level operations allow nothing for the stopped port's requests, which have given up their place.
void test_stall_set_others(Env& env) {
  Rng& rng = env.rng;
  write_reg(env, kRegRsvTimeout, DORL_RSV_TIMEOUT_MAX, "RegRsvTimeout");
  env.rsv_timeout = DORL_RSV_TIMEOUT_MAX;
  env.set_mask(kEmptyPart, 0);
  Stall stall;
  stall.stopped = int(rng.below(kPorts));
  const uint32_t ops[] = {DORL_MAINT_CLEAN, DORL_MAINT_CLEAN_INV, DORL_MAINT_INV};
  const uint32_t range_pick = rng.below(3);
  const uint32_t range_op = ops[range_pick];
  const uint32_t partition_op = ops[(range_pick + 1 + rng.below(2)) % 3];

  // five sets in five slices, the lines of each with consecutive tags so a range covers exactly them
  int slices[kSlices];
  for (int i = 0; i < kSlices; i++) slices[i] = i;
  for (int i = kSlices - 1; i > 0; i--) std::swap(slices[i], slices[rng.below(uint32_t(i + 1))]);
  for (int index = 0; index < kHeldSets; index++) {
    HeldSet& held = stall.sets[index];
    held.slice = slices[index];
    held.set = int(rng.below(kSets));
    const int part = index == kPartitionSet ? kSweepPart : 0;
    for (int i = 0; i < kSetLines; i++) {
      held.lines.push_back(fresh_line(held.slice, held.set));
      env.offer(i % kPorts, write_req(rng, held.lines.back(), kAllBytes, false, part));
    }
  }
  wait_idle(env);

  // the line to be retired, written with one flipped bit in one word
  const HeldSet& retire_set = stall.sets[kRetireSet];
  stall.retire_line = fresh_line(retire_set.slice, retire_set.set);
  stall.retire_write = write_req(rng, stall.retire_line);
  Faults::get().arm(kFaultData, 1, retire_set.slice, 1);
  env.request((stall.stopped + 1) % kPorts, stall.retire_write);
  wait_idle(env);
  Faults::get().disarm();

  for (HeldSet& held : stall.sets) {
    if (!env.model.settled_value(held.lines[0], held.first, held.first_poison)) {
      fail("the model holds no single value of line %012llx after its write", (unsigned long long)held.lines[0]);
    }
  }
  note("port %d stops, sets %d/%d (range %s), %d/%d (partition %s), %d/%d (retirement), %d/%d (stash), %d/%d "
       "(line order)", stall.stopped, stall.sets[0].slice, stall.sets[0].set, maint_name(range_op), stall.sets[1].slice,
       stall.sets[1].set, maint_name(partition_op), stall.sets[2].slice, stall.sets[2].set, stall.sets[3].slice,
       stall.sets[3].set, stall.sets[4].slice, stall.sets[4].set);
  offer_stopped(env, stall);

  // requests of the running ports to every held set
  auto first = std::make_shared<Group>();
  for (const HeldSet& held : stall.sets) offer_group(env, stall.stopped, held.lines, kGroupPerSet, first);
  const int first_count = kGroupPerSet * kHeldSets;
  check_group(env, first, first_count, group_bound(kStoppedPerSet * kHeldSets + first_count, false, env),
              "first requests");

  // each operation in turn while the port stays stopped
  bool maint_idle = sweep_held(env, stall, kRangeSet, range_op);
  if (maint_idle) {
    maint_idle = sweep_held(env, stall, kPartitionSet, partition_op);
  } else {
    fail("partition operation not started, the range operation is still busy");
  }
  retire_held(env, stall);
  stash_held(env, stall);
  order_held(env, stall);
  if (*stall.answers != stall.free_credits) {
    fail("port %d got %d answers while it returned no credits, expected %d", stall.stopped, *stall.answers,
         stall.free_credits);
  }

  // the stopped port resumes and everything completes
  const int total = kStoppedPerSet * kHeldSets;
  env.ports[stall.stopped]->stall_responses = false;
  env.progress();
  env.wait_until([&] { return *stall.answers == total; }, kDrainLimit);
  if (*stall.answers != total) {
    fail("port %d got %d of %d answers after it resumed", stall.stopped, *stall.answers, total);
  }
  if (!maint_idle) {
    maint_within(env, kDrainLimit, kDrainLimit, "maintenance after the port resumed");
    env.model.maint_end(stall.late_maint);
  }
  if (stall.retire_model) {
    if (!retire_counted(env, stall, g_now, kDrainLimit)) fail("retirement never counted after the port resumed");
    retire_checks(env, stall);
  }
  wait_idle(env);
  for (const HeldSet& held : stall.sets) {
    for (uint64_t line : held.lines) env.offer(stall.stopped, read_req(line));
  }
  env.offer(stall.stopped, read_req(stall.retire_line));
  wait_idle(env);
  env.set_mask(kEmptyPart, DORL_WAY_MASK_RESET);
}

// A port stops returning response credits (ring) or holds its R and B readies low (axi) with 32 reads and
// full-line writes to lines of one set outstanding, more than its response path at the slice takes. With nothing
// else in flight, each running port in turn reads a line of the set that the stopped port never touched and the
// line that it only reads, and one running port reads a line of another set of the slice. Each read hit must have
// its data within the unloaded read hit latency, and once the port resumes every request is answered.
void test_stall_hit_latency(Env& env) {
  Rng& rng = env.rng;
  write_reg(env, kRegRsvTimeout, DORL_RSV_TIMEOUT_MAX, "RegRsvTimeout");
  env.rsv_timeout = DORL_RSV_TIMEOUT_MAX;
  const int stopped = int(rng.below(kPorts));
  const int slice = int(rng.below(kSlices));
  const int set = int(rng.below(kSets));
  const int other_set = (set + 1 + int(rng.below(kSets - 1))) % kSets;

  // lines of the set and one of another set, written and read once
  std::vector<uint64_t> lines;
  for (int i = 0; i <= kSetLines; i++) lines.push_back(fresh_line(slice, i < kSetLines ? set : other_set));
  const uint64_t control = lines.back();
  for (size_t i = 0; i < lines.size(); i++) env.offer(int(i) % kPorts, write_req(rng, lines[i]));
  wait_idle(env);
  for (size_t i = 0; i < lines.size(); i++) env.offer(int(i + 1) % kPorts, read_req(lines[i]));
  wait_idle(env);
  std::vector<LineData> values(lines.size());
  for (size_t i = 0; i < lines.size(); i++) {
    bool poison = false;
    if (!env.model.settled_value(lines[i], values[i], poison) || poison) {
      fail("the model holds no single clean value of line %012llx after its write", (unsigned long long)lines[i]);
    }
  }
  note("port %d stops, slice %d set %d holds %d lines, control line %012llx in set %d", stopped, slice, set,
       kSetLines, (unsigned long long)control, other_set);

  // the stopped port's requests, with a read of line 0 in every four
  PortDriver& port = *env.ports[stopped];
  const int free_credits = stop_port(env, stopped);
  auto answers = std::make_shared<int>(0);
  for (int i = 0; i < kStoppedHits; i++) {
    if (i % 4 == 3) {
      const uint64_t line = lines[0];
      const LineData first = values[0];
      env.offer(stopped, read_req(line), [answers, line, first](const Done& done) {
        (*answers)++;
        if (done.data != first || done.poison) {
          fail("held read of line %012llx returned %s poison %d, expected %s poison 0", (unsigned long long)line,
               hex_line(done.data.data(), kAllBytes).c_str(), done.poison, hex_line(first.data(), kAllBytes).c_str());
        }
      });
    } else {
      const uint64_t line = lines[1 + size_t(i) % kTouchedLines];
      env.offer(stopped, i % 2 == 0 ? write_req(rng, line) : read_req(line), [answers](const Done&) {
        (*answers)++;
      });
    }
    env.run(2);
  }
  env.run(kSettle);
  expect_held(port, stopped, kStoppedHits, free_credits, "");

  // read hits of each running port in turn
  for (int step = 1; step < kPorts; step++) {
    const int runner = (stopped + step) % kPorts;
    const size_t untouched = 1 + kTouchedLines + rng.below(kSetLines - kTouchedLines - 1);
    hit_alone(env, stopped, runner, lines[untouched], values[untouched],
              "line of the set the stopped port never touched");
    hit_alone(env, stopped, runner, lines[0], values[0], "line of the set the stopped port only reads");
  }
  hit_alone(env, stopped, (stopped + 1 + int(rng.below(kPorts - 1))) % kPorts, control, values.back(),
            "line of another set of the slice");
  if (*answers != free_credits) {
    fail("port %d got %d answers while it returned no credits, expected %d", stopped, *answers, free_credits);
  }

  // the stopped port resumes and everything completes
  port.stall_responses = false;
  env.progress();
  env.wait_until([&] { return *answers == kStoppedHits; }, kDrainLimit);
  if (*answers != kStoppedHits) fail("port %d got %d of %d answers after it resumed", stopped, *answers, kStoppedHits);
  wait_idle(env);
  for (uint64_t line : lines) env.offer(stopped, read_req(line));
  wait_idle(env);
}

}  // namespace tb
