#include "apb_driver.h"
#include "mem_model.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kExOkay = 1;
constexpr int kSlvErr = 2;
constexpr int kNoWays = 62;
constexpr uint64_t kSweepLimit = 40ull * kSets + 40000;
constexpr uint64_t kPartialMask = 0x0FF000FF00FFFF0Full;
constexpr int kRaceLead = 80;
constexpr int kRaceNear = 16;
constexpr int kRaceFar = 32;
constexpr int kRaceMargin = 24;

uint16_t slice_addr(int slice, uint16_t offset) { return uint16_t(kRegSliceBase + kRegSliceStride * slice + offset); }

void expect_slice_reg(Env& env, int slice, uint16_t offset, uint32_t want, const char* name, const char* when) {
  const uint32_t got = env.slice_reg(slice, offset);
  if (got != want) fail("%s: slice %d %s reads %08x, expected %08x", when, slice, name, got, want);
}

// marker count, failure count and UE address of a slice against its table
void expect_table(Env& env, int slice, const MarkerTable& table, const char* when) {
  expect_slice_reg(env, slice, kSregMarkerCount, table.count_reg(), "SregMarkerCount", when);
  expect_slice_reg(env, slice, kSregDataUeCount, table.failures(), "SregDataUeCount", when);
  uint64_t first = 0;
  if (!table.first_failed(first)) {
    expect_slice_reg(env, slice, kSregUeAddrHi, 0, "SregUeAddrHi", when);
    expect_slice_reg(env, slice, kSregUeAddrLo, 0, "SregUeAddrLo", when);
    return;
  }
  const uint32_t hi = env.slice_reg(slice, kSregUeAddrHi);
  const uint32_t lo = env.slice_reg(slice, kSregUeAddrLo);
  const uint64_t logged = (uint64_t(DORL_FIELD(hi, DORL_UE_ADDR_HI_LSB, DORL_UE_ADDR_HI_W)) << 32) |
                          (uint64_t(DORL_FIELD(lo, DORL_UE_ADDR_LO_LSB, DORL_UE_ADDR_LO_W)) << 6);
  if (!(hi & DORL_UE_ADDR_VALID) || logged != (first << 6)) {
    fail("%s: slice %d SregUeAddrHi %08x SregUeAddrLo %08x, expected the first failed line %012llx", when, slice, hi, lo,
         (unsigned long long)(first << 6));
  }
  if (!(env.apb_read(kRegIrqStatus) & DORL_IRQ_UE)) fail("%s: UE status not set after a failed memory write", when);
}

struct Command {
  uint32_t op = DORL_MAINT_CLEAN_INV;
  uint32_t scope = DORL_MAINT_RANGE;
  uint64_t first = 0;
  uint64_t last = 0;
  int part = 0;
  uint64_t line = 0;
  int way = 0;
};

// one maintenance command run to done, with its error bit checked and the done status cleared
void run_command(Env& env, const Command& cmd, bool expect_error, const char* what) {
  bool ok = true;
  if (cmd.scope == DORL_MAINT_RANGE) {
    ok &= env.apb_write(DORL_REG_MAINT_ADDR_LO, uint32_t(cmd.first << 6));
    ok &= env.apb_write(DORL_REG_MAINT_ADDR_HI, uint32_t(cmd.first >> 26));
    ok &= env.apb_write(DORL_REG_MAINT_LIMIT_LO, uint32_t(cmd.last << 6));
    ok &= env.apb_write(DORL_REG_MAINT_LIMIT_HI, uint32_t(cmd.last >> 26));
  } else if (cmd.scope == DORL_MAINT_PART) {
    ok &= env.apb_write(DORL_REG_MAINT_PART, uint32_t(cmd.part));
  } else {
    ok &= env.apb_write(DORL_REG_MAINT_SET_WAY, DORL_SET_WAY(uint32_t(slice_of(cmd.line)), uint32_t(set_of(cmd.line)),
                                                             uint32_t(cmd.way)));
  }
  ok &= env.apb_write(DORL_REG_MAINT_CMD, DORL_MAINT_CMD(cmd.op, cmd.scope));
  if (!ok) {
    fail("%s: maintenance register write refused", what);
    return;
  }
  uint32_t status = DORL_MAINT_BUSY;
  const uint64_t start = g_now;
  while ((status & DORL_MAINT_BUSY) && g_now - start < kSweepLimit && !g_stop) status = env.apb_read(DORL_REG_MAINT_STATUS);
  if (status & DORL_MAINT_BUSY) fail("%s: still busy %llu cycles after the command", what, (unsigned long long)(g_now - start));
  if (!(status & DORL_MAINT_DONE) || bool(status & DORL_MAINT_ERROR) != expect_error) {
    fail("%s: RegMaintStatus %08x, expected done with error %d", what, status, expect_error);
  }
  env.apb_write(DORL_REG_MAINT_STATUS, DORL_MAINT_DONE | DORL_MAINT_ERROR);
  env.apb_write(kRegIrqStatus, DORL_IRQ_MAINT);
}

// a read with a partition that allocates nothing, so memory traffic shows whether the line was held
bool kept(Env& env, int port, uint64_t line) {
  const int before = reads_of(env, line);
  env.request(port, read_req(line, kNoWays));
  return reads_of(env, line) == before;
}

void expect_writes(Env& env, uint64_t line, int want, const char* what) {
  const int got = writes_of(env, line);
  if (got != want) fail("%s: line %012llx written to memory %d times, expected %d", what, (unsigned long long)line, got, want);
}

// a full-line write, then a clean-invalidate whose write-back memory answers SLVERR
void fail_write_back(Env& env, int port, uint64_t line, MarkerTable& table) {
  expect_status(env.request(port & 3, write_req(env.rng, line)), Status::Ok, "full-line write");
  env.memory->write_resp_of_line[line] = kSlvErr;
  expect_status(env.request((port + 1) & 3, op_req(Op::CleanInv, line)), Status::Ok, "clean-invalidate of a dirty line");
  wait_idle(env);
  expect_writes(env, line, 1, "clean-invalidate of a dirty line");
  table.fail(line);
}

// 17 failed write-backs in one slice, so its table is full and the last failure set the overflow state
std::vector<uint64_t> overflow_slice(Env& env, int slice, int first_set, MarkerTable& table) {
  std::vector<uint64_t> lines;
  for (int i = 0; i <= kMarkerEntries; i++) {
    lines.push_back(fresh_line(slice, (first_set + 61 * i) % kSets));
    fail_write_back(env, i, lines.back(), table);
  }
  expect_table(env, slice, table, "after 17 failed write-backs");
  return lines;
}

}  // namespace

// 17 failed write-backs in one slice overflow its marker table, and the overflow state outlives the release of
// every marker, poisoning fills of the slice until software writes 1 to the overflow bit
void test_marker_overflow_hold(Env& env) {
  Rng& rng = env.rng;
  const int slice = int(rng.below(kSlices));
  const int first_set = int(rng.below(kSets));
  MarkerTable table;
  const std::vector<uint64_t> lines = overflow_slice(env, slice, first_set, table);

  // releasing every marker leaves the overflow state
  for (int i = 0; i < kMarkerEntries; i++) {
    expect_status(env.request(i & 3, write_req(rng, lines[i])), Status::Ok, "full-line write of a marked line");
    table.release(lines[i]);
  }
  expect_table(env, slice, table, "after full-line writes released every marker");
  const uint64_t unmarked = lines[kMarkerEntries];
  expect_poison(env.request(1, read_req(unmarked)), table.poisons(unmarked),
                "read miss in an overflowed slice of the line whose failure found the table full");
  const uint64_t untouched = fresh_line(slice, (first_set + 7) % kSets);
  expect_poison(env.request(2, read_req(untouched)), table.poisons(untouched), "read miss of a new line in an overflowed slice");

  // a write of 0 leaves the state, a write of 1 ends it
  env.apb_write(slice_addr(slice, kSregMarkerCount), 0);
  expect_table(env, slice, table, "after a write of 0 to SregMarkerCount");
  env.apb_write(slice_addr(slice, kSregMarkerCount), DORL_MARKER_OVERFLOW);
  table.clear_overflow();
  env.model.clear_overflow(slice);
  expect_table(env, slice, table, "after a write of 1 to the overflow bit");
  const uint64_t after = fresh_line(slice, (first_set + 11) % kSets);
  expect_poison(env.request(3, read_req(after)), table.poisons(after), "read miss of a new line after the overflow state ended");
  expect_poison(env.request(0, read_req(lines[0])), false, "read hit of a rewritten line after the overflow state ended");
}

// a line whose clean failed is kept clean and marked, and a clean-invalidate of it by line request, range,
// partition or set and way writes nothing and keeps the marker, so a later read returns poison, never the
// stale data in memory, and each slice logs the first line that failed there
void test_marker_clean_inv(Env& env) {
  Rng& rng = env.rng;
  constexpr int kPart = 7;
  constexpr int kSweptPart = 8;
  constexpr int kPlacedPart = 9;
  env.set_mask(kNoWays, 0);
  const int way = int(rng.below(kWays));
  env.set_mask(kPlacedPart, 1u << way);

  // c, d and b are consecutive, so one range cleans c and d and another clean-invalidates d and b
  const uint64_t base = fresh_line(int(rng.below(kSlices)), int(rng.below(kSets - 1)));
  struct Marked {
    const char* name;
    uint64_t line;
    int part;
    bool range_clean;
  };
  const Marked marked[] = {{"line clean, line clean-invalidate", fresh_line(rng), kPart, false},
                           {"range clean, range clean-invalidate", base + 1, kPart, true},
                           {"line clean, range clean-invalidate", base + 2, kPart, false},
                           {"range clean, line clean-invalidate", base, kPart, true},
                           {"line clean, partition clean-invalidate", fresh_line(rng), kSweptPart, false},
                           {"line clean, set-and-way clean-invalidate", fresh_line(rng), kPlacedPart, false}};
  MarkerTable tables[kSlices];
  int port = 0;
  for (const Marked& entry : marked) {
    expect_status(env.request(port++ & 3, write_req(rng, entry.line, kAllBytes, false, entry.part)), Status::Ok, "full-line write");
  }
  wait_idle(env);

  // cleans whose write-backs fail
  for (const Marked& entry : marked) {
    env.memory->write_resp_of_line[entry.line] = kSlvErr;
    if (!entry.range_clean) {
      expect_status(env.request(port++ & 3, op_req(Op::Clean, entry.line, entry.part)), Status::Ok, "clean of a dirty line");
    }
  }
  // the line cleans fail first, so each slice logs the first of them that it holds
  wait_idle(env);
  Command clean;
  clean.op = DORL_MAINT_CLEAN;
  clean.first = base;
  clean.last = base + 1;
  run_command(env, clean, true, "range clean whose write-backs fail");
  wait_idle(env);
  for (bool range_clean : {false, true}) {
    for (const Marked& entry : marked) {
      if (entry.range_clean == range_clean) tables[slice_of(entry.line)].fail(entry.line);
    }
  }
  for (const Marked& entry : marked) {
    expect_writes(env, entry.line, 1, entry.name);
    if (!kept(env, port++ & 3, entry.line)) fail("%s: line %012llx not kept after its clean failed", entry.name, (unsigned long long)entry.line);
  }
  for (int slice = 0; slice < kSlices; slice++) expect_table(env, slice, tables[slice], "after the failed cleans");

  // clean-invalidates of the now clean lines, which write nothing and so release nothing
  expect_status(env.request(port++ & 3, op_req(Op::CleanInv, marked[0].line, kPart)), Status::Ok, "clean-invalidate");
  expect_status(env.request(port++ & 3, op_req(Op::CleanInv, marked[3].line, kPart)), Status::Ok, "clean-invalidate");
  Command sweep;
  sweep.first = base + 1;
  sweep.last = base + 2;
  uint64_t model_id = env.model.maint_begin(Op::CleanInv, {base + 1, base + 2}, {});
  run_command(env, sweep, false, "range clean-invalidate of cleaned lines");
  env.model.maint_end(model_id);
  sweep.scope = DORL_MAINT_PART;
  sweep.part = kSweptPart;
  model_id = env.model.maint_begin(Op::CleanInv, {marked[4].line}, {});
  run_command(env, sweep, false, "partition clean-invalidate of a cleaned line");
  env.model.maint_end(model_id);
  sweep.scope = DORL_MAINT_SET_WAY;
  sweep.line = marked[5].line;
  sweep.way = way;
  model_id = env.model.maint_begin(Op::CleanInv, {marked[5].line}, {});
  run_command(env, sweep, false, "set-and-way clean-invalidate of a cleaned line");
  env.model.maint_end(model_id);
  wait_idle(env);

  for (const Marked& entry : marked) {
    expect_writes(env, entry.line, 1, entry.name);
    const Done read = env.request(port++ & 3, read_req(entry.line, kNoWays));
    const MemVersion memory = env.mem.current(entry.line);
    expect_poison(read, tables[slice_of(entry.line)].poisons(entry.line), strf("read after %s", entry.name).c_str());
    if (!read.poison && read.data == memory.data) {
      fail("%s: read of line %012llx returned the data memory holds, which its failed write-back left stale", entry.name,
           (unsigned long long)entry.line);
    }
  }
  for (int slice = 0; slice < kSlices; slice++) expect_table(env, slice, tables[slice], "after the clean-invalidates");
}

// memory answers EXOKAY, which fails a fill or a write as SLVERR does
void test_mem_exokay(Env& env) {
  Rng& rng = env.rng;
  const int slice = int(rng.below(kSlices));
  const int first_set = int(rng.below(kSets));
  const std::array<int, 2> answers[] = {{kExOkay, 0}, {0, kExOkay}, {kExOkay, kExOkay}};
  const char* beats[] = {"beat 0", "beat 1", "both beats"};
  uint64_t written = 0;
  for (int round = 0; round < 3; round++) {
    const uint64_t read_line = fresh_line(slice, (first_set + 5 * round) % kSets);
    env.memory->read_resp_of_line[read_line] = answers[round];
    expect_poison(env.request(round & 3, read_req(read_line)), true,
                  strf("read miss whose fill has EXOKAY on %s", beats[round]).c_str());

    written = fresh_line(slice, (first_set + 5 * round + 1) % kSets);
    env.memory->read_resp_of_line[written] = answers[round];
    const Done write = env.request((round + 1) & 3, write_req(rng, written, 0x0000FFFF0000FFFFull));
    expect_status(write, Status::MemErr, strf("partial write miss whose fill has EXOKAY on %s", beats[round]).c_str());
#ifdef DORL_VARIANT_AXI
    if (write.bresp != kSlvErr) fail("partial write miss whose fill has EXOKAY on %s: BRESP %d, expected SLVERR", beats[round], write.bresp);
#endif
    wait_idle(env);
    expect_writes(env, written, 0, strf("partial write miss whose fill has EXOKAY on %s", beats[round]).c_str());

    // the failed write has no effect, so the line reads as memory holds it
    const Done back = env.request((round + 2) & 3, read_req(written));
    const MemVersion memory = env.mem.current(written);
    expect_poison(back, memory.poison, "read after a partial write whose fill failed");
    if (!back.poison && back.data != memory.data) {
      fail("read after a partial write whose fill had EXOKAY on %s: line %012llx is %s, expected what memory holds %s",
           beats[round], (unsigned long long)written, hex_line(back.data.data(), kAllBytes).c_str(),
           hex_line(memory.data.data(), kAllBytes).c_str());
    }
  }

  // a write-back answered EXOKAY marks its line
  MarkerTable table;
  expect_status(env.request(0, write_req(rng, written)), Status::Ok, "full-line write");
  env.memory->write_resp_of_line[written] = kExOkay;
  expect_status(env.request(1, op_req(Op::CleanInv, written)), Status::Ok, "clean-invalidate of a dirty line");
  wait_idle(env);
  expect_writes(env, written, 1, "clean-invalidate whose write-back has EXOKAY");
  table.fail(written);
  expect_table(env, slice, table, "after a write-back answered EXOKAY");
  expect_poison(env.request(2, read_req(written)), table.poisons(written), "read miss of a line whose write-back had EXOKAY");

  // a no-allocate write answered EXOKAY completes with the memory status and marks its line
  env.set_mask(kNoWays, 0);
  const uint64_t direct = fresh_line(slice, (first_set + 17) % kSets);
  env.memory->write_resp_of_line[direct] = kExOkay;
  const Done sent = env.request(3, write_req(rng, direct, kAllBytes, false, kNoWays));
  expect_status(sent, Status::MemErr, "no-allocate write answered EXOKAY");
#ifdef DORL_VARIANT_AXI
  if (sent.bresp != kSlvErr) fail("no-allocate write answered EXOKAY: BRESP %d, expected SLVERR", sent.bresp);
#endif
  wait_idle(env);
  expect_writes(env, direct, 1, "no-allocate write answered EXOKAY");
  table.fail(direct);
  expect_table(env, slice, table, "after a no-allocate write answered EXOKAY");
  expect_poison(env.request(0, read_req(direct)), table.poisons(direct), "read miss of a line whose no-allocate write had EXOKAY");
}

// a write-back caused by a clean or clean-invalidate of another partition carries the owner partition, also when
// that partition has read the line, and a no-allocate write its requester
void test_wb_owner(Env& env) {
  Rng& rng = env.rng;
  constexpr int kOwner = 5;
  constexpr int kCleaner = 20;
  constexpr int kNoAlloc = 21;
  env.set_mask(kNoAlloc, 0);
  env.set_mask(kNoWays, 0);
  for (int round = 0; round < 4; round++) {
    const Op op = round & 1 ? Op::CleanInv : Op::Clean;
    const bool read_first = round >= 2;
    const uint64_t line = fresh_line(rng);
    expect_status(env.request(round & 3, write_req(rng, line, kAllBytes, false, kOwner)), Status::Ok, "full-line write");
    wait_idle(env);

    // a hit leaves the owner, and it makes the cleaner one of the partitions the memory model accepts
    if (read_first) {
      const int before = reads_of(env, line);
      env.request((round + 2) & 3, read_req(line, kCleaner));
      if (reads_of(env, line) != before) {
        fail("read of line %012llx by partition %d after its full-line write missed", (unsigned long long)line, kCleaner);
      }
    }

    expect_status(env.request((round + 1) & 3, op_req(op, line, kCleaner)), Status::Ok, op_name(op));
    wait_idle(env);
    const std::string what = strf("%s of a dirty line by partition %d%s", op_name(op), kCleaner,
                                  read_first ? " after its read hit" : "");
    expect_writes(env, line, 1, what.c_str());
    const int carried = env.memory->awuser_of_line[line];
    if (carried != kOwner) {
      fail("%s: write-back of line %012llx carries AWUSER %d, expected the owner %d", what.c_str(),
           (unsigned long long)line, carried, kOwner);
    }
  }

  // a read by a partition without ways allocates nothing, so the line has no owner
  for (uint64_t mask : {kAllBytes, uint64_t(0x00FF00FF00FF00FFull)}) {
    const uint64_t line = fresh_line(rng);
    env.request(1, read_req(line, kNoWays));
    expect_status(env.request(2, write_req(rng, line, mask, false, kNoAlloc)), Status::Ok, "no-allocate write");
    wait_idle(env);
    expect_writes(env, line, 1, "no-allocate write");
    const int carried = env.memory->awuser_of_line[line];
    if (carried != kNoAlloc) {
      fail("no-allocate write of line %012llx after a read by partition %d carries AWUSER %d, expected the requester %d",
           (unsigned long long)line, kNoWays, carried, kNoAlloc);
    }
  }
}

// reset ends the overflow state and clears the table, counts and log, and lines whose write-backs failed before
// it read what memory holds
void test_marker_overflow_reset(Env& env) {
  Rng& rng = env.rng;
  const int slice = int(rng.below(kSlices));
  const int first_set = int(rng.below(kSets));
  MarkerTable table;
  const std::vector<uint64_t> lines = overflow_slice(env, slice, first_set, table);
  const uint64_t before = fresh_line(slice, (first_set + 5) % kSets);
  expect_poison(env.request(0, read_req(before)), table.poisons(before), "read miss of a new line in an overflowed slice");

  env.reset_block(4);
  env.wait_init();
  configure(env);
  table = MarkerTable();
  expect_table(env, slice, table, "after reset");
  const uint32_t status = env.apb_read(kRegIrqStatus);
  if (status & DORL_IRQ_UE) fail("RegIrqStatus %08x after reset, expected the UE bit clear", status);

  // the recorded lines, the one that found the table full and one never written
  const uint64_t unwritten = fresh_line(slice, (first_set + 9) % kSets);
  int port = 1;
  for (uint64_t line : {lines[0], lines[kMarkerEntries - 1], lines[kMarkerEntries], unwritten}) {
    const Done read = env.request(port++ & 3, read_req(line));
    const MemVersion memory = env.mem.current(line);
    expect_poison(read, false, "read miss after reset");
    if (!read.poison && read.data != memory.data) {
      fail("read miss of line %012llx after reset is %s, expected what memory holds %s", (unsigned long long)line,
           hex_line(read.data.data(), kAllBytes).c_str(), hex_line(memory.data.data(), kAllBytes).c_str());
    }
  }

  // the table starts empty, so one failure records its line without overflow
  const uint64_t again = fresh_line(slice, (first_set + 13) % kSets);
  fail_write_back(env, 2, again, table);
  expect_table(env, slice, table, "after one failed write-back following reset");
  const uint64_t other = fresh_line(slice, (first_set + 17) % kSets);
  expect_poison(env.request(0, read_req(other)), table.poisons(other), "read miss of a new line after reset and one failure");
  expect_poison(env.request(1, read_req(again)), table.poisons(again), "read miss of the line that failed after reset");
}

// with the table full and the overflow state set, the B answer of one more failed write-back is moved across the
// APB write of 1 to the overflow bit, one offset per round
void test_marker_overflow_race(Env& env) {
  Rng& rng = env.rng;
  const int slice = int(rng.below(kSlices));
  const uint16_t marker_reg = slice_addr(slice, kSregMarkerCount);
  MarkerTable table;
  overflow_slice(env, slice, int(rng.below(kSets)), table);
  if (!env.apb_write(kRegIrqEnable, DORL_IRQ_UE)) fail("RegIrqEnable write refused");

  // a write of 0 changes nothing and gives the APB delay
  const uint64_t start = g_now;
  env.apb_write(marker_reg, 0);
  const uint64_t apb_delay = g_now - start;
  expect_table(env, slice, table, "after a write of 0 to SregMarkerCount");

  std::vector<int> offsets;
  for (int offset = -kRaceFar; offset <= kRaceFar; offset += std::abs(offset) < kRaceNear ? 1 : 4) offsets.push_back(offset);
  std::vector<std::pair<int64_t, bool>> outcomes;
  int round = 0;
  for (int offset : offsets) {
    if (g_stop) return;
    const std::string when = strf("round %d, B answer %+d cycles from the write to the overflow bit", round, offset);
    if (!table.overflow()) {
      fail_write_back(env, round, fresh_line(slice, int(rng.below(kSets))), table);
      expect_table(env, slice, table, strf("%s, after a failure that found the table full", when.c_str()).c_str());
    }
    env.apb_write(kRegIrqStatus, DORL_IRQ_UE);
    env.run(3);
    if (env.apb_read(kRegIrqStatus) & DORL_IRQ_UE) fail("%s: UE status still set after a write of 1 to clear it", when.c_str());
    if (env.top->irq_ue_o) fail("%s: irq_ue_o high after the UE status was cleared", when.c_str());

    // B is answered exactly kRaceLead cycles after the last write beat
    const uint64_t line = fresh_line(slice, int(rng.below(kSets)));
    expect_status(env.request(round & 3, write_req(rng, line)), Status::Ok, "full-line write");
    wait_idle(env);
    env.memory->write_resp_of_line[line] = kSlvErr;
    env.memory->latency = 2 * kRaceLead;
    env.offer((round + 1) & 3, op_req(Op::CleanInv, line));
    if (!env.wait_until([&] { return writes_of(env, line) > 0; }, kDrainLimit)) fail("%s: no write-back of line %012llx", when.c_str(), (unsigned long long)line);
    env.memory->latency = env.opt.mem_lat;
    const uint64_t push_at = g_now + kRaceLead - offset - apb_delay;

    uint64_t written = 0;
    uint64_t answered = 0;
    bool pushed = false;
    bool refused = false;
    const uint64_t limit = g_now + 4 * kRaceLead;
    while ((!written || !answered) && g_now < limit && !g_stop) {
      if (!pushed && g_now >= push_at) {
        env.apb->push(true, marker_reg, DORL_MARKER_OVERFLOW, [&](uint32_t, bool error) {
          written = g_now;
          refused = error;
        });
        pushed = true;
      }
      env.step();
      if (!answered && env.memory->write_cycles_of_line.count(line)) answered = g_now;
    }
    if (!written || !answered) {
      fail("%s: APB write done at %llu and B answer at %llu, both expected before cycle %llu", when.c_str(),
           (unsigned long long)written, (unsigned long long)answered, (unsigned long long)limit);
      return;
    }
    if (refused) fail("%s: write of 1 to the overflow bit answered with pslverr", when.c_str());
    wait_idle(env);

    // the failure finds the table full, and the write ends the state only if it comes after it
    const int64_t distance = int64_t(answered) - int64_t(written);
    const uint32_t markers = env.slice_reg(slice, kSregMarkerCount);
    const bool set = markers & DORL_MARKER_OVERFLOW;
    if (distance <= -kRaceMargin && set) {
      fail("%s: B answered %lld cycles before the write, SregMarkerCount %08x, expected the overflow state clear",
           when.c_str(), (long long)-distance, markers);
    }
    if (distance >= kRaceMargin && !set) {
      fail("%s: B answered %lld cycles after the write, SregMarkerCount %08x, expected the overflow state set",
           when.c_str(), (long long)distance, markers);
    }
    table.fail(line);
    if (!set) {
      table.clear_overflow();
      env.model.clear_overflow(slice);
    }
    expect_table(env, slice, table, when.c_str());
    env.run(3);
    if (!env.top->irq_ue_o) fail("%s: irq_ue_o low after a failed write-back with the UE interrupt enabled", when.c_str());
    outcomes.emplace_back(distance, set);
    round++;
  }

  // both ends of the sweep were reached, and the state never goes from set back to clear as the answer moves later
  std::sort(outcomes.begin(), outcomes.end());
  if (outcomes.front().first > -kRaceMargin || outcomes.back().first < kRaceMargin) {
    fail("B answers from %lld to %lld cycles after the write, expected a sweep from at most %d to at least %d",
         (long long)outcomes.front().first, (long long)outcomes.back().first, -kRaceMargin, kRaceMargin);
  }
  std::string seen;
  for (const auto& outcome : outcomes) seen += strf(" %lld:%d", (long long)outcome.first, outcome.second);
  note("overflow state after the write, by B answer cycles after it:%s", seen.c_str());
  for (size_t i = 1; i < outcomes.size(); i++) {
    if (outcomes[i - 1].second && !outcomes[i].second) {
      fail("overflow state set with the B answer %lld cycles after the write but clear with it %lld cycles after",
           (long long)outcomes[i - 1].first, (long long)outcomes[i].first);
    }
  }
}

// a partial write miss while the overflow state holds installs the line poisoned and dirty with its bytes merged,
// and after the state ends the same write installs good data
void test_marker_overflow_partial(Env& env) {
  Rng& rng = env.rng;
  const int slice = int(rng.below(kSlices));
  const int first_set = int(rng.below(kSets));
  MarkerTable table;
  overflow_slice(env, slice, first_set, table);

  for (bool overflowed : {true, false}) {
    const char* state = overflowed ? "in an overflowed slice" : "after the overflow state ended";
    if (!overflowed) {
      env.apb_write(slice_addr(slice, kSregMarkerCount), DORL_MARKER_OVERFLOW);
      table.clear_overflow();
      env.model.clear_overflow(slice);
      expect_slice_reg(env, slice, kSregMarkerCount, table.count_reg(), "SregMarkerCount", "after a write of 1 to the overflow bit");
    }
    env.apb_write(slice_addr(slice, kSregErrLogInfo), DORL_ERR_LOG_VALID);
    env.apb_write(kRegIrqStatus, DORL_IRQ_UE);
    const uint32_t counted = env.slice_reg(slice, kSregDataUeCount);
    const uint64_t line = fresh_line(slice, (first_set + (overflowed ? 3 : 7)) % kSets);
    const MemVersion before = env.mem.current(line);
    const Req partial = write_req(rng, line, kPartialMask);
    const std::string what = strf("partial write miss %s", state);
    expect_status(env.request(0, partial), Status::Ok, what.c_str());
    wait_idle(env);
    expect_writes(env, line, 0, what.c_str());

    // a poisoned line holds no uncorrectable word, so nothing is counted or logged
    const std::string after = strf("after a %s", what.c_str());
    expect_slice_reg(env, slice, kSregMarkerCount, table.count_reg(), "SregMarkerCount", after.c_str());
    expect_slice_reg(env, slice, kSregDataUeCount, counted, "SregDataUeCount", after.c_str());
    expect_slice_reg(env, slice, kSregErrLogInfo, 0, "SregErrLogInfo", after.c_str());
    const uint32_t status = env.apb_read(kRegIrqStatus);
    if (status & DORL_IRQ_UE) fail("%s: RegIrqStatus %08x, expected the UE bit clear", after.c_str(), status);

    // a read that hits shows the installed line
    const int fills = reads_of(env, line);
    const Done read = env.request(1, read_req(line));
    if (reads_of(env, line) != fills) fail("%s: line %012llx not installed", what.c_str(), (unsigned long long)line);
    expect_poison(read, overflowed, strf("read hit after a %s", what.c_str()).c_str());
    LineData merged = before.data;
    for (int i = 0; i < kLineBytes; i++) {
      if ((kPartialMask >> i) & 1) merged[i] = partial.data[i];
    }
    if (!read.poison && read.data != merged) {
      fail("read hit after a %s: line %012llx is %s, expected %s", what.c_str(), (unsigned long long)line,
           hex_line(read.data.data(), kAllBytes).c_str(), hex_line(merged.data(), kAllBytes).c_str());
    }

    // the clean writes the dirty line back with its poison and the merged bytes
    const uint64_t poison_writes = env.memory->poison_writes;
    const std::string clean = strf("clean after a %s", what.c_str());
    expect_status(env.request(2, op_req(Op::Clean, line)), Status::Ok, clean.c_str());
    wait_idle(env);
    expect_writes(env, line, 1, clean.c_str());
    const MemVersion written = env.mem.current(line);
    if (written.poison != overflowed || env.memory->poison_writes - poison_writes != uint64_t(overflowed)) {
      fail("%s: line %012llx has memory poison %d after %llu writes with WUSER, expected %d", clean.c_str(),
           (unsigned long long)line, written.poison,
           (unsigned long long)(env.memory->poison_writes - poison_writes), overflowed);
    }
    const uint64_t checked = overflowed ? kPartialMask : kAllBytes;
    if (hex_line(written.data.data(), checked) != hex_line(merged.data(), checked)) {
      fail("%s: memory holds %s for line %012llx, expected %s", clean.c_str(), hex_line(written.data.data(), checked).c_str(),
           (unsigned long long)line, hex_line(merged.data(), checked).c_str());
    }
  }

  // the UE status was cleared above, so the count is cleared too, because the end of the run ties one to the other
  env.apb_write(slice_addr(slice, kSregDataUeCount), 0);
  expect_slice_reg(env, slice, kSregDataUeCount, 0, "SregDataUeCount", "after a write to clear it");
}

}  // namespace tb
