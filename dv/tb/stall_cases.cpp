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
  int free_credits = 0;
#ifdef DORL_VARIANT_RING
  free_credits = ring(env, stopped).response_credits();
#endif
  port.stall_responses = true;
  auto stopped_answers = std::make_shared<int>(0);
  for (int i = 0; i < kStoppedRequests; i++) {
    const uint64_t line = lines[size_t(i) % lines.size()];
    env.offer(stopped, i % 3 == 2 ? write_req(rng, line) : read_req(line), [stopped_answers](const Done&) {
      (*stopped_answers)++;
    });
    env.run(2);
  }
  env.run(kSettle);
  const int held = int(port.pending());
  if (held != kStoppedRequests - free_credits) {
    fail("round %d: port %d has %d of %d requests unanswered with %d response credits held by the block, expected %d",
         round, stopped, held, kStoppedRequests, free_credits, kStoppedRequests - free_credits);
  }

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
  const uint64_t late_from = g_now;
  while ((status & DORL_MAINT_BUSY) && g_now - late_from < kDrainLimit && !g_stop) {
    status = read_reg(env, DORL_REG_MAINT_STATUS, "RegMaintStatus");
  }
  env.model.maint_end(model_id);
  if (status & DORL_MAINT_BUSY) fail("round %d: set-and-way %s never finished", round, maint_name(op));
  if (!(status & DORL_MAINT_DONE) || (status & DORL_MAINT_ERROR)) {
    fail("round %d: RegMaintStatus %08x after the set-and-way %s, expected done without error", round, status,
         maint_name(op));
  }
  write_reg(env, DORL_REG_MAINT_STATUS, DORL_MAINT_DONE | DORL_MAINT_ERROR, "RegMaintStatus");
  write_reg(env, kRegIrqStatus, DORL_IRQ_MAINT, "RegIrqStatus");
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

}  // namespace tb
