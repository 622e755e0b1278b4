#include "apb_driver.h"
#include "mem_model.h"
#include "notice_agent.h"
#include "tests.h"

namespace tb {

void test_smoke(Env& env) {
  Rng& rng = env.rng;
  for (int port = 0; port < kPorts; port++) {
    std::vector<uint64_t> lines;
    for (int i = 0; i < 6; i++) lines.push_back(fresh_line(rng));
    for (uint64_t line : lines) expect_status(env.request(port, write_req(rng, line)), Status::Ok, "full write");
    for (uint64_t line : lines) expect_status(env.request(port, read_req(line)), Status::Ok, "read hit");
    for (uint64_t line : lines) expect_status(env.request(port, write_req(rng, line, rng.next())), Status::Ok, "partial write hit");
    for (uint64_t line : lines) env.request(port, read_req(line));
    for (int i = 0; i < 6; i++) {
      const uint64_t line = fresh_line(rng);
      env.request(port, read_req(line));
      expect_poison(env.request(port, read_req(line)), false, "read hit on a filled line");
      if (reads_of(env, line) != 1) fail("line %012llx filled and read again caused %d memory reads", (unsigned long long)line, reads_of(env, line));
    }
    for (int i = 0; i < 4; i++) env.request(port, write_req(rng, fresh_line(rng), rng.next()));
    env.request(port, op_req(Op::Clean, lines[0]));
    env.request(port, op_req(Op::CleanInv, lines[1]));
    env.request(port, op_req(Op::Inv, lines[2]));
    for (int i = 0; i < 3; i++) env.request(port, read_req(lines[i]));
    env.request(port, stash_req(rng, lines[3], 0, port));
    env.request(port, read_req(lines[3]));
    for (uint64_t line : lines) {
      if (reads_of(env, line) != 0 && line != lines[1] && line != lines[2]) {
        fail("line %012llx written in full was read from memory %d times", (unsigned long long)line, reads_of(env, line));
      }
    }
  }
  random_pool(env);
  traffic_on(env, &g_pool);
  for (Traffic& traffic : env.traffic) traffic.load = 0.2;
  run_traffic(env, env.opt.cycles, false);
}

void test_merge(Env& env) {
  Rng& rng = env.rng;
  for (int round = 0; round < 8; round++) {
    const uint64_t line = fresh_line(rng);
    int done = 0;
    for (int port = 0; port < kPorts; port++) env.offer(port, read_req(line), [&](const Done&) { done++; });
    env.wait_until([&] { return done == kPorts; }, 5000);
    if (reads_of(env, line) != 1) {
      fail("four reads of missing line %012llx caused %d memory reads, expected one", (unsigned long long)line,
           reads_of(env, line));
    }
  }
  for (int round = 0; round < 8; round++) {
    const uint64_t line = fresh_line(rng);
    int done = 0;
    for (int i = 0; i < 3; i++) env.offer(round & 3, read_req(line), [&](const Done&) { done++; });
    env.offer((round + 1) & 3, write_req(rng, line, rng.next()), [&](const Done&) { done++; });
    env.wait_until([&] { return done == 4; }, 5000);
    if (reads_of(env, line) > 1) {
      fail("reads and a partial write of line %012llx caused %d memory reads", (unsigned long long)line, reads_of(env, line));
    }
  }
}

// more dirty lines than ways in one set
void test_dirty_evict(Env& env) {
  Rng& rng = env.rng;
  for (int round = 0; round < 3; round++) {
    const int slice = int(rng.below(kSlices));
    const int set = int(rng.below(kSets));
    std::vector<uint64_t> lines;
    for (int i = 0; i < kWays + 8; i++) lines.push_back(fresh_line(slice, set));
    for (uint64_t line : lines) env.request(round & 3, write_req(rng, line));
    wait_idle(env);
    int written = 0;
    for (uint64_t line : lines) {
      written += writes_of(env, line);
      if (reads_of(env, line)) fail("full-line write of %012llx read memory", (unsigned long long)line);
    }
    if (written < 8) fail("%d write-backs for %d dirty lines in one %d-way set", written, int(lines.size()), kWays);
    for (uint64_t line : lines) env.request((round + 1) & 3, read_req(line));
    std::vector<uint64_t> order = lines;
    for (int i = 0; i < 40; i++) env.offer(int(rng.below(kPorts)), write_req(rng, order[rng.below(uint32_t(order.size()))], rng.chance(0.5) ? kAllBytes : rng.next()));
    wait_idle(env);
    for (uint64_t line : lines) env.request(round & 3, read_req(line));
  }
}

void test_partial_write(Env& env) {
  Rng& rng = env.rng;
  for (int i = 0; i < 16; i++) {
    const uint64_t line = fresh_line(rng);
    const int port = i & 3;
    expect_status(env.request(port, write_req(rng, line, rng.next())), Status::Ok, "partial write miss");
    env.request(port, read_req(line));
    env.request(port, write_req(rng, line, 0x00000000000000FFull << (8 * (i & 7))));
    env.request(port, write_req(rng, line, 0));
    env.request(port, read_req(line));
  }
  const uint64_t line = fresh_line(rng);
  env.request(0, write_req(rng, line));
  expect_poison(env.request(1, read_req(line)), false, "full write");
  env.request(1, write_req(rng, line, 0xF0F0ull, true));
  expect_poison(env.request(2, read_req(line)), true, "partial write with poison");
  env.request(2, write_req(rng, line, 0x0F0Full, false));
  expect_poison(env.request(3, read_req(line)), true, "partial write keeps poison");
#ifdef DORL_VARIANT_RING
  env.request(3, write_req(rng, line, 0, true));
  expect_poison(env.request(0, read_req(line)), true, "empty write with poison");
#endif
  env.request(0, write_req(rng, line));
  expect_poison(env.request(1, read_req(line)), false, "full write clears poison");

  random_pool(env);
  traffic_on(env, &g_pool);
  for (Traffic& traffic : env.traffic) fill_mix(traffic, 0.4, 0.1, 0.5, 0, 0, 0, 0);
  run_traffic(env, env.opt.cycles, false);
}

void test_stash(Env& env) {
  Rng& rng = env.rng;
  env.set_partitions(8);
  env.set_mask(1, 0x00FF);
  env.set_mask(2, 0);
  env.set_mask(3, 0xFF00);
  const uint64_t drops_before = env.slice_sum(kSregStashDrop);
  const uint64_t notices_before = env.notices_received;

  std::vector<uint64_t> missed;
  for (int i = 0; i < 8; i++) {
    const uint64_t line = fresh_line(rng);
    expect_status(env.request(i & 3, stash_req(rng, line, 1, i)), Status::Ok, "stash miss");
    missed.push_back(line);
  }
  for (int i = 0; i < 8; i++) {
    const uint64_t line = fresh_line(rng);
    env.request(i & 3, write_req(rng, line, kAllBytes, false, 3));
    expect_status(env.request((i + 1) & 3, stash_req(rng, line, 1, 15 - i)), Status::Ok, "stash hit");
  }
  std::vector<uint64_t> dropped;
  for (int i = 0; i < 6; i++) {
    const uint64_t line = fresh_line(rng);
    expect_status(env.request(i & 3, stash_req(rng, line, 2, 3)), Status::Ok, "stash into a zero-way partition");
    dropped.push_back(line);
  }
  for (int i = 0; i < 4; i++) {
    const uint64_t line = fresh_line(rng);
    env.request(i & 3, write_req(rng, line, kAllBytes, false, 0));
    expect_status(env.request(i & 3, stash_req(rng, line, 2, 7)), Status::Ok, "zero-way stash that hits");
  }
  env.run(200);
  for (uint64_t line : missed) {
    env.request(0, read_req(line));
    if (reads_of(env, line)) fail("allocated stash line %012llx was read from memory", (unsigned long long)line);
  }
  for (uint64_t line : dropped) {
    env.request(1, read_req(line));
    if (writes_of(env, line) != 1) fail("dropped stash of %012llx wrote memory %d times", (unsigned long long)line, writes_of(env, line));
  }
  const uint64_t drops = env.slice_sum(kSregStashDrop) - drops_before;
  if (drops != dropped.size()) fail("SregStashDrop rose by %llu for %zu dropped stashes", (unsigned long long)drops, dropped.size());
  const uint64_t notices = env.notices_received - notices_before;
  if (notices != 20) fail("%llu notices for 20 stashes that allocated or hit", (unsigned long long)notices);

  random_pool(env);
  traffic_on(env, &g_pool);
  for (Traffic& traffic : env.traffic) {
    fill_mix(traffic, 0.4, 0.1, 0.1, 0.3, 0.03, 0.03, 0.04);
    traffic.parts = 4;
  }
  env.notices->bp = 0.3;
  run_traffic(env, env.opt.cycles, false);
}

void test_notice_stall(Env& env) {
  Rng& rng = env.rng;
  env.notices->stall = true;
  const int slice = 3;
  for (int i = 0; i < 12; i++) {
    expect_status(env.request(i & 3, stash_req(rng, fresh_line(slice, int(rng.below(kSets))), 0, i)), Status::Ok,
                  "stash while notices are held");
  }
  env.run(100);
  const uint32_t discarded = env.slice_reg(slice, kSregNoticeDrop);
  if (discarded < 12 - kNoticePath || discarded > 12 - kNoticeDepth) {
    fail("SregNoticeDrop is %u after 12 stashes with notices held, a slice keeps %d to %d", discarded, kNoticeDepth,
         kNoticePath);
  }
  env.notices->stall = false;
  env.run(100);
  if (env.notices_received + discarded != 12) {
    fail("%llu notices delivered and %u discarded for 12 stashes", (unsigned long long)env.notices_received, discarded);
  }
}

void test_poison_writeback(Env& env) {
  Rng& rng = env.rng;
  const int slice = int(rng.below(kSlices));
  const int set = int(rng.below(kSets));
  const uint64_t line = fresh_line(slice, set);
  env.request(0, write_req(rng, line, kAllBytes, true));
  expect_poison(env.request(1, read_req(line)), true, "line written with poison");

  // a requester writes back the poisoned line it read
  env.request(1, write_req(rng, line, kAllBytes, true));
  for (int i = 0; i < 4 * kWays && !writes_of(env, line); i++) env.request(2, write_req(rng, fresh_line(slice, set)));
  wait_idle(env);
  if (!writes_of(env, line)) fail("poisoned dirty line %012llx was not written back", (unsigned long long)line);
  if (!env.mem.current(line).poison) fail("poisoned line %012llx reached memory without WUSER", (unsigned long long)line);
  expect_poison(env.request(3, read_req(line)), true, "poisoned line read back from memory");
  env.request(0, write_req(rng, line, 0xFFull));
  expect_poison(env.request(1, read_req(line)), true, "partial write to a poisoned line");
  env.request(2, write_req(rng, line));
  expect_poison(env.request(3, read_req(line)), false, "full write after poison");

  const uint64_t other = fresh_line(slice, set);
  env.request(0, write_req(rng, other, 0x1ull, true));
  env.request(1, op_req(Op::CleanInv, other));
  expect_poison(env.request(2, read_req(other)), true, "clean-invalidate of a poisoned line");
}

void test_mask_shrink(Env& env) {
  Rng& rng = env.rng;
  const int part = 5;
  for (int round = 0; round < 4; round++) {
    const int slice = int(rng.below(kSlices));
    const int set = int(rng.below(kSets));
    env.set_mask(part, (1u << kWays) - 1);
    std::vector<uint64_t> lines;
    for (int i = 0; i < 12; i++) lines.push_back(fresh_line(slice, set));
    for (int i = 0; i < 8; i++) env.request(0, read_req(lines[i], part));
    const uint32_t occ_before = env.slice_reg(slice, uint16_t(kSregOccBase + 4 * part));
    int done = 0;
    for (int i = 8; i < 12; i++) env.offer(i & 3, read_req(lines[i], part), [&](const Done&) { done++; });
    env.run(round);
    env.set_mask(part, 0x000F);
    env.wait_until([&] { return done == 4; }, 5000);
    for (int i = 4; i < 8; i++) {
      const int before = reads_of(env, lines[i]);
      env.request(1, read_req(lines[i], part));
      if (reads_of(env, lines[i]) != before) {
        fail("line %012llx in way %d outside the new mask was lost after the mask shrank", (unsigned long long)lines[i], i);
      }
    }
    const uint32_t occ = env.slice_reg(slice, uint16_t(kSregOccBase + 4 * part));
    if (occ < occ_before || occ > occ_before + 4) {
      fail("partition occupancy %u in slice %d, expected between %u and %u", occ, slice, occ_before, occ_before + 4);
    }
    for (int i = 0; i < 6; i++) env.request(2, read_req(fresh_line(slice, set), part));
    for (int i = 4; i < 8; i++) env.request(3, read_req(lines[i], part));
  }
}

// a partition at its capacity limit replaces only its own lines, and a miss with no candidate allocates nothing
void test_cap_limit(Env& env) {
  Rng& rng = env.rng;
  const int part = 9;
  const int slice = int(rng.below(kSlices));
  env.set_limit(part, 2);
  std::vector<uint64_t> lines;
  for (int i = 0; i < 4; i++) lines.push_back(fresh_line(slice, 2 * i + 1));
  for (uint64_t line : lines) env.request(0, read_req(line, part));
  const uint32_t occ = env.slice_reg(slice, uint16_t(kSregOccBase + 4 * part));
  if (occ != 2) fail("occupancy of a partition limited to 2 lines is %u after 4 misses", occ);
  for (int i = 0; i < 4; i++) {
    const int before = reads_of(env, lines[i]);
    env.request(1, read_req(lines[i], part));
    const bool read_again = reads_of(env, lines[i]) != before;
    if (read_again != (i >= 2)) {
      fail("line %d of a partition limited to 2 lines %s memory again", i, read_again ? "read" : "did not read");
    }
  }

  // at the limit a miss in the set of an own line replaces that line
  const uint64_t other = fresh_line(slice, 1);
  env.request(2, read_req(other, part));
  int before = reads_of(env, other);
  env.request(3, read_req(other, part));
  if (reads_of(env, other) != before) fail("a miss at the limit did not replace the partition's own line in its set");
  before = reads_of(env, lines[0]);
  env.request(0, read_req(lines[0], part));
  if (reads_of(env, lines[0]) == before) fail("the replaced own line still hits");
  if (env.slice_reg(slice, uint16_t(kSregOccBase + 4 * part)) != 2) fail("occupancy changed by a replacement at the limit");

  // raising the limit lets the partition allocate again
  env.set_limit(part, kSets * kWays);
  const uint64_t later = fresh_line(slice, 9);
  env.request(1, read_req(later, part));
  before = reads_of(env, later);
  env.request(2, read_req(later, part));
  if (reads_of(env, later) != before) fail("a miss after the limit was raised did not allocate");
}

void test_first_access(Env& env) {
  Rng& rng = env.rng;
  for (int round = 0; round < 2; round++) {
    env.reset_block(4 + round);
    uint32_t id = 0;
    bool id_done = false;
    bool id_err = false;
    env.apb->push(false, kRegId, 0, [&](uint32_t data, bool err) {
      id = data;
      id_err = err;
      id_done = true;
    });
    int done = 0;
    std::vector<uint64_t> lines;
    for (int port = 0; port < kPorts; port++) {
      lines.push_back(fresh_line(rng));
      env.offer(port, port & 1 ? write_req(rng, lines.back()) : read_req(lines.back()), [&](const Done&) { done++; });
    }
    env.step();
    env.wait_until([&] { return id_done; }, 20);
    if (!id_done || id_err || id != kIdValue) fail("APB read started after reset: %08x err %d done %d", id, id_err, id_done);
    env.wait_init();
    env.wait_until([&] { return done == kPorts; }, 5000);
    for (int port = 0; port < kPorts; port++) env.request(port, read_req(lines[port]));
  }
}

void test_stuck_port(Env& env) {
  random_pool(env);
  AddrPool shared;
  shared.add_spread(env.rng, 64, kHotBase, 4096, 0xFF);
  traffic_on(env, &shared);
  for (Traffic& traffic : env.traffic) traffic.load = 0.5;
  env.run(500);
  env.ports[0]->stall_responses = true;
  env.run(800);
  uint64_t before[kPorts];
  for (int port = 0; port < kPorts; port++) before[port] = env.ports[port]->completed;
  const uint64_t watchdog = env.opt.watchdog;
  env.opt.watchdog = 1u << 30;
  env.run(3000);
  for (int port = 1; port < kPorts; port++) {
    const uint64_t moved = env.ports[port]->completed - before[port];
    if (moved < 100) fail("port %d completed only %llu requests while port 0 was stuck", port, (unsigned long long)moved);
  }
  env.opt.watchdog = watchdog;
  env.ports[0]->stall_responses = false;
  env.progress();
  env.run(1000);
}

void test_wb_error(Env& env) {
  Rng& rng = env.rng;
  const int slice = int(rng.below(kSlices));
  const int set = int(rng.below(kSets));
  const uint64_t line = fresh_line(slice, set);
  env.request(0, write_req(rng, line));
  env.memory->err_write = 1.0;
  for (int i = 0; i < 4 * kWays && !writes_of(env, line); i++) env.request(1, write_req(rng, fresh_line(slice, set)));
  wait_idle(env);
  env.memory->err_write = 0;
  if (!writes_of(env, line)) fail("dirty line %012llx was never written back", (unsigned long long)line);
  const uint32_t markers = env.slice_reg(slice, kSregMarkerCount);
  const uint32_t held = DORL_FIELD(markers, DORL_MARKER_COUNT_LSB, DORL_MARKER_COUNT_W);
  if (held == 0 || held > kMarkerEntries) fail("SregMarkerCount %08x after failed write-backs", markers);
  const uint32_t hi = env.slice_reg(slice, kSregUeAddrHi);
  const uint32_t lo = env.slice_reg(slice, kSregUeAddrLo);
  const uint64_t logged = (uint64_t(DORL_FIELD(hi, DORL_UE_ADDR_HI_LSB, DORL_UE_ADDR_HI_W)) << 32) |
                          (uint64_t(DORL_FIELD(lo, DORL_UE_ADDR_LO_LSB, DORL_UE_ADDR_LO_W)) << 6);
  if (!(hi & DORL_UE_ADDR_VALID) || logged != (line << 6)) {
    fail("SregUeAddr %08x %08x after the failed write-back of %012llx", hi, lo, (unsigned long long)(line << 6));
  }
  expect_poison(env.request(2, read_req(line)), true, "read of a line whose write-back failed");
  env.request(3, write_req(rng, line, 0xF0ull));
  expect_poison(env.request(0, read_req(line)), true, "partial write to a marked line");
  env.request(1, write_req(rng, line));
  expect_poison(env.request(2, read_req(line)), false, "full write releases the marker");

  const uint64_t other = fresh_line(slice, (set + 1) % kSets);
  env.request(0, write_req(rng, other));
  env.memory->err_write = 1.0;
  env.request(0, op_req(Op::Clean, other));
  wait_idle(env);
  env.memory->err_write = 0;
  env.request(1, op_req(Op::Inv, other));
  expect_poison(env.request(2, read_req(other)), false, "invalidate releases the marker");

  random_pool(env);
  traffic_on(env, &g_pool);
  env.memory->err_write = 0.02;
  run_traffic(env, env.opt.cycles, false);
}

void test_marker_overflow(Env& env) {
  Rng& rng = env.rng;
  const int slice = int(rng.below(kSlices));
  const uint16_t marker_reg = uint16_t(kRegSliceBase + kRegSliceStride * slice + kSregMarkerCount);
  MarkerTable table;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 24; i++) {
    lines.push_back(fresh_line(slice, int(rng.below(kSets))));
    env.request(i & 3, write_req(rng, lines.back()));
  }
  env.memory->err_write = 1.0;
  for (uint64_t line : lines) env.request(0, op_req(Op::Clean, line));
  wait_idle(env);
  env.memory->err_write = 0;
  for (uint64_t line : lines) table.fail(line);
  uint32_t markers = env.slice_reg(slice, kSregMarkerCount);
  if (markers != table.count_reg()) fail("SregMarkerCount %08x after 24 failed writes, expected %08x", markers, table.count_reg());
  const uint32_t failures = env.slice_reg(slice, kSregDataUeCount);
  if (failures != table.failures()) fail("SregDataUeCount %u after 24 failed writes, expected %u", failures, table.failures());
  for (int i = 0; i < 8; i++) {
    const uint64_t line = fresh_line(slice, int(rng.below(kSets)));
    expect_poison(env.request(i & 3, read_req(line)), table.poisons(line), "read miss in a slice whose marker table overflowed");
  }

  // releasing every marker leaves the overflow state, which only a write of 1 to its bit ends
  for (uint64_t line : lines) {
    env.request(1, write_req(rng, line));
    table.release(line);
  }
  for (uint64_t line : lines) env.request(2, op_req(Op::CleanInv, line));
  wait_idle(env);
  markers = env.slice_reg(slice, kSregMarkerCount);
  if (markers != table.count_reg()) {
    fail("SregMarkerCount %08x after every marked line was written and clean-invalidated, expected %08x", markers,
         table.count_reg());
  }
  const uint64_t unmarked = fresh_line(slice, int(rng.below(kSets)));
  expect_poison(env.request(0, read_req(unmarked)), table.poisons(unmarked), "read miss after every marker was released in an overflowed slice");
  env.apb_write(marker_reg, 0);
  markers = env.slice_reg(slice, kSregMarkerCount);
  if (markers != table.count_reg()) fail("SregMarkerCount %08x after a write of 0, expected %08x", markers, table.count_reg());
  env.apb_write(marker_reg, DORL_MARKER_OVERFLOW);
  table.clear_overflow();
  env.model.clear_overflow(slice);
  markers = env.slice_reg(slice, kSregMarkerCount);
  if (markers != table.count_reg()) {
    fail("SregMarkerCount %08x after a write of 1 to the overflow bit, expected %08x", markers, table.count_reg());
  }
  for (uint64_t line : lines) expect_poison(env.request(3, read_req(line)), false, "read after the overflow state ended");
}

void test_fill_error(Env& env) {
  random_pool(env);
  traffic_on(env, &g_pool);
  env.memory->err_read = 0.03;
  run_traffic(env, env.opt.cycles, false);
}

// a data error in a dirty line is found when the line is evicted
void test_ecc_dirty_victim(Env& env) {
  Rng& rng = env.rng;
  for (int bits = 1; bits <= 3; bits++) {
    for (int round = 0; round < 2; round++) {
      const int slice = int(rng.below(kSlices));
      const int set = int(rng.below(kSets));
      const uint64_t line = fresh_line(slice, set);
      wait_idle(env);
      Faults::get().arm(kFaultData, bits, slice, 1 + round);
      env.request(0, write_req(rng, line));
      wait_idle(env);
      Faults::get().disarm();
      for (int i = 0; i < 4 * kWays && !writes_of(env, line); i++) env.request(1, write_req(rng, fresh_line(slice, set)));
      wait_idle(env);
      if (!writes_of(env, line)) fail("dirty line %012llx was not evicted", (unsigned long long)line);
      const MemVersion memory = env.mem.current(line);
      LineData expected;
      bool poison = false;
      if (bits < 3 && env.model.settled_value(line, expected, poison)) {
        if (memory.poison || memory.data != expected) {
          fail("%d-bit error in dirty victim %012llx: memory holds %s poison %d, expected %s", bits,
               (unsigned long long)line, hex_line(memory.data.data(), kAllBytes).c_str(), memory.poison,
               hex_line(expected.data(), kAllBytes).c_str());
        }
      }
      if (bits == 3 && !memory.poison) fail("3-bit error in dirty victim %012llx reached memory without poison", (unsigned long long)line);
      const Done done = env.request(2, read_req(line));
      if (bits < 3) expect_poison(done, false, "corrected dirty victim");
      if (bits == 3) expect_poison(done, true, "uncorrectable dirty victim");
    }
  }
  const uint64_t ce = env.slice_sum(kSregDataCeCount);
  if (ce < 4) fail("SregDataCeCount sum %llu after four correctable victims", (unsigned long long)ce);
}

// a partial write that hits a line with an uncorrectable word must leave the line poisoned
void test_ecc_rmw(Env& env) {
  Rng& rng = env.rng;
  for (int round = 0; round < 4; round++) {
    const int slice = int(rng.below(kSlices));
    const uint64_t line = fresh_line(slice, int(rng.below(kSets)));
    wait_idle(env);
    Faults::get().arm(kFaultData, 3, slice, 1);
    env.request(round & 3, write_req(rng, line));
    wait_idle(env);
    Faults::get().disarm();
    const uint64_t mask = (round & 1) ? 0xFFull : 0xFF00000000000000ull;
    expect_status(env.request((round + 1) & 3, write_req(rng, line, mask)), Status::Ok, "partial write hit");
    expect_poison(env.request((round + 2) & 3, read_req(line)), true, "line with an uncorrectable word after a partial write");
    env.request((round + 3) & 3, write_req(rng, line));
    expect_poison(env.request(round & 3, read_req(line)), false, "full write over the poisoned line");
  }
  const uint64_t ue = env.slice_sum(kSregDataUeCount);
  if (ue < 4) fail("SregDataUeCount sum %llu after four uncorrectable words were read", (unsigned long long)ue);
}

void test_tag_ue_hit(Env& env) {
  Rng& rng = env.rng;
  for (int round = 0; round < 3; round++) {
    const int slice = int(rng.below(kSlices));
    const int set = int(rng.below(kSets));
    const uint64_t line = fresh_line(slice, set);
    const uint64_t other = fresh_line(slice, set);
    env.request(0, write_req(rng, line));
    env.request(0, read_req(line));
    wait_idle(env);
    const uint32_t before = env.slice_reg(slice, kSregTagUeCount);
    Faults::get().arm(kFaultTag, 2, slice, 1);
    env.request(1, write_req(rng, other));
    wait_idle(env);
    Faults::get().disarm();
    env.request(2, read_req(line));
    env.request(3, read_req(other));
    for (int i = 0; i < 4; i++) env.request(i, read_req(fresh_line(slice, set)));
    const uint32_t after = env.slice_reg(slice, kSregTagUeCount);
    if (after != before + 1) fail("SregTagUeCount went from %u to %u after one uncorrectable tag entry", before, after);
  }
  if (!((env.apb_read(kRegIrqStatus) >> kIrqUe) & 1)) fail("UE interrupt status not set after a lost tag entry");
}

void test_tag_stuck_bit(Env& env) {
  Rng& rng = env.rng;
  const int slice = int(rng.below(kSlices));
  const int set = int(rng.below(kSets));
  std::vector<uint64_t> lines;
  for (int i = 0; i < kWays + 4; i++) lines.push_back(fresh_line(slice, set));
  Faults::get().stick(slice, int(rng.below(kTagCodeW)));
  for (int round = 0; round < 6; round++) {
    for (size_t i = 0; i < lines.size(); i++) env.offer(int(i & 3), rng.chance(0.5) ? read_req(lines[i]) : write_req(rng, lines[i]));
    wait_idle(env);
  }
  Faults::get().disarm();
  const uint32_t ce = env.slice_reg(slice, kSregTagCeCount);
  if (ce == 0) fail("no corrected tag entry counted with a stuck tag bit");
}

// a corrected read hit in a one-way partition and a write that needs the same way
void test_busy_way(Env& env) {
  Rng& rng = env.rng;
  const int part = 7;
  env.set_mask(part, 0x0001);
  for (int round = 0; round < 6; round++) {
    const int slice = int(rng.below(kSlices));
    const int set = int(rng.below(kSets));
    const uint64_t hit = fresh_line(slice, set);
    const uint64_t miss = fresh_line(slice, set);
    wait_idle(env);
    Faults::get().arm(kFaultData, 1 + (round & 1), slice, 2);
    env.request(0, write_req(rng, hit, kAllBytes, false, part));
    wait_idle(env);
    Faults::get().disarm();
    int done = 0;
    env.offer(0, read_req(hit, part), [&](const Done& d) {
      done++;
      if (d.poison) fail("corrected read of %012llx returned poison", (unsigned long long)hit);
    });
    env.run(round);
    env.offer(1, write_req(rng, miss, round < 3 ? kAllBytes : rng.next(), false, part), [&](const Done&) { done++; });
    env.wait_until([&] { return done == 2; }, 5000);
    env.request(2, read_req(miss, part));
    env.request(3, read_req(hit, part));
  }
}

// full-line write misses on sets full of dirty lines, best with zero-latency memory
void test_full_write_dirty_victim(Env& env) {
  g_pool = AddrPool();
  g_pool.add_conflict(env.rng, 10, 22, 0x200);
  traffic_on(env, &g_pool);
  for (Traffic& traffic : env.traffic) {
    fill_mix(traffic, 0.3, 0.55, 0.15, 0, 0, 0, 0);
    traffic.load = 0.7;
    traffic.narrow = 0.1;
  }
  run_traffic(env, env.opt.cycles, false);
}

// write-backs and no-allocate writes of the same lines, with memory completing writes out of order
void test_mem_write_order(Env& env) {
  env.set_partitions(4);
  env.set_mask(1, 0);
  env.set_mask(2, 0x0003);
  g_pool = AddrPool();
  g_pool.add_conflict(env.rng, 6, 20, 0x300);
  traffic_on(env, &g_pool);
  for (Traffic& traffic : env.traffic) {
    fill_mix(traffic, 0.35, 0.35, 0.2, 0.05, 0.02, 0.02, 0.01);
    traffic.parts = 3;
    traffic.load = 0.7;
  }
  run_traffic(env, env.opt.cycles, false);
}

void test_regs(Env& env) {
  struct Reset {
    uint16_t addr;
    uint32_t value;
  };
  const uint32_t all_ways = DORL_WAY_MASK_RESET;
  const Reset resets[] = {{kRegId, DORL_ID_VALUE},
                          {kRegPartCount, DORL_PART_COUNT_RESET},
                          {kRegTrkLimit, DORL_TRK_LIMIT_RESET},
                          {kRegRsvTimeout, DORL_RSV_TIMEOUT_RESET},
                          {kRegScrubInterval, DORL_SCRUB_INTERVAL_RESET},
                          {kRegRetireThreshold, DORL_RETIRE_THRESHOLD_RESET},
                          {kRegIrqStatus, DORL_IRQ_STATUS_RESET},
                          {kRegIrqEnable, DORL_IRQ_ENABLE_RESET},
                          {kRegLinkErrCount, DORL_LINK_ERR_COUNT_RESET},
                          {kRegLinkErrLog, DORL_LINK_ERR_LOG_RESET},
                          {DORL_REG_WAY_MASK(0), DORL_WAY_MASK_RESET},
                          {DORL_REG_WAY_MASK(63), DORL_WAY_MASK_RESET},
                          {DORL_REG_CAP_LIMIT(0), DORL_CAP_LIMIT_RESET},
                          {DORL_REG_CAP_LIMIT(63), DORL_CAP_LIMIT_RESET}};
  for (const Reset& reg : resets) {
    const uint32_t value = env.apb_read(reg.addr);
    if (value != reg.value) fail("register %04x resets to %08x, expected %08x", reg.addr, value, reg.value);
  }
  for (int slice = 0; slice < kSlices; slice++) {
    for (uint16_t offset = 0; offset <= kSregMarkerCount; offset += 4) {
      const uint32_t value = env.slice_reg(slice, offset);
      if (value != 0) fail("slice %d register %03x resets to %08x", slice, offset, value);
    }
    const uint32_t occ = env.slice_reg(slice, uint16_t(kSregOccBase + 4 * (slice * 7 % 64)));
    if (occ != 0) fail("slice %d occupancy resets to %u", slice, occ);
  }

  struct Field {
    uint16_t addr;
    uint32_t good;
    uint32_t bad;
    bool has_bad;
  };
  const Field fields[] = {{kRegPartCount, 17, DORL_PART_COUNT_MIN - 1, true},
                          {kRegPartCount, DORL_PART_COUNT_MAX, DORL_PART_COUNT_MAX + 1, true},
                          {kRegTrkLimit, DORL_TRK_LIMIT_MIN, DORL_TRK_LIMIT_MIN - 1, true},
                          {kRegTrkLimit, DORL_TRK_LIMIT_MAX, DORL_TRK_LIMIT_MAX + 1, true},
                          {kRegRsvTimeout, DORL_RSV_TIMEOUT_MIN, DORL_RSV_TIMEOUT_MIN - 1, true},
                          {kRegRsvTimeout, DORL_RSV_TIMEOUT_MAX, 0, true},
                          {kRegScrubInterval, 0xDEADBEEF, 0, false},
                          {kRegRetireThreshold, 0xA5, 0, false},
                          {kRegIrqEnable, DORL_IRQ_CE | DORL_IRQ_LINK, 0, false},
                          {DORL_REG_WAY_MASK(9), 0x1234 & all_ways, 0, false},
                          {DORL_REG_CAP_LIMIT(9), 77, 0, false}};
  for (const Field& field : fields) {
    if (!env.apb_write(field.addr, field.good)) fail("write of %08x to %04x refused", field.good, field.addr);
    uint32_t value = env.apb_read(field.addr);
    if (value != field.good) fail("register %04x reads %08x after writing %08x", field.addr, value, field.good);
    if (!field.has_bad) continue;
    if (env.apb_write(field.addr, field.bad)) fail("out-of-range write of %08x to %04x accepted", field.bad, field.addr);
    value = env.apb_read(field.addr);
    if (value != field.good) fail("register %04x reads %08x after a refused write", field.addr, value);
  }
  env.apb_write(DORL_REG_WAY_MASK(10), 0xFFFFFFFFu);
  if (env.apb_read(DORL_REG_WAY_MASK(10)) != all_ways) fail("unused way mask bits do not read as zero");

  const uint16_t unlisted[] = {0x0004, 0x001C, 0x0030, 0x0048, 0x00A4, 0x00FC, 0x0300, 0x0FFC,
                               uint16_t(kRegSliceBase + 0x060), uint16_t(kRegSliceBase + 0x0FC),
                               uint16_t(kRegSliceBase + kRegSliceStride * kSlices)};
  for (uint16_t addr : unlisted) {
    bool error = false;
    const uint32_t value = env.apb_read(addr, &error);
    if (!error || value) fail("read of unlisted address %04x: pslverr %d data %08x", addr, error, value);
    if (env.apb_write(addr, 1)) fail("write of unlisted address %04x accepted", addr);
  }
  for (uint16_t addr : {uint16_t(kRegPartCount + 1), uint16_t(kRegIrqEnable + 2), uint16_t(kRegId + 3)}) {
    bool error = false;
    const uint32_t value = env.apb_read(addr, &error);
    if (!error || value) fail("unaligned read of %04x: pslverr %d data %08x", addr, error, value);
  }
  if (!env.apb_write(kRegId, 0)) fail("write to read-only RegId answered with an error");
  if (env.apb_read(kRegId) != kIdValue) fail("RegId changed by a write");
  if (!env.apb_write(kRegInitStatus, 0)) fail("write to read-only RegInitStatus answered with an error");
  if (!(env.apb_read(kRegInitStatus) & 1)) fail("RegInitStatus changed by a write");
  if (!env.apb_write(uint16_t(kRegSliceBase + kSregOccBase), 5)) fail("write to read-only SregOcc answered with an error");
  env.apb_write(kRegPartCount, DORL_PART_COUNT_RESET);
  env.apb_write(kRegTrkLimit, DORL_TRK_LIMIT_RESET);
  env.apb_write(kRegRsvTimeout, DORL_RSV_TIMEOUT_RESET);
  env.apb_write(kRegIrqEnable, DORL_IRQ_ENABLE_RESET);
  env.apb_write(DORL_REG_WAY_MASK(9), all_ways);
  env.apb_write(DORL_REG_WAY_MASK(10), all_ways);
  env.apb_write(DORL_REG_CAP_LIMIT(9), DORL_CAP_LIMIT_RESET);
  env.part_count = kParts;
  check_counter_writes(env);
}

#ifdef DORL_VARIANT_RING

void test_parity(Env& env) {
  Rng& rng = env.rng;
  env.apb_write(kRegIrqEnable, 1u << kIrqLink);
  for (int port = 0; port < kPorts; port++) {
    Req req = read_req(fresh_line(rng));
    req.bad = kRingBadHdrParity;
    env.offer(port, req);
    env.run(30);
    Req write = write_req(rng, fresh_line(rng));
    write.bad = kRingBadDataParity;
    expect_status(env.request(port, write), Status::Err, "write with bad data parity");
  }
  env.run(20);
  const uint32_t log = env.apb_read(kRegLinkErrLog);
  if (!(log & DORL_LINK_LOG_VALID) || !(log & DORL_LINK_LOG_OVERFLOW) ||
      DORL_FIELD(log, DORL_LINK_LOG_CAUSE_LSB, DORL_LINK_LOG_CAUSE_W) != DORL_LINK_HDR_PARITY ||
      DORL_FIELD(log, DORL_LINK_LOG_PORT_LSB, DORL_LINK_LOG_PORT_W) != 0) {
    fail("RegLinkErrLog %08x, expected valid, overflow and header parity on port 0", log);
  }
  if (!env.top->irq_link_o) fail("irq_link_o low with the link interrupt enabled and pending");
  env.apb_write(kRegLinkErrLog, 1);
  if (env.apb_read(kRegLinkErrLog) & 1) fail("RegLinkErrLog still valid after writing 1 to bit 0");
  random_pool(env);
  traffic_on(env, &g_pool);
  for (Traffic& traffic : env.traffic) traffic.malformed = 0.05;
  run_traffic(env, env.opt.cycles, false);
}

void test_link_errors(Env& env) {
  Rng& rng = env.rng;
  env.apb_write(kRegTrkLimit, 1);
  env.trk_limit = 1;
  RingPort& port = ring(env, 1);
  port.stall_responses = true;
  int sent = 0;
  while (port.credits() > 0 && sent < 400 && !g_stop) {
    env.offer(1, read_req(fresh_line(rng)));
    sent++;
    env.run(4);
  }
  env.run(50);
  if (port.credits() != 0) {
    fail("ring port 1 still holds %d request credits with its responses held", port.credits());
  } else {
    Req extra = read_req(fresh_line(rng));
    extra.bad = kRingNoCredit;
    env.offer(1, extra);
    env.run(5);
  }
  const uint64_t watchdog = env.opt.watchdog;
  env.opt.watchdog = 1u << 30;
  env.run(200);
  port.stall_responses = false;
  env.opt.watchdog = watchdog;
  env.progress();
  wait_idle(env);
  const uint32_t log = env.apb_read(kRegLinkErrLog);
  if (!(log & DORL_LINK_LOG_VALID) || DORL_FIELD(log, DORL_LINK_LOG_CAUSE_LSB, DORL_LINK_LOG_CAUSE_W) != DORL_LINK_NO_CREDIT ||
      DORL_FIELD(log, DORL_LINK_LOG_PORT_LSB, DORL_LINK_LOG_PORT_W) != 1) {
    fail("RegLinkErrLog %08x, expected a flit without credit on port 1", log);
  }
  env.apb_write(kRegLinkErrLog, 1);
  port.extra_response_credit();
  env.run(50);
  const uint32_t second = env.apb_read(kRegLinkErrLog);
  if (!(second & DORL_LINK_LOG_VALID) ||
      DORL_FIELD(second, DORL_LINK_LOG_CAUSE_LSB, DORL_LINK_LOG_CAUSE_W) != DORL_LINK_RSP_CREDIT ||
      DORL_FIELD(second, DORL_LINK_LOG_PORT_LSB, DORL_LINK_LOG_PORT_W) != 1) {
    fail("RegLinkErrLog %08x, expected a response credit beyond eight on port 1", second);
  }
  env.apb_write(kRegTrkLimit, 32);
  env.trk_limit = 32;
  for (int i = 0; i < 8; i++) env.request(i & 3, read_req(fresh_line(rng)));
  Req stray = read_req(fresh_line(rng));
  stray.allow_retry = false;
  expect_status(env.request(2, stray), Status::Err, "request without allow_retry and without a reservation");
}

// every port floods one slice with the tracker limit low, and some resends are refused
void test_refused_resend(Env& env) {
  env.set_partitions(32);
  env.apb_write(kRegTrkLimit, 4);
  env.trk_limit = 4;
  AddrPool one_slice;
  for (int i = 0; i < 4000; i++) {
    one_slice.lines.push_back(fresh_line(2, int(env.rng.below(kSets))));
  }
  traffic_on(env, &one_slice);
  for (int port = 0; port < kPorts; port++) {
    env.traffic[port].load = 0.9;
    env.traffic[port].max_pending = 40;
    env.traffic[port].parts = 32;
    ring(env, port).refuse_resend = 0.25;
  }
  run_traffic(env, env.opt.cycles, false);
  uint64_t retries = 0;
  for (int port = 0; port < kPorts; port++) retries += ring(env, port).retries;
  if (retries < 50) fail("only %llu retries with every port flooding one slice", (unsigned long long)retries);
}

void test_rsv_timeout(Env& env) {
  env.apb_write(kRegRsvTimeout, 128);
  env.rsv_timeout = 128;

  // one tracker per port, so a second request is retried, and its resend comes after the time-out
  env.apb_write(kRegTrkLimit, 1);
  env.trk_limit = 1;
  RingPort& port = ring(env, 0);
  port.resend_delay = 400;
  for (int round = 0; round < 4; round++) {
    const int slice = round + 1;
    int done = 0;
    Status second = Status::Ok;
    Req first = read_req(fresh_line(slice, int(env.rng.below(kSets))));
    first.src = 1;
    Req late = read_req(fresh_line(slice, int(env.rng.below(kSets))));
    late.src = 2;
    env.offer(0, first, [&](const Done&) { done++; });
    env.offer(0, late, [&](const Done& response) {
      done++;
      second = response.status;
    });
    env.wait_until([&] { return done == 2; }, 5000);
    if (port.retries > 0 && second != Status::Err) fail("resend sent after its reservation timed out was not refused");
  }
  if (port.late_resends == 0) fail("no request was retried at a tracker limit of one");
  port.resend_delay = 0;

  // one source holds two reservations at once and loses both resends to header parity
  env.apb_write(kRegTrkLimit, 2);
  env.trk_limit = 2;
  env.apb_write(kRegRsvTimeout, 512);
  env.rsv_timeout = 512;
  port.refuse_resend = 1.0;
  port.refuse_kind = 2;
  for (int round = 0; round < 2; round++) {
    const int slice = 5 + round;
    const uint32_t before = env.slice_reg(slice, kSregRsvTimeoutCount);
    const uint64_t retries = port.retries;
    for (int i = 0; i < 4; i++) {
      Req req = read_req(fresh_line(slice, int(env.rng.below(kSets))));
      req.src = i < 2 ? i : 6;
      env.offer(0, req);
    }
    env.wait_until([&] { return port.pending() == 0; }, 5000);
    const uint64_t deadline = port.last_grant + env.rsv_timeout + 64;
    uint32_t counted = 0;
    while (g_now < deadline && !g_stop) counted = env.slice_reg(slice, kSregRsvTimeoutCount) - before;
    if (port.retries - retries != 2) {
      fail("four reads at a tracker limit of two were retried %llu times, expected 2",
           (unsigned long long)(port.retries - retries));
    } else if (counted != 2) {
      fail("slice %d released %u of two reservations of one source %llu cycles after the second grant", slice,
           counted, (unsigned long long)(g_now - port.last_grant));
    }
    env.run(env.rsv_timeout);
  }
  port.refuse_resend = 0;
  port.refuse_kind = -1;
  env.apb_write(kRegRsvTimeout, 128);
  env.rsv_timeout = 128;

  // a source loses one resend and has its next one refused, whose release must leave the lost one's time-out alone
  port.refuse_plan = {2, 0};
  {
    const int slice = 7;
    const uint32_t before = env.slice_reg(slice, kSregRsvTimeoutCount);
    const uint64_t retries = port.retries;
    port.last_lost_grant = 0;
    for (int i = 0; i < 4; i++) {
      Req req = read_req(fresh_line(slice, int(env.rng.below(kSets))));
      req.src = i < 2 ? i : 5;
      env.offer(0, req);
    }
    env.wait_until([&] { return port.pending() == 0; }, 5000);
    // a release may free either reservation of the source, so the last grant bounds the time-out
    const uint64_t deadline = port.last_grant + env.rsv_timeout + 64;
    uint32_t counted = 0;
    while (g_now < deadline && !g_stop) counted = env.slice_reg(slice, kSregRsvTimeoutCount) - before;
    if (port.retries - retries != 2 || !port.refuse_plan.empty()) {
      fail("the lost and the refused resend did not both happen (%llu retries)", (unsigned long long)(port.retries - retries));
    } else if (counted != 1) {
      fail("%u reservations released %llu cycles after the last grant, one lost and one released by a refusal", counted,
           (unsigned long long)(g_now - port.last_grant));
    }
    env.run(env.rsv_timeout);
  }
  port.refuse_plan.clear();

  // lost resends of four ports at about the same time are each released RegRsvTimeout cycles after the grant
  env.apb_write(kRegTrkLimit, 1);
  env.trk_limit = 1;
  for (int p = 0; p < kPorts; p++) {
    ring(env, p).refuse_resend = 1.0;
    ring(env, p).refuse_kind = 2;
  }
  const int slice = 3;
  const uint32_t before = env.slice_reg(slice, kSregRsvTimeoutCount);
  uint64_t retried = 0;
  for (int p = 0; p < kPorts; p++) retried -= ring(env, p).retries;
  for (int p = 0; p < kPorts; p++) {
    for (int i = 0; i < 2; i++) {
      Req req = read_req(fresh_line(slice, int(env.rng.below(kSets))));
      req.src = i;
      env.offer(p, req);
    }
  }
  env.wait_until([&] { return env.pending() == 0; }, 5000);
  uint64_t last_grant = 0;
  for (int p = 0; p < kPorts; p++) {
    retried += ring(env, p).retries;
    last_grant = std::max(last_grant, ring(env, p).last_grant);
    ring(env, p).refuse_resend = 0;
    ring(env, p).refuse_kind = -1;
  }
  const uint64_t deadline = last_grant + env.rsv_timeout + 64;
  uint32_t counted = 0;
  while (g_now < deadline && !g_stop) counted = env.slice_reg(slice, kSregRsvTimeoutCount) - before;
  if (counted != retried) {
    fail("%u of %llu reservations released %llu cycles after the last grant with RegRsvTimeout %llu", counted,
         (unsigned long long)retried, (unsigned long long)(g_now - last_grant), (unsigned long long)env.rsv_timeout);
  }


  env.apb_write(kRegTrkLimit, 2);
  env.trk_limit = 2;
  AddrPool one_slice;
  for (int i = 0; i < 2000; i++) one_slice.lines.push_back(fresh_line(5, int(env.rng.below(kSets))));
  traffic_on(env, &one_slice);
  for (int port = 0; port < kPorts; port++) {
    env.traffic[port].load = 0.7;
    env.traffic[port].max_pending = 24;
    ring(env, port).refuse_resend = 0.2;
  }
  run_traffic(env, env.opt.cycles, false);
}

#endif

#ifdef DORL_VARIANT_AXI

void test_axi_bursts(Env& env) {
  Rng& rng = env.rng;
  AxiPort& port = axi(env, 0);
  const uint64_t base = kHotBase + 0x4000;
  int done = 0;
  int expected = 0;
  auto count = [&](const Done&) { done++; };
  for (int size = 0; size <= 5; size++) {
    for (int beats : {1, 2, 3, 16, 255, 256}) {
      AxiBurst shape;
      shape.write = true;
      shape.size = size;
      shape.burst = 1;
      const uint64_t bytes = 1ull << size;
      shape.addr = ((base + uint64_t(size) * 64) << 6) + (rng.below(64) & ~(bytes - 1));
      const uint64_t room = ((shape.addr | 4095) + 1 - shape.addr) / bytes;
      shape.len = int(std::min<uint64_t>(uint64_t(beats), room)) - 1;
      shape.full = rng.chance(0.5);
      shape.id = int(rng.below(4));
      port.push_burst(shape, count);
      AxiBurst read = shape;
      read.write = false;
      port.push_burst(read, count);
      expected += 2;
    }
    for (int beats : {2, 4, 8, 16}) {
      AxiBurst shape;
      shape.write = rng.chance(0.5);
      shape.size = size;
      shape.burst = 2;
      shape.len = beats - 1;
      shape.addr = ((base + 0x200 + uint64_t(size) * 8) << 6) + (rng.below(64) & ~((1ull << size) - 1));
      shape.id = int(rng.below(4));
      port.push_burst(shape, count);
      expected++;
    }
  }
  env.wait_until([&] { return done == expected; }, 40000);
  if (done != expected) fail("%d of %d directed bursts completed", done, expected);

  random_pool(env);
  traffic_on(env, &g_pool);
  for (Traffic& traffic : env.traffic) traffic.narrow = 0.9;
  run_traffic(env, env.opt.cycles, false);
}

#endif

}  // namespace tb
