#include "apb_driver.h"
#include "mem_model.h"
#include "notice_agent.h"
#include "tests.h"

namespace tb {

#ifdef DORL_VARIANT_RING

namespace {

constexpr int kPairSrc = 3;
constexpr uint64_t kPairTimeout = 512;
constexpr uint64_t kPairMemLatency = 300;

struct PairShape {
  bool write_first = false;
  bool full_slice = false;
  bool reversed = false;
  bool held_grants = false;
  bool split_grants = false;
  bool miss = false;
};

struct PairAnswer {
  int count = 0;
  Done done;
};

bool same_bytes(const Done& done, const LineData& data) { return std::memcmp(done.data.data(), data.data(), kLineBytes) == 0; }

// trackers held by slow misses, either all 48 by the other ports or the two that port 0 may hold
void hold_trackers(Env& env, int slice, bool full_slice) {
  Rng& rng = env.rng;
  env.memory->latency = int(kPairMemLatency);
  if (full_slice) {
    for (int i = 0; i < kTrk; i++) env.offer(1 + i % 3, read_req(fresh_line(slice, int(rng.below(kSets)))));
    env.run(uint64_t(2 * kTrk + 16));
    return;
  }
  for (int src = 0; src < 2; src++) {
    Req holder = read_req(fresh_line(slice, int(rng.below(kSets))));
    holder.src = src;
    env.offer(0, holder);
  }
  env.run(24);
}

// Two requests of one source at one slice are retried and resent back to back, or with split_grants the second
// grant is held in the slice until the first resend has been admitted. Returns false when the slice admitted
// them without two retries.
bool pair_round(Env& env, int round, const PairShape& shape) {
  Rng& rng = env.rng;
  RingPort& port = ring(env, 0);
  const int slice = (1 + 3 * round) % kSlices;
  const char* cause = shape.full_slice ? "a full slice" : "a tracker limit of 2";
  const char* order = shape.reversed ? "younger resent first" : "older resent first";
  const char* where = shape.miss ? "missing" : "cached";
  const std::string kind = shape.write_first ? strf("write then read of one %s line", where)
                                             : strf("reads of two %s lines", where);
  const char* grants_when = shape.held_grants    ? ", grants held behind withheld response credits"
                            : shape.split_grants ? ", second grant held until the first resend is in"
                                                 : "";

  // known and different data in both lines, written into the cache or left in memory
  Req first_line = write_req(rng, fresh_line(slice, int(rng.below(kSets))));
  Req second_line = write_req(rng, fresh_line(slice, int(rng.below(kSets))));
  if (shape.miss) {
    first_line.data = env.mem.current(first_line.line).data;
    second_line.data = env.mem.current(second_line.line).data;
  } else {
    env.request(1, first_line);
    env.request(2, second_line);
    wait_idle(env);
  }

  Req first = read_req(first_line.line);
  Req second = read_req(second_line.line);
  if (shape.write_first) {
    first = write_req(rng, first_line.line, (rng.next() | 1) & ~(1ull << 63));
    second = read_req(first_line.line);
  }
  first.src = kPairSrc;
  second.src = kPairSrc;

  const uint32_t timeouts = env.slice_reg(slice, kSregRsvTimeoutCount);
  const uint32_t links = env.apb_read(kRegLinkErrCount);
  const uint64_t retries = port.retries;
  const uint64_t grants = port.grants;

  // with no response credit left, the retries and grants wait in the block
  if (shape.held_grants || shape.split_grants) {
    port.stall_responses = true;
    for (int k = 0; port.response_credits() > 0 && !g_stop; k++) {
      env.request(0, read_req(fresh_line((slice + 1 + k % (kSlices - 1)) % kSlices, int(rng.below(kSets)))));
    }
  }
  hold_trackers(env, slice, shape.full_slice);

  port.resend_group = shape.split_grants ? 0 : 2;
  port.group_reversed = shape.reversed;
  auto shared = std::make_shared<std::array<PairAnswer, 2>>();
  std::array<PairAnswer, 2>& answers = *shared;
  for (int i = 0; i < 2; i++) {
    env.offer(0, i == 0 ? first : second, [shared, i](const Done& done) {
      (*shared)[size_t(i)].count++;
      (*shared)[size_t(i)].done = done;
    });
  }
  if (shape.held_grants) {
    env.run(kPairMemLatency + 100);
    port.stall_responses = false;
  }

  // three credits let both retries and the first grant out, and the first resend is admitted while the second
  // grant still waits in the slice
  uint64_t second_grant_held = 0;
  if (shape.split_grants) {
    env.run(kPairMemLatency + 100);
    port.stall_responses = false;
    env.run(3);
    port.stall_responses = true;
    env.wait_until([&] { return port.grants - grants >= 1; }, 400);
    env.run(64);
    second_grant_held = port.grants - grants == 1 ? g_now : 0;
    port.stall_responses = false;
  }

  // a request admitted where a retry was expected leaves the other resend alone in its group
  env.wait_until([&] { return port.retries - retries + uint64_t(answers[0].count + answers[1].count) >= 2; }, 4000);
  if (port.retries - retries < 2) {
    port.resend_group = 0;
    port.release_group();
  }
  wait_idle(env);
  env.memory->latency = env.opt.mem_lat;
  port.resend_group = 0;
  port.group_reversed = false;

  const std::string what = strf("round %d, %s retried by %s in slice %d, %s%s", round, kind.c_str(),
                                cause, slice, order, grants_when);
  if (port.retries - retries != 2 || port.grants - grants != 2) {
    note("%s: %llu retries and %llu grants, so the round shows nothing", what.c_str(),
         (unsigned long long)(port.retries - retries), (unsigned long long)(port.grants - grants));
    if (!shape.full_slice) fail("%s: the port at its tracker limit was not retried twice", what.c_str());
    return false;
  }

  // each answered once, back to back in their own order
  for (int i = 0; i < 2; i++) {
    if (answers[i].count != 1) fail("%s: request %d answered %d times", what.c_str(), i + 1, answers[i].count);
  }
  if (answers[0].count != 1 || answers[1].count != 1) return true;
  const Done& one = answers[0].done;
  const Done& two = answers[1].done;
  note("%s: resends sent at cycles %llu and %llu, answered at %llu and %llu", what.c_str(),
       (unsigned long long)one.t_issue, (unsigned long long)two.t_issue, (unsigned long long)one.t_done,
       (unsigned long long)two.t_done);
  const Done& early = shape.reversed ? two : one;
  const Done& late = shape.reversed ? one : two;
  if (shape.split_grants) {
    if (!second_grant_held || early.t_issue >= port.last_grant) {
      note("%s: the second grant was not held past the first resend, so the round shows nothing", what.c_str());
      return false;
    }
  } else if (late.t_issue != early.t_issue + 1) {
    fail("%s: resends sent at cycles %llu and %llu, not back to back in the planned order", what.c_str(),
         (unsigned long long)one.t_issue, (unsigned long long)two.t_issue);
  }

  // each with its own data, and a read resent after the write sees it
  if (shape.write_first) {
    expect_status(one, Status::Ok, (what + ", resent write").c_str());
    expect_poison(two, false, (what + ", resent read").c_str());
    const uint64_t mask = shape.reversed ? 0 : first.mask;
    for (int i = 0; i < kLineBytes; i++) {
      const uint8_t want = ((mask >> i) & 1) ? first.data[i] : first_line.data[i];
      if (two.data[i] == want) continue;
      fail("%s: the read resent %s the write returned byte %d of line %012llx as %02x, expected %02x\n"
           "    got      %s", what.c_str(), shape.reversed ? "before" : "after", i, (unsigned long long)first.line,
           two.data[i], want,
           hex_line(two.data.data(), kAllBytes).c_str());
      break;
    }
  } else {
    expect_poison(one, false, (what + ", first resent read").c_str());
    expect_poison(two, false, (what + ", second resent read").c_str());
    if (!same_bytes(one, first_line.data)) {
      fail("%s: the first resent read of line %012llx returned %s data\n    got      %s\n    expected %s", what.c_str(),
           (unsigned long long)first_line.line, same_bytes(one, second_line.data) ? "the other line's" : "wrong",
           hex_line(one.data.data(), kAllBytes).c_str(), hex_line(first_line.data.data(), kAllBytes).c_str());
    }
    if (!same_bytes(two, second_line.data)) {
      fail("%s: the second resent read of line %012llx returned %s data\n    got      %s\n    expected %s", what.c_str(),
           (unsigned long long)second_line.line, same_bytes(two, first_line.data) ? "the other line's" : "wrong",
           hex_line(two.data.data(), kAllBytes).c_str(), hex_line(second_line.data.data(), kAllBytes).c_str());
    }
  }

  // both reservations were used, so none times out
  if (port.last_grant + kPairTimeout + 64 > g_now) env.run(port.last_grant + kPairTimeout + 64 - g_now);
  const uint32_t counted = env.slice_reg(slice, kSregRsvTimeoutCount) - timeouts;
  const uint32_t logged = env.apb_read(kRegLinkErrCount) - links;
  if (counted || logged) {
    fail("%s: %u reservation time-outs and %u link errors after both resends were answered", what.c_str(), counted,
         logged);
  }

  // the lines read back from another port
  env.request(3, read_req(first_line.line));
  env.request(3, read_req(second_line.line));
  wait_idle(env);
  return true;
}

}  // namespace

// one source resends two retried requests at one slice back to back
void test_resend_pair(Env& env) {
  env.apb_write(kRegRsvTimeout, kPairTimeout);
  env.rsv_timeout = kPairTimeout;
  int shown = 0;
  int rounds = 0;
  for (bool full_slice : {false, true}) {
    if (!full_slice) {
      env.apb_write(kRegTrkLimit, 2);
      env.trk_limit = 2;
    } else {
      env.apb_write(kRegTrkLimit, DORL_TRK_LIMIT_RESET);
      env.trk_limit = DORL_TRK_LIMIT_RESET;
    }
    for (int variant = 0; variant < 3 && !g_stop; variant++) {
      for (int kind = 0; kind < 3; kind++) {
        PairShape shape;
        shape.write_first = kind == 2;
        shape.miss = kind != 0;
        shape.full_slice = full_slice;
        shape.reversed = variant == 1;
        shape.held_grants = variant == 2;
        shown += pair_round(env, rounds++, shape);
      }
    }
  }

  // the first resend meets the second reservation before its grant has left the slice
  for (int kind = 0; kind < 3 && !g_stop; kind++) {
    PairShape shape;
    shape.write_first = kind == 2;
    shape.miss = kind != 0;
    shape.full_slice = true;
    shape.split_grants = true;
    shown += pair_round(env, rounds++, shape);
  }
  note("%d of %d rounds had two retries of one source and their resends as planned", shown, rounds);
  if (shown < rounds * 3 / 4) fail("only %d of %d rounds retried both requests of the source as planned", shown, rounds);
}

namespace {

constexpr uint64_t kLateTimeout = 256;
constexpr int kLateSrc = 2;

struct Answer {
  int count = 0;
  Done done;
};

std::function<void(const Done&)> record(std::shared_ptr<Answer> answer) {
  return [answer](const Done& done) {
    answer->count++;
    answer->done = done;
  };
}

// Two requests of one source are retried at a tracker limit of 1. The first resend is held until its reservation
// has expired, and the response credits run out with the first grant, so the second grant waits in the slice when
// the first resend arrives.
void late_round(Env& env, int round) {
  Rng& rng = env.rng;
  const int port_index = round % kPorts;
  RingPort& port = ring(env, port_index);
  const int slice = (2 + 3 * round) % kSlices;
  const std::string what = strf("round %d, port %d, slice %d", round, port_index, slice);

  // known data in the line of the second request
  const Req known = write_req(rng, fresh_line(slice, int(rng.below(kSets))));
  env.request((port_index + 1) % kPorts, known);
  wait_idle(env);

  // four credits are left for the two retries, the holder's data and the first grant
  port.stall_responses = true;
  for (int k = 0; port.response_credits() > 4 && !g_stop; k++) {
    env.request(port_index, read_req(fresh_line((slice + 1 + k % (kSlices - 1)) % kSlices, int(rng.below(kSets)))));
  }
  if (port.response_credits() != 4) {
    fail("%s: the block holds %d response credits, 4 were planned", what.c_str(), port.response_credits());
    port.stall_responses = false;
    wait_idle(env);
    return;
  }

  const uint32_t timeouts = env.slice_reg(slice, kSregRsvTimeoutCount);
  const uint32_t links = env.apb_read(kRegLinkErrCount);
  const uint64_t retries = port.retries;
  const uint64_t grants = port.grants;
  port.resend_delays = {kLateTimeout + 80, kLateTimeout - 64};
  Req holder = read_req(fresh_line(slice, int(rng.below(kSets))));
  holder.src = 1;
  Req first = read_req(fresh_line(slice, int(rng.below(kSets))));
  first.src = kLateSrc;
  Req second = read_req(known.line);
  second.src = kLateSrc;
  auto first_answer = std::make_shared<Answer>();
  auto second_answer = std::make_shared<Answer>();
  env.offer(port_index, holder);
  env.offer(port_index, first, record(first_answer));
  env.offer(port_index, second, record(second_answer));

  env.wait_until([&] { return port.grants > grants; }, 2000);
  const uint64_t first_grant = port.last_grant;
  const int first_generation = port.last_generation;
  if (port.retries - retries != 2 || port.grants - grants != 1) {
    fail("%s: %llu retries and %llu grants before the credits ran out, expected 2 and 1", what.c_str(),
         (unsigned long long)(port.retries - retries), (unsigned long long)(port.grants - grants));
  }

  // the first resend enters 80 cycles after its reservation may have expired, the credits come back 100 cycles later
  env.wait_until([&] { return port.last_resend_sent > first_grant; }, kLateTimeout + 200);
  const uint64_t first_sent = port.last_resend_sent;
  env.run(100);
  if (port.grants - grants != 1) fail("%s: the second grant reached the port without a response credit", what.c_str());
  const uint64_t released = g_now;
  port.stall_responses = false;
  env.wait_until([&] { return port.grants - grants >= 2; }, 400);
  const uint64_t second_grant = port.last_grant;
  const int second_generation = port.last_generation;
  env.wait_until([&] { return first_answer->count && second_answer->count; }, kLateTimeout + 400);
  port.resend_delays.clear();

  // the later reservation, if released early, would be counted by now
  if (second_grant + kLateTimeout + 64 > g_now) env.run(second_grant + kLateTimeout + 64 - g_now);
  wait_idle(env);
  const uint32_t counted = env.slice_reg(slice, kSregRsvTimeoutCount) - timeouts;
  const uint32_t logged = env.apb_read(kRegLinkErrCount) - links;
  note("%s: grants of generation %d and %d at cycles %llu and %llu, first resend sent at %llu, credits back at %llu, "
       "second resend sent at %llu, time-out count %u, link error count %u",
       what.c_str(), first_generation, second_generation, (unsigned long long)first_grant,
       (unsigned long long)second_grant, (unsigned long long)first_sent, (unsigned long long)released,
       (unsigned long long)second_answer->done.t_issue, counted, logged);

  if (port.grants - grants != 2) {
    fail("%s: %llu grants, expected 2", what.c_str(), (unsigned long long)(port.grants - grants));
    return;
  }
  if (first_sent != first_grant + kLateTimeout + 80) {
    fail("%s: first resend left %lld cycles after its grant, %llu were planned", what.c_str(),
         (long long)(first_sent - first_grant), (unsigned long long)(kLateTimeout + 80));
  }
  if (second_answer->count == 1 && second_answer->done.t_issue != second_grant + kLateTimeout - 64) {
    fail("%s: second resend left %lld cycles after its grant, %llu were planned", what.c_str(),
         (long long)(second_answer->done.t_issue - second_grant), (unsigned long long)(kLateTimeout - 64));
  }

  // the expired resend is refused, the later one is admitted with the line's data
  if (first_answer->count != 1 || second_answer->count != 1) {
    fail("%s: the resends were answered %d and %d times, expected once each", what.c_str(), first_answer->count,
         second_answer->count);
    return;
  }
  expect_status(first_answer->done, Status::Err, (what + ", resend after its reservation expired").c_str());
  expect_status(second_answer->done, Status::Ok, (what + ", resend of the later grant").c_str());
  expect_poison(second_answer->done, false, (what + ", resend of the later grant").c_str());
  if (std::memcmp(second_answer->done.data.data(), known.data.data(), kLineBytes) != 0) {
    fail("%s: the resend of the later grant read line %012llx wrong\n    got      %s\n    expected %s", what.c_str(),
         (unsigned long long)known.line, hex_line(second_answer->done.data.data(), kAllBytes).c_str(),
         hex_line(known.data.data(), kAllBytes).c_str());
  }
  if (counted != 1 || logged != 2) {
    fail("%s: slice %d counted %u reservation time-outs and %u link errors, expected 1 and 2", what.c_str(), slice,
         counted, logged);
  }
}

// a resend of the wrong generation for the only reservation of its source
void wrong_gen_round(Env& env, int round) {
  Rng& rng = env.rng;
  const int port_index = round / 2;
  RingPort& port = ring(env, port_index);
  const int slice = (1 + 2 * port_index) % kSlices;
  const std::string what = strf("round %d, port %d, slice %d", round, port_index, slice);

  const Req known = write_req(rng, fresh_line(slice, int(rng.below(kSets))));
  env.request((port_index + 1) % kPorts, known);
  wait_idle(env);

  const uint32_t timeouts = env.slice_reg(slice, kSregRsvTimeoutCount);
  const uint32_t links = env.apb_read(kRegLinkErrCount);
  const uint64_t retries = port.retries;
  const uint64_t grants = port.grants;
  port.flip_generation = 1;
  Req holder = read_req(fresh_line(slice, int(rng.below(kSets))));
  holder.src = 1;
  Req retried = read_req(known.line);
  retried.src = kLateSrc;
  auto answer = std::make_shared<Answer>();
  env.offer(port_index, holder);
  env.offer(port_index, retried, record(answer));
  env.wait_until([&] { return port.grants > grants; }, 2000);
  const uint64_t granted = port.last_grant;
  const int generation = port.last_generation;
  env.wait_until([&] { return answer->count > 0; }, 2000);
  port.flip_generation = 0;
  if (port.retries - retries != 1 || port.grants - grants != 1) {
    fail("%s: %llu retries and %llu grants at a tracker limit of 1, expected 1 and 1", what.c_str(),
         (unsigned long long)(port.retries - retries), (unsigned long long)(port.grants - grants));
    wait_idle(env);
    return;
  }

  // the refusal leaves the reservation in place until its time-out
  uint32_t counted = 0;
  while (g_now < granted + kLateTimeout - 16 && !g_stop) counted = env.slice_reg(slice, kSregRsvTimeoutCount) - timeouts;
  if (counted != 0) {
    fail("%s: the reservation was counted as timed out %llu cycles after its grant reached the port", what.c_str(),
         (unsigned long long)(g_now - granted));
  }
  while (g_now < granted + kLateTimeout + 64 && !g_stop) counted = env.slice_reg(slice, kSregRsvTimeoutCount) - timeouts;
  wait_idle(env);
  const uint32_t logged = env.apb_read(kRegLinkErrCount) - links;
  note("%s: grant of generation %d at cycle %llu, resend of generation %d sent at %llu, time-out count %u, "
       "link error count %u", what.c_str(), generation, (unsigned long long)granted, generation ^ 1,
       (unsigned long long)answer->done.t_issue, counted, logged);
  if (answer->count != 1) fail("%s: the resend was answered %d times", what.c_str(), answer->count);
  expect_status(answer->done, Status::Err, (what + ", resend of the wrong generation").c_str());
  if (counted != 1 || logged != 2) {
    fail("%s: slice %d counted %u reservation time-outs and %u link errors, expected 1 and 2", what.c_str(), slice,
         counted, logged);
  }

  // the refused read changed nothing
  const Done check = env.request((port_index + 2) % kPorts, read_req(known.line));
  if (std::memcmp(check.data.data(), known.data.data(), kLineBytes) != 0) {
    fail("%s: line %012llx changed after a refused resend", what.c_str(), (unsigned long long)known.line);
  }
}

// Three requests of one source are retried at a tracker limit of 1. The first resend is held until its reservation
// has expired and the third grant, of the same generation, has reached the port, so it takes that grant's
// reservation and the third resend is refused.
void later_grant_round(Env& env, int round) {
  Rng& rng = env.rng;
  const int port_index = round % kPorts;
  RingPort& port = ring(env, port_index);
  const int slice = (5 + 3 * round) % kSlices;
  const std::string what = strf("round %d, port %d, slice %d", round, port_index, slice);
  const bool exact = env.counters_exact;

  std::vector<Req> known;
  for (int i = 0; i < 3; i++) {
    known.push_back(write_req(rng, fresh_line(slice, int(rng.below(kSets)))));
    env.request((port_index + 1) % kPorts, known.back());
  }
  wait_idle(env);

  const uint32_t timeouts = env.slice_reg(slice, kSregRsvTimeoutCount);
  const uint32_t links = env.apb_read(kRegLinkErrCount);
  const uint64_t retries = port.retries;
  const uint64_t grants = port.grants;
  port.resend_delays = {kLateTimeout + 200, 0, kLateTimeout - 64};
  Req holder = read_req(fresh_line(slice, int(rng.below(kSets))));
  holder.src = 1;
  env.offer(port_index, holder);
  std::vector<std::shared_ptr<Answer>> answers;
  for (const Req& line : known) {
    Req read = read_req(line.line);
    read.src = kLateSrc;
    answers.push_back(std::make_shared<Answer>());
    env.offer(port_index, read, record(answers.back()));
  }

  // the third grant must reach the port before the first resend leaves
  env.wait_until([&] { return port.grants - grants >= 3; }, 2 * kLateTimeout + 400);
  const uint64_t third_grant = port.last_grant;
  const int third_generation = port.last_generation;
  env.wait_until([&] { return answers[0]->count && answers[1]->count && answers[2]->count; }, 2 * kLateTimeout + 800);
  port.resend_delays.clear();
  if (third_grant + kLateTimeout + 64 > g_now) env.run(third_grant + kLateTimeout + 64 - g_now);
  wait_idle(env);
  const uint32_t counted = env.slice_reg(slice, kSregRsvTimeoutCount) - timeouts;
  const uint32_t logged = env.apb_read(kRegLinkErrCount) - links;
  note("%s: third grant of generation %d at cycle %llu, resends sent at %llu, %llu and %llu, time-out count %u, "
       "link error count %u", what.c_str(), third_generation, (unsigned long long)third_grant,
       (unsigned long long)answers[0]->done.t_issue, (unsigned long long)answers[1]->done.t_issue,
       (unsigned long long)answers[2]->done.t_issue, counted, logged);

  // the first reservation timed out, and the third resend's refusal was caused here
  env.timeouts_expected++;
  env.timeouts_by_slice[slice]++;
  env.link_errors_expected += 2;
  env.counters_exact = exact;

  if (port.retries - retries != 3 || port.grants - grants != 3) {
    fail("%s: %llu retries and %llu grants, expected 3 and 3", what.c_str(),
         (unsigned long long)(port.retries - retries), (unsigned long long)(port.grants - grants));
    return;
  }
  if (answers[0]->done.t_issue <= third_grant || answers[2]->done.t_issue <= answers[0]->done.t_issue) {
    fail("%s: the first resend left at cycle %llu, not between the third grant at %llu and its resend", what.c_str(),
         (unsigned long long)answers[0]->done.t_issue, (unsigned long long)third_grant);
  }
  for (int i = 0; i < 3; i++) {
    if (answers[size_t(i)]->count != 1) {
      fail("%s: resend %d answered %d times", what.c_str(), i + 1, answers[size_t(i)]->count);
      return;
    }
  }

  // the late resend and the second are admitted with their own data, the third is refused
  for (int i = 0; i < 2; i++) {
    const Done& done = answers[size_t(i)]->done;
    const std::string which = strf("%s, resend %d", what.c_str(), i + 1);
    expect_status(done, Status::Ok, which.c_str());
    expect_poison(done, false, which.c_str());
    if (std::memcmp(done.data.data(), known[size_t(i)].data.data(), kLineBytes) != 0) {
      fail("%s read line %012llx wrong\n    got      %s\n    expected %s", which.c_str(),
           (unsigned long long)known[size_t(i)].line, hex_line(done.data.data(), kAllBytes).c_str(),
           hex_line(known[size_t(i)].data.data(), kAllBytes).c_str());
    }
  }
  expect_status(answers[2]->done, Status::Err, (what + ", resend of the grant whose reservation was taken").c_str());
  if (counted != 1 || logged != 2) {
    fail("%s: slice %d counted %u reservation time-outs and %u link errors, expected 1 and 2", what.c_str(), slice,
         counted, logged);
  }
}

// At a tracker limit of 1 the first grant's resend is held past its time-out. The limit is raised to 2 once the
// response credits have run out, so the next two grants, one of each generation, are made while the first
// reservation is live and after it expires, and wait in the slice when the late resend arrives.
void held_pair_round(Env& env, int round) {
  Rng& rng = env.rng;
  const int port_index = round % kPorts;
  RingPort& port = ring(env, port_index);
  const int slice = (3 + 3 * round) % kSlices;
  const std::string what = strf("round %d, port %d, slice %d", round, port_index, slice);
  env.apb_write(kRegTrkLimit, 1);
  env.trk_limit = 1;

  std::vector<Req> known;
  for (int i = 0; i < 3; i++) {
    known.push_back(write_req(rng, fresh_line(slice, int(rng.below(kSets)))));
    env.request((port_index + 1) % kPorts, known.back());
  }
  wait_idle(env);

  // five credits are left for the three retries, the holder's data and the first grant
  port.stall_responses = true;
  for (int k = 0; port.response_credits() > 5 && !g_stop; k++) {
    env.request(port_index, read_req(fresh_line((slice + 1 + k % (kSlices - 1)) % kSlices, int(rng.below(kSets)))));
  }
  if (port.response_credits() != 5) {
    fail("%s: the block holds %d response credits, 5 were planned", what.c_str(), port.response_credits());
    port.stall_responses = false;
    wait_idle(env);
    return;
  }

  const uint32_t timeouts = env.slice_reg(slice, kSregRsvTimeoutCount);
  const uint32_t links = env.apb_read(kRegLinkErrCount);
  const uint64_t retries = port.retries;
  const uint64_t grants = port.grants;
  port.resend_delays = {kLateTimeout + 80, kLateTimeout - 64, kLateTimeout - 64};
  Req holder = read_req(fresh_line(slice, int(rng.below(kSets))));
  holder.src = 1;
  env.offer(port_index, holder);
  std::vector<std::shared_ptr<Answer>> answers;
  for (const Req& line : known) {
    Req read = read_req(line.line);
    read.src = kLateSrc;
    answers.push_back(std::make_shared<Answer>());
    env.offer(port_index, read, record(answers.back()));
  }

  env.wait_until([&] { return port.grants > grants; }, 2000);
  const uint64_t first_grant = port.last_grant;
  env.apb_write(kRegTrkLimit, 2);
  env.trk_limit = 2;
  if (port.retries - retries != 3 || port.grants - grants != 1) {
    fail("%s: %llu retries and %llu grants before the credits ran out, expected 3 and 1", what.c_str(),
         (unsigned long long)(port.retries - retries), (unsigned long long)(port.grants - grants));
  }

  // the late resend enters, and the credits come back 100 cycles later
  env.wait_until([&] { return port.last_resend_sent > first_grant; }, kLateTimeout + 200);
  const uint64_t late_sent = port.last_resend_sent;
  env.run(100);
  if (port.grants - grants != 1) fail("%s: a grant reached the port without a response credit", what.c_str());
  const uint64_t released = g_now;
  port.stall_responses = false;
  env.wait_until([&] { return port.grants - grants >= 3; }, 2 * kLateTimeout);
  const uint64_t last_grant = port.last_grant;
  env.wait_until([&] { return answers[0]->count && answers[1]->count && answers[2]->count; }, 2 * kLateTimeout);
  port.resend_delays.clear();

  // requests without allow_retry of either generation find no reservation left
  int strays_refused = 0;
  for (int generation = 0; generation < 2; generation++) {
    Req stray = read_req(known[0].line);
    stray.src = kLateSrc;
    stray.allow_retry = false;
    stray.generation = generation;
    strays_refused += env.request(port_index, stray).status == Status::Err;
  }
  if (last_grant + kLateTimeout + 64 > g_now) env.run(last_grant + kLateTimeout + 64 - g_now);
  wait_idle(env);
  const uint32_t counted = env.slice_reg(slice, kSregRsvTimeoutCount) - timeouts;
  const uint32_t logged = env.apb_read(kRegLinkErrCount) - links;
  note("%s: late resend sent at %llu, credits back at %llu, last grant at %llu, resends sent at %llu and %llu, "
       "time-out count %u, link error count %u", what.c_str(), (unsigned long long)late_sent,
       (unsigned long long)released, (unsigned long long)last_grant, (unsigned long long)answers[1]->done.t_issue,
       (unsigned long long)answers[2]->done.t_issue, counted, logged);
  if (last_grant > released + 32) {
    note("%s: the third grant was made after the credits came back, so only one grant waited in the slice",
         what.c_str());
  }

  if (port.grants - grants != 3) {
    fail("%s: %llu grants, expected 3", what.c_str(), (unsigned long long)(port.grants - grants));
    return;
  }
  for (int i = 0; i < 3; i++) {
    if (answers[size_t(i)]->count != 1) {
      fail("%s: resend %d answered %d times", what.c_str(), i + 1, answers[size_t(i)]->count);
      return;
    }
  }

  // the late resend is refused, the others read their own lines
  expect_status(answers[0]->done, Status::Err, (what + ", resend after its reservation expired").c_str());
  for (int i = 1; i < 3; i++) {
    const Done& done = answers[size_t(i)]->done;
    const std::string which = strf("%s, resend %d", what.c_str(), i + 1);
    expect_status(done, Status::Ok, which.c_str());
    expect_poison(done, false, which.c_str());
    if (std::memcmp(done.data.data(), known[size_t(i)].data.data(), kLineBytes) != 0) {
      fail("%s read line %012llx wrong\n    got      %s\n    expected %s", which.c_str(),
           (unsigned long long)known[size_t(i)].line, hex_line(done.data.data(), kAllBytes).c_str(),
           hex_line(known[size_t(i)].data.data(), kAllBytes).c_str());
    }
  }
  if (strays_refused != 2) fail("%s: %d of 2 requests without a reservation refused", what.c_str(), strays_refused);
  if (counted != 1 || logged != 4) {
    fail("%s: slice %d counted %u reservation time-outs and %u link errors, expected 1 and 4", what.c_str(), slice,
         counted, logged);
  }
}

void set_retry_limits(Env& env, uint64_t timeout, int limit) {
  env.apb_write(kRegRsvTimeout, uint32_t(timeout));
  env.rsv_timeout = timeout;
  env.apb_write(kRegTrkLimit, uint32_t(limit));
  env.trk_limit = limit;
}

}  // namespace

// a resend after its reservation expired, while a later grant of its source waits in the slice
void test_late_resend(Env& env) {
  set_retry_limits(env, kLateTimeout, 1);
  for (int round = 0; round < 4 && !g_stop; round++) late_round(env, round);
  set_retry_limits(env, kLateTimeout, DORL_TRK_LIMIT_RESET);
}

// a resend after its reservation expired takes that of a later grant of its generation, whose own resend is refused
void test_late_resend_taken(Env& env) {
  set_retry_limits(env, kLateTimeout, 1);
  for (int round = 0; round < kPorts && !g_stop; round++) later_grant_round(env, round);
  set_retry_limits(env, kLateTimeout, DORL_TRK_LIMIT_RESET);
}

// a resend after its reservation expired, while a grant of each generation waits in the slice
void test_late_resend_pair(Env& env) {
  set_retry_limits(env, kLateTimeout, 1);
  for (int round = 0; round < kPorts && !g_stop; round++) held_pair_round(env, round);
  set_retry_limits(env, kLateTimeout, DORL_TRK_LIMIT_RESET);
}

// two rounds per port, so both generations are resent wrong
void test_resend_wrong_gen(Env& env) {
  set_retry_limits(env, kLateTimeout, 1);
  for (int round = 0; round < 2 * kPorts && !g_stop; round++) wrong_gen_round(env, round);
  set_retry_limits(env, kLateTimeout, DORL_TRK_LIMIT_RESET);
}

#endif

}  // namespace tb
